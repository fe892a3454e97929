// L1 data cache: 16 KiB, 4-way, write-through with a write-combining buffer
// A three-stage pipeline serves CU requests, fills, waiter replays and
// finished miss entries. The front end picks one operation and reads the
// tags, stage 1 compares and uses the data RAM, and stage 2 answers the CU.
// Misses, atomics and fences go to the banks through per-bank queues, and
// the drain engine serves bank commands, releases and flushes.
module rz_l1
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type cu_req_t = rz_cu_req_t,
    parameter type cu_rsp_t = rz_cu_rsp_t,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned BankW = rz_clog2(Cfg.num_banks)
) (
    input  logic                clk_i,
    // Only the assertions sample rst_ni synchronously.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // CU port
    input  logic                cu_req_valid_i,
    output logic                cu_req_ready_o,
    input  cu_req_t             cu_req_i,
    output logic                cu_rsp_valid_o,
    output cu_rsp_t             cu_rsp_o,

    // Request network
    output logic                xreq_valid_o,
    output xreq_t               xreq_o,
    output logic [NumBanks-1:0] xreq_banks_o,
    output rz_lane_e            xreq_lane_o,
    input  logic [NumBanks-1:0] xreq_credit_normal_i,
    input  logic [NumBanks-1:0] xreq_credit_reserved_i,

    // Response network
    input  logic                xrsp_valid_i,
    input  xrsp_t               xrsp_i,

    // Control
    input  logic [4:0]          cfg_wcb_high_water_i,
    input  logic [15:0]         cfg_wcb_age_limit_i,
    input  logic                flush_req_i,
    output logic                flush_done_o,
    input  logic                inval_req_i
);

  import rz_l1_pkg::*;

  // Input registers
  // Responses and the configuration enter flops before any use, and so do
  // the credit returns in the issue unit.
  logic        rsp_valid_q;
  xrsp_t       rsp_q;
  logic [4:0]  cfg_high_water_q;
  logic [15:0] cfg_age_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q      <= 1'b0;
      cfg_high_water_q <= '0;
      cfg_age_limit_q  <= '0;
    end else begin
      rsp_valid_q      <= xrsp_valid_i;
      cfg_high_water_q <= cfg_wcb_high_water_i;
      cfg_age_limit_q  <= cfg_wcb_age_limit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q <= xrsp_i;
  end

  // Responses from the network
  logic                rsp_data_kind;
  logic                rsp_write_ack;
  logic                rsp_fence;
  logic                rsp_command;
  logic                rsp_atomic;
  logic [MissIdxW-1:0] rsp_miss_idx;
  logic [WcbIdxW-1:0]  rsp_wcb_idx;
  logic [BankW-1:0]    rsp_bank;

  assign rsp_atomic = (rsp_q.kind == RZ_XRSP_ATOMIC);
  assign rsp_data_kind = rsp_valid_q && ((rsp_q.kind == RZ_XRSP_READ) || rsp_atomic);
  assign rsp_write_ack = rsp_valid_q && (rsp_q.kind == RZ_XRSP_WRITE_ACK);
  assign rsp_fence = rsp_valid_q && (rsp_q.kind == RZ_XRSP_FENCE);
  assign rsp_command = rsp_valid_q && (rsp_q.kind == RZ_XRSP_DRAIN_CMD);
  assign rsp_miss_idx = rsp_q.id[MissIdxW-1:0];
  assign rsp_wcb_idx = rsp_q.id[WcbIdxW-1:0];
  assign rsp_bank = (NumBanks > 1) ? BankW'(rsp_q.bank) : '0;

  // Stage 1
  logic             s1_valid;
  stage_t           s1;
  logic [LineW-1:0] s1_data;
  line_t            s1_line;
  logic [SetW-1:0]  s1_set;
  line_t            s1_next_line;
  line_t            wcb_s1_line_q;
  logic             s1_store;
  logic             s1_atomic;
  logic             s1_atomic_done;
  logic             s1_lookup;
  logic             s1_load_hit;

  assign s1_line = s1.addr[AddrW-1:OffsetW];
  assign s1_set = s1.addr[OffsetW+:SetW];
  assign s1_store = s1_valid && (s1.op == OP_STORE);
  assign s1_atomic = s1_valid && (s1.op == OP_ATOMIC);
  assign s1_atomic_done = s1_valid && (s1.op == OP_RESPOND) && s1.word;
  assign s1_lookup = (s1_valid && (s1.op == OP_LOAD)) || s1_store || s1_atomic || s1_atomic_done;

  // Unit interconnect
  logic                   array_hit;
  logic [WayW-1:0]        array_hit_way;
  logic [WayW-1:0]        fill_way;
  logic [SetW-1:0]        fill_set;
  logic                   s1_fill;
  logic [LineW-1:0]       data_rdata;
  logic                   tag_read;
  logic [SetW-1:0]        tag_read_set;
  logic                   data_req;
  logic                   data_write;
  logic [SetW-1:0]        data_set;
  logic [WayW-1:0]        data_way;
  logic [LineW-1:0]       data_wdata;
  logic                   flash_now;
  logic                   install;

  logic                   wcb_free;
  logic                   wcb_s1_open_hit;
  logic [WcbIdxW-1:0]     wcb_s1_open_idx;
  logic                   wcb_s1_reserved_hit;
  logic [WcbIdxW-1:0]     wcb_s1_reserved_idx;
  logic                   wcb_side_open_hit;
  logic [WcbIdxW-1:0]     wcb_side_open_idx;
  logic                   wcb_side_reserved_hit;
  logic [WcbIdxW-1:0]     wcb_side_reserved_idx;
  logic                   unused_wcb_side_normal_hit;
  logic                   wcb_pick_valid;
  logic [WcbIdxW-1:0]     wcb_pick_idx;
  line_t                  wcb_pick_all_line;
  line_t                  wcb_pick_rest_line;
  logic                   wcb_pick_rest;
  logic                   wcb_snap_any;
  logic                   store_wait;
  wcb_state_e             wcb_state      [WcbEntries];
  line_t                  wcb_line       [WcbEntries];
  logic [LineBytes-1:0]   wcb_mask       [WcbEntries];
  logic [LineW-1:0]       wcb_data       [WcbEntries];
  logic [WcbEntries-1:0]  wcb_snap;
  logic [WcbEntries-1:0]  wcb_drain_line;
  logic [WcbEntries-1:0]  wcb_hazard;
  logic [NumBanks-1:0]    wcb_bank_busy;

  logic                   miss_joinable;
  logic [MissIdxW-1:0]    miss_joinable_idx;
  logic [MissCountW-1:0]  miss_free_count;
  logic [MissIdxW-1:0]    miss_alloc_idx;
  logic                   miss_slot_free;
  logic                   waiter_free;
  logic                   replay_found;
  logic [TagW-1:0]        replay_tag;
  logic                   replay_take;
  logic [MissIdxW-1:0]    replay_idx;
  logic                   miss_pick_valid;
  logic [MissIdxW-1:0]    miss_pick_idx;
  miss_kind_e             miss_pick_kind;
  logic                   miss_pick_banks;
  line_t                  miss_pick_line;
  logic                   miss_done_valid;
  logic [MissIdxW-1:0]    miss_done_idx;
  logic                   miss_drain_request;
  logic                   miss_side_normal_hit;
  logic [NumBanks-1:0]    miss_bank_busy;
  miss_entry_t            miss_entry     [MissEntries];
  logic [MissEntries-1:0] miss_no_install;
  logic [MissEntries-1:0] miss_hazard;
  logic [MissEntries-1:0] miss_sent;
  logic [MissEntries-1:0] miss_out;
  logic [MissEntries-1:0] miss_bank_fence;
  logic [MissEntries-1:0] miss_err;
  logic                   retire;
  logic [MissIdxW-1:0]    retire_idx;
  logic                   fill_done;

  logic                   alloc;
  miss_entry_t            alloc_entry;
  logic                   alloc_out;
  logic                   alloc_no_install;
  logic                   alloc_slot;
  logic                   join_waiter;
  logic                   pick_take;
  logic                   pick_done;
  logic                   miss_alloc_hazard;
  logic                   miss_pick_hazard;
  logic                   wcb_close;
  logic [WcbIdxW-1:0]     wcb_close_idx;
  logic                   wcb_close_reserved;
  logic                   wcb_close_drain;
  logic                   hazard_live;
  logic [WcbIdxW-1:0]     hazard_idx;
  logic [NumBanks-1:0]    normal_push;
  issue_desc_t            normal_desc;
  logic                   drain_push;
  logic [BankW-1:0]       drain_bank;

  logic                   fill_valid;
  fill_rec_t              fill_head;
  logic                   fill_push;
  logic [SetW-1:0]        fill_push_set;
  logic                   fill_pop;
  logic [LineW-1:0]       fill_data;

  logic                   drain_snapshot;
  logic                   drain_finish;
  logic [NumBanks-1:0]    done_pending;
  logic [NumBanks-1:0]    done_sent;

  logic                   wcb_send;
  logic [WcbIdxW-1:0]     wcb_send_idx;
  logic                   wcb_send_reserved;
  logic                   miss_send;
  logic [MissIdxW-1:0]    miss_send_idx;

  // Front end
  rz_l1_front #(
      .cu_req_t(cu_req_t)
  ) u_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cu_req_valid_i   (cu_req_valid_i),
      .cu_req_ready_o   (cu_req_ready_o),
      .cu_req_i         (cu_req_i),
      .store_wait_o     (store_wait),
      .rsp_data_i       (rsp_data_kind),
      .rsp_atomic_i     (rsp_atomic),
      .rsp_miss_idx_i   (rsp_miss_idx),
      .xrsp_miss_idx_i  (xrsp_i.id[MissIdxW-1:0]),
      .rsp_err_i        (rsp_q.err),
      .rsp_inval_i      (rsp_q.inval),
      .rsp_line_i       (rsp_q.data),
      .fill_valid_i     (fill_valid),
      .fill_head_i      (fill_head),
      .fill_push_o      (fill_push),
      .fill_push_set_o  (fill_push_set),
      .fill_pop_o       (fill_pop),
      .miss_entry_i     (miss_entry),
      .miss_err_i       (miss_err),
      .miss_free_count_i(miss_free_count),
      .wcb_free_i       (wcb_free),
      .replay_found_i   (replay_found),
      .replay_tag_i     (replay_tag),
      .replay_take_o    (replay_take),
      .replay_idx_o     (replay_idx),
      .fill_done_o      (fill_done),
      .done_valid_i     (miss_done_valid),
      .done_idx_i       (miss_done_idx),
      .retire_o         (retire),
      .retire_idx_o     (retire_idx),
      .tag_read_o       (tag_read),
      .tag_read_set_o   (tag_read_set),
      .fill_set_o       (fill_set),
      .fill_way_i       (fill_way),
      .s1_valid_o       (s1_valid),
      .s1_o             (s1),
      .s1_data_o        (s1_data),
      .s1_next_line_o   (s1_next_line)
  );

  // Arrays
  assign s1_load_hit = s1_valid && (s1.op == OP_LOAD) && array_hit;
  assign s1_fill = s1_valid && (s1.op == OP_INSTALL);

  rz_l1_array u_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tag_read_i      (tag_read),
      .tag_read_set_i  (tag_read_set),
      .lookup_i        (s1_lookup),
      .lookup_set_i    (s1_set),
      .lookup_tag_i    (s1_line[LineAddrW-1:SetW]),
      .lookup_next_tag_i(s1_next_line[LineAddrW-1:SetW]),
      .lookup_hit_o    (array_hit),
      .lookup_way_o    (array_hit_way),
      .fill_set_i      (fill_set),
      .fill_i          (s1_fill),
      .fill_write_i    (s1_fill && !s1.err),
      .fill_write_set_i(s1_set),
      .fill_write_tag_i(s1_line[LineAddrW-1:SetW]),
      .fill_way_o      (fill_way),
      .data_req_i      (data_req),
      .data_write_i    (data_write),
      .data_set_i      (data_set),
      .data_way_i      (data_way),
      .data_wdata_i    (data_wdata),
      .data_rdata_o    (data_rdata),
      .drop_i          ((s1_atomic || s1_atomic_done) && array_hit),
      .drop_set_i      (s1_set),
      .drop_way_i      (array_hit_way),
      .install_i       (install),
      .install_set_i   (s1_set),
      .install_way_i   (fill_way),
      .touch_i         (s1_load_hit || install),
      .touch_set_i     (s1_set),
      .touch_way_i     (s1_load_hit ? array_hit_way : fill_way),
      .flash_i         (flash_now)
  );

  // Response path
  rz_l1_respond #(
      .cu_rsp_t(cu_rsp_t)
  ) u_respond (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s1_valid_i     (s1_valid),
      .s1_i           (s1),
      .s1_data_i      (s1_data),
      .fill_data_i    (fill_data),
      .array_hit_i    (array_hit),
      .array_hit_way_i(array_hit_way),
      .no_install_i   (miss_no_install[s1.miss]),
      .fill_way_i     (fill_way),
      .data_req_o     (data_req),
      .data_write_o   (data_write),
      .data_set_o     (data_set),
      .data_way_o     (data_way),
      .data_wdata_o   (data_wdata),
      .data_rdata_i   (data_rdata),
      .inval_req_i    (inval_req_i),
      .flash_o        (flash_now),
      .install_o      (install),
      .cu_rsp_valid_o (cu_rsp_valid_o),
      .cu_rsp_o       (cu_rsp_o)
  );

  // Allocation and queueing
  rz_l1_sequencer #(
      .NumBanks(NumBanks)
  ) u_sequencer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s1_valid_i             (s1_valid),
      .s1_i                   (s1),
      .array_hit_i            (array_hit),
      .miss_joinable_i        (miss_joinable),
      .waiter_free_i          (waiter_free),
      .miss_alloc_idx_i       (miss_alloc_idx),
      .miss_slot_free_i       (miss_slot_free),
      .miss_pick_valid_i      (miss_pick_valid),
      .miss_pick_idx_i        (miss_pick_idx),
      .miss_pick_kind_i       (miss_pick_kind),
      .miss_pick_banks_i      (miss_pick_banks),
      .miss_pick_line_i       (miss_pick_line),
      .miss_side_normal_hit_i (miss_side_normal_hit),
      .alloc_o                (alloc),
      .alloc_entry_o          (alloc_entry),
      .alloc_out_o            (alloc_out),
      .alloc_no_install_o     (alloc_no_install),
      .alloc_slot_o           (alloc_slot),
      .join_o                 (join_waiter),
      .pick_take_o            (pick_take),
      .pick_done_o            (pick_done),
      .miss_alloc_hazard_o    (miss_alloc_hazard),
      .miss_pick_hazard_o     (miss_pick_hazard),
      .wcb_s1_open_hit_i      (wcb_s1_open_hit),
      .wcb_s1_open_idx_i      (wcb_s1_open_idx),
      .wcb_s1_reserved_hit_i  (wcb_s1_reserved_hit),
      .wcb_s1_reserved_idx_i  (wcb_s1_reserved_idx),
      .wcb_side_open_hit_i    (wcb_side_open_hit),
      .wcb_side_open_idx_i    (wcb_side_open_idx),
      .wcb_side_reserved_hit_i(wcb_side_reserved_hit),
      .wcb_side_reserved_idx_i(wcb_side_reserved_idx),
      .wcb_pick_valid_i       (wcb_pick_valid),
      .wcb_pick_idx_i         (wcb_pick_idx),
      .wcb_pick_all_line_i    (wcb_pick_all_line),
      .wcb_pick_rest_line_i   (wcb_pick_rest_line),
      .wcb_pick_rest_i        (wcb_pick_rest),
      .wcb_snap_i             (wcb_snap),
      .wcb_state_i            (wcb_state),
      .wcb_line_i             (wcb_line),
      .wcb_close_o            (wcb_close),
      .wcb_close_idx_o        (wcb_close_idx),
      .wcb_close_reserved_o   (wcb_close_reserved),
      .wcb_close_drain_o      (wcb_close_drain),
      .hazard_live_o          (hazard_live),
      .hazard_idx_o           (hazard_idx),
      .ack_i                  (rsp_write_ack),
      .ack_idx_i              (rsp_wcb_idx),
      .normal_push_o          (normal_push),
      .normal_desc_o          (normal_desc),
      .drain_push_o           (drain_push),
      .drain_bank_o           (drain_bank)
  );

  // Write-combining buffer, with a copy of the stage-1 line of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wcb_s1_line_q <= '0;
    else wcb_s1_line_q <= s1_next_line;
  end

  rz_l1_wcb #(
      .NumBanks(NumBanks)
  ) u_wcb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .store_i            (s1_store && (s1.mask != '0)),
      .store_line_i       (wcb_s1_line_q),
      .store_mask_i       (s1.mask),
      .store_data_i       (s1_data),
      .free_o             (wcb_free),
      .s1_line_i          (wcb_s1_line_q),
      .s1_open_hit_o      (wcb_s1_open_hit),
      .s1_open_idx_o      (wcb_s1_open_idx),
      .s1_reserved_hit_o  (wcb_s1_reserved_hit),
      .s1_reserved_idx_o  (wcb_s1_reserved_idx),
      .side_line_i        (miss_pick_line),
      .side_open_hit_o    (wcb_side_open_hit),
      .side_open_idx_o    (wcb_side_open_idx),
      .side_reserved_hit_o(wcb_side_reserved_hit),
      .side_reserved_idx_o(wcb_side_reserved_idx),
      .side_normal_hit_o  (unused_wcb_side_normal_hit),
      .cfg_high_water_i   (cfg_high_water_q),
      .cfg_age_limit_i    (cfg_age_limit_q),
      .store_wait_i       (store_wait),
      .pick_valid_o       (wcb_pick_valid),
      .pick_idx_o         (wcb_pick_idx),
      .pick_all_line_o    (wcb_pick_all_line),
      .pick_rest_line_o   (wcb_pick_rest_line),
      .pick_rest_o        (wcb_pick_rest),
      .close_i            (wcb_close),
      .close_idx_i        (wcb_close_idx),
      .close_reserved_i   (wcb_close_reserved),
      .close_drain_i      (wcb_close_drain),
      .close_hazard_i     (hazard_live),
      .close_hazard_idx_i (hazard_idx),
      .send_i             (wcb_send),
      .send_idx_i         (wcb_send_idx),
      .send_reserved_i    (wcb_send_reserved),
      .ack_i              (rsp_write_ack),
      .ack_idx_i          (rsp_wcb_idx),
      .snapshot_i         (drain_snapshot),
      .snap_any_o         (wcb_snap_any),
      .state_o            (wcb_state),
      .line_o             (wcb_line),
      .mask_o             (wcb_mask),
      .data_o             (wcb_data),
      .snap_o             (wcb_snap),
      .drain_line_o       (wcb_drain_line),
      .hazard_o           (wcb_hazard),
      .bank_busy_o        (wcb_bank_busy)
  );

  // Miss table
  rz_l1_miss #(
      .NumBanks (NumBanks),
      .SyncSlots(Cfg.sync_slots)
  ) u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s1_next_line_i    (s1_next_line),
      .s1_joinable_o     (miss_joinable),
      .s1_joinable_idx_o (miss_joinable_idx),
      .mark_line_i       (s1_store || s1_atomic || s1_atomic_done),
      .flash_i           (flash_now),
      .free_count_o      (miss_free_count),
      .alloc_idx_o       (miss_alloc_idx),
      .alloc_i           (alloc),
      .alloc_entry_i     (alloc_entry),
      .alloc_out_i       (alloc_out),
      .alloc_no_install_i(alloc_no_install),
      .alloc_slot_i      (alloc_slot),
      .slot_free_o       (miss_slot_free),
      .waiter_free_o     (waiter_free),
      .join_i            (join_waiter),
      .join_idx_i        (miss_joinable_idx),
      .join_tag_i        (s1.tag),
      .replay_idx_i      (replay_idx),
      .replay_found_o    (replay_found),
      .replay_tag_o      (replay_tag),
      .replay_take_i     (replay_take),
      .pick_valid_o      (miss_pick_valid),
      .pick_idx_o        (miss_pick_idx),
      .pick_kind_o       (miss_pick_kind),
      .pick_banks_o      (miss_pick_banks),
      .pick_line_o       (miss_pick_line),
      .pick_take_i       (pick_take),
      .pick_done_i       (pick_done),
      .alloc_hazard_i    (miss_alloc_hazard),
      .alloc_hazard_wcb_i(wcb_s1_reserved_idx),
      .pick_hazard_i     (miss_pick_hazard),
      .pick_hazard_wcb_i (wcb_side_reserved_idx),
      .hazard_clear_i    (rsp_write_ack),
      .hazard_clear_wcb_i(rsp_wcb_idx),
      .sent_i            (miss_send),
      .sent_idx_i        (miss_send_idx),
      .fill_i            (rsp_data_kind),
      .fill_idx_i        (rsp_miss_idx),
      .fill_word_i       (rsp_q.data[WordW-1:0]),
      .fill_err_i        (rsp_q.err),
      .fence_rsp_i       (rsp_fence),
      .fence_idx_i       (rsp_miss_idx),
      .fence_bank_i      (rsp_bank),
      .fence_err_i       (rsp_q.err),
      .retire_i          (retire),
      .retire_idx_i      (retire_idx),
      .fill_done_i       (fill_done),
      .fill_done_idx_i   (replay_idx),
      .done_valid_o      (miss_done_valid),
      .done_idx_o        (miss_done_idx),
      .drain_request_o   (miss_drain_request),
      .drain_snapshot_i  (drain_snapshot),
      .drain_finish_i    (drain_finish),
      .side_all_line_i   (wcb_pick_all_line),
      .side_rest_line_i  (wcb_pick_rest_line),
      .side_rest_i       (wcb_pick_rest),
      .side_normal_hit_o (miss_side_normal_hit),
      .bank_busy_o       (miss_bank_busy),
      .entry_o           (miss_entry),
      .no_install_o      (miss_no_install),
      .hazard_o          (miss_hazard),
      .sent_o            (miss_sent),
      .out_o             (miss_out),
      .bank_fence_o      (miss_bank_fence),
      .err_o             (miss_err)
  );

  // Fill buffer
  fill_rec_t fill_push_rec;

  assign fill_push_rec.atomic = rsp_atomic;
  assign fill_push_rec.miss_idx = rsp_miss_idx;
  assign fill_push_rec.set = fill_push_set;
  assign fill_push_rec.err = rsp_q.err;
  assign fill_push_rec.inval = rsp_q.inval;

  rz_l1_fill u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fill_push),
      .push_rec_i (fill_push_rec),
      .push_data_i(rsp_q.data),
      .valid_o    (fill_valid),
      .head_o     (fill_head),
      .pop_i      (fill_pop),
      .pop_data_o (fill_data)
  );

  // Drain engine
  rz_l1_drain #(
      .NumBanks(NumBanks)
  ) u_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .command_i     (rsp_command),
      .command_bank_i(rsp_bank),
      .flush_i       (flush_req_i),
      .release_i     (miss_drain_request),
      .snap_any_i    (wcb_snap_any),
      .snapshot_o    (drain_snapshot),
      .finish_o      (drain_finish),
      .done_pending_o(done_pending),
      .done_sent_i   (done_sent),
      .flush_done_o  (flush_done_o)
  );

  // Issue
  // Normal-lane busy state from the previous cycle. Anything that became
  // busy since then is still in its bank queue, which the issue unit checks.
  logic [NumBanks-1:0] bank_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_busy_q <= '0;
    else bank_busy_q <= miss_bank_busy | wcb_bank_busy;
  end

  rz_l1_issue #(
      .NumBanks     (NumBanks),
      .XbarDepth    (Cfg.xbar_depth),
      .ReservedDepth(XreqReservedDepth),
      .xreq_t       (xreq_t)
  ) u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .normal_push_i         (normal_push),
      .normal_desc_i         (normal_desc),
      .drain_push_i          (drain_push),
      .drain_bank_i          (drain_bank),
      .drain_idx_i           (wcb_pick_idx),
      .done_pending_i        (done_pending),
      .done_sent_o           (done_sent),
      .busy_i                (bank_busy_q),
      .wcb_line_i            (wcb_line),
      .wcb_mask_i            (wcb_mask),
      .wcb_data_i            (wcb_data),
      .wcb_drain_i           (wcb_drain_line),
      .wcb_hazard_i          (wcb_hazard),
      .miss_entry_i          (miss_entry),
      .miss_hazard_i         (miss_hazard),
      .miss_bank_fence_i     (miss_bank_fence),
      .wcb_send_o            (wcb_send),
      .wcb_send_idx_o        (wcb_send_idx),
      .wcb_send_reserved_o   (wcb_send_reserved),
      .miss_send_o           (miss_send),
      .miss_send_idx_o       (miss_send_idx),
      .xreq_valid_o          (xreq_valid_o),
      .xreq_o                (xreq_o),
      .xreq_banks_o          (xreq_banks_o),
      .xreq_lane_o           (xreq_lane_o),
      .xreq_credit_normal_i  (xreq_credit_normal_i),
      .xreq_credit_reserved_i(xreq_credit_reserved_i)
  );

