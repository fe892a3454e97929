// Crosspoint FIFO. Every free entry loads the incoming flit on every cycle,
// so an entry's write enable is its own valid flop and a push only sets that
// valid bit and moves the write pointer. This is safe because a sender spends
// a credit on every push, so a push never lands on a full entry. The head
// valid is a flop of its own, so the arbiters read no count, and its next
// value is an output for owners that pick a cycle ahead.
module rz_xbar_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    output logic               room_o,
    input  data_t              push_data_i,
    output logic               head_valid_o,
    output logic               head_valid_next_o,
    input  logic               pop_i,
    output data_t              head_o,
    output logic  [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t             storage_q   [Depth];
  logic  [Depth-1:0] held_q;
  logic  [Depth-1:0] held_d;
  logic              nonempty_q;
  logic  [ PtrW-1:0] read_ptr_q;
  logic  [ PtrW-1:0] write_ptr_q;
  logic              push;
  logic              pop;

  assign room_o            = !held_q[write_ptr_q];
  assign head_valid_o      = nonempty_q;
  assign head_valid_next_o = (held_d != '0);
  assign head_o            = storage_q[read_ptr_q];
  assign push              = push_i && room_o;
  assign pop               = pop_i && nonempty_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Entry valid bits
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      held_d[entry] = held_q[entry];
      if (pop && (read_ptr_q == PtrW'(entry))) held_d[entry] = 1'b0;
      if (push && (write_ptr_q == PtrW'(entry))) held_d[entry] = 1'b1;
    end
  end

  // Pointers and valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      nonempty_q  <= 1'b0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
    end else begin
      held_q     <= held_d;
      nonempty_q <= head_valid_next_o;
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
    end
  end

  // Free entries track the push data. Storage needs no reset, because the
  // valid bits guard every read.
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (!held_q[entry]) storage_q[entry] <= push_data_i;
    end
  end

  // Level
  always_comb begin
    count_o = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) count_o += CountW'(held_q[entry]);
  end

`ifndef SYNTHESIS
  nonempty_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_q == (held_q != '0));
  head_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_q |-> held_q[read_ptr_q]);
`endif

endmodule
