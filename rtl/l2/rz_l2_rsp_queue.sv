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

    // Parked response on offer from the detector, and its push
    input logic              offer_park_i,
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
  logic  [ CuIdW-1:0] cu_q         [Depth];
  xrsp_t              rsp_q        [Depth];
  // older_q[i][j] is set when entry i arrived before entry j
  logic  [ Depth-1:0] older_q      [Depth];
  logic  [ Depth-1:0] eligible;
  logic  [ Depth-1:0] select;
  logic  [IndexW-1:0] select_index;
  logic               pop;
  logic  [ Depth-1:0] free;
  logic  [ Depth-1:0] free_above;
  logic  [ Depth-1:0] low_first;
  logic  [ Depth-1:0] low_second;
  logic  [ Depth-1:0] high_first;
  logic  [ Depth-1:0] old_write;
  logic  [ Depth-1:0] new_write;
  logic  [ Depth-1:0] park_slot;
  logic  [ Depth-1:0] park_write;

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

  // Free slots, all found from valid_q at once so that no push waits for
  // another's search. The older push takes the lowest free slot, the parked
  // push the next one up (the lowest when there is no older push) and the
  // younger push the highest. The tag stage leaves room for every push, so
  // the three slots are always apart.
  always_comb begin
    free = ~valid_q;
    low_first = free & (~free + 1'b1);
    free_above = free & ~low_first;
    low_second = free_above & (~free_above + 1'b1);
    high_first = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (free[i]) high_first = Depth'(1) << i;
    end
  end

  assign old_write  = push_old_i ? low_first : '0;
  assign park_slot  = !offer_park_i ? '0 : (push_old_i ? low_second : low_first);
  assign park_write = push_park_i ? park_slot : '0;
  assign new_write  = push_new_i ? high_first : '0;

  // A later push is younger than an earlier one of the same cycle, so the
  // older push's row is cleared before the younger pushes mark it older.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) older_q[i] <= '0;
    end else begin
      if (pop) valid_q[select_index] <= 1'b0;
      for (int unsigned j = 0; j < Depth; j++) begin
        if (old_write[j]) begin
          valid_q[j] <= 1'b1;
          for (int unsigned i = 0; i < Depth; i++) older_q[i][j] <= valid_q[i];
          older_q[j] <= '0;
        end
      end
      for (int unsigned j = 0; j < Depth; j++) begin
        if (new_write[j]) begin
          valid_q[j] <= 1'b1;
          for (int unsigned i = 0; i < Depth; i++) older_q[i][j] <= valid_q[i] || old_write[i];
          older_q[j] <= '0;
        end
      end
      for (int unsigned j = 0; j < Depth; j++) begin
        if (park_write[j]) begin
          valid_q[j] <= 1'b1;
          for (int unsigned i = 0; i < Depth; i++) begin
            older_q[i][j] <= valid_q[i] || old_write[i] || new_write[i];
          end
          older_q[j] <= '0;
        end
      end
    end
  end

  // Payload needs no reset, valid_q guards every use. A parked response on
  // offer is written into its slot whether or not it is pushed, because the
  // push waits for the room check of the tag stage, which comes late. The
  // slot is free and stays free without the push, and a younger push wins it
  // when they share it. The three selects of a slot are one-hot, so each
  // payload bit is a plain AND-OR of the three pushes.
  logic [Depth-1:0] park_take;

  assign park_take = park_slot & ~new_write;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < Depth; j++) begin
      if (old_write[j] || new_write[j] || park_take[j]) begin
        cu_q[j] <= ({CuIdW{old_write[j]}} & push_old_cu_i) | ({CuIdW{new_write[j]}} & push_new_cu_i) |
            ({CuIdW{park_take[j]}} & push_park_cu_i);
        rsp_q[j] <= ({$bits(xrsp_t){old_write[j]}} & push_old_rsp_i) |
            ({$bits(xrsp_t){new_write[j]}} & push_new_rsp_i) |
            ({$bits(xrsp_t){park_take[j]}} & push_park_rsp_i);
      end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_old_i |-> $onehot(old_write));
  new_push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_new_i |-> $onehot(new_write));
  park_push_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_park_i |-> $onehot(park_write));
  park_pushed_on_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_park_i |-> offer_park_i);
  payload_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((old_write & new_write) | (old_write & park_take)) == '0);
  pushes_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((old_write & new_write) | (old_write & park_write) | (new_write & park_write)) == '0);
  pushes_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((old_write | new_write | park_write) & valid_q) == '0);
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
