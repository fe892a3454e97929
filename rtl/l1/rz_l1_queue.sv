// Bank queue of the issue unit, behind its head register
module rz_l1_queue #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 2
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  write_i,
    input  data_t write_data_i,
    input  logic  push_i,
    output logic  push_ready_o,
    output logic  pop_valid_o,
    input  logic  pop_i,
    output data_t pop_data_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t             storage_q[Depth];
  logic [PtrW-1:0]   read_ptr_q;
  logic [PtrW-1:0]   write_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = storage_q[read_ptr_q];
  assign push = push_i && push_ready_o;
  assign pop = pop_valid_o && pop_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // Storage
  // The slot at the write pointer is free while the queue is not full, so
  // an offered entry is written there before the push is known, and only
  // the pointer and the count wait for it. An entry that is not pushed is
  // overwritten by the next write. No reset is needed, because count_q
  // guards every read.
  always_ff @(posedge clk_i) begin
    if (write_i && push_ready_o) storage_q[write_ptr_q] <= write_data_i;
  end

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  push_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> write_i && push_ready_o);
`endif

endmodule
