// Formal harness of the walk engine with the bank's tag stage, D decision
// and line state, read with 8 sets of 4 ways in rz_l2_pkg. Everything else
// the bank would drive (crossbar heads, MSHR file, fills, later stages,
// write-back queue, tag and dirty rows from the RAMs and from M, walk turns)
// is a free input.
module rz_l2_walk_formal
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned NumCu = 2,
    parameter int unsigned BankBits = 1,
    localparam int unsigned TagBits = LineAddrW - L2SetW - BankBits,
    localparam int unsigned RspDepth = 8,
    localparam int unsigned RetireDepth = 8,
    localparam int unsigned RspCountW = $clog2(RspDepth + 1),
    localparam int unsigned RetireCountW = $clog2(RetireDepth + 1),
    localparam int unsigned WbCountW = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,
    input logic enable_i,

    // Crossbar head
    input logic    xreq_valid_i,
    input l2_req_t xreq_i,

    // MSHR file
    input logic                  replay_valid_i,
    input l2_req_t               replay_target_i,
    input logic    [MshrIdW-1:0] replay_index_i,
    input logic    [L2SlotW-1:0] replay_slot_i,
    input logic    [ L2WayW-1:0] replay_way_i,
    input logic                  replay_err_i,
    input logic                  replay_install_i,
    input logic                  replay_merge_i,
    input logic                  replay_free_i,
    input logic                  cam_hit_i,
    input logic    [MshrIdW-1:0] cam_index_i,
    input logic    [MshrIdW-1:0] alloc_index_i,
    input logic                  alloc_ok_i,
    input logic   [L2CountW-1:0] query_count_i,
    input logic                  query_err_i,
    input logic                  fill_valid_i,
    input rz_mem_fill_t          fill_i,

    // Later stages and queues
    input logic                                  m_valid_i,
    input logic     [      L2SubW-1:0]           m_sub_i,
    input logic                                  m_tag_write_i,
    input logic                                  m_dirty_access_i,
    input logic                                  m_writer_i,
    input logic                                  m_rsp_i,
    input logic     [       CuIdW-1:0]           m_cu_i,
    input logic                                  a_rsp_i,
    input logic     [       CuIdW-1:0]           a_cu_i,
    input logic                                  a_writer_i,
    input logic                                  w_valid_i,
    input logic     [   RspCountW-1:0]           rsp_count_i,
    input logic     [       NumCu-1:0][RspCountW-1:0] rsp_cu_count_i,
    input logic     [RetireCountW-1:0]           retire_count_i,
    input logic                                  park_rsp_i,
    input logic     [       CuIdW-1:0]           park_cu_i,
    input logic                                  wb_room_i,
    input logic     [    WbCountW-1:0]           wb_count_i,
    input logic                                  wb_push_i,
    input logic                                  wb_pop_i,
    input logic                                  drain_done_i,

    // Rows from the RAMs and from the row stage in M, turns, detector and
    // control block
    input logic [L2Ways-1:0][  TagBits-1:0] tag_row_i,
    input logic [L2Ways-1:0][LineBytes-1:0] dirty_row_i,
    input logic [L2Ways-1:0][  TagBits-1:0] row_tags_i,
    input logic [L2Ways-1:0][LineBytes-1:0] row_dirty_i,
    input logic                             walk_turn_i,
    input logic                             walk_locked_i,
    input l2_det_t                          det_i,
    input logic                             park_valid_i,
    input logic [WordW-1:0]                 park_old_i,
    input logic                             maint_i,
    input logic                             maint_invalidate_i
);

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // Reset copies as in the bank. They release one edge after rst_ni, so the
  // tag stage, the rows and the walk engine leave reset in the second cycle.
  logic rst_front_nq;
  logic rst_miss_nq;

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

  logic [RspCountW-1:0] rsp_cu_count[NumCu];

  always_comb begin
    for (int unsigned c = 0; c < NumCu; c++) rsp_cu_count[c] = rsp_cu_count_i[c];
  end

  // Tag stage and D register
  logic                   walk_valid;
  l2_src_e                walk_src;
  l2_req_t                walk_req;
  logic     [ L2WayW-1:0] walk_way;
  logic                   walk_ready;
  logic     [ L2SetW-1:0] t_set;
  l2_line_t [ L2Ways-1:0] lookup_lines;
  logic     [L2PlruW-1:0] lookup_plru;
  logic     [L2PlruW-1:0] update_plru;

  logic                   d_valid;
  l2_src_e                d_src;
  logic                   d_retry;
  l2_req_t                d_req;
  l2_req_t                d_decide_req;
  logic     [ L2SetW-1:0] d_set;
  logic                   d_legal;
  logic                   d_cam_hit;
  l2_line_t [ L2Ways-1:0] d_lines;
  logic     [L2PlruW-1:0] d_plru;
  logic     [ L2WayW-1:0] d_way;
  logic                   d_err;
  logic                   d_install;
  logic                   d_install_merge;
  logic                   d_tags_bypass;
  logic                   d_dirty_bypass;

  logic                   dec_state_write;
  logic     [ L2WayW-1:0] dec_way;
  l2_line_t               dec_line;
  logic                   dec_touch;
  logic                   dec_alloc;
  logic                   dec_walk_retry;
  logic                   dec_walk_fence;
  logic                   dec_walk_atomic;

  rz_l2_tag_stage #(
      .NumCu      (NumCu),
      .BankBits   (BankBits),
      .RspDepth   (RspDepth),
      .RetireDepth(RetireDepth)
  ) u_tag_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_front_nq),
      .enable_i        (enable_i),
      .xreq_valid_i    (xreq_valid_i),
      .xreq_i          (xreq_i),
      .xreq_take_o     (),
      .replay_valid_i  (replay_valid_i),
      .replay_target_i (replay_target_i),
      .replay_index_i  (replay_index_i),
      .replay_slot_i   (replay_slot_i),
      .replay_way_i    (replay_way_i),
      .replay_err_i    (replay_err_i),
      .replay_install_i(replay_install_i),
      .replay_merge_i  (replay_merge_i),
      .replay_ready_o  (),
      .walk_valid_i    (walk_valid),
      .walk_src_i      (walk_src),
      .walk_req_i      (walk_req),
      .walk_way_i      (walk_way),
      .walk_ready_o    (walk_ready),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .fill_query_o    (),
      .fill_mshr_o     (),
      .beat_valid_o    (),
      .beat_mshr_o     (),
      .beat_last_o     (),
      .beat_err_o      (),
      .beat_data_o     (),
      .install_read_o  (),
      .install_index_o (),
      .lookup_lines_i  (lookup_lines),
      .lookup_plru_i   (lookup_plru),
      .cam_hit_i       (cam_hit_i),
      .cam_index_i     (cam_index_i),
      .update_valid_i  (dec_state_write),
      .update_way_i    (dec_way),
      .update_line_i   (dec_line),
      .update_touch_i  (dec_touch),
      .update_plru_i   (update_plru),
      .alloc_i         (dec_alloc),
      .alloc_index_i   (alloc_index_i),
      .replay_free_i   (replay_free_i),
      .m_valid_i       (m_valid_i),
      .m_sub_i         (m_sub_i),
      .m_tag_write_i   (m_tag_write_i),
      .m_dirty_access_i(m_dirty_access_i),
      .m_writer_i      (m_writer_i),
      .m_rsp_i         (m_rsp_i),
      .m_cu_i          (m_cu_i),
      .a_rsp_i         (a_rsp_i),
      .a_cu_i          (a_cu_i),
      .a_writer_i      (a_writer_i),
      .w_valid_i       (w_valid_i),
      .rsp_count_i     (rsp_count_i),
      .rsp_cu_count_i  (rsp_cu_count),
      .retire_count_i  (retire_count_i),
      .park_rsp_i      (park_rsp_i),
      .park_cu_i       (park_cu_i),
      .park_room_o     (),
      .det_advance_o   (),
      .t_req_o         (),
      .t_line_o        (),
      .t_set_o         (t_set),
      .lookup_tags_o   (),
      .lookup_dirty_o  (),
      .d_valid_o       (d_valid),
      .d_src_o         (d_src),
      .d_retry_o       (d_retry),
      .d_req_o         (d_req),
      .d_decide_req_o  (d_decide_req),
      .d_set_o         (d_set),
      .d_uses_set_o    (),
      .d_legal_o       (d_legal),
      .d_tags_valid_o  (),
      .d_dirty_valid_o (),
      .d_tags_bypass_o (d_tags_bypass),
      .d_dirty_bypass_o(d_dirty_bypass),
      .d_cam_hit_o     (d_cam_hit),
      .d_cam_index_o   (),
      .d_lines_o       (d_lines),
      .d_plru_o        (d_plru),
      .d_mshr_o        (),
      .d_slot_o        (),
      .d_way_o         (d_way),
      .d_err_o         (d_err),
      .d_install_o     (d_install),
      .d_data_read_o   (),
      .d_merged_o      (d_install_merge)
  );

  // Line state and PLRU. The rows are not read, D takes free rows instead.
  logic     [ L2SetW-1:0] walk_set;
  l2_line_t [ L2Ways-1:0] walk_lines;

  rz_l2_tags #(
      .TagBits(TagBits)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_front_nq),
      .lookup_tags_i    (1'b0),
      .lookup_dirty_i   (1'b0),
      .lookup_set_i     (t_set),
      .lookup_lines_o   (lookup_lines),
      .lookup_plru_o    (lookup_plru),
      .tag_row_o        (),
      .dirty_row_o      (),
      .row_tag_write_i  (1'b0),
      .row_dirty_write_i(1'b0),
      .row_dirty_read_i (1'b0),
      .row_set_i        ('0),
      .row_tags_i       ('0),
      .row_dirty_i      ('0),
      .late_dirty_row_o (),
      .update_valid_i   (dec_state_write),
      .update_touch_i   (dec_touch),
      .update_set_i     (d_set),
      .update_way_i     (dec_way),
      .update_line_i    (dec_line),
      .update_plru_o    (update_plru),
      .walk_set_i       (walk_set),
      .walk_lines_o     (walk_lines)
  );

  // Rows in D, from the RAMs or from the access now in M. The select is
  // copied from rz_l2_bank, while both rows stay free.
  logic [L2Ways-1:0][  TagBits-1:0] d_tag_row;
  logic [L2Ways-1:0][LineBytes-1:0] d_dirty_row;

  assign d_tag_row   = d_tags_bypass ? row_tags_i : tag_row_i;
  assign d_dirty_row = d_dirty_bypass ? row_dirty_i : dirty_row_i;

  // D decision, wired as in the bank
  logic                walk_busy;
  logic                walk_invalidate;
  logic [L2SetW-1:0]   walk_hold_set;
  logic [L2Ways-1:0]   walk_hold_ways;
  logic [L2Ways-1:0]   walk_held;

  assign walk_held = (walk_hold_set == d_set) ? walk_hold_ways : '0;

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
      .query_count_i    (query_count_i),
      .query_err_i      (query_err_i),
      .alloc_ok_i       (alloc_ok_i),
      .wb_room_i        (wb_room_i),
      .replay_free_i    (replay_free_i),
      .walk_busy_i      (walk_busy),
      .walk_invalidate_i(walk_invalidate),
      .walk_held_i      (walk_held),
      .walk_turn_i      (walk_turn_i),
      .walk_locked_i    (walk_locked_i),
      .tag_o            (),
      .way_match_o      (),
      .retry_o          (),
      .refuse_o         (),
      .commit_o         (),
      .join_o           (),
      .alloc_o          (dec_alloc),
      .merge_o          (),
      .way_o            (dec_way),
      .data_read_o      (),
      .state_write_o    (dec_state_write),
      .line_state_o     (dec_line),
      .touch_o          (dec_touch),
      .tag_write_o      (),
      .dirty_write_o    (),
      .dirty_read_o     (),
      .new_mask_o       (),
      .evict_o          (),
      .evict_late_o     (),
      .evict_mask_o     (),
      .evict_line_o     (),
      .op_o             (),
      .rsp_o            (),
      .rsp_atomic_o     (),
      .writes_line_o    (),
      .err_pulse_o      (),
      .replay_done_o    (),
      .walk_retry_o     (dec_walk_retry),
      .walk_fence_o     (dec_walk_fence),
      .walk_atomic_o    (dec_walk_atomic),
      .walk_request_o   ()
  );

  // Walk engine
  logic d_sys_replay;

  assign d_sys_replay = d_valid && (d_src == L2_SRC_REPLAY) && l2_scope_system(d_req.scope) &&
      (d_req.kind == RZ_XREQ_ATOMIC);

  rz_l2_walk #(
      .BankBits(BankBits),
      .WbCountW(WbCountW)
  ) u_walk (
      .clk_i             (clk_i),
      .rst_ni            (rst_miss_nq),
      .bank_index_i      (bank_index_i),
      .fence_i           (dec_walk_fence),
      .atomic_i          (dec_walk_atomic),
      .maint_i           (maint_i),
      .maint_invalidate_i(maint_invalidate_i),
      .req_i             (d_req),
      .replay_i          (d_sys_replay),
      .replay_err_i      (d_err),
      .replay_set_i      (d_set),
      .replay_way_i      (d_way),
      .replay_det_i      (det_i),
      .visit_done_i      (d_valid && (d_src == L2_SRC_WALK)),
      .visit_retry_i     (dec_walk_retry),
      .visit_way_i       (d_way),
      .park_valid_i      (park_valid_i),
      .park_old_i        (park_old_i),
      .set_o             (walk_set),
      .lines_i           (walk_lines),
      .valid_o           (walk_valid),
      .src_o             (walk_src),
      .req_o             (walk_req),
      .way_o             (walk_way),
      .ready_i           (walk_ready),
      .wb_count_i        (wb_count_i),
      .wb_push_i         (wb_push_i),
      .wb_pop_i          (wb_pop_i),
      .drain_req_o       (),
      .drain_done_i      (drain_done_i),
      .hold_set_o        (walk_hold_set),
      .hold_ways_o       (walk_hold_ways),
      .busy_o            (walk_busy),
      .invalidate_o      (walk_invalidate),
      .maint_done_o      (),
      .det_o             ()
  );

  // A replay that keeps its MSHR finds the MSHR's way pending, because a
  // way stays pending from its allocation to its last replay. The bank
  // checks this in simulation (replay_hits_line_a for fills without error).
  // It is the one assumption on the MSHR file: every other input is free.
  always_comb begin
    if (rst_ni && d_valid && (d_src == L2_SRC_REPLAY) && !replay_free_i) begin
      assume (d_lines[d_way].pending);
    end
  end

  // A walk visit never finds its way with an MSHR, so D never puts a visit
  // back for that reason
  always_comb begin
    if (rst_ni && d_valid && (d_src == L2_SRC_WALK)) begin
      visit_way_open_a : assert (!d_lines[d_way].pending);
    end
  end

  // The harness reaches visits in D, and visits put back for write-back room
  always_comb begin
    if (rst_ni) begin
      visit_c : cover (d_valid && (d_src == L2_SRC_WALK));
      visit_retry_c : cover (d_valid && (d_src == L2_SRC_WALK) && dec_walk_retry);
      visit_second_set_c : cover (d_valid && (d_src == L2_SRC_WALK) && (d_set == L2SetW'(1)));
    end
  end

endmodule
