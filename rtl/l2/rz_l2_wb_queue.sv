// Write-back queue of the L2 bank with an output register in front of the
// memory port. The lines of every write-back still in the bank, the register
// included, stay visible so a memory read of the same line can be held until
// the write-back is handed on.
module rz_l2_wb_queue
  import rz_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned Slots = Depth + 1,
    localparam int unsigned CountW = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 push_i,
    input logic [LineAddrW-1:0] push_line_i,
    input logic [    LineW-1:0] push_data_i,
    input logic [LineBytes-1:0] push_strb_i,

    output logic    wb_valid_o,
    input  logic    wb_ready_i,
    output mem_wb_t wb_o,

    output logic [   CountW-1:0] count_o,
    output logic [    Slots-1:0] entry_valid_o,
    output logic [LineAddrW-1:0] entry_line_o [Slots]
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic    [    Depth-1:0] valid_q;
  logic    [LineAddrW-1:0] line_q      [Depth];
  logic    [    LineW-1:0] data_q      [Depth];
  logic    [LineBytes-1:0] strb_q      [Depth];
  logic    [     PtrW-1:0] head_q;
  logic    [     PtrW-1:0] tail_q;
  logic                    out_valid_q;
  mem_wb_t                 out_q;
  logic                    out_free;
  logic                    pop;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The head moves into the output register whenever it is free or sending
  assign out_free = !out_valid_q || wb_ready_i;
  assign pop = valid_q[head_q] && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q <= next_ptr(head_q);
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= next_ptr(tail_q);
      end
      if (out_free) out_valid_q <= valid_q[head_q];
    end
  end

  // Payload needs no reset, the valid bits guard every use.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      line_q[tail_q] <= push_line_i;
      data_q[tail_q] <= push_data_i;
      strb_q[tail_q] <= push_strb_i;
    end
    if (pop) begin
      out_q      <= '0;
      out_q.line <= line_q[head_q];
      out_q.data <= data_q[head_q];
      out_q.strb <= strb_q[head_q];
    end
  end

  assign wb_valid_o = out_valid_q;
  assign wb_o = out_q;

  always_comb begin
    count_o = CountW'(out_valid_q);
    for (int unsigned i = 0; i < Depth; i++) count_o = count_o + CountW'(valid_q[i]);
  end

  always_comb begin
    entry_valid_o = {out_valid_q, valid_q};
    for (int unsigned i = 0; i < Depth; i++) entry_line_o[i] = line_q[i];
    entry_line_o[Depth] = out_q.line;
  end

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !valid_q[tail_q]);
  valid_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(
      wb_o
  ));
`endif

endmodule
