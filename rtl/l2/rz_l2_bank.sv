// One L2 bank of 64 KiB with 16 ways, byte dirty masks and 64 MSHRs.
// Accesses flow through five stages, one per cycle: T reads tags and matches
// the MSHRs, D decides hit or miss and reads the data array, M writes the tag
// and dirty rows and answers reads, A runs the atomic unit and the write
// merge, and W hands merged lines to the retire buffer. Same-line accesses
// follow each other every cycle, taking rows, line state, MSHR and line data
// from the accesses ahead of them. One that cannot commit is answered with
// retry and stays at its crosspoint head. System-scope fences and atomics
// hand their response to the walk engine, which writes back, drains the
// memory port and then answers. The scope-mismatch detector slice is read
// beside the tags and updated in D. Responses it parks leave later through
// the response queue, and its drain commands take the reserved lane. Every
// output to the crossbar and the memory port leaves a flop, and so do the
// detector's events.
module rz_l2_bank
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned NumCu = Cfg.num_cu
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,

    // Request network
    input  logic                 xreq_valid_i,
    output logic                 xreq_ready_o,
    input  xreq_t                xreq_i,
    input  rz_lane_e             xreq_lane_i,
    output logic                 xreq_done_valid_o,
    output logic     [CuIdW-1:0] xreq_done_cu_o,
    output rz_lane_e             xreq_done_lane_o,
    output logic                 xreq_done_retry_o,

    // Response network
    output logic                 xrsp_valid_o,
    output xrsp_t                xrsp_o,
    output logic     [CuIdW-1:0] xrsp_cu_o,
    output rz_lane_e             xrsp_lane_o,
    input  logic     [NumCu-1:0] xrsp_credit_normal_i,
    input  logic     [NumCu-1:0] xrsp_credit_reserved_i,

    // Memory port
    output logic      mem_rd_valid_o,
    input  logic      mem_rd_ready_i,
    output mem_rd_t   mem_rd_o,
    input  logic      mem_fill_valid_i,
    input  mem_fill_t mem_fill_i,
    output logic      mem_wb_valid_o,
    input  logic      mem_wb_ready_i,
    output mem_wb_t   mem_wb_o,
    output logic      mem_drain_req_o,
    input  logic      mem_drain_done_i,

    // Error report
    output logic             err_valid_o,
    output logic [AddrW-1:0] err_addr_o,
    output logic [CuIdW-1:0] err_cu_o,

    // Maintenance walk
    input  logic maint_req_i,
    input  logic maint_invalidate_i,
    output logic maint_done_o,

    // Detector events
    output logic event_promotion_o,
    output logic event_drain_cmd_o,
    output logic event_evict_pending_o
);

  localparam int unsigned BankBits = (Cfg.num_banks > 1) ? $clog2(Cfg.num_banks) : 0;
  localparam int unsigned TagBits = LineAddrW - L2SetW - BankBits;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned RspCuLimit = 4;
  localparam int unsigned RetireDepth = 8;
  localparam int unsigned WbDepth = 4;
  localparam int unsigned WbSlots = WbDepth + 1;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned RetireCountW = $clog2(RetireDepth + 1);
  localparam int unsigned WbCountW = $clog2(WbSlots + 1);

  typedef logic [L2Ways-1:0][TagBits-1:0] tag_row_t;
  typedef logic [L2Ways-1:0][LineBytes-1:0] dirty_row_t;

  // Out of reset
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Reset, registered and replicated for each group of parts, so that the
  // recovery check of a flop starts at a flop next to it rather than at the
  // port. It asserts with rst_ni and releases with enable_q, one edge later.
  // Nothing moves in the bank in the cycle between, because enable_q is low
  // and every other unit is leaving reset too. Lint counts the disable iff
  // of an assertion as a synchronous use of these flopped resets, which is
  // harmless.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_front_nq;  // input buffer, tag stage, rows, glue
  logic rst_miss_nq;  // MSHRs, walk engine, write-back queue
  logic rst_back_nq;  // data array, M, A and W stages, responses
  logic rst_det_nq;  // detector slice
  /* verilator lint_on SYNCASYNCNET */

  // Yosys merges equal flops, so each copy is kept. A simulation starts
  // with the copies equal to rst_ni, so that the parts see at power-up what
  // they saw of rst_ni itself, and a later assertion reaches them as an edge
  // and resets them at once, as the level does in silicon. The copies are
  // written in plain always blocks for that.
