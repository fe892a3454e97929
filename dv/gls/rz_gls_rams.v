// Simulation models of the netlist's RAM macros, in plain Verilog
`timescale 1ns / 1ps

// Single port, as rz_ram_sp: read data appears the cycle after a read and
// holds until the next read, and a write leaves it unchanged.
module rz_gls_ram_sp_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_W = 6
) (
    input               clk_i,
    input               req_i,
    input               we_i,
    input  [ADDR_W-1:0] addr_i,
    input  [ WIDTH-1:0] wdata_i,
    output [ WIDTH-1:0] rdata_o
);

  reg [WIDTH-1:0] memory_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  integer word;

  // An access with an unknown strobe or address spoils the data it may have
  // read or written, as a macro would, so that reset does not hide an X.
  always @(posedge clk_i) begin
    if (req_i === 1'b1 && we_i === 1'b0) begin
      rdata_q <= memory_q[addr_i];
    end else if (req_i === 1'b1 && we_i === 1'b1 && ^addr_i !== 1'bx) begin
      memory_q[addr_i] <= wdata_i;
    end else if (req_i !== 1'b0) begin
      if (we_i !== 1'b1) rdata_q <= {WIDTH{1'bx}};
      if (we_i !== 1'b0) begin
        if (^addr_i === 1'bx) begin
          for (word = 0; word < DEPTH; word = word + 1) memory_q[word] <= {WIDTH{1'bx}};
        end else begin
          memory_q[addr_i] <= {WIDTH{1'bx}};
        end
      end
    end
  end

  assign rdata_o = rdata_q;

endmodule

// One read and one write port, as rz_ram_1r1w: registered read, and a read
// of the address being written returns the old contents.
module rz_gls_ram_1r1w_model #(
    parameter DEPTH = 16,
    parameter WIDTH = 32,
    parameter ADDR_W = 4
) (
    input               clk_i,
    input               we_i,
    input  [ADDR_W-1:0] waddr_i,
    input  [ WIDTH-1:0] wdata_i,
    input               re_i,
    input  [ADDR_W-1:0] raddr_i,
    output [ WIDTH-1:0] rdata_o
);

  reg [WIDTH-1:0] memory_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  integer word;

  always @(posedge clk_i) begin
    if (we_i !== 1'b0) begin
      if (we_i !== 1'b1 || ^waddr_i === 1'bx) begin
        if (^waddr_i === 1'bx) begin
          for (word = 0; word < DEPTH; word = word + 1) memory_q[word] <= {WIDTH{1'bx}};
        end else begin
          memory_q[waddr_i] <= {WIDTH{1'bx}};
        end
      end else begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    if (re_i !== 1'b0) begin
      if (re_i !== 1'b1) rdata_q <= {WIDTH{1'bx}};
      else rdata_q <= memory_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
