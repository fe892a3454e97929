// Rizhao-SCC top: NUM_CU L1s, the crossbar, NUM_BANKS L2 banks, the memory
// ports (one per two banks) and the control block on one clock. Port p
// serves banks 2p and 2p+1. Every CU and AXI ready on the block boundary is
// held low until one cycle after the internal reset releases, so no transfer
// is accepted while any logic behind a port is still in reset. The control
// block has a later reset of its own, and PREADY is low while it is in reset.
module rz_scc
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type cu_req_t = rz_cu_req_t,
    parameter type cu_rsp_t = rz_cu_rsp_t,
    parameter type axi_req_t = rz_axi_req_t,
    parameter type axi_rsp_t = rz_axi_rsp_t,
    parameter type apb_req_t = rz_apb_req_t,
    parameter type apb_rsp_t = rz_apb_rsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    // CU load-store ports
    input  logic [NumCu-1:0] cu_req_valid_i,
    output logic [NumCu-1:0] cu_req_ready_o,
    input  cu_req_t          cu_req_i       [NumCu],
    output logic [NumCu-1:0] cu_rsp_valid_o,
    output cu_rsp_t          cu_rsp_o       [NumCu],

    // AXI4 memory ports
    output axi_req_t         axi_req_o      [NumPorts],
    input  axi_rsp_t         axi_rsp_i      [NumPorts],

    // APB4 control
    input  apb_req_t         apb_req_i,
    output apb_rsp_t         apb_rsp_o,
    output logic             irq_o
);

  localparam int unsigned BankW = rz_clog2(NumBanks);
  localparam int unsigned PortBanks = (NumBanks > 1) ? 2 : 1;

  // Reset
  logic rst_n;
  logic ctrl_rst_n;
  logic port_enable_q;

  rz_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (rst_n),
      .ctrl_rst_no(ctrl_rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) port_enable_q <= 1'b0;
    else port_enable_q <= 1'b1;
  end

  // L1 to crossbar
  logic [NumCu-1:0]    l1_req_valid;
  rz_xreq_t            l1_req           [NumCu];
  logic [BankW-1:0]    l1_req_bank      [NumCu];
  rz_lane_e            l1_req_lane      [NumCu];
  logic [NumBanks-1:0] l1_credit_normal   [NumCu];
  logic [NumBanks-1:0] l1_credit_reserved [NumCu];
  logic [NumCu-1:0]    l1_rsp_valid;
  rz_xrsp_t            l1_rsp           [NumCu];
  logic [NumCu-1:0]    l1_flush_done;
  logic [NumCu-1:0]    cu_req_ready;

  // Crossbar to bank
  logic [NumBanks-1:0] bank_req_valid;
  logic [NumBanks-1:0] bank_req_ready;
  rz_xreq_t            bank_req       [NumBanks];
  rz_lane_e            bank_req_lane  [NumBanks];
  logic [NumBanks-1:0] bank_done_valid;
  logic [CuIdW-1:0]    bank_done_cu   [NumBanks];
  rz_lane_e            bank_done_lane [NumBanks];
  logic [NumBanks-1:0] bank_done_retry;
  logic [NumBanks-1:0] bank_rsp_valid;
  rz_xrsp_t            bank_rsp       [NumBanks];
  logic [CuIdW-1:0]    bank_rsp_cu    [NumBanks];
  rz_lane_e            bank_rsp_lane  [NumBanks];
  logic [NumCu-1:0]    bank_credit_normal   [NumBanks];
  logic [NumCu-1:0]    bank_credit_reserved [NumBanks];

  // Bank to memory port
  logic [NumBanks-1:0] mem_rd_valid;
  logic [NumBanks-1:0] mem_rd_ready;
  rz_mem_rd_t          mem_rd       [NumBanks];
  logic [NumBanks-1:0] mem_fill_valid;
  rz_mem_fill_t        mem_fill     [NumBanks];
  logic [NumBanks-1:0] mem_wb_valid;
  logic [NumBanks-1:0] mem_wb_ready;
  rz_mem_wb_t          mem_wb       [NumBanks];
  logic [NumBanks-1:0] mem_drain_req;
  logic [NumBanks-1:0] mem_drain_done;
  logic [NumBanks-1:0] bank_err_valid;
  logic [AddrW-1:0]    bank_err_addr [NumBanks];
  logic [CuIdW-1:0]    bank_err_cu   [NumBanks];

  // Maintenance and detector events
  logic                maint_l1_flush;
  logic                maint_l1_inval;
  logic                maint_bank_req;
  logic                maint_bank_invalidate;
  logic [NumBanks-1:0] maint_bank_done;
  logic [NumBanks-1:0] event_promotion;
  logic [NumBanks-1:0] event_drain_cmd;
  logic [NumBanks-1:0] event_evict_pending;

  // Memory port errors and AXI
  logic [NumPorts-1:0] port_rd_err_valid;
  logic [AddrW-1:0]    port_rd_err_addr [NumPorts];
  logic [NumPorts-1:0] port_wr_err_valid;
  logic [AddrW-1:0]    port_wr_err_addr [NumPorts];
  axi_req_t            port_axi_req     [NumPorts];

  // Control
  logic                ctrl_irq;
  logic [4:0]          cfg_wcb_high_water;
  logic [15:0]         cfg_wcb_age_limit;

  // L1 caches
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_l1
    rz_l1 #(
        .Cfg     (Cfg),
        .cu_req_t(cu_req_t),
        .cu_rsp_t(cu_rsp_t),
        .xreq_t  (rz_xreq_t),
        .xrsp_t  (rz_xrsp_t)
    ) u_l1 (
        .clk_i                 (clk_i),
        .rst_ni                (rst_n),
        .cu_req_valid_i        (cu_req_valid_i[cu] && port_enable_q),
        .cu_req_ready_o        (cu_req_ready[cu]),
        .cu_req_i              (cu_req_i[cu]),
        .cu_rsp_valid_o        (cu_rsp_valid_o[cu]),
        .cu_rsp_o              (cu_rsp_o[cu]),
        .xreq_valid_o          (l1_req_valid[cu]),
        .xreq_o                (l1_req[cu]),
        .xreq_bank_o           (l1_req_bank[cu]),
        .xreq_lane_o           (l1_req_lane[cu]),
        .xreq_credit_normal_i  (l1_credit_normal[cu]),
        .xreq_credit_reserved_i(l1_credit_reserved[cu]),
        .xrsp_valid_i          (l1_rsp_valid[cu]),
        .xrsp_i                (l1_rsp[cu]),
        .cfg_wcb_high_water_i  (cfg_wcb_high_water),
        .cfg_wcb_age_limit_i   (cfg_wcb_age_limit),
        .flush_req_i           (maint_l1_flush),
        .flush_done_o          (l1_flush_done[cu]),
        .inval_req_i           (maint_l1_inval)
    );

    assign cu_req_ready_o[cu] = cu_req_ready[cu] && port_enable_q;
  end

  // Crossbar
  rz_xbar #(
      .Cfg   (Cfg),
      .xreq_t(rz_xreq_t),
      .xrsp_t(rz_xrsp_t)
  ) u_xbar (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .cu_req_valid_i            (l1_req_valid),
      .cu_req_i                  (l1_req),
      .cu_req_bank_i             (l1_req_bank),
      .cu_req_lane_i             (l1_req_lane),
      .cu_req_credit_normal_o    (l1_credit_normal),
      .cu_req_credit_reserved_o  (l1_credit_reserved),
      .bank_req_valid_o          (bank_req_valid),
      .bank_req_ready_i          (bank_req_ready),
      .bank_req_o                (bank_req),
      .bank_req_lane_o           (bank_req_lane),
      .bank_done_valid_i         (bank_done_valid),
      .bank_done_cu_i            (bank_done_cu),
      .bank_done_lane_i          (bank_done_lane),
      .bank_done_retry_i         (bank_done_retry),
      .bank_rsp_valid_i          (bank_rsp_valid),
      .bank_rsp_i                (bank_rsp),
      .bank_rsp_cu_i             (bank_rsp_cu),
      .bank_rsp_lane_i           (bank_rsp_lane),
      .bank_rsp_credit_normal_o  (bank_credit_normal),
      .bank_rsp_credit_reserved_o(bank_credit_reserved),
      .cu_rsp_valid_o            (l1_rsp_valid),
      .cu_rsp_o                  (l1_rsp)
  );

  // L2 banks
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    rz_l2_bank #(
        .Cfg       (Cfg),
        .xreq_t    (rz_xreq_t),
        .xrsp_t    (rz_xrsp_t),
        .mem_rd_t  (rz_mem_rd_t),
        .mem_fill_t(rz_mem_fill_t),
        .mem_wb_t  (rz_mem_wb_t)
    ) u_bank (
        .clk_i                 (clk_i),
        .rst_ni                (rst_n),
        .bank_index_i          (BankIdW'(bank)),
        .xreq_valid_i          (bank_req_valid[bank]),
        .xreq_ready_o          (bank_req_ready[bank]),
        .xreq_i                (bank_req[bank]),
        .xreq_lane_i           (bank_req_lane[bank]),
        .xreq_done_valid_o     (bank_done_valid[bank]),
        .xreq_done_cu_o        (bank_done_cu[bank]),
        .xreq_done_lane_o      (bank_done_lane[bank]),
        .xreq_done_retry_o     (bank_done_retry[bank]),
        .xrsp_valid_o          (bank_rsp_valid[bank]),
        .xrsp_o                (bank_rsp[bank]),
        .xrsp_cu_o             (bank_rsp_cu[bank]),
        .xrsp_lane_o           (bank_rsp_lane[bank]),
        .xrsp_credit_normal_i  (bank_credit_normal[bank]),
        .xrsp_credit_reserved_i(bank_credit_reserved[bank]),
        .mem_rd_valid_o        (mem_rd_valid[bank]),
        .mem_rd_ready_i        (mem_rd_ready[bank]),
        .mem_rd_o              (mem_rd[bank]),
        .mem_fill_valid_i      (mem_fill_valid[bank]),
        .mem_fill_i            (mem_fill[bank]),
        .mem_wb_valid_o        (mem_wb_valid[bank]),
        .mem_wb_ready_i        (mem_wb_ready[bank]),
        .mem_wb_o              (mem_wb[bank]),
        .mem_drain_req_o       (mem_drain_req[bank]),
        .mem_drain_done_i      (mem_drain_done[bank]),
        .err_valid_o           (bank_err_valid[bank]),
        .err_addr_o            (bank_err_addr[bank]),
        .err_cu_o              (bank_err_cu[bank]),
        .maint_req_i           (maint_bank_req),
        .maint_invalidate_i    (maint_bank_invalidate),
        .maint_done_o          (maint_bank_done[bank]),
        .event_promotion_o     (event_promotion[bank]),
        .event_drain_cmd_o     (event_drain_cmd[bank]),
        .event_evict_pending_o (event_evict_pending[bank])
    );
  end

  // Memory ports
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    localparam int unsigned FirstBank = port * PortBanks;

    rz_mem_port #(
        .Cfg         (Cfg),
        .NumPortBanks(PortBanks),
        .axi_req_t   (axi_req_t),
        .axi_rsp_t   (axi_rsp_t),
        .mem_rd_t    (rz_mem_rd_t),
        .mem_fill_t  (rz_mem_fill_t),
        .mem_wb_t    (rz_mem_wb_t)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .rd_valid_i    (mem_rd_valid[FirstBank+:PortBanks]),
        .rd_ready_o    (mem_rd_ready[FirstBank+:PortBanks]),
        .rd_i          (mem_rd[FirstBank+:PortBanks]),
        .fill_valid_o  (mem_fill_valid[FirstBank+:PortBanks]),
        .fill_o        (mem_fill[FirstBank+:PortBanks]),
        .wb_valid_i    (mem_wb_valid[FirstBank+:PortBanks]),
        .wb_ready_o    (mem_wb_ready[FirstBank+:PortBanks]),
        .wb_i          (mem_wb[FirstBank+:PortBanks]),
        .drain_req_i   (mem_drain_req[FirstBank+:PortBanks]),
        .drain_done_o  (mem_drain_done[FirstBank+:PortBanks]),
        .axi_req_o     (port_axi_req[port]),
        .axi_rsp_i     (axi_rsp_i[port]),
        .rd_err_valid_o(port_rd_err_valid[port]),
        .rd_err_addr_o (port_rd_err_addr[port]),
        .wr_err_valid_o(port_wr_err_valid[port]),
        .wr_err_addr_o (port_wr_err_addr[port])
    );

    // Response-channel readies stay low until the ports are enabled
    always_comb begin
      axi_req_o[port] = port_axi_req[port];
      axi_req_o[port].r_ready = port_axi_req[port].r_ready && port_enable_q;
      axi_req_o[port].b_ready = port_axi_req[port].b_ready && port_enable_q;
    end
  end

  // Control
  rz_ctrl #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (ctrl_rst_n),
      .apb_req_i           (apb_req_i),
      .apb_rsp_o           (apb_rsp_o),
      .irq_o               (ctrl_irq),
      .cfg_wcb_high_water_o(cfg_wcb_high_water),
      .cfg_wcb_age_limit_o (cfg_wcb_age_limit),
      .port_rd_err_valid_i (port_rd_err_valid),
      .port_rd_err_addr_i  (port_rd_err_addr),
      .port_wr_err_valid_i (port_wr_err_valid),
      .port_wr_err_addr_i  (port_wr_err_addr),
      .bank_err_valid_i    (bank_err_valid),
      .bank_err_addr_i     (bank_err_addr),
      .bank_err_cu_i          (bank_err_cu),
      .l1_flush_req_o         (maint_l1_flush),
      .l1_flush_done_i        (l1_flush_done),
      .l1_inval_req_o         (maint_l1_inval),
      .bank_maint_req_o       (maint_bank_req),
      .bank_maint_invalidate_o(maint_bank_invalidate),
      .bank_maint_done_i      (maint_bank_done),
      .event_promotion_i      (event_promotion),
      .event_drain_cmd_i      (event_drain_cmd),
      .event_evict_pending_i  (event_evict_pending)
  );

  // The control block enters reset two or three edges after rst_ni falls, so
  // irq_o is held low by the enable flop, which clears with rst_ni. It then
  // shows no short pulse when the control block's flops clear.
  assign irq_o = ctrl_irq && port_enable_q;

`ifndef SYNTHESIS
  ready_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_n |-> (cu_req_ready_o == '0));
  pready_low_in_ctrl_reset_a :
  assert property (@(posedge clk_i) !ctrl_rst_n |-> !apb_rsp_o.pready);
`endif

endmodule
