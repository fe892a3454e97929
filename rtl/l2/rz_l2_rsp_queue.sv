// Response queue of the L2 bank with per-CU selection. Responses enter from
// two pipeline stages and the detector's promotion buffer in one cycle and
// leave one per cycle, the oldest entry whose CU has a normal-lane credit
// first, so a CU without credits does not hold up the others. Entries keep
// their order within a CU, and a parked response is the youngest of its cycle.
module rz_l2_rsp_queue
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned Depth = 8,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Older push (A stage) and younger push (M stage)
    input logic              push_old_i,
    input logic  [CuIdW-1:0] push_old_cu_i,
    input xrsp_t             push_old_rsp_i,
    input logic              push_new_i,
    input logic  [CuIdW-1:0] push_new_cu_i,
    input xrsp_t             push_new_rsp_i,

    // Parked response released by the detector
    input logic              push_park_i,
    input logic  [CuIdW-1:0] push_park_cu_i,
    input xrsp_t             push_park_rsp_i,

    // The port carries a drain command this cycle
    input logic hold_i,

    // Response network
    output logic              xrsp_valid_o,
    output xrsp_t             xrsp_o,
    output logic  [CuIdW-1:0] xrsp_cu_o,
    input  logic  [NumCu-1:0] credit_i,

    // Occupancy
    output logic [CountW-1:0] count_o,
    output logic [CountW-1:0] cu_count_o[NumCu]
);

  localparam int unsigned IndexW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;

  logic  [ Depth-1:0] valid_q;
  logic  [ CuIdW-1:0] cu_q            [Depth];
  xrsp_t              rsp_q           [Depth];
  // older_q[i][j] is set when entry i arrived before entry j
  logic  [ Depth-1:0] older_q         [Depth];
  logic  [ Depth-1:0] eligible;
  logic  [ Depth-1:0] select;
  logic  [IndexW-1:0] select_index;
  logic               pop;
  logic               old_free_found;
  logic  [IndexW-1:0] old_free_index;
  logic               new_free_found;
  logic  [IndexW-1:0] new_free_index;
  logic               park_free_found;
  logic  [IndexW-1:0] park_free_index;

  // Eligible entries and the oldest among them
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      eligible[i] = valid_q[i] && credit_i[cu_q[i][CuW-1:0]];
    end
    for (int unsigned i = 0; i < Depth; i++) begin
      select[i] = eligible[i];
      for (int unsigned j = 0; j < Depth; j++) begin
        if (j != i && eligible[j] && older_q[j][i]) select[i] = 1'b0;
      end
    end
    select_index = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (select[i]) select_index = IndexW'(i);
    end
  end

  assign pop = enable_i && !hold_i && (eligible != '0);
  assign xrsp_valid_o = pop;
  assign xrsp_o = rsp_q[select_index];
  assign xrsp_cu_o = cu_q[select_index];

  // Free slots, lowest for the older push, highest for the younger and the
  // next highest for the parked one
  always_comb begin
    old_free_found = 1'b0;
    old_free_index = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        old_free_found = 1'b1;
        old_free_index = IndexW'(i);
      end
    end
    new_free_found = 1'b0;
    new_free_index = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!valid_q[i] && !(push_old_i && old_free_index == IndexW'(i))) begin
        new_free_found = 1'b1;
        new_free_index = IndexW'(i);
      end
    end
    park_free_found = 1'b0;
    park_free_index = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!valid_q[i] && !(push_old_i && old_free_index == IndexW'(i)) &&
          !(push_new_i && new_free_index == IndexW'(i))) begin
        park_free_found = 1'b1;
        park_free_index = IndexW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) older_q[i] <= '0;
    end else begin
      if (pop) valid_q[select_index] <= 1'b0;
      if (push_old_i) begin
        valid_q[old_free_index] <= 1'b1;
        for (int unsigned i = 0; i < Depth; i++) begin
          older_q[i][old_free_index] <= valid_q[i];
        end
        older_q[old_free_index] <= '0;
      end
      if (push_new_i) begin
        valid_q[new_free_index] <= 1'b1;
        for (int unsigned i = 0; i < Depth; i++) begin
          older_q[i][new_free_index] <= valid_q[i] || (push_old_i && old_free_index == IndexW'(i));
        end
        older_q[new_free_index] <= '0;
      end
      if (push_park_i) begin
        valid_q[park_free_index] <= 1'b1;
        for (int unsigned i = 0; i < Depth; i++) begin
          older_q[i][park_free_index] <= valid_q[i] ||
              (push_old_i && old_free_index == IndexW'(i)) ||
              (push_new_i && new_free_index == IndexW'(i));
        end
        older_q[park_free_index] <= '0;
      end
    end
  end

  // Payload needs no reset, valid_q guards every use.
  always_ff @(posedge clk_i) begin
    if (push_old_i) begin
      cu_q[old_free_index]  <= push_old_cu_i;
      rsp_q[old_free_index] <= push_old_rsp_i;
    end
    if (push_new_i) begin
      cu_q[new_free_index]  <= push_new_cu_i;
      rsp_q[new_free_index] <= push_new_rsp_i;
    end
    if (push_park_i) begin
      cu_q[park_free_index]  <= push_park_cu_i;
      rsp_q[park_free_index] <= push_park_rsp_i;
    end
  end

  // Occupancy. The counts are kept in registers and move with each push and
  // pop, because the tag stage's admission check adds to them in the same
  // cycle and a count made from valid_q left it no time.
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] cu_count_q [NumCu];
  logic [CountW-1:0] push_count;

  assign push_count = CountW'(push_old_i) + CountW'(push_new_i) + CountW'(push_park_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      for (int unsigned c = 0; c < NumCu; c++) cu_count_q[c] <= '0;
    end else begin
      count_q <= count_q + push_count - CountW'(pop);
      for (int unsigned c = 0; c < NumCu; c++) begin
        logic [CountW-1:0] cu_push;
        logic              cu_pop;
        cu_push = CountW'(push_old_i && (push_old_cu_i[CuW-1:0] == CuW'(c))) +
            CountW'(push_new_i && (push_new_cu_i[CuW-1:0] == CuW'(c))) +
            CountW'(push_park_i && (push_park_cu_i[CuW-1:0] == CuW'(c)));
        cu_pop = 1'b0;
        for (int unsigned i = 0; i < Depth; i++) begin
          if (select[i] && (cu_q[i][CuW-1:0] == CuW'(c))) cu_pop = pop;
        end
        cu_count_q[c] <= cu_count_q[c] + cu_push - CountW'(cu_pop);
      end
    end
  end

  assign count_o = count_q;
  assign cu_count_o = cu_count_q;

`ifndef SYNTHESIS
  old_push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_old_i |-> old_free_found);
  new_push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_new_i |-> new_free_found);
  park_push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_park_i |-> park_free_found);
  one_selected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select));
  send_with_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xrsp_valid_o |-> credit_i[xrsp_cu_o[CuW-1:0]]);
  // Counts made afresh from the entries
  logic [CountW-1:0] valid_count;
  logic [CountW-1:0] valid_cu_count[NumCu];

  always_comb begin
    valid_count = '0;
    for (int unsigned c = 0; c < NumCu; c++) valid_cu_count[c] = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      valid_count = valid_count + CountW'(valid_q[i]);
      if (valid_q[i]) begin
        valid_cu_count[cu_q[i][CuW-1:0]] = valid_cu_count[cu_q[i][CuW-1:0]] + 1'b1;
      end
    end
  end

  count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == valid_count);
  for (genvar c = 0; c < NumCu; c++) begin : g_cu_count_check
    cu_count_matches_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cu_count_q[c] == valid_cu_count[c]);
  end
  no_send_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !xrsp_valid_o);
`endif

endmodule
