// One-read one-write RAM wrapper
module rz_ram_1r1w #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Behaves like the ASAP7 fakeregfile: registered read, and a read of the
  // address being written in the same cycle returns the old contents.
  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) memory_q[waddr_i] <= wdata_i;
    if (re_i) rdata_q <= memory_q[raddr_i];
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  waddr_range_a :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth));
  raddr_range_a :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth));
`endif

endmodule
