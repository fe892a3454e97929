// Crosspoint of one (source, destination) pair: a normal FIFO and a one-entry
// reserved slot, each holding only the fields its lane carries. A reserved
// lane that carries no fields keeps just the valid bit. The owner pops a head
// when it commits or delivers it, and the fill levels go to the credit checks.
module rz_xbar_xpoint #(
    parameter type normal_t = logic [7:0],
    parameter type reserved_t = logic [7:0],
    parameter int unsigned Depth = 2,
    parameter bit ReservedPayload = 1'b1,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Push side
    input logic      push_normal_i,
    input logic      push_reserved_i,
    input normal_t   push_normal_flit_i,
    // A reserved lane without payload ignores its flit
    /* verilator lint_off UNUSEDSIGNAL */
    input reserved_t push_reserved_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Heads
    output logic      head_normal_valid_o,
    output logic      head_reserved_valid_o,
    output normal_t   head_normal_o,
    output reserved_t head_reserved_o,
    input  logic      pop_normal_i,
    input  logic      pop_reserved_i,

    // Fill levels
    output logic [LevelW-1:0] level_normal_o,
    output logic              level_reserved_o
);

  logic push_normal_ready;

  rz_fifo #(
      .data_t(normal_t),
      .Depth (Depth)
  ) u_normal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_normal_i),
      .push_ready_o(push_normal_ready),
      .push_data_i (push_normal_flit_i),
      .pop_valid_o (head_normal_valid_o),
      .pop_ready_i (pop_normal_i),
      .pop_data_o  (head_normal_o),
      .count_o     (level_normal_o)
  );

  // Reserved slot
  logic reserved_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reserved_valid_q <= 1'b0;
    else if (push_reserved_i) reserved_valid_q <= 1'b1;
    else if (pop_reserved_i) reserved_valid_q <= 1'b0;
  end

  if (ReservedPayload) begin : g_reserved_payload
    reserved_t reserved_q;

    always_ff @(posedge clk_i) begin
      if (push_reserved_i) reserved_q <= push_reserved_flit_i;
    end

    assign head_reserved_o = reserved_q;
  end else begin : g_reserved_bare
    assign head_reserved_o = '0;
  end

  assign head_reserved_valid_o = reserved_valid_q;
  assign level_reserved_o      = reserved_valid_q;

`ifndef SYNTHESIS
  // A push always has a credit behind it, so a full lane here is a credit leak.
  push_normal_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_normal_i |-> push_normal_ready);
  push_reserved_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_reserved_i |-> !reserved_valid_q);
  one_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_normal_i && push_reserved_i));
  pop_normal_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_normal_i |-> head_normal_valid_o);
  pop_reserved_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_reserved_i |-> head_reserved_valid_o);
  one_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_normal_i && pop_reserved_i));
  empty_in_reset_a :
  assert property (@(posedge clk_i)
      !rst_ni |-> !head_normal_valid_o && !head_reserved_valid_o);
`endif

endmodule
