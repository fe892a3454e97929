// Single-port RAM wrapper, one access per cycle, no write mask
module rz_ram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Behaves like the ASAP7 fakeram: read data appears the cycle after a
  // read and holds until the next read. A write leaves rdata_o unchanged.
  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) memory_q[addr_i] <= wdata_i;
      else rdata_q <= memory_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  addr_range_a :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth));
`endif

endmodule