`ifndef SYNTHESIS
  // No line is in flight on both lanes
  // A miss entry counts as sent from the cycle its flit is on xreq_o.
  logic [WcbEntries-1:0] lane_overlap;

  always_comb begin
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      lane_overlap[i] = 1'b0;
      if (wcb_state[i] == WCB_SENT_R) begin
        for (int unsigned j = 0; j < WcbEntries; j++) begin
          if ((wcb_state[j] == WCB_SENT_N) && (wcb_line[j] == wcb_line[i])) lane_overlap[i] = 1'b1;
        end
        for (int unsigned m = 0; m < MissEntries; m++) begin
          if (miss_out[m] && miss_sent[m] && (miss_entry[m].kind != MISS_FENCE) &&
              (miss_entry[m].addr[AddrW-1:OffsetW] == wcb_line[i])) begin
            lane_overlap[i] = 1'b1;
          end
        end
      end
    end
  end

  lane_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_overlap == '0);
  outputs_low_in_reset_a :
  assert property (@(posedge clk_i)
      !rst_ni |-> !cu_req_ready_o && !cu_rsp_valid_o && !xreq_valid_o && !flush_done_o);
  alloc_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> (miss_free_count != '0));
  response_id_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_q && (rsp_q.kind != RZ_XRSP_DRAIN_CMD) |->
      (rsp_q.kind == RZ_XRSP_WRITE_ACK) ? (32'(rsp_q.id) < WcbEntries) : (32'(rsp_q.id) < MissEntries));
  wcb_line_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wcb_s1_line_q == s1_line);
  install_entry_filled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && (s1.op == OP_INSTALL) |-> !miss_out[s1.miss]);
`endif

endmodule