`ifndef SYNTHESIS
  initial begin
    rst_front_nq = rst_ni;
    rst_miss_nq  = rst_ni;
    rst_back_nq  = rst_ni;
    rst_det_nq   = rst_ni;
  end
`endif

  (* keep *)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_front_nq <= 1'b0;
    else rst_front_nq <= 1'b1;
  end

  (* keep *)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_miss_nq <= 1'b0;
    else rst_miss_nq <= 1'b1;
  end

  (* keep *)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_back_nq <= 1'b0;
    else rst_back_nq <= 1'b1;
  end

  (* keep *)
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_det_nq <= 1'b0;
    else rst_det_nq <= 1'b1;
  end

  // Fill beats beside the pipeline
  logic                          fill_query;
  logic       [     MshrIdW-1:0] fill_mshr;
  logic                          beat_valid;
  logic       [     MshrIdW-1:0] beat_mshr;
  logic                          beat_last;
  logic                          beat_err;
  logic       [       BeatW-1:0] beat_data;
  logic                          install_read;
  logic       [     MshrIdW-1:0] install_index;

  // Stage registers and views, declared ahead of their users
  logic                          d_valid;
  l2_src_e                       d_src;
  logic                          d_retry;
  l2_req_t                       d_req;
  l2_req_t                       d_decide_req;
  logic       [      L2SetW-1:0] d_set;
  logic                          d_uses_set;
  logic                          d_legal;
  logic                          d_tags_valid;
  logic                          d_dirty_valid;
  logic                          d_tags_bypass;
  logic                          d_dirty_bypass;
  logic                          d_cam_hit;
  logic       [     MshrIdW-1:0] d_cam_index;
  l2_line_t   [      L2Ways-1:0] d_lines;
  logic       [     L2PlruW-1:0] d_plru;
  logic       [     MshrIdW-1:0] d_mshr;
  logic       [     L2SlotW-1:0] d_slot;
  logic       [      L2WayW-1:0] d_way;
  logic                          d_err;
  logic                          d_install;
  logic                          d_install_merge;
  logic                          data_read;

  logic                          m_valid;
  l2_req_t                       m_req;
  logic       [      L2SetW-1:0] m_set;
  logic       [      L2WayW-1:0] m_way;
  l2_rsp_e                       m_rsp_kind;
  logic                          m_rsp_atomic;
  l2_op_e                        m_op;
  logic                          m_writes_line;
  logic                          m_evict;
  logic                          m_evict_late;
  logic       [   LineBytes-1:0] m_evict_mask;
  logic       [   LineAddrW-1:0] m_evict_line;
  logic                          row_tag_write;
  logic                          row_dirty_write;
  logic                          row_dirty_read;
  tag_row_t                      row_tags;
  dirty_row_t                    row_dirty;

  logic                          m_rsp_valid;
  xrsp_t                         m_rsp;
  logic                          a_rsp_valid;
  logic       [       CuIdW-1:0] a_rsp_cu;
  xrsp_t                         a_rsp;
  logic                          a_writer;
  logic                          wb_push;
  logic       [   LineAddrW-1:0] wb_push_line;
  logic       [       LineW-1:0] wb_push_data;
  logic       [   LineBytes-1:0] wb_push_strb;
  logic                          w_valid;
  logic       [      L2SetW-1:0] w_set;
  logic       [      L2WayW-1:0] w_way;
  logic       [       LineW-1:0] w_line;

  logic       [   RspCountW-1:0] rsp_count;
  logic       [   RspCountW-1:0] rsp_cu_count    [NumCu];
  logic       [RetireCountW-1:0] retire_count;
  logic       [    WbCountW-1:0] wb_count;

  // MSHR signals
  logic                          replay_valid;
  l2_req_t                       replay_target;
  logic       [     MshrIdW-1:0] replay_index;
  logic       [     L2SlotW-1:0] replay_slot;
  logic       [      L2WayW-1:0] replay_way;
  logic                          replay_err;
  logic                          replay_install;
  logic                          replay_merge;
  logic                          replay_ready;
  logic                          cam_hit;
  logic       [     MshrIdW-1:0] cam_index;
  logic       [    L2CountW-1:0] query_count;
  logic                          query_err;
  logic                          alloc_ok;
  logic       [     MshrIdW-1:0] alloc_index;
  logic                          replay_free;
  logic                          fill_merge;
  logic       [   LineBytes-1:0] fill_keep;
  logic                          rd_block;
  logic                          rd_valid;
  logic                          rd_out_free;
  logic       [   LineAddrW-1:0] rd_line;
  logic       [     MshrIdW-1:0] rd_mshr;

  // Walk engine signals
  logic                          walk_valid;
  l2_src_e                       walk_src;
  l2_req_t                       walk_req;
  logic       [      L2WayW-1:0] walk_way;
  logic                          walk_ready;
  logic                          walk_busy;
  logic                          walk_invalidate;
  logic       [      L2SetW-1:0] walk_set;
  l2_line_t   [      L2Ways-1:0] walk_lines;
  logic                          park_valid;
  logic       [       WordW-1:0] park_old;
  l2_det_t                       walk_det;
  logic       [      L2SetW-1:0] walk_hold_set;
  logic       [      L2Ways-1:0] walk_hold_ways;
  logic       [      L2Ways-1:0] walk_held;
  logic                          walk_turn;
  logic                          walk_locked;

  // Detector signals
  logic                          det_advance;
  l2_req_t                       t_req;
  logic                          park_room;
  logic                          det_rsp_valid;
  logic                          det_rsp_ready;
  logic       [       CuIdW-1:0] det_rsp_cu;
  xrsp_t                         det_rsp;
  l2_det_t                       m_det;
  logic                          det_park_valid;
  logic       [  L2DetSlotW-1:0] det_park_slot;
  logic       [       WordW-1:0] det_park_data;

  // Input buffer
  logic                          accept;
  logic                          head_valid;
  l2_req_t                       head_req;
  logic                          head_take;

  rz_l2_req_input #(
      .xreq_t(xreq_t)
  ) u_req_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_front_nq),
      .enable_i    (enable_q),
      .xreq_valid_i(xreq_valid_i),
      .xreq_ready_o(xreq_ready_o),
      .xreq_i      (xreq_i),
      .xreq_lane_i (xreq_lane_i),
      .accept_o    (accept),
      .head_valid_o(head_valid),
      .head_o      (head_req),
      .take_i      (head_take)
  );

  // Tag stage and D register
  logic       [   LineAddrW-1:0] t_line;
  logic       [      L2SetW-1:0] t_set;
  logic                          lookup_tags;
  logic                          lookup_dirty;
  l2_line_t   [      L2Ways-1:0] lookup_lines;
  logic       [     L2PlruW-1:0] lookup_plru;
  logic       [     L2PlruW-1:0] update_plru;
  logic                          update_valid;
  logic       [      L2WayW-1:0] update_way;
  l2_line_t                      update_line;
  logic                          dec_touch;
  logic                          dec_alloc;
  logic                          dec_merge;

  rz_l2_tag_stage #(
      .NumCu      (NumCu),
      .BankBits   (BankBits),
      .RspDepth   (RspDepth),
      .RspCuLimit (RspCuLimit),
      .RetireDepth(RetireDepth),
      .mem_fill_t (mem_fill_t)
  ) u_tag_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_front_nq),
      .enable_i        (enable_q),
      .xreq_valid_i    (head_valid),
      .xreq_i          (head_req),
      .xreq_take_o     (head_take),
      .replay_valid_i  (replay_valid),
      .replay_target_i (replay_target),
      .replay_index_i  (replay_index),
      .replay_slot_i   (replay_slot),
      .replay_way_i    (replay_way),
      .replay_err_i    (replay_err),
      .replay_install_i(replay_install),
      .replay_merge_i  (replay_merge),
      .replay_ready_o  (replay_ready),
      .walk_valid_i    (walk_valid),
      .walk_src_i      (walk_src),
      .walk_req_i      (walk_req),
      .walk_way_i      (walk_way),
      .walk_ready_o    (walk_ready),
      .fill_valid_i    (mem_fill_valid_i),
      .fill_i          (mem_fill_i),
      .fill_query_o    (fill_query),
      .fill_mshr_o     (fill_mshr),
      .beat_valid_o    (beat_valid),
      .beat_mshr_o     (beat_mshr),
      .beat_last_o     (beat_last),
      .beat_err_o      (beat_err),
      .beat_data_o     (beat_data),
      .install_read_o  (install_read),
      .install_index_o (install_index),
      .lookup_lines_i  (lookup_lines),
      .lookup_plru_i   (lookup_plru),
      .cam_hit_i       (cam_hit),
      .cam_index_i     (cam_index),
      .update_valid_i  (update_valid),
      .update_way_i    (update_way),
      .update_line_i   (update_line),
      .update_touch_i  (dec_touch),
      .update_plru_i   (update_plru),
      .alloc_i         (dec_alloc),
      .alloc_index_i   (alloc_index),
      .replay_free_i   (replay_free),
      .m_valid_i       (m_valid),
      .m_sub_i         (m_set[L2SubW-1:0]),
      .m_tag_write_i   (row_tag_write),
      .m_dirty_access_i(row_dirty_write || row_dirty_read),
      .m_writer_i      (m_valid && m_writes_line),
      .m_rsp_i         (m_valid && ((m_rsp_kind != L2_RSP_NONE) || m_rsp_atomic)),
      .m_cu_i          (m_req.cu),
      .a_rsp_i         (a_rsp_valid),
      .a_cu_i          (a_rsp_cu),
      .a_writer_i      (a_writer),
      .w_valid_i       (w_valid),
      .rsp_count_i     (rsp_count),
      .rsp_cu_count_i  (rsp_cu_count),
      .retire_count_i  (retire_count),
      .park_rsp_i      (det_rsp_valid),
      .park_cu_i       (det_rsp_cu),
      .park_room_o     (park_room),
      .det_advance_o   (det_advance),
      .t_req_o         (t_req),
      .t_line_o        (t_line),
      .t_set_o         (t_set),
      .lookup_tags_o   (lookup_tags),
      .lookup_dirty_o  (lookup_dirty),
      .d_valid_o       (d_valid),
      .d_src_o         (d_src),
      .d_retry_o       (d_retry),
      .d_req_o         (d_req),
      .d_decide_req_o  (d_decide_req),
      .d_set_o         (d_set),
      .d_uses_set_o    (d_uses_set),
      .d_legal_o       (d_legal),
      .d_tags_valid_o  (d_tags_valid),
      .d_dirty_valid_o (d_dirty_valid),
      .d_tags_bypass_o (d_tags_bypass),
      .d_dirty_bypass_o(d_dirty_bypass),
      .d_cam_hit_o     (d_cam_hit),
      .d_cam_index_o   (d_cam_index),
      .d_lines_o       (d_lines),
      .d_plru_o        (d_plru),
      .d_mshr_o        (d_mshr),
      .d_slot_o        (d_slot),
      .d_way_o         (d_way),
      .d_err_o         (d_err),
      .d_install_o     (d_install),
      .d_data_read_o   (data_read),
      .d_merged_o      (d_install_merge)
  );

  // Rows in D, from the RAMs or from the access now in M
  tag_row_t   tag_row;
  dirty_row_t dirty_row;
  tag_row_t   d_tag_row;
  dirty_row_t d_dirty_row;
  dirty_row_t late_dirty_row;

  assign d_tag_row   = d_tags_bypass ? row_tags : tag_row;
  assign d_dirty_row = d_dirty_bypass ? row_dirty : dirty_row;

  // D stage decision
  logic                     wb_room;
  logic     [LineAddrW-1:0] d_line;
  logic     [  TagBits-1:0] d_tag;
  logic     [   L2Ways-1:0] way_match;
  logic                     dec_retry;
  logic                     dec_refuse;
  logic                     dec_commit;
  logic                     dec_join;
  logic     [   L2WayW-1:0] dec_way;
  logic                     dec_data_read;
  logic                     dec_state_write;
  l2_line_t                 dec_line;
  logic                     dec_tag_write;
  logic                     dec_dirty_write;
  logic                     dec_dirty_read;
  logic     [LineBytes-1:0] dec_new_mask;
  logic                     dec_evict;
  logic                     dec_evict_late;
  logic     [LineBytes-1:0] dec_evict_mask;
  logic     [LineAddrW-1:0] dec_evict_line;
  l2_op_e                   dec_op;
  l2_rsp_e                  dec_rsp;
  logic                     dec_rsp_atomic;
  logic                     dec_writes_line;
  logic                     dec_err_pulse;
  logic                     dec_replay_done;
  logic                     dec_walk_retry;
  logic                     dec_walk_fence;
  logic                     dec_walk_atomic;
  logic                     dec_walk_request;

  // The last write-back slot is kept for walk visits while a walk runs, so
  // evictions of crossbar misses cannot refuse a visit again and again.
  assign wb_room = (32'(wb_count) + 32'(m_valid && m_evict) + 32'(wb_push)) <
      (walk_busy && (d_src != L2_SRC_WALK) ? WbSlots - 1 : WbSlots);

  assign walk_held = (walk_hold_set == d_set) ? walk_hold_ways : '0;
  assign d_line = d_req.addr[AddrW-1:OffsetW];

  rz_l2_decide #(
      .BankBits(BankBits)
  ) u_decide (
      .bank_index_i     (bank_index_i),
      .valid_i          (d_valid),
      .src_i            (d_src),
      .retry_i          (d_retry),
      .req_i            (d_decide_req),
      .set_i            (d_set),
      .legal_i          (d_legal),
      .cam_hit_i        (d_cam_hit),
      .lines_i          (d_lines),
      .plru_i           (d_plru),
      .replay_way_i     (d_way),
      .replay_err_i     (d_err),
      .install_i        (d_install),
      .install_merge_i  (d_install_merge),
      .tag_row_i        (d_tag_row),
      .dirty_row_i      (d_dirty_row),
      .query_count_i    (query_count),
      .query_err_i      (query_err),
      .alloc_ok_i       (alloc_ok),
      .wb_room_i        (wb_room),
      .replay_free_i    (replay_free),
      .walk_busy_i      (walk_busy),
      .walk_invalidate_i(walk_invalidate),
      .walk_held_i      (walk_held),
      .walk_turn_i      (walk_turn),
      .walk_locked_i    (walk_locked),
      .tag_o            (d_tag),
      .way_match_o      (way_match),
      .retry_o          (dec_retry),
      .refuse_o         (dec_refuse),
      .commit_o         (dec_commit),
      .join_o           (dec_join),
      .alloc_o          (dec_alloc),
      .merge_o          (dec_merge),
      .way_o            (dec_way),
      .data_read_o      (dec_data_read),
      .state_write_o    (dec_state_write),
      .line_state_o     (dec_line),
      .touch_o          (dec_touch),
      .tag_write_o      (dec_tag_write),
      .dirty_write_o    (dec_dirty_write),
      .dirty_read_o     (dec_dirty_read),
      .new_mask_o       (dec_new_mask),
      .evict_o          (dec_evict),
      .evict_late_o     (dec_evict_late),
      .evict_mask_o     (dec_evict_mask),
      .evict_line_o     (dec_evict_line),
      .op_o             (dec_op),
      .rsp_o            (dec_rsp),
      .rsp_atomic_o     (dec_rsp_atomic),
      .writes_line_o    (dec_writes_line),
      .err_pulse_o      (dec_err_pulse),
      .replay_done_o    (dec_replay_done),
      .walk_retry_o     (dec_walk_retry),
      .walk_fence_o     (dec_walk_fence),
      .walk_atomic_o    (dec_walk_atomic),
      .walk_request_o   (dec_walk_request)
  );

  // Walk turns of system-scope fences and atomics
  rz_l2_walk_turn #(
      .NumCu(NumCu)
  ) u_walk_turn (
      .clk_i     (clk_i),
      .rst_ni    (rst_front_nq),
      .d_valid_i (d_valid && (d_src == L2_SRC_XREQ) && (d_req.lane == RZ_LANE_NORMAL)),
      .d_walk_i  (dec_walk_request),
      .d_atomic_i(d_req.kind == RZ_XREQ_ATOMIC),
      .d_cu_i    (d_req.cu),
      .d_line_i  (d_line),
      .d_retry_i (dec_retry),
      .d_commit_i(dec_commit),
      .turn_o    (walk_turn),
      .locked_o  (walk_locked)
  );

  // Keep mask of a merged line. Its dirty row is read in M and arrives in A,
  // where it is written to the MSHR.
  logic                 keep_m_valid_q;
  logic [MshrIdW-1:0]   keep_m_index_q;
  logic [ L2WayW-1:0]   keep_m_way_q;
  logic                 keep_a_valid_q;
  logic [MshrIdW-1:0]   keep_a_index_q;
  logic [ L2WayW-1:0]   keep_a_way_q;

  always_ff @(posedge clk_i or negedge rst_front_nq) begin
    if (!rst_front_nq) begin
      keep_m_valid_q <= 1'b0;
      keep_m_index_q <= '0;
      keep_m_way_q   <= '0;
      keep_a_valid_q <= 1'b0;
      keep_a_index_q <= '0;
      keep_a_way_q   <= '0;
    end else begin
      keep_m_valid_q <= dec_merge;
      keep_m_index_q <= alloc_index;
      keep_m_way_q   <= dec_way;
      keep_a_valid_q <= keep_m_valid_q;
      keep_a_index_q <= keep_m_index_q;
      keep_a_way_q   <= keep_m_way_q;
    end
  end

  // Scope-mismatch detector slice
  localparam int unsigned DetSlotW = rz_clog2(Cfg.num_cu * Cfg.sync_slots);

  if (DetSlotW > L2DetSlotW) begin : g_bad_slots
    $error("rz_l2_bank: num_cu * sync_slots does not fit the parked slot field");
  end

  logic                   det_perform;
  logic                   det_promotion;
  logic                   det_drain_cmd;
  logic                   det_evict_pending;
  logic                   det_park;
  logic    [DetSlotW-1:0] det_slot;
  logic                   det_inval;
  l2_det_t                d_det;
  logic    [   NumCu-1:0] cmd_valid;
  logic    [   NumCu-1:0] cmd_grant;
  logic                   queue_hold;
  logic    [   NumCu-1:0] normal_credit;
  logic                   queue_valid;
  xrsp_t                  queue_rsp;
  logic    [   CuIdW-1:0] queue_cu;

  // A system-scope fence performs when its walk has finished, not when it
  // starts the walk, so its drain wait follows the write-back.
  always_comb begin
    det_perform = dec_rsp_atomic;
    if (d_valid && (d_req.kind == RZ_XREQ_FENCE)) begin
      det_perform = (dec_commit && !dec_walk_fence) || (d_src == L2_SRC_FINISH);
    end else if (d_valid && (d_req.kind == RZ_XREQ_DRAIN_DONE)) begin
      det_perform = dec_commit;
    end
  end

  // A system-scope atomic met the detector at its replay, and the walk
  // engine kept the outcome until it answers.
  always_comb begin
    d_det       = '0;
    d_det.park  = det_park && det_perform;
    d_det.slot  = L2DetSlotW'(det_slot);
    d_det.inval = det_inval;
    if ((d_src == L2_SRC_FINISH) && (d_req.kind == RZ_XREQ_ATOMIC)) d_det = walk_det;
  end

  assign det_rsp_ready = park_room;

  rz_scope_detector #(
      .Cfg   (Cfg),
      .xrsp_t(xrsp_t)
  ) u_detector (
      .clk_i            (clk_i),
      .rst_ni           (rst_det_nq),
      .bank_index_i     (bank_index_i),
      .t_advance_i      (det_advance),
      .t_kind_i         (t_req.kind),
      .t_cu_i           (t_req.cu),
      .t_addr_i         (t_req.addr),
      .t_size64_i       (t_req.size64),
      .t_amo_i          (t_req.amo),
      .t_order_i        (t_req.order),
      .t_scope_i        (t_req.scope),
      .d_perform_i      (det_perform),
      .d_id_i           (d_req.id),
      .d_park_o         (det_park),
      .d_slot_o         (det_slot),
      .d_inval_o        (det_inval),
      .park_valid_i     (det_park_valid),
      .park_slot_i      (DetSlotW'(det_park_slot)),
      .park_data_i      (det_park_data),
      .rsp_valid_o      (det_rsp_valid),
      .rsp_ready_i      (det_rsp_ready),
      .rsp_cu_o         (det_rsp_cu),
      .rsp_o            (det_rsp),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (cmd_grant),
      .event_promotion_o(det_promotion),
      .event_drain_cmd_o(det_drain_cmd),
      // Only evictions of entries with pending CUs are counted
      /* verilator lint_off PINCONNECTEMPTY */
      .event_evict_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .event_evict_pending_o(det_evict_pending)
  );

  // Detector events, registered for the control block's counters
  logic event_promotion_q;
  logic event_drain_cmd_q;
  logic event_evict_pending_q;

  always_ff @(posedge clk_i or negedge rst_front_nq) begin
    if (!rst_front_nq) begin
      event_promotion_q     <= 1'b0;
      event_drain_cmd_q     <= 1'b0;
      event_evict_pending_q <= 1'b0;
    end else begin
      event_promotion_q     <= det_promotion;
      event_drain_cmd_q     <= det_drain_cmd;
      event_evict_pending_q <= det_evict_pending;
    end
  end

  assign event_promotion_o     = event_promotion_q;
  assign event_drain_cmd_o     = event_drain_cmd_q;
  assign event_evict_pending_o = event_evict_pending_q;

  // Line state
  assign update_valid = dec_state_write;
  assign update_way   = dec_way;
  assign update_line  = dec_line;

  rz_l2_tags #(
      .TagBits(TagBits)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_front_nq),
      .lookup_tags_i    (lookup_tags),
      .lookup_dirty_i   (lookup_dirty),
      .lookup_set_i     (t_set),
      .lookup_lines_o   (lookup_lines),
      .lookup_plru_o    (lookup_plru),
      .tag_row_o        (tag_row),
      .dirty_row_o      (dirty_row),
      .row_tag_write_i  (row_tag_write),
      .row_dirty_write_i(row_dirty_write),
      .row_dirty_read_i (row_dirty_read),
      .row_set_i        (m_set),
      .row_tags_i       (row_tags),
      .row_dirty_i      (row_dirty),
      .late_dirty_row_o (late_dirty_row),
      .update_valid_i   (update_valid),
      .update_touch_i   (dec_touch),
      .update_set_i     (d_set),
      .update_way_i     (update_way),
      .update_line_i    (update_line),
      .update_plru_o    (update_plru),
      .walk_set_i       (walk_set),
      .walk_lines_o     (walk_lines)
  );

  rz_l2_mshr #(
      .NumCu(NumCu)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_miss_nq),
      .enable_i           (enable_q),
      .lookup_line_i      (t_line),
      .lookup_hit_o       (cam_hit),
      .lookup_index_o     (cam_index),
      .query_index_i      (d_cam_index),
      .query_count_o      (query_count),
      .query_err_o        (query_err),
      .alloc_cu_i         (d_req.cu),
      .alloc_ok_o         (alloc_ok),
      .alloc_index_o      (alloc_index),
      .target_valid_i     (d_valid && (d_src == L2_SRC_XREQ) && d_uses_set),
      .target_join_i      (d_cam_hit),
      .alloc_i            (dec_alloc),
      .alloc_line_i       (d_line),
      .alloc_way_i        (dec_way),
      .alloc_merge_i      (dec_merge),
      .join_i             (dec_join),
      .join_index_i       (d_cam_index),
      .target_i           (d_req),
      .refuse_i           (dec_refuse && (d_req.lane == RZ_LANE_NORMAL)),
      .visit_i            (d_valid && (d_src == L2_SRC_XREQ) && (d_req.lane == RZ_LANE_NORMAL)),
      .visit_cu_i         (d_req.cu),
      .replay_done_i      (dec_replay_done),
      .replay_done_index_i(d_mshr),
      .replay_done_slot_i (d_slot),
      .replay_free_o      (replay_free),
      .fill_query_index_i (fill_mshr),
      .fill_i             (beat_valid),
      .fill_index_i       (beat_mshr),
      .fill_last_i        (beat_last),
      .fill_err_i         (beat_err),
      .fill_merge_o       (fill_merge),
      .fill_keep_o        (fill_keep),
      .keep_write_i       (keep_a_valid_q),
      .keep_index_i       (keep_a_index_q),
      .keep_mask_i        (late_dirty_row[keep_a_way_q]),
      .replay_valid_o     (replay_valid),
      .replay_target_o    (replay_target),
      .replay_index_o     (replay_index),
      .replay_slot_o      (replay_slot),
      .replay_way_o       (replay_way),
      .replay_err_o       (replay_err),
      .replay_install_o   (replay_install),
      .replay_merge_o     (replay_merge),
      .replay_ready_i     (replay_ready),
      .rd_valid_o         (rd_valid),
      .rd_ready_i         (rd_out_free),
      .rd_line_o          (rd_line),
      .rd_mshr_o          (rd_mshr),
      .rd_block_i         (rd_block)
  );

  // Memory read register. While the port's ready is high it takes the
  // request, so the register reloads in the same cycle.
  logic    rd_out_valid_q;
  mem_rd_t rd_out_q;

  assign rd_out_free = !rd_out_valid_q || mem_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_front_nq) begin
    if (!rst_front_nq) begin
      rd_out_valid_q <= 1'b0;
      rd_out_q       <= '0;
    end else if (rd_out_free) begin
      rd_out_valid_q <= rd_valid;
      if (rd_valid) begin
        rd_out_q      <= '0;
        rd_out_q.line <= rd_line;
        rd_out_q.mshr <= rd_mshr;
      end
    end
  end

  assign mem_rd_valid_o = rd_out_valid_q;
  assign mem_rd_o       = rd_out_q;

  // Data array. Every access that may need its line reads it, whatever the
  // decision, so the read enable comes from registers and only the way waits
  // for the tag compare. An install writes the line instead of reading it.
  logic [LineW-1:0] read_line;

  // Newest copy of the way in M, saved for a merge
  logic [LineW-1:0] m_line;

  rz_l2_data #(
      .RetireDepth(RetireDepth)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_back_nq),
      .read_i            (data_read),
      .install_i         (d_install),
      .set_i             (d_set),
      .way_i             (dec_way),
      .install_way_i     (d_way),
      .beat_i            (beat_valid && !beat_err),
      .beat_half_i       (beat_last),
      .beat_index_i      (beat_mshr),
      .beat_data_i       (beat_data),
      .beat_keep_i       (fill_keep),
      .install_read_i    (install_read),
      .install_index_i   (install_index),
      .save_i            (keep_m_valid_q),
      .save_index_i      (keep_m_index_q),
      .save_line_i       (m_line),
      .fill_query_i      (fill_query),
      .fill_query_index_i(fill_mshr),
      .read_line_o       (read_line),
      .push_i            (w_valid),
      .push_set_i        (w_set),
      .push_way_i        (w_way),
      .push_line_i       (w_line),
      .retire_count_o    (retire_count)
  );

  // M stage
  rz_l2_row_stage #(
      .TagBits(TagBits)
  ) u_row_stage (
      .clk_i            (clk_i),
      .rst_ni           (rst_back_nq),
      .load_i           (d_valid),
      .src_i            (d_src),
      .req_i            (d_req),
      .set_i            (d_set),
      .retry_i          (dec_retry),
      .way_i            (dec_way),
      .tag_i            (d_tag),
      .tag_write_i      (dec_tag_write),
      .dirty_write_i    (dec_dirty_write),
      .dirty_read_i     (dec_dirty_read),
      .new_mask_i       (dec_new_mask),
      .tag_row_i        (d_tag_row),
      .dirty_row_i      (d_dirty_row),
      .rsp_i            (dec_rsp),
      .rsp_atomic_i     (dec_rsp_atomic),
      .op_i             (dec_op),
      .writes_line_i    (dec_writes_line),
      .evict_i          (dec_evict),
      .evict_late_i     (dec_evict_late),
      .evict_mask_i     (dec_evict_mask),
      .evict_line_i     (dec_evict_line),
      .err_pulse_i      (dec_err_pulse),
      .det_i            (d_det),
      .valid_o          (m_valid),
      .req_o            (m_req),
      .set_o            (m_set),
      .way_o            (m_way),
      .rsp_o            (m_rsp_kind),
      .rsp_atomic_o     (m_rsp_atomic),
      .op_o             (m_op),
      .writes_line_o    (m_writes_line),
      .evict_o          (m_evict),
      .evict_late_o     (m_evict_late),
      .evict_mask_o     (m_evict_mask),
      .evict_line_o     (m_evict_line),
      .det_o            (m_det),
      .row_tag_write_o  (row_tag_write),
      .row_dirty_write_o(row_dirty_write),
      .row_dirty_read_o (row_dirty_read),
      .row_tags_o       (row_tags),
      .row_dirty_o      (row_dirty),
      .done_valid_o     (xreq_done_valid_o),
      .done_cu_o        (xreq_done_cu_o),
      .done_lane_o      (xreq_done_lane_o),
      .done_retry_o     (xreq_done_retry_o),
      .err_valid_o      (err_valid_o),
      .err_addr_o       (err_addr_o),
      .err_cu_o         (err_cu_o)
  );

  // A and W stages
  rz_l2_exec_stage #(
      .xrsp_t(xrsp_t)
  ) u_exec_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_back_nq),
      .bank_index_i    (bank_index_i),
      .m_valid_i       (m_valid),
      .m_req_i         (m_req),
      .m_set_i         (m_set),
      .m_way_i         (m_way),
      .m_rsp_i         (m_rsp_kind),
      .m_rsp_atomic_i  (m_rsp_atomic),
      .m_op_i          (m_op),
      .m_writes_line_i (m_writes_line),
      .m_evict_i       (m_evict),
      .m_evict_late_i  (m_evict_late),
      .m_evict_mask_i  (m_evict_mask),
      .m_evict_line_i  (m_evict_line),
      .read_line_i     (read_line),
      .late_dirty_row_i(late_dirty_row),
      .m_det_i         (m_det),
      .m_line_o        (m_line),
      .m_rsp_valid_o   (m_rsp_valid),
      .m_rsp_o         (m_rsp),
      .a_rsp_valid_o   (a_rsp_valid),
      .a_rsp_cu_o      (a_rsp_cu),
      .a_rsp_o         (a_rsp),
      .a_writer_o      (a_writer),
      .park_valid_o    (park_valid),
      .park_old_o      (park_old),
      .det_park_valid_o(det_park_valid),
      .det_park_slot_o (det_park_slot),
      .det_park_data_o (det_park_data),
      .wb_push_o       (wb_push),
      .wb_line_o       (wb_push_line),
      .wb_data_o       (wb_push_data),
      .wb_strb_o       (wb_push_strb),
      .w_valid_o       (w_valid),
      .w_set_o         (w_set),
      .w_way_o         (w_way),
      .w_line_o        (w_line)
  );

  rz_l2_rsp_queue #(
      .NumCu (NumCu),
      .Depth (RspDepth),
      .xrsp_t(xrsp_t)
  ) u_rsp_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_back_nq),
      .enable_i       (enable_q),
      .push_old_i     (a_rsp_valid),
      .push_old_cu_i  (a_rsp_cu),
      .push_old_rsp_i (a_rsp),
      .push_new_i     (m_rsp_valid),
      .push_new_cu_i  (m_req.cu),
      .push_new_rsp_i (m_rsp),
      .offer_park_i   (det_rsp_valid),
      .push_park_i    (det_rsp_valid && det_rsp_ready),
      .push_park_cu_i (det_rsp_cu),
      .push_park_rsp_i(det_rsp),
      .hold_i         (queue_hold),
      .xrsp_valid_o   (queue_valid),
      .xrsp_o         (queue_rsp),
      .xrsp_cu_o      (queue_cu),
      .credit_i       (normal_credit),
      .count_o        (rsp_count),
      .cu_count_o     (rsp_cu_count)
  );

  // Drain commands go ahead of the queue into the output register
  rz_l2_rsp_port #(
      .NumCu (NumCu),
      .Depth (Cfg.xbar_depth),
      .xrsp_t(xrsp_t)
  ) u_rsp_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_back_nq),
      .enable_i         (enable_q),
      .bank_index_i     (bank_index_i),
      .credit_normal_i  (xrsp_credit_normal_i),
      .credit_reserved_i(xrsp_credit_reserved_i),
      .normal_credit_o  (normal_credit),
      .queue_pop_i      (queue_valid),
      .queue_rsp_i      (queue_rsp),
      .queue_cu_i       (queue_cu),
      .queue_hold_o     (queue_hold),
      .cmd_valid_i      (cmd_valid),
      .cmd_grant_o      (cmd_grant),
      .xrsp_valid_o     (xrsp_valid_o),
      .xrsp_o           (xrsp_o),
      .xrsp_cu_o        (xrsp_cu_o),
      .xrsp_lane_o      (xrsp_lane_o)
  );

  // Write-backs leave from A
  logic [  WbSlots-1:0] wb_entry_valid;
  logic [LineAddrW-1:0] wb_entry_line  [WbSlots];

  rz_l2_wb_queue #(
      .Depth   (WbDepth),
      .mem_wb_t(mem_wb_t)
  ) u_wb_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_miss_nq),
      .push_i       (wb_push),
      .push_line_i  (wb_push_line),
      .push_data_i  (wb_push_data),
      .push_strb_i  (wb_push_strb),
      .wb_valid_o   (mem_wb_valid_o),
      .wb_ready_i   (mem_wb_ready_i),
      .wb_o         (mem_wb_o),
      .count_o      (wb_count),
      .entry_valid_o(wb_entry_valid),
      .entry_line_o (wb_entry_line)
  );

  // A memory read waits for any write-back of its line still in the bank.
  always_comb begin
    rd_block = (m_valid && m_evict && (m_evict_line == rd_line)) ||
        (wb_push && (wb_push_line == rd_line));
    for (int unsigned i = 0; i < WbSlots; i++) begin
      if (wb_entry_valid[i] && (wb_entry_line[i] == rd_line)) rd_block = 1'b1;
    end
  end

  // Walk engine
  logic d_sys_replay;

  assign d_sys_replay = d_valid && (d_src == L2_SRC_REPLAY) && l2_scope_system(
      d_req.scope
  ) && (d_req.kind == RZ_XREQ_ATOMIC);

  rz_l2_walk #(
      .BankBits(BankBits),
      .WbCountW(WbCountW)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_miss_nq),
      .bank_index_i (bank_index_i),
      .fence_i      (dec_walk_fence),
      .atomic_i     (dec_walk_atomic),
      .maint_i      (maint_req_i),
      .maint_invalidate_i(maint_invalidate_i),
      .req_i        (d_req),
      .replay_i     (d_sys_replay),
      .replay_err_i (d_err),
      .replay_set_i (d_set),
      .replay_way_i (d_way),
      .replay_det_i (d_det),
      .visit_done_i (d_valid && (d_src == L2_SRC_WALK)),
      .visit_retry_i(dec_walk_retry),
      .visit_way_i  (d_way),
      .park_valid_i (park_valid),
      .park_old_i   (park_old),
      .set_o        (walk_set),
      .lines_i      (walk_lines),
      .valid_o      (walk_valid),
      .src_o        (walk_src),
      .req_o        (walk_req),
      .way_o        (walk_way),
      .ready_i      (walk_ready),
      .wb_count_i   (wb_count),
      .wb_push_i    (wb_push),
      .wb_pop_i     (mem_wb_valid_o && mem_wb_ready_i),
      .drain_req_o  (mem_drain_req_o),
      .drain_done_i (mem_drain_done_i),
      .hold_set_o   (walk_hold_set),
      .hold_ways_o  (walk_hold_ways),
      .busy_o       (walk_busy),
      .invalidate_o (walk_invalidate),
      .maint_done_o (maint_done_o),
      .det_o        (walk_det)
  );

  logic unused_inputs;
  assign unused_inputs = ^{t_req.lane, t_req.id, t_req.mask, t_req.data, det_park_slot};

