// Formal harness of rz_scope_detector: one slice, two CUs and two words
module rz_det_formal
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 2,
    parameter int unsigned SyncSlots = 1,
    parameter int unsigned DetEntries = 8,
    localparam int unsigned SlotCount = NumCu * SyncSlots,
    localparam int unsigned SlotW = rz_clog2(SlotCount)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      t_advance_i,
    input rz_xreq_kind_e             t_kind_i,
    input logic          [CuIdW-1:0] t_cu_i,
    input logic          [AddrW-1:0] t_addr_i,
    input logic                      t_size64_i,
    input rz_amo_e                   t_amo_i,
    input rz_order_e                 t_order_i,
    input rz_scope_e                 t_scope_i,
    input logic                      d_perform_i,
    input logic         [TxnIdW-1:0] d_id_i,
    input logic                      park_valid_i,
    input logic          [SlotW-1:0] park_slot_i,
    input logic          [WordW-1:0] park_data_i,
    input logic                      rsp_ready_i,
    input logic          [NumCu-1:0] cmd_ready_i
);

  localparam rz_cfg_t Cfg = '{
      num_cu: NumCu,
      num_banks: 1,
      det_entries: DetEntries,
      sync_slots: SyncSlots,
      xbar_depth: RzDefaultCfg.xbar_depth,
      wbq_depth: RzDefaultCfg.wbq_depth,
      addr_w: RzDefaultCfg.addr_w
  };

  logic             d_park;
  logic [SlotW-1:0] d_slot;
  logic             unused_d_inval;
  logic             rsp_valid;
  logic [CuIdW-1:0] rsp_cu;
  rz_xrsp_t         unused_rsp;
  logic [NumCu-1:0] cmd_valid;
  logic             unused_event_promotion;
  logic             unused_event_drain_cmd;
  logic             unused_event_evict;
  logic             unused_event_evict_pending;

  rz_scope_detector #(
      .Cfg(Cfg)
  ) u_det (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_index_i         ('0),
      .t_advance_i          (t_advance_i),
      .t_kind_i             (t_kind_i),
      .t_cu_i               (t_cu_i),
      .t_addr_i             (t_addr_i),
      .t_size64_i           (t_size64_i),
      .t_amo_i              (t_amo_i),
      .t_order_i            (t_order_i),
      .t_scope_i            (t_scope_i),
      .d_perform_i          (d_perform_i),
      .d_id_i               (d_id_i),
      .d_park_o             (d_park),
      .d_slot_o             (d_slot),
      .d_inval_o            (unused_d_inval),
      .park_valid_i         (park_valid_i),
      .park_slot_i          (park_slot_i),
      .park_data_i          (park_data_i),
      .rsp_valid_o          (rsp_valid),
      .rsp_ready_i          (rsp_ready_i),
      .rsp_cu_o             (rsp_cu),
      .rsp_o                (unused_rsp),
      .cmd_valid_o          (cmd_valid),
      .cmd_ready_i          (cmd_ready_i),
      .event_promotion_o    (unused_event_promotion),
      .event_drain_cmd_o    (unused_event_drain_cmd),
      .event_evict_o        (unused_event_evict),
      .event_evict_pending_o(unused_event_evict_pending)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // D stage as the bank holds it
  logic                d_valid_q;
  rz_xreq_kind_e       d_kind_q;
  logic    [CuIdW-1:0] d_cu_q;
  logic    [NumCu-1:0] received_q;
  logic    [SlotCount-1:0] owed_data_q;
  logic    [        SlotW:0] parked_q   [NumCu];
  logic                      d_acquire_type_q;
  logic                      t_acquire_type;

  assign t_acquire_type = ((t_kind_i == RZ_XREQ_ATOMIC) || (t_kind_i == RZ_XREQ_FENCE)) &&
      ((t_order_i == RZ_ORD_ACQUIRE) || (t_order_i == RZ_ORD_ACQ_REL));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_kind_q    <= RZ_XREQ_READ;
      d_cu_q      <= '0;
      received_q  <= '0;
      owed_data_q <= '0;
      d_acquire_type_q <= 1'b0;
      for (int unsigned c = 0; c < NumCu; c++) parked_q[c] <= '0;
    end else begin
      d_valid_q <= t_advance_i;
      d_kind_q  <= t_kind_i;
      d_cu_q    <= t_cu_i;
      d_acquire_type_q <= t_advance_i && t_acquire_type;
      for (int unsigned c = 0; c < NumCu; c++) begin
        parked_q[c] <= parked_q[c] +
            (SlotW + 1)'(d_valid_q && d_perform_i && d_park && (d_cu_q == CuIdW'(c))) -
            (SlotW + 1)'(rsp_valid && rsp_ready_i && (rsp_cu == CuIdW'(c)));
      end
      received_q <= received_q | (cmd_valid & cmd_ready_i);
      if (d_valid_q && d_perform_i && (d_kind_q == RZ_XREQ_DRAIN_DONE)) received_q[d_cu_q] <= 1'b0;
      if (park_valid_i) owed_data_q[park_slot_i] <= 1'b0;
      if (d_valid_q && d_perform_i && d_park && (d_kind_q == RZ_XREQ_ATOMIC)) begin
        owed_data_q[d_slot] <= 1'b1;
      end
    end
  end

  // Accesses from the CUs: atomics and fences at two words of one line, so
  // no entry is evicted, at most sync_slots acquires outstanding per CU, and
  // a drain-done only for a received command with none already in D
  always_comb begin
    if (t_advance_i) begin
      assume (32'(t_cu_i) < NumCu);
      assume ((t_addr_i[AddrW-1:4] == '0) && (t_addr_i[1:0] == '0));
      assume (t_size64_i ? !t_addr_i[2] : 1'b1);
      assume (32'(t_amo_i) <= 32'(RZ_AMO_CAS));
      assume (t_scope_i != RZ_SCOPE_RSVD);
      if (t_acquire_type) begin
        assume (32'(parked_q[t_cu_i]) + 32'(d_acquire_type_q && (d_cu_q == t_cu_i)) < SyncSlots);
      end
      if (t_kind_i == RZ_XREQ_DRAIN_DONE) begin
        assume (received_q[t_cu_i]);
        assume (!(d_valid_q && (d_kind_q == RZ_XREQ_DRAIN_DONE) && (d_cu_q == t_cu_i)));
      end
    end
  end

  // Old values come once for each parked atomic
  always_comb begin
    if (park_valid_i) assume ((32'(park_slot_i) < SlotCount) && owed_data_q[park_slot_i]);
  end

endmodule
