// Reset check of the routed rz_ctrl netlist from unknown state, in Icarus
`timescale 1ns / 1ps
module rz_gls_ctrl_reset_tb;

  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 32;

  reg clk = 1'b0;
  reg rst_n;
  wire [33:0] apb_rsp;
  wire [15:0] age_limit;
  wire [4:0] high_water;
  wire irq;
  wire flush_req;
  wire inval_req;
  wire maint_req;
  wire maint_invalidate;
  integer errors = 0;
  integer checks = 0;
  integer cycle;

  always #5 clk = !clk;

  rz_ctrl u_netlist (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .apb_req_i              ('0),
      .apb_rsp_o              (apb_rsp),
      .irq_o                  (irq),
      .cfg_wcb_high_water_o   (high_water),
      .cfg_wcb_age_limit_o    (age_limit),
      .port_rd_err_valid_i    ('0),
      .port_rd_err_addr_i     ('0),
      .port_wr_err_valid_i    ('0),
      .port_wr_err_addr_i     ('0),
      .bank_err_valid_i       ('0),
      .bank_err_addr_i        ('0),
      .bank_err_cu_i          ('0),
      .l1_flush_req_o         (flush_req),
      .l1_flush_done_i        ('0),
      .l1_inval_req_o         (inval_req),
      .bank_maint_req_o       (maint_req),
      .bank_maint_invalidate_o(maint_invalidate),
      .bank_maint_done_i      ('0),
      .event_promotion_i      ('0),
      .event_drain_cmd_i      ('0),
      .event_evict_pending_i  ('0)
  );

  // Every output, not only the handshakes, must be known
  task check_known(input integer when);
    begin
      checks = checks + 1;
      if ($isunknown({apb_rsp, irq, high_water, age_limit, flush_req, inval_req, maint_req,
                      maint_invalidate})) begin
        errors = errors + 1;
        $display("ERROR cycle %0d after reset: apb_rsp %b irq %b high_water %b age_limit %b flush %b inval %b maint %b %b",
                 when, apb_rsp, irq, high_water, age_limit, flush_req, inval_req, maint_req,
                 maint_invalidate);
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
