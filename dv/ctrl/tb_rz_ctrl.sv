// Unit testbench for rz_ctrl, driven by the operation list in rz_ctrl_test.c
module tb_rz_ctrl;

  import rz_pkg::*;

  localparam rz_cfg_t Cfg = RzDefaultCfg;
  localparam int unsigned NumCu = Cfg.num_cu;
  localparam int unsigned NumBanks = Cfg.num_banks;
  localparam int unsigned NumPorts = rz_num_ports(Cfg);
  localparam int unsigned NumSources = 2 * NumPorts + NumBanks;

  localparam int OpRead = 0;
  localparam int OpWrite = 1;
  localparam int OpError = 2;
  localparam int OpReset = 3;
  localparam int OpResetMid = 5;
  localparam int ResetNone = 0;
  localparam int ResetInSetup = 1;
  localparam int ResetInAccess = 2;

  import "DPI-C" function void rz_ctrl_start();
  import "DPI-C" function int rz_ctrl_next(
    output int kind,
    output int addr,
    output int data,
    output int strb,
    output int prot,
    output int sources,
    output int flush_done,
    output int bank_done,
    output int promotions,
    output int drains,
    output int evictions,
    output int early_promotions,
    output int early_drains,
    output int early_evictions,
    output int reset
  );
  import "DPI-C" function void rz_ctrl_result(
    input int rdata,
    input int slverr,
    input int waits,
    input int irq,
    input int high_water,
    input int age_limit,
    input int flush_reqs,
    input int bank_reqs,
    input int bank_invalidate,
    input int inval_reqs
  );
  import "DPI-C" function longint rz_ctrl_source_addr(input int source);
  import "DPI-C" function int rz_ctrl_source_cu(input int source);
  import "DPI-C" function int rz_ctrl_failures();
  import "DPI-C" function int rz_ctrl_checks();

  // Reset starts high so the flops see a falling edge
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  rz_apb_req_t                apb_req;
  rz_apb_rsp_t                apb_rsp;
  logic                       irq;
  logic        [         4:0] high_water;
  logic        [        15:0] age_limit;
  logic        [NumPorts-1:0] port_rd_err_valid;
  logic        [   AddrW-1:0] port_rd_err_addr  [NumPorts];
  logic        [NumPorts-1:0] port_wr_err_valid;
  logic        [   AddrW-1:0] port_wr_err_addr  [NumPorts];
  logic        [NumBanks-1:0] bank_err_valid;
  logic        [   AddrW-1:0] bank_err_addr     [NumBanks];
  logic        [   CuIdW-1:0] bank_err_cu       [NumBanks];
  logic                       l1_flush_req;
  logic        [   NumCu-1:0] l1_flush_done;
  logic                       l1_inval_req;
  logic                       bank_maint_req;
  logic                       bank_maint_invalidate;
  logic        [NumBanks-1:0] bank_maint_done;
  logic        [NumBanks-1:0] event_promotion;
  logic        [NumBanks-1:0] event_drain_cmd;
  logic        [NumBanks-1:0] event_evict_pending;

  rz_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .apb_req_i           (apb_req),
      .apb_rsp_o           (apb_rsp),
      .irq_o               (irq),
      .cfg_wcb_high_water_o(high_water),
      .cfg_wcb_age_limit_o (age_limit),
      .port_rd_err_valid_i (port_rd_err_valid),
      .port_rd_err_addr_i  (port_rd_err_addr),
      .port_wr_err_valid_i (port_wr_err_valid),
      .port_wr_err_addr_i  (port_wr_err_addr),
      .bank_err_valid_i    (bank_err_valid),
      .bank_err_addr_i     (bank_err_addr),
      .bank_err_cu_i          (bank_err_cu),
      .l1_flush_req_o         (l1_flush_req),
      .l1_flush_done_i        (l1_flush_done),
      .l1_inval_req_o         (l1_inval_req),
      .bank_maint_req_o       (bank_maint_req),
      .bank_maint_invalidate_o(bank_maint_invalidate),
      .bank_maint_done_i      (bank_maint_done),
      .event_promotion_i      (event_promotion),
      .event_drain_cmd_i      (event_drain_cmd),
      .event_evict_pending_i  (event_evict_pending)
  );

  int unsigned operations = 0;
  int unsigned resets = 0;
  int unsigned quiet_failures = 0;

  // Maintenance pulses seen since the last result
  int flush_reqs = 0;
  int bank_reqs = 0;
  int bank_invalidate = 0;
  int inval_reqs = 0;

  always @(posedge clk) begin
    if (rst_n && l1_flush_req) flush_reqs++;
    if (rst_n && bank_maint_req) begin
      bank_reqs++;
      bank_invalidate = int'(bank_maint_invalidate);
    end
    if (rst_n && l1_inval_req) inval_reqs++;
  end

  // Done and event inputs for one cycle
  task automatic set_pulses(int flush_done, int bank_done, int promotions, int drains,
                            int evictions);
    l1_flush_done = NumCu'(flush_done);
    bank_maint_done = NumBanks'(bank_done);
    event_promotion = NumBanks'(promotions);
    event_drain_cmd = NumBanks'(drains);
    event_evict_pending = NumBanks'(evictions);
  endtask

  // Error inputs for one cycle
  task automatic set_errors(int sources);
    port_rd_err_valid = '0;
    port_wr_err_valid = '0;
    bank_err_valid = '0;
    for (int source = 0; source < NumSources; source++) begin
      logic [AddrW-1:0] addr = AddrW'(rz_ctrl_source_addr(source));
      logic [CuIdW-1:0] cu = CuIdW'(rz_ctrl_source_cu(source));
      if (source < NumPorts) begin
        port_rd_err_valid[source] = sources[source];
        port_rd_err_addr[source]  = addr;
      end else if (source < 2 * NumPorts) begin
        port_wr_err_valid[source-NumPorts] = sources[source];
        port_wr_err_addr[source-NumPorts]  = addr;
      end else begin
        bank_err_valid[source-2*NumPorts] = sources[source];
        bank_err_addr[source-2*NumPorts] = addr;
        bank_err_cu[source-2*NumPorts] = cu;
      end
    end
  endtask

  // Early events are pulsed in the setup cycle, so they reach their counter at
  // the edge that ends the access phase. With ResetInSetup the setup phase is
  // sampled in the last cycle of a reset, and with ResetInAccess a reset of two
  // cycles comes in the access phase, which the requester holds through it.
  // Wait states are counted from the end of the reset.
  task automatic apb_access(int kind, int addr, int data, int strb, int prot, int sources,
                            int pulses[5], int early[3], int reset, output int rdata,
                            output int slverr, output int waits);
    if (reset == ResetInSetup) begin
      #2 rst_n = 1'b0;
      @(posedge clk);
      #1;
    end
    // Setup phase
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = (kind == OpWrite);
    apb_req.paddr = ApbAddrW'(addr);
    apb_req.pwdata = data;
    apb_req.pstrb = (kind == OpWrite) ? 4'(strb) : 4'b0000;
    apb_req.pprot = 3'(prot);
    set_pulses(0, 0, early[0], early[1], early[2]);
    @(posedge clk);
    #1;
    if (reset == ResetInSetup) rst_n = 1'b1;
    // Access phase, with the errors of this operation
    apb_req.penable = 1'b1;
    if (reset == ResetInAccess) begin
      set_pulses(0, 0, 0, 0, 0);
      #1 rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;
    end
    set_errors(sources);
    set_pulses(pulses[0], pulses[1], pulses[2], pulses[3], pulses[4]);
    waits = 0;
    #3;
    // The errors and pulses of this operation last one cycle, even with a
    // wait state
    while (!apb_rsp.pready && waits < 8) begin
      @(posedge clk);
      #1;
      set_errors(0);
      set_pulses(0, 0, 0, 0, 0);
      #3;
      waits++;
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req = '0;
    set_errors(0);
    set_pulses(0, 0, 0, 0, 0);
    // One idle cycle, so the pulses this access caused are counted
    @(posedge clk);
    #1;
  endtask

  // Reset asserted in the access phase of a write, held two cycles
  task automatic reset_in_access(int addr, int data);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = ApbAddrW'(addr);
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    apb_req.pprot = 3'b001;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 apb_req = '0;
    rst_n = 1'b1;
  endtask

  // Nothing is accepted or reported in reset
  always @(posedge clk) begin
    if (!rst_n && (apb_rsp.pready || irq)) quiet_failures++;
  end

  initial begin
    int kind;
    int addr;
    int data;
    int strb;
    int prot;
    int sources;
    int rdata;
    int slverr;
    int waits;
    int pulses[5];
    int early[3];
    int reset;

    apb_req = '0;
    set_errors(0);
    set_pulses(0, 0, 0, 0, 0);
    rz_ctrl_start();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (rz_ctrl_next(
        kind,
        addr,
        data,
        strb,
        prot,
        sources,
        pulses[0],
        pulses[1],
        pulses[2],
        pulses[3],
        pulses[4],
        early[0],
        early[1],
        early[2],
        reset
    ) != 0) begin
      rdata  = 0;
      slverr = 0;
      waits  = 0;
      case (kind)
        OpRead, OpWrite: begin
          apb_access(kind, addr, data, strb, prot, sources, pulses, early, reset, rdata, slverr,
                     waits);
          if (reset != ResetNone) resets++;
        end
        OpError: begin
          set_errors(sources);
          set_pulses(pulses[0], pulses[1], pulses[2], pulses[3], pulses[4]);
          @(posedge clk);
          #1;
          set_errors(0);
          set_pulses(0, 0, 0, 0, 0);
          @(posedge clk);
          #1;
        end
        OpResetMid: begin
          reset_in_access(addr, data);
          resets++;
        end
        default: begin
          // The next access starts in the first cycle after release
          #2 rst_n = 1'b0;
          repeat (2) @(posedge clk);
          #1 rst_n = 1'b1;
          resets++;
        end
      endcase
      rz_ctrl_result(rdata, slverr, waits, int'(irq), int'(high_water), int'(age_limit),
                     flush_reqs, bank_reqs, bank_invalidate, inval_reqs);
      flush_reqs = 0;
      bank_reqs  = 0;
      inval_reqs = 0;
      operations++;
    end

    if (quiet_failures != 0)
      $display("ERROR ready or irq high in reset on %0d edges", quiet_failures);
    if (rz_ctrl_failures() == 0 && quiet_failures == 0 && operations > 100 && resets > 2) begin
      $display("PASS ctrl/regs %0d operations, %0d checks, %0d resets", operations,
               rz_ctrl_checks(), resets);
    end else begin
      $display("FAIL ctrl/regs %0d failures in %0d checks", rz_ctrl_failures() + quiet_failures,
               rz_ctrl_checks());
    end
    $finish;
  end

endmodule