`ifndef SYNTHESIS
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;

  // One outcome per accepted flit, one flit in the pipeline per CU and lane
  logic [NumLanes-1:0] in_pipe_q[NumCu];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCu; c++) in_pipe_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCu; c++) begin
        for (int unsigned l = 0; l < NumLanes; l++) begin
          if (accept && (xreq_i.cu == CuIdW'(c)) && (xreq_lane_i == rz_lane_e'(l))) begin
            in_pipe_q[c][l] <= 1'b1;
          end else if (xreq_done_valid_o && (xreq_done_cu_o == CuIdW'(c)) &&
                       (xreq_done_lane_o == rz_lane_e'(l))) begin
            in_pipe_q[c][l] <= 1'b0;
          end
        end
      end
    end
  end

  accept_not_in_pipe_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> !in_pipe_q[xreq_i.cu[CuW-1:0]][xreq_lane_i]);
  done_for_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xreq_done_valid_o |-> in_pipe_q[xreq_done_cu_o[CuW-1:0]][xreq_done_lane_o]);

  // No write-back of a line is still in the bank when its read is handed over
  logic rd_sent_early;

  always_comb begin
    rd_sent_early = (m_valid && m_evict && (m_evict_line == mem_rd_o.line)) ||
        (wb_push && (wb_push_line == mem_rd_o.line));
    for (int unsigned i = 0; i < WbSlots; i++) begin
      if (wb_entry_valid[i] && (wb_entry_line[i] == mem_rd_o.line)) rd_sent_early = 1'b1;
    end
  end

  // Shadow rows, to check that every row used in D is the set's current one
  tag_row_t shadow_tags_q[L2Sets];
  dirty_row_t shadow_dirty_q[L2Sets];
  logic [L2Sets-1:0] shadow_tags_known_q;
  logic [L2Sets-1:0] shadow_dirty_known_q;
  tag_row_t expect_tags;
  dirty_row_t expect_dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_tags_known_q  <= '0;
      shadow_dirty_known_q <= '0;
    end else begin
      if (row_tag_write) begin
        shadow_tags_q[m_set] <= row_tags;
        shadow_tags_known_q[m_set] <= 1'b1;
      end
      if (row_dirty_write) begin
        shadow_dirty_q[m_set] <= row_dirty;
        shadow_dirty_known_q[m_set] <= 1'b1;
      end
    end
  end

  always_comb begin
    expect_tags  = shadow_tags_q[d_set];
    expect_dirty = shadow_dirty_q[d_set];
    if (row_tag_write && (m_set == d_set)) expect_tags = row_tags;
    if (row_dirty_write && (m_set == d_set)) expect_dirty = row_dirty;
  end

  tag_row_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && d_tags_valid && shadow_tags_known_q[d_set] |-> d_tag_row == expect_tags);
  dirty_row_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && d_dirty_valid && shadow_dirty_known_q[d_set] |->
      d_dirty_row == expect_dirty);

  // Line state, PLRU and CAM hit in D match the state they were copied from
  logic               cam_now;
  logic [MshrIdW-1:0] cam_now_index;

  always_comb begin
    cam_now = 1'b0;
    cam_now_index = '0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      if (u_mshr.valid_q[i] && (u_mshr.line_q[i] == d_line)) begin
        cam_now = 1'b1;
        cam_now_index = MshrIdW'(i);
      end
    end
  end

  lines_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid |-> d_lines == u_tags.lines_q[d_set] &&
      d_plru == u_tags.plru_q[d_set]);
  cam_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && (d_src == L2_SRC_XREQ) && d_uses_set |->
      (d_cam_hit == cam_now) && (!cam_now || (d_cam_index == cam_now_index)));

  // Rows are only written by an access that has read them
  rows_read_before_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid |-> (!dec_tag_write || d_tags_valid) &&
      (!dec_dirty_write || d_dirty_valid));
  data_read_registered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_read == (d_valid && d_uses_set && !d_cam_hit && !d_install));
  data_read_early_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_data_read |-> data_read || d_install);

  // A merged fill beat finds the partial line that its allocation saved
  logic [NumMshr-1:0] saved_known_q;
  logic               saved_read_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_known_q      <= '0;
      saved_read_known_q <= 1'b0;
    end else begin
      if (dec_alloc) saved_known_q[alloc_index] <= 1'b0;
      if (keep_m_valid_q) saved_known_q[keep_m_index_q] <= 1'b1;
      saved_read_known_q <= saved_known_q[fill_mshr];
    end
  end

  saved_before_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid && fill_merge |-> saved_read_known_q);
  saved_line_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_m_valid_q |-> m_valid && (m_way == keep_m_way_q));

  install_not_forwarded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_install |-> !(a_writer && (u_exec_stage.a_set_q == d_set) &&
      (u_exec_stage.a_way_q == d_way)));

  // A fill line is installed only once both its beats have landed since the
  // allocation, and at most once per allocation
  logic [NumMshr-1:0] fill_low_known_q;
  logic [NumMshr-1:0] fill_high_known_q;
  logic [NumMshr-1:0] installed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_low_known_q  <= '0;
      fill_high_known_q <= '0;
      installed_q       <= '0;
    end else begin
      if (beat_valid && !beat_err && !beat_last) fill_low_known_q[beat_mshr] <= 1'b1;
      if (beat_valid && !beat_err && beat_last) fill_high_known_q[beat_mshr] <= 1'b1;
      if (d_install) installed_q[d_mshr] <= 1'b1;
      if (dec_alloc) begin
        fill_low_known_q[alloc_index]  <= 1'b0;
        fill_high_known_q[alloc_index] <= 1'b0;
        installed_q[alloc_index]       <= 1'b0;
      end
    end
  end

  install_after_last_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_read |-> fill_low_known_q[install_index] && fill_high_known_q[install_index]);
  one_install_per_mshr_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_install |-> !installed_q[d_mshr] && (d_slot == '0));
  install_matches_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_install |-> $past(
      install_read
  ) && ($past(
      install_index
  ) == d_mshr));

  // No two live ways of a set hold one tag
  logic tags_unique;

  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned a = 0; a < L2Ways; a++) begin
      for (int unsigned b = a + 1; b < L2Ways; b++) begin
        if (((d_lines[a].state != L2_INVALID) || d_lines[a].pending) &&
            ((d_lines[b].state != L2_INVALID) || d_lines[b].pending) &&
            (d_tag_row[a] == d_tag_row[b])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  tags_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid && d_tags_valid |-> tags_unique);
  hit_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid && d_tags_valid |-> $onehot0(
      way_match
  ));
  quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |->
      !xreq_ready_o && !xreq_done_valid_o && !xrsp_valid_o && !mem_rd_valid_o &&
      !mem_wb_valid_o && !err_valid_o && !mem_drain_req_o);
  rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rd_valid_o && !mem_rd_ready_i |=> mem_rd_valid_o && $stable(
      mem_rd_o
  ));
  wb_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push |-> 32'(wb_count) < WbSlots);
  retire_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retire_count) <= RetireDepth);
  rsp_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rsp_count) <= RspDepth);
  alloc_way_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_alloc || dec_tag_write |-> !d_lines[dec_way].pending);
  held_way_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && (dec_alloc || dec_tag_write) |-> !walk_held[dec_way]);
  visit_finds_way_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && (d_src == L2_SRC_WALK) |-> !d_lines[d_way].pending);
  merge_on_partial_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_merge |-> dec_alloc && dec_dirty_read && (d_lines[dec_way].state == L2_PARTIAL));
  keep_row_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_m_valid_q |-> row_dirty_read && (m_way == keep_m_way_q));
  rd_after_write_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rd_valid_o && mem_rd_ready_i |-> !rd_sent_early);
  detector_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_detector.d_valid_q |-> d_valid && (d_req.cu == u_detector.d_cu_q));
  park_only_performed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && d_det.park && (d_src != L2_SRC_FINISH) |-> det_perform && u_detector.d_valid_q);
  replay_hits_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && (d_src == L2_SRC_REPLAY) && !d_err |->
      d_lines[d_way].pending && (d_install || l2_state_full(
      d_lines[d_way].state
  )));
`endif

endmodule
