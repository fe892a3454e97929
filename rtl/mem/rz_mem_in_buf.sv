// Two-entry input buffer of one bank channel of the memory port. The ready
// is a flop, and while it is high the buffer takes whatever the bank offers,
// so the bank never waits on logic in the port. The ready drops for the next
// cycle whenever both entries could be in use after this one.
module rz_mem_in_buf #(
    parameter type data_t = logic [7:0],
    localparam int unsigned Depth = 2,
    localparam int unsigned CountW = 2
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Bank side
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,

    // Head, entry 0
    output logic  head_valid_o,
    output data_t head_o,
    input  logic  pop_i,

    // Every entry, oldest first, and the count after this cycle
    output logic  [ Depth-1:0] entry_valid_o,
    output data_t              entry_o      [Depth],
    output logic  [CountW-1:0] count_next_o
);

  logic  [Depth-1:0] valid_q;
  logic  [Depth-1:0] valid_next;
  data_t             entry_q     [Depth];
  logic              ready_q;
  logic              push;
  logic              pop;
  logic              load_head;
  logic              load_second;

  assign push = valid_i && ready_q;
  assign pop  = pop_i && valid_q[0];

  // A pop moves entry 1 down to the head
  always_comb begin
    if (pop) begin
      valid_next[0] = valid_q[1] || push;
      valid_next[1] = valid_q[1] && push;
    end else begin
      valid_next[0] = valid_q[0] || push;
      valid_next[1] = valid_q[1] || (valid_q[0] && push);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      ready_q <= !valid_next[1];
    end
  end

  // Entries
  assign load_head   = pop ? (valid_q[1] || push) : (!valid_q[0] && push);
  assign load_second = push && (pop ? valid_q[1] : valid_q[0]);

  always_ff @(posedge clk_i) begin
    if (load_head) entry_q[0] <= (pop && valid_q[1]) ? entry_q[1] : data_i;
    if (load_second) entry_q[1] <= data_i;
  end

  assign ready_o       = ready_q;
  assign head_valid_o  = valid_q[0];
  assign head_o        = entry_q[0];
  assign entry_valid_o = valid_q;
  assign entry_o       = entry_q;
  assign count_next_o  = CountW'(valid_next[0]) + CountW'(valid_next[1]);

`ifndef SYNTHESIS
  push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !valid_q[1]);
  ready_means_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> !valid_q[1]);
  entries_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> valid_q[0]);
  pop_needs_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_q[0]);
`endif

endmodule
