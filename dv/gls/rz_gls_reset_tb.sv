// Reset check of the netlist from unknown state, in Icarus
`timescale 1ns / 1ps
module rz_gls_reset_tb;

  localparam int NumCu = `GLS_NUM_CU;
  localparam int NumPorts = `GLS_NUM_PORTS;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 32;

  reg clk = 1'b0;
  reg rst_n;
  wire [NumCu-1:0] cu_req_ready;
  wire [NumCu-1:0] cu_rsp_valid;
  wire [NumPorts*5-1:0] axi_control;
  wire [1:0] apb_control;
  wire irq;
  integer errors = 0;
  integer checks = 0;
  integer cycle;

  always #5 clk = !clk;

  // Inputs held idle and known, state left unknown
  rz_gls_build u_netlist (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cu_req_valid_i('0),
      .cu_req_ready_o(cu_req_ready),
      .cu_req_i      ('0),
      .cu_rsp_valid_o(cu_rsp_valid),
      .cu_rsp_o      (),
      .axi_req_o     (),
      .axi_rsp_i     ('0),
      .apb_req_i     ('0),
      .apb_rsp_o     (),
      .irq_o         (irq),
      .axi_control_o (axi_control),
      .apb_control_o (apb_control)
  );

  task check_known(input integer when);
    begin
      checks = checks + 1;
      // Icarus's $isunknown reports some known concatenations of nets as
      // unknown, so we look for an X or Z through the reduction instead.
      if (^{cu_req_ready, cu_rsp_valid, axi_control, apb_control, irq} === 1'bx) begin
        errors = errors + 1;
        $display("ERROR cycle %0d after reset: cu_req_ready %b cu_rsp_valid %b axi %b pready,pslverr %b irq %b",
                 when, cu_req_ready, cu_rsp_valid, axi_control, apb_control, irq);
      end
    end
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1 check_known(0);
    @(negedge clk) rst_n = 1'b1;
    for (cycle = 1; cycle <= RunCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #1 check_known(cycle);
    end
    if (errors == 0 && checks == RunCycles + 1) $display("GLS RESET PASSED (%0d checks)", checks);
    else $display("GLS RESET FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
