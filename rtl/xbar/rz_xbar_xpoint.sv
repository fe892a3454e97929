// Crosspoint of one (source, destination) pair: a normal FIFO and a reserved
// FIFO, each holding only the fields its lane carries. A reserved lane that
// carries no fields keeps just a count. The owner pops a head when it commits
// or delivers it, and the pop goes back to the sender as a one-cycle credit
// pulse from a flop in the next cycle.
module rz_xbar_xpoint #(
    parameter type normal_t = logic [7:0],
    parameter type reserved_t = logic [7:0],
    parameter int unsigned Depth = 2,
    parameter int unsigned ReservedDepth = 1,
    parameter bit ReservedPayload = 1'b1,
    localparam int unsigned LevelW = $clog2(Depth + 1),
    localparam int unsigned ReservedLevelW = $clog2(ReservedDepth + 1)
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
    output logic      head_normal_valid_next_o,
    output logic      head_reserved_valid_next_o,
    output normal_t   head_normal_o,
    output reserved_t head_reserved_o,
    input  logic      pop_normal_i,
    input  logic      pop_reserved_i,

    // Credit pulses to the sender
    output logic credit_normal_o,
    output logic credit_reserved_o
);

  // Normal lane
  logic              normal_room;
  logic [LevelW-1:0] level_normal;

  rz_xbar_fifo #(
      .data_t(normal_t),
      .Depth (Depth)
  ) u_normal (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_normal_i),
      .room_o           (normal_room),
      .push_data_i      (push_normal_flit_i),
      .head_valid_o     (head_normal_valid_o),
      .head_valid_next_o(head_normal_valid_next_o),
      .pop_i            (pop_normal_i),
      .head_o           (head_normal_o),
      .count_o          (level_normal)
  );

  // Reserved lane
  logic                      reserved_room;
  logic [ReservedLevelW-1:0] level_reserved;

  if (ReservedPayload) begin : g_reserved_payload
    rz_xbar_fifo #(
        .data_t(reserved_t),
        .Depth (ReservedDepth)
    ) u_reserved (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (push_reserved_i),
        .room_o           (reserved_room),
        .push_data_i      (push_reserved_flit_i),
        .head_valid_o     (head_reserved_valid_o),
        .head_valid_next_o(head_reserved_valid_next_o),
        .pop_i            (pop_reserved_i),
        .head_o           (head_reserved_o),
        .count_o          (level_reserved)
    );
  end else begin : g_reserved_bare
    logic [ReservedLevelW-1:0] count_q;
    logic [ReservedLevelW-1:0] count_d;
    logic                      nonempty_q;

    always_comb begin
      count_d = count_q;
      if (push_reserved_i && !pop_reserved_i) count_d = count_q + 1'b1;
      else if (pop_reserved_i && !push_reserved_i) count_d = count_q - 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q    <= '0;
        nonempty_q <= 1'b0;
      end else begin
        count_q    <= count_d;
        nonempty_q <= (count_d != '0);
      end
    end

    assign reserved_room              = (count_q != ReservedLevelW'(ReservedDepth));
    assign head_reserved_valid_o      = nonempty_q;
    assign head_reserved_valid_next_o = (count_d != '0);
    assign head_reserved_o            = '0;
    assign level_reserved             = count_q;
  end

  // Credit pulses
  logic credit_normal_q;
  logic credit_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_normal_q   <= 1'b0;
      credit_reserved_q <= 1'b0;
    end else begin
      credit_normal_q   <= pop_normal_i;
      credit_reserved_q <= pop_reserved_i;
    end
  end

  assign credit_normal_o   = credit_normal_q;
  assign credit_reserved_o = credit_reserved_q;

`ifndef SYNTHESIS
  // Flits taken and not yet returned. Each one is in the buffer or is the
  // pulse going out, and with the sender's credits they fill the lane's slots.
  int unsigned held_normal_q;
  int unsigned held_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_normal_q   <= 0;
      held_reserved_q <= 0;
    end else begin
      held_normal_q   <= held_normal_q + 32'(push_normal_i) - 32'(credit_normal_q);
      held_reserved_q <= held_reserved_q + 32'(push_reserved_i) - 32'(credit_reserved_q);
    end
  end

  // A sender that sends without a credit fills its lane and lands here.
  push_normal_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_normal_i |-> normal_room);
  push_reserved_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_reserved_i |-> reserved_room);
  normal_held_in_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_normal_q <= Depth);
  reserved_held_in_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_reserved_q <= ReservedDepth);
  normal_returned_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_normal_q == 32'(level_normal) + 32'(credit_normal_q));
  reserved_returned_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_reserved_q == 32'(level_reserved) + 32'(credit_reserved_q));
  one_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_normal_i && push_reserved_i));
  pop_normal_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_normal_i |-> head_normal_valid_o);
  pop_reserved_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_reserved_i |-> head_reserved_valid_o);
  one_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_normal_i && pop_reserved_i));
  empty_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !head_normal_valid_o && !head_reserved_valid_o);
  credits_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !credit_normal_o && !credit_reserved_o);
`endif

endmodule
