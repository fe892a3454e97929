// Write-back queue of the L2 bank; its line addresses stay visible so a
// memory read of the same line can be held until the write-back is handed on
module rz_l2_wb_queue
  import rz_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input logic                 push_i,
    input logic [LineAddrW-1:0] push_line_i,
    input logic [    LineW-1:0] push_data_i,
    input logic [LineBytes-1:0] push_strb_i,

    output logic    wb_valid_o,
    input  logic    wb_ready_i,
    output mem_wb_t wb_o,

    output logic [   CountW-1:0] count_o,
    output logic [    Depth-1:0] entry_valid_o,
    output logic [LineAddrW-1:0] entry_line_o [Depth]
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [    Depth-1:0] valid_q;
  logic [LineAddrW-1:0] line_q  [Depth];
  logic [    LineW-1:0] data_q  [Depth];
  logic [LineBytes-1:0] strb_q  [Depth];
  logic [     PtrW-1:0] head_q;
  logic [     PtrW-1:0] tail_q;
  logic                 pop;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wb_valid_o = enable_i && valid_q[head_q];
  assign pop = wb_valid_o && wb_ready_i;

  always_comb begin
    wb_o = '0;
    wb_o.line = line_q[head_q];
    wb_o.data = data_q[head_q];
    wb_o.strb = strb_q[head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q <= next_ptr(head_q);
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= next_ptr(tail_q);
      end
    end
  end

  // Payload needs no reset, valid_q guards every use.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      line_q[tail_q] <= push_line_i;
      data_q[tail_q] <= push_data_i;
      strb_q[tail_q] <= push_strb_i;
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned i = 0; i < Depth; i++) count_o = count_o + CountW'(valid_q[i]);
  end

  assign entry_valid_o = valid_q;
  assign entry_line_o  = line_q;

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
