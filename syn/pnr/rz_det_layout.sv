// rz_scope_detector with its sizes as integer parameters, for a layout run at a reduced size
module rz_det_layout
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned DetEntries = 256,
    parameter int unsigned SyncSlots = 4,
    localparam rz_cfg_t Cfg = '{
        num_cu: NumCu,
        num_banks: NumBanks,
        det_entries: DetEntries,
        sync_slots: SyncSlots,
        xbar_depth: RzDefaultCfg.xbar_depth,
        wbq_depth: RzDefaultCfg.wbq_depth,
        addr_w: AddrW
    },
    localparam int unsigned SlotW = rz_clog2(NumCu * SyncSlots)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic          [BankIdW-1:0] bank_index_i,
    input  logic                       t_advance_i,
    input  rz_xreq_kind_e              t_kind_i,
    input  logic          [ CuIdW-1:0] t_cu_i,
    input  logic          [ AddrW-1:0] t_addr_i,
    input  logic                       t_size64_i,
    input  rz_amo_e                    t_amo_i,
    input  rz_order_e                  t_order_i,
    input  rz_scope_e                  t_scope_i,
    input  logic                       d_perform_i,
    input  logic          [TxnIdW-1:0] d_id_i,
    output logic                       d_park_o,
    output logic          [ SlotW-1:0] d_slot_o,
    output logic                       d_inval_o,
    input  logic                       park_valid_i,
    input  logic          [ SlotW-1:0] park_slot_i,
    input  logic          [ WordW-1:0] park_data_i,
    output logic                       rsp_valid_o,
    input  logic                       rsp_ready_i,
    output logic          [ CuIdW-1:0] rsp_cu_o,
    output rz_xrsp_t                   rsp_o,
    output logic          [ NumCu-1:0] cmd_valid_o,
    input  logic          [ NumCu-1:0] cmd_ready_i,
    output logic                       event_promotion_o,
    output logic                       event_drain_cmd_o,
    output logic                       event_evict_o,
    output logic                       event_evict_pending_o
);

  rz_scope_detector #(
      .Cfg(Cfg)
  ) u_detector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bank_index_i     (bank_index_i),
      .t_advance_i      (t_advance_i),
      .t_kind_i         (t_kind_i),
      .t_cu_i           (t_cu_i),
      .t_addr_i         (t_addr_i),
      .t_size64_i       (t_size64_i),
      .t_amo_i          (t_amo_i),
      .t_order_i        (t_order_i),
      .t_scope_i        (t_scope_i),
      .d_perform_i      (d_perform_i),
      .d_id_i           (d_id_i),
      .d_park_o         (d_park_o),
      .d_slot_o         (d_slot_o),
      .d_inval_o        (d_inval_o),
      .park_valid_i     (park_valid_i),
      .park_slot_i      (park_slot_i),
      .park_data_i      (park_data_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_cu_o         (rsp_cu_o),
      .rsp_o            (rsp_o),
      .cmd_valid_o      (cmd_valid_o),
      .cmd_ready_i      (cmd_ready_i),
      .event_promotion_o(event_promotion_o),
      .event_drain_cmd_o(event_drain_cmd_o),
      .event_evict_o    (event_evict_o),
      .event_evict_pending_o(event_evict_pending_o)
  );

endmodule
