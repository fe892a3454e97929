// rz_l2_bank with its sizes as plain integer parameters, for lint at each build
// The reset comes from rz_reset_sync in the product. Here it reaches the
// asynchronous resets and the assertions' disable iff directly.
/* verilator lint_off SYNCASYNCNET */
module rz_l2_bank_build
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    localparam rz_cfg_t Cfg = '{
        num_cu: NumCu,
        num_banks: NumBanks,
        det_entries: RzDefaultCfg.det_entries,
        sync_slots: RzDefaultCfg.sync_slots,
        xbar_depth: RzDefaultCfg.xbar_depth,
        wbq_depth: RzDefaultCfg.wbq_depth,
        addr_w: AddrW
    }
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic         [BankIdW-1:0] bank_index_i,
    input  logic                     xreq_valid_i,
    output logic                     xreq_ready_o,
    input  rz_xreq_t                 xreq_i,
    input  rz_lane_e                 xreq_lane_i,
    output logic                     xreq_done_valid_o,
    output logic         [CuIdW-1:0] xreq_done_cu_o,
    output rz_lane_e                 xreq_done_lane_o,
    output logic                     xreq_done_retry_o,
    output logic                     xrsp_valid_o,
    output rz_xrsp_t                 xrsp_o,
    output logic         [CuIdW-1:0] xrsp_cu_o,
    output rz_lane_e                 xrsp_lane_o,
    input  logic         [NumCu-1:0] xrsp_credit_normal_i,
    input  logic         [NumCu-1:0] xrsp_credit_reserved_i,
    output logic                     mem_rd_valid_o,
    input  logic                     mem_rd_ready_i,
    output rz_mem_rd_t               mem_rd_o,
    input  logic                     mem_fill_valid_i,
    input  rz_mem_fill_t             mem_fill_i,
    output logic                     mem_wb_valid_o,
    input  logic                     mem_wb_ready_i,
    output rz_mem_wb_t               mem_wb_o,
    output logic                     mem_drain_req_o,
    input  logic                     mem_drain_done_i,
    output logic                     err_valid_o,
    output logic         [AddrW-1:0] err_addr_o,
    output logic         [CuIdW-1:0] err_cu_o,
    input  logic                     maint_req_i,
    input  logic                     maint_invalidate_i,
    output logic                     maint_done_o,
    output logic                     event_promotion_o,
    output logic                     event_drain_cmd_o,
    output logic                     event_evict_pending_o
);

  rz_l2_bank #(
      .Cfg(Cfg)
  ) u_bank (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .bank_index_i          (bank_index_i),
      .xreq_valid_i          (xreq_valid_i),
      .xreq_ready_o          (xreq_ready_o),
      .xreq_i                (xreq_i),
      .xreq_lane_i           (xreq_lane_i),
      .xreq_done_valid_o     (xreq_done_valid_o),
      .xreq_done_cu_o        (xreq_done_cu_o),
      .xreq_done_lane_o      (xreq_done_lane_o),
      .xreq_done_retry_o     (xreq_done_retry_o),
      .xrsp_valid_o          (xrsp_valid_o),
      .xrsp_o                (xrsp_o),
      .xrsp_cu_o             (xrsp_cu_o),
      .xrsp_lane_o           (xrsp_lane_o),
      .xrsp_credit_normal_i  (xrsp_credit_normal_i),
      .xrsp_credit_reserved_i(xrsp_credit_reserved_i),
      .mem_rd_valid_o        (mem_rd_valid_o),
      .mem_rd_ready_i        (mem_rd_ready_i),
      .mem_rd_o              (mem_rd_o),
      .mem_fill_valid_i      (mem_fill_valid_i),
      .mem_fill_i            (mem_fill_i),
      .mem_wb_valid_o        (mem_wb_valid_o),
      .mem_wb_ready_i        (mem_wb_ready_i),
      .mem_wb_o              (mem_wb_o),
      .mem_drain_req_o       (mem_drain_req_o),
      .mem_drain_done_i      (mem_drain_done_i),
      .err_valid_o           (err_valid_o),
      .err_addr_o            (err_addr_o),
      .err_cu_o              (err_cu_o),
      .maint_req_i           (maint_req_i),
      .maint_invalidate_i    (maint_invalidate_i),
      .maint_done_o          (maint_done_o),
      .event_promotion_o     (event_promotion_o),
      .event_drain_cmd_o     (event_drain_cmd_o),
      .event_evict_pending_o (event_evict_pending_o)
  );

endmodule
/* verilator lint_on SYNCASYNCNET */
