// One L2 bank of 64 KiB with 16 ways, byte dirty masks and 64 MSHRs.
// Accesses flow through five stages, one per cycle: T reads tags and matches
// the MSHRs, D decides hit or miss and reads the data array, M writes the tag
// and dirty rows and answers reads, A runs the atomic unit and the write
// merge, and W hands merged lines to the retire buffer. A request that meets
// an older access to its set in D or M waits in T. One that cannot commit is
// answered with retry and stays at its crosspoint head.
module rz_l2_bank
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned BankIndex = 0,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned NumCu = Cfg.num_cu
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic [CuIdW-1:0] err_cu_o
);

  localparam int unsigned BankBits = (Cfg.num_banks > 1) ? $clog2(Cfg.num_banks) : 0;
  localparam int unsigned TagBits = LineAddrW - L2SetW - BankBits;
  localparam int unsigned RspDepth = 8;
  localparam int unsigned RspCuLimit = 4;
  localparam int unsigned RetireDepth = 8;
  localparam int unsigned WbDepth = 4;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned RetireCountW = $clog2(RetireDepth + 1);
  localparam int unsigned WbCountW = $clog2(WbDepth + 1);
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;

  typedef logic [L2Ways-1:0][TagBits-1:0] tag_row_t;
  typedef logic [L2Ways-1:0][LineBytes-1:0] dirty_row_t;

  function automatic logic order_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  // Stage registers, declared ahead of the hazard logic that reads them
  logic                       d_valid_q;
  l2_src_e                    d_src_q;
  logic                       d_retry_q;
  l2_req_t                    d_req_q;
  logic       [   L2SetW-1:0] d_set_q;
  logic                       d_uses_set_q;
  logic                       d_writer_q;
  logic                       d_may_rsp_q;
  logic                       d_tags_read_q;
  logic                       d_legal_q;
  logic                       d_cam_hit_q;
  logic       [  MshrIdW-1:0] d_cam_index_q;
  l2_line_t   [   L2Ways-1:0] d_lines_q;
  logic       [  L2PlruW-1:0] d_plru_q;
  logic       [  MshrIdW-1:0] d_mshr_q;
  logic       [  L2SlotW-1:0] d_slot_q;
  logic       [   L2WayW-1:0] d_way_q;
  logic                       d_err_q;
  logic                       d_fill_last_q;
  logic                       d_fill_err_q;
  logic       [    BeatW-1:0] d_fill_data_q;

  logic                       m_valid_q;
  l2_src_e                    m_src_q;
  logic                       m_retry_q;
  l2_req_t                    m_req_q;
  logic       [   L2SetW-1:0] m_set_q;
  logic       [   L2WayW-1:0] m_way_q;
  logic                       m_hazard_q;
  logic                       m_tag_write_q;
  tag_row_t                   m_tag_row_q;
  logic                       m_dirty_write_q;
  logic                       m_dirty_read_q;
  dirty_row_t                 m_dirty_row_q;
  l2_rsp_e                    m_rsp_q;
  logic                       m_rsp_atomic_q;
  l2_op_e                     m_op_q;
  logic                       m_writes_line_q;
  logic                       m_evict_q;
  logic                       m_evict_late_q;
  logic       [LineBytes-1:0] m_evict_mask_q;
  logic       [LineAddrW-1:0] m_evict_line_q;
  logic                       m_err_pulse_q;

  logic                       a_valid_q;
  l2_req_t                    a_req_q;
  logic       [    LineW-1:0] a_line_q;
  logic       [   L2SetW-1:0] a_set_q;
  logic       [   L2WayW-1:0] a_way_q;
  l2_op_e                     a_op_q;
  logic                       a_rsp_atomic_q;
  logic                       a_writes_line_q;
  logic                       a_evict_q;
  logic                       a_evict_late_q;
  logic       [LineBytes-1:0] a_evict_mask_q;
  logic       [LineAddrW-1:0] a_evict_line_q;

  logic                       w_valid_q;
  logic       [   L2SetW-1:0] w_set_q;
  logic       [   L2WayW-1:0] w_way_q;
  logic       [    LineW-1:0] w_line_q;

  // Out of reset
  logic                       enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Fill beats are registered once and then take the D slot.
  logic                 fill_valid_q;
  logic [  MshrIdW-1:0] fill_mshr_q;
  logic                 fill_last_q;
  logic                 fill_err_q;
  logic [    BeatW-1:0] fill_data_q;
  logic [LineAddrW-1:0] fill_line;
  logic [   L2WayW-1:0] fill_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_mshr_q  <= '0;
      fill_last_q  <= 1'b0;
      fill_err_q   <= 1'b0;
    end else begin
      fill_valid_q <= enable_q && mem_fill_valid_i;
      fill_mshr_q  <= mem_fill_i.mshr;
      fill_last_q  <= mem_fill_i.last;
      fill_err_q   <= mem_fill_i.err;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_data_q <= mem_fill_i.data;
  end

  // MSHR signals
  logic                    replay_valid;
  l2_req_t                 replay_target;
  logic    [  MshrIdW-1:0] replay_index;
  logic    [  L2SlotW-1:0] replay_slot;
  logic    [   L2WayW-1:0] replay_way;
  logic                    replay_err;
  logic                    cam_hit;
  logic    [  MshrIdW-1:0] cam_index;
  logic    [ L2CountW-1:0] query_count;
  logic                    query_err;
  logic                    alloc_ok;
  logic    [  MshrIdW-1:0] unused_alloc_index;
  logic                    replay_free;
  logic                    fill_failed;
  logic                    rd_block;
  logic    [LineAddrW-1:0] rd_line;
  logic    [  MshrIdW-1:0] rd_mshr;

  // Tag stage register
  logic                    t_valid_q;
  l2_src_e                 t_src_q;
  l2_req_t                 t_req_q;
  logic    [  MshrIdW-1:0] t_mshr_q;
  logic    [  L2SlotW-1:0] t_slot_q;
  logic    [   L2WayW-1:0] t_way_q;
  logic                    t_err_q;
  logic                    t_advance;
  logic                    t_free_next;
  l2_req_t                 xreq_req;
  logic                    accept;

  always_comb begin
    xreq_req.kind   = xreq_i.kind;
    xreq_req.cu     = xreq_i.cu;
    xreq_req.lane   = xreq_lane_i;
    xreq_req.id     = xreq_i.id;
    xreq_req.addr   = xreq_i.addr;
    xreq_req.mask   = xreq_i.mask;
    xreq_req.data   = xreq_i.data;
    xreq_req.amo    = xreq_i.amo;
    xreq_req.size64 = xreq_i.size64;
    xreq_req.order  = xreq_i.order;
  end

  assign t_free_next = !t_valid_q || t_advance;
  assign xreq_ready_o = enable_q && t_free_next && !replay_valid;
  assign accept = xreq_valid_i && xreq_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_src_q   <= L2_SRC_XREQ;
      t_mshr_q  <= '0;
      t_slot_q  <= '0;
      t_way_q   <= '0;
      t_err_q   <= 1'b0;
    end else if (t_free_next) begin
      t_valid_q <= replay_valid || accept;
      t_src_q   <= replay_valid ? L2_SRC_REPLAY : L2_SRC_XREQ;
      t_mshr_q  <= replay_index;
      t_slot_q  <= replay_slot;
      t_way_q   <= replay_way;
      t_err_q   <= replay_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_free_next) t_req_q <= replay_valid ? replay_target : xreq_req;
  end

  // Tag stage decode
  logic [LineAddrW-1:0] t_line;
  logic [   L2SetW-1:0] t_set;
  logic                 t_legal;
  logic                 t_uses_set;
  logic                 t_needs_dirty;
  logic                 t_writer;
  logic                 t_may_rsp;
  logic [      CuW-1:0] t_cu;

  assign t_line = t_req_q.addr[AddrW-1:OffsetW];
  assign t_set = t_line[BankBits+:L2SetW];
  assign t_cu = t_req_q.cu[CuW-1:0];
  assign t_legal = l2_amo_legal(t_req_q.amo, t_req_q.size64, t_req_q.addr[2:0]);
  assign t_uses_set = (t_req_q.kind == RZ_XREQ_READ) || (t_req_q.kind == RZ_XREQ_WRITE) ||
      ((t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal);
  assign t_needs_dirty = (t_req_q.kind == RZ_XREQ_WRITE) ||
      ((t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal);
  assign t_writer = (t_req_q.kind == RZ_XREQ_WRITE) ||
      ((t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal && (t_req_q.amo != RZ_AMO_LOAD));
  assign t_may_rsp = (t_req_q.kind != RZ_XREQ_DRAIN_DONE);

  // Response queue occupancy
  logic [RspCountW-1:0] rsp_count;
  logic [RspCountW-1:0] rsp_cu_count    [NumCu];
  logic [RspCountW-1:0] rsp_inflight;
  logic [RspCountW-1:0] rsp_cu_inflight;
  logic                 pool_short;
  logic                 cu_short;
  logic                 m_rsp_any;

  assign m_rsp_any = m_valid_q && ((m_rsp_q != L2_RSP_NONE) || m_rsp_atomic_q);

  always_comb begin
    rsp_inflight = RspCountW'(d_valid_q && d_may_rsp_q) + RspCountW'(m_rsp_any) +
        RspCountW'(a_valid_q && a_rsp_atomic_q);
    rsp_cu_inflight = RspCountW'(d_valid_q && d_may_rsp_q && (d_req_q.cu == t_req_q.cu)) +
        RspCountW'(m_rsp_any && (m_req_q.cu == t_req_q.cu)) +
        RspCountW'(a_valid_q && a_rsp_atomic_q && (a_req_q.cu == t_req_q.cu));
  end

  assign pool_short = t_may_rsp && ((32'(rsp_count) + 32'(rsp_inflight)) >= RspDepth);
  assign cu_short   = t_may_rsp && ((32'(rsp_cu_count[t_cu]) + 32'(rsp_cu_inflight)) >= RspCuLimit);

  // Hazards
  logic [RetireCountW-1:0] retire_count;
  logic                    t_retry;
  logic                    hazard_set;
  logic                    hazard_tag_port;
  logic                    hazard_dirty_port;
  logic                    hazard_retire;
  logic                    t_hold;
  logic [             2:0] writers_inflight;

  assign writers_inflight = 3'(d_valid_q && d_writer_q) + 3'(m_valid_q && m_writes_line_q) +
      3'(a_valid_q && a_writes_line_q) + 3'(w_valid_q);

  // Back-to-back accesses to one set are kept two slots apart, so every row,
  // state and MSHR update of the older one is visible to the T lookup, and
  // its merged line can be forwarded from W into the D read.
  assign hazard_set = t_uses_set &&
      ((d_valid_q && d_uses_set_q && (d_set_q == t_set)) ||
       (m_valid_q && m_hazard_q && (m_set_q == t_set)));
  assign hazard_tag_port = t_uses_set && m_valid_q && m_tag_write_q &&
      (m_set_q[L2SubW-1:0] == t_set[L2SubW-1:0]);
  assign hazard_dirty_port = t_needs_dirty && m_valid_q && (m_dirty_write_q || m_dirty_read_q) &&
      (m_set_q[L2SubW-1:0] == t_set[L2SubW-1:0]);
  assign hazard_retire = t_writer && ((32'(retire_count) + 32'(writers_inflight)) >= RetireDepth);

  assign t_retry = (t_src_q == L2_SRC_XREQ) && (pool_short || cu_short);
  assign t_hold = fill_valid_q ||
      ((t_src_q == L2_SRC_REPLAY) && (pool_short || cu_short)) ||
      (!t_retry && (hazard_set || hazard_tag_port || hazard_dirty_port || hazard_retire));
  assign t_advance = t_valid_q && !t_hold;

  // Tag stage lookups
  logic                     lookup_tags;
  logic                     lookup_dirty;
  l2_line_t   [ L2Ways-1:0] lookup_lines;
  logic       [L2PlruW-1:0] lookup_plru;
  tag_row_t                 tag_row;
  dirty_row_t               dirty_row;
  dirty_row_t               late_dirty_row;

  assign lookup_tags  = t_valid_q && t_uses_set && !t_retry && !hazard_tag_port;
  assign lookup_dirty = t_valid_q && t_needs_dirty && !t_retry && !hazard_dirty_port;

  // D stage register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q     <= 1'b0;
      d_src_q       <= L2_SRC_XREQ;
      d_retry_q     <= 1'b0;
      d_set_q       <= '0;
      d_uses_set_q  <= 1'b0;
      d_writer_q    <= 1'b0;
      d_may_rsp_q   <= 1'b0;
      d_tags_read_q <= 1'b0;
      d_legal_q     <= 1'b0;
      d_cam_hit_q   <= 1'b0;
      d_cam_index_q <= '0;
      d_lines_q     <= '0;
      d_plru_q      <= '0;
      d_mshr_q      <= '0;
      d_slot_q      <= '0;
      d_way_q       <= '0;
      d_err_q       <= 1'b0;
      d_fill_last_q <= 1'b0;
      d_fill_err_q  <= 1'b0;
    end else if (fill_valid_q) begin
      d_valid_q     <= 1'b1;
      d_src_q       <= L2_SRC_FILL;
      d_retry_q     <= 1'b0;
      d_set_q       <= fill_line[BankBits+:L2SetW];
      d_uses_set_q  <= 1'b1;
      d_writer_q    <= 1'b0;
      d_may_rsp_q   <= 1'b0;
      d_tags_read_q <= 1'b0;
      d_mshr_q      <= fill_mshr_q;
      d_way_q       <= fill_way;
      d_fill_last_q <= fill_last_q;
      d_fill_err_q  <= fill_err_q;
    end else begin
      d_valid_q     <= t_advance;
      d_src_q       <= t_src_q;
      d_retry_q     <= t_retry;
      d_set_q       <= t_set;
      d_uses_set_q  <= t_uses_set && !t_retry;
      d_writer_q    <= t_writer && !t_retry;
      d_may_rsp_q   <= t_may_rsp && !t_retry;
      d_tags_read_q <= lookup_tags;
      d_legal_q     <= t_legal;
      d_cam_hit_q   <= cam_hit && (t_src_q == L2_SRC_XREQ);
      d_cam_index_q <= cam_index;
      d_lines_q     <= lookup_lines;
      d_plru_q      <= lookup_plru;
      d_mshr_q      <= t_mshr_q;
      d_slot_q      <= t_slot_q;
      d_way_q       <= t_way_q;
      d_err_q       <= t_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_q) d_fill_data_q <= fill_data_q;
    else if (t_advance) d_req_q <= t_req_q;
  end

  // D stage decision
  logic [WbCountW-1:0] wb_count;
  logic wb_room;
  logic [LineAddrW-1:0] d_line;
  logic [TagBits-1:0] d_tag;
  logic [L2Ways-1:0] way_match;
  logic dec_retry;
  logic dec_refuse;
  logic dec_commit;
  logic dec_join;
  logic dec_alloc;
  logic [L2WayW-1:0] dec_way;
  logic dec_data_read;
  logic dec_state_write;
  l2_line_t dec_line;
  logic dec_touch;
  logic dec_tag_write;
  logic dec_dirty_write;
  logic dec_dirty_read;
  logic [LineBytes-1:0] dec_new_mask;
  logic dec_evict;
  logic dec_evict_late;
  logic [LineBytes-1:0] dec_evict_mask;
  logic [LineAddrW-1:0] dec_evict_line;
  l2_op_e dec_op;
  l2_rsp_e dec_rsp;
  logic dec_rsp_atomic;
  logic dec_writes_line;
  logic dec_err_pulse;
  logic dec_replay_done;

  assign wb_room = (32'(wb_count) + 32'(m_valid_q && m_evict_q) + 32'(a_valid_q && a_evict_q)) <
      WbDepth;

  rz_l2_decide #(
      .BankIndex(BankIndex),
      .BankBits (BankBits)
  ) u_decide (
      .valid_i(d_valid_q),
      .src_i(d_src_q),
      .retry_i(d_retry_q),
      .req_i(d_req_q),
      .set_i(d_set_q),
      .legal_i(d_legal_q),
      .cam_hit_i(d_cam_hit_q),
      .lines_i(d_lines_q),
      .plru_i(d_plru_q),
      .replay_way_i(d_way_q),
      .replay_err_i(d_err_q),
      .tag_row_i(tag_row),
      .dirty_row_i(dirty_row),
      .query_count_i(query_count),
      .query_err_i(query_err),
      .alloc_ok_i(alloc_ok),
      .wb_room_i(wb_room),
      .replay_free_i(replay_free),
      .line_o(d_line),
      .tag_o(d_tag),
      .way_match_o(way_match),
      .retry_o(dec_retry),
      .refuse_o(dec_refuse),
      .commit_o(dec_commit),
      .join_o(dec_join),
      .alloc_o(dec_alloc),
      .way_o(dec_way),
      .data_read_o(dec_data_read),
      .state_write_o(dec_state_write),
      .line_state_o(dec_line),
      .touch_o(dec_touch),
      .tag_write_o(dec_tag_write),
      .dirty_write_o(dec_dirty_write),
      .dirty_read_o(dec_dirty_read),
      .new_mask_o(dec_new_mask),
      .evict_o(dec_evict),
      .evict_late_o(dec_evict_late),
      .evict_mask_o(dec_evict_mask),
      .evict_line_o(dec_evict_line),
      .op_o(dec_op),
      .rsp_o(dec_rsp),
      .rsp_atomic_o(dec_rsp_atomic),
      .writes_line_o(dec_writes_line),
      .err_pulse_o(dec_err_pulse),
      .replay_done_o(dec_replay_done)
  );

  // Fill beat in D
  logic d_fill;
  logic d_fill_install;

  assign d_fill = d_valid_q && (d_src_q == L2_SRC_FILL);
  assign d_fill_install = d_fill && d_fill_last_q && !fill_failed;

  // Line state
  logic                  update_valid;
  logic     [L2WayW-1:0] update_way;
  l2_line_t              update_line;

  always_comb begin
    update_valid = dec_state_write;
    update_way   = dec_way;
    update_line  = dec_line;
    if (d_fill) begin
      update_valid = d_fill_install;
      update_way = d_way_q;
      update_line.pending = 1'b1;
      update_line.state = L2_CLEAN;
    end
  end

  rz_l2_tags #(
      .TagBits(TagBits)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_tags_i    (lookup_tags),
      .lookup_dirty_i   (lookup_dirty),
      .lookup_set_i     (t_set),
      .lookup_lines_o   (lookup_lines),
      .lookup_plru_o    (lookup_plru),
      .tag_row_o        (tag_row),
      .dirty_row_o      (dirty_row),
      .row_tag_write_i  (m_valid_q && m_tag_write_q),
      .row_dirty_write_i(m_valid_q && m_dirty_write_q),
      .row_dirty_read_i (m_valid_q && m_dirty_read_q),
      .row_set_i        (m_set_q),
      .row_tags_i       (m_tag_row_q),
      .row_dirty_i      (m_dirty_row_q),
      .late_dirty_row_o (late_dirty_row),
      .update_valid_i   (update_valid),
      .update_touch_i   (dec_touch),
      .update_set_i     (d_set_q),
      .update_way_i     (update_way),
      .update_line_i    (update_line)
  );

  rz_l2_mshr #(
      .NumCu(NumCu)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_q),
      .lookup_line_i      (t_line),
      .lookup_hit_o       (cam_hit),
      .lookup_index_o     (cam_index),
      .query_index_i      (d_cam_index_q),
      .query_count_o      (query_count),
      .query_err_o        (query_err),
      .alloc_cu_i         (d_req_q.cu),
      .alloc_ok_o         (alloc_ok),
      .alloc_index_o      (unused_alloc_index),
      .alloc_i            (dec_alloc),
      .alloc_line_i       (d_line),
      .alloc_way_i        (dec_way),
      .join_i             (dec_join),
      .join_index_i       (d_cam_index_q),
      .target_i           (d_req_q),
      .refuse_i           (dec_refuse && (d_req_q.lane == RZ_LANE_NORMAL)),
      .refuse_cu_i        (d_req_q.cu),
      .commit_i           (dec_commit && (d_req_q.lane == RZ_LANE_NORMAL)),
      .commit_cu_i        (d_req_q.cu),
      .replay_done_i      (dec_replay_done),
      .replay_done_index_i(d_mshr_q),
      .replay_done_slot_i (d_slot_q),
      .replay_free_o      (replay_free),
      .fill_query_index_i (fill_mshr_q),
      .fill_query_line_o  (fill_line),
      .fill_query_way_o   (fill_way),
      .fill_i             (d_fill),
      .fill_index_i       (d_mshr_q),
      .fill_last_i        (d_fill_last_q),
      .fill_err_i         (d_fill_err_q),
      .fill_failed_o      (fill_failed),
      .replay_valid_o     (replay_valid),
      .replay_target_o    (replay_target),
      .replay_index_o     (replay_index),
      .replay_slot_o      (replay_slot),
      .replay_way_o       (replay_way),
      .replay_err_o       (replay_err),
      .replay_ready_i     (t_free_next),
      .rd_valid_o         (mem_rd_valid_o),
      .rd_ready_i         (mem_rd_ready_i),
      .rd_line_o          (rd_line),
      .rd_mshr_o          (rd_mshr),
      .rd_block_i         (rd_block)
  );

  always_comb begin
    mem_rd_o = '0;
    mem_rd_o.line = rd_line;
    mem_rd_o.mshr = rd_mshr;
  end

  // Data array
  logic [LineW-1:0] read_line;

  rz_l2_data #(
      .RetireDepth(RetireDepth)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (dec_data_read),
      .fill_i        (d_fill && !d_fill_err_q),
      .fill_half_i   (d_fill_last_q),
      .set_i         (d_set_q),
      .way_i         (d_fill ? d_way_q : dec_way),
      .fill_data_i   (d_fill_data_q),
      .read_line_o   (read_line),
      .push_i        (w_valid_q),
      .push_set_i    (w_set_q),
      .push_way_i    (w_way_q),
      .push_line_i   (w_line_q),
      .retire_count_o(retire_count)
  );

  // M stage register
  tag_row_t   next_tag_row;
  dirty_row_t next_dirty_row;

  always_comb begin
    next_tag_row = tag_row;
    next_tag_row[dec_way] = d_tag;
    next_dirty_row = dirty_row;
    next_dirty_row[dec_way] = dec_new_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q       <= 1'b0;
      m_src_q         <= L2_SRC_XREQ;
      m_retry_q       <= 1'b0;
      m_set_q         <= '0;
      m_way_q         <= '0;
      m_hazard_q      <= 1'b0;
      m_tag_write_q   <= 1'b0;
      m_dirty_write_q <= 1'b0;
      m_dirty_read_q  <= 1'b0;
      m_rsp_q         <= L2_RSP_NONE;
      m_rsp_atomic_q  <= 1'b0;
      m_op_q          <= L2_OP_NONE;
      m_writes_line_q <= 1'b0;
      m_evict_q       <= 1'b0;
      m_evict_late_q  <= 1'b0;
      m_err_pulse_q   <= 1'b0;
    end else begin
      m_valid_q <= d_valid_q && !d_fill;
      m_src_q <= d_src_q;
      m_retry_q <= dec_retry;
      m_set_q <= d_set_q;
      m_way_q <= dec_way;
      m_hazard_q      <= dec_tag_write || dec_dirty_write || dec_dirty_read || dec_writes_line ||
          dec_evict;
      m_tag_write_q <= dec_tag_write;
      m_dirty_write_q <= dec_dirty_write;
      m_dirty_read_q <= dec_dirty_read;
      m_rsp_q <= dec_rsp;
      m_rsp_atomic_q <= dec_rsp_atomic;
      m_op_q <= dec_op;
      m_writes_line_q <= dec_writes_line;
      m_evict_q <= dec_evict;
      m_evict_late_q <= dec_evict_late;
      m_err_pulse_q <= dec_err_pulse;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q && !d_fill) begin
      m_req_q        <= d_req_q;
      m_tag_row_q    <= next_tag_row;
      m_dirty_row_q  <= next_dirty_row;
      m_evict_mask_q <= dec_evict_mask;
      m_evict_line_q <= dec_evict_line;
    end
  end

  // Commit report
  assign xreq_done_valid_o = m_valid_q && (m_src_q == L2_SRC_XREQ);
  assign xreq_done_cu_o = m_req_q.cu;
  assign xreq_done_lane_o = m_req_q.lane;
  assign xreq_done_retry_o = m_retry_q;

  assign err_valid_o = m_valid_q && m_err_pulse_q;
  assign err_addr_o = m_req_q.addr;
  assign err_cu_o = m_req_q.cu;

  // Responses made in M
  xrsp_t m_rsp;

  always_comb begin
    m_rsp       = '0;
    m_rsp.bank  = BankIdW'(BankIndex);
    m_rsp.id    = m_req_q.id;
    m_rsp.inval = 1'b0;
    unique case (m_rsp_q)
      L2_RSP_READ: begin
        m_rsp.kind = RZ_XRSP_READ;
        m_rsp.data = read_line;
      end
      L2_RSP_READ_ERR: begin
        m_rsp.kind = RZ_XRSP_READ;
        m_rsp.err  = 1'b1;
      end
      L2_RSP_WRITE_ACK: m_rsp.kind = RZ_XRSP_WRITE_ACK;
      L2_RSP_FENCE: m_rsp.kind = RZ_XRSP_FENCE;
      L2_RSP_ATOMIC_ERR: begin
        m_rsp.kind  = RZ_XRSP_ATOMIC;
        m_rsp.err   = 1'b1;
        m_rsp.inval = order_acquire(m_req_q.order);
      end
      default: m_rsp.kind = RZ_XRSP_READ;
    endcase
  end

  // A stage register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q       <= 1'b0;
      a_set_q         <= '0;
      a_way_q         <= '0;
      a_op_q          <= L2_OP_NONE;
      a_rsp_atomic_q  <= 1'b0;
      a_writes_line_q <= 1'b0;
      a_evict_q       <= 1'b0;
      a_evict_late_q  <= 1'b0;
    end else begin
      a_valid_q       <= m_valid_q && ((m_op_q != L2_OP_NONE) || m_evict_q);
      a_set_q         <= m_set_q;
      a_way_q         <= m_way_q;
      a_op_q          <= m_op_q;
      a_rsp_atomic_q  <= m_rsp_atomic_q;
      a_writes_line_q <= m_writes_line_q;
      a_evict_q       <= m_evict_q;
      a_evict_late_q  <= m_evict_late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      a_req_q        <= m_req_q;
      a_line_q       <= read_line;
      a_evict_mask_q <= m_evict_mask_q;
      a_evict_line_q <= m_evict_line_q;
    end
  end

  // Atomic unit and write merge
  logic [LineW-1:0] atomic_line;
  logic [WordW-1:0] atomic_old;
  logic [LineW-1:0] merged_line;
  logic [LineW-1:0] new_line;

  rz_l2_atomic u_atomic (
      .amo_i    (a_req_q.amo),
      .size64_i (a_req_q.size64),
      .offset_i (a_req_q.addr[OffsetW-1:0]),
      .operand_i(a_req_q.data[WordW-1:0]),
      .compare_i(a_req_q.data[2*WordW-1:WordW]),
      .line_i   (a_line_q),
      .line_o   (atomic_line),
      .old_o    (atomic_old)
  );

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      merged_line[b*8+:8] = a_req_q.mask[b] ? a_req_q.data[b*8+:8] : a_line_q[b*8+:8];
    end
  end

  assign new_line = (a_op_q == L2_OP_ATOMIC) ? atomic_line : merged_line;

  // Atomic responses in A; an atomic store returns no old value
  xrsp_t a_rsp;

  always_comb begin
    a_rsp       = '0;
    a_rsp.kind  = RZ_XRSP_ATOMIC;
    a_rsp.bank  = BankIdW'(BankIndex);
    a_rsp.id    = a_req_q.id;
    a_rsp.inval = order_acquire(a_req_q.order);
    if (a_req_q.amo != RZ_AMO_STORE) a_rsp.data[WordW-1:0] = atomic_old;
  end

  rz_l2_rsp_queue #(
      .NumCu (NumCu),
      .Depth (RspDepth),
      .xrsp_t(xrsp_t)
  ) u_rsp_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_q),
      .push_old_i    (a_valid_q && a_rsp_atomic_q),
      .push_old_cu_i (a_req_q.cu),
      .push_old_rsp_i(a_rsp),
      .push_new_i    (m_valid_q && (m_rsp_q != L2_RSP_NONE)),
      .push_new_cu_i (m_req_q.cu),
      .push_new_rsp_i(m_rsp),
      .xrsp_valid_o  (xrsp_valid_o),
      .xrsp_o        (xrsp_o),
      .xrsp_cu_o     (xrsp_cu_o),
      .credit_i      (xrsp_credit_normal_i),
      .count_o       (rsp_count),
      .cu_count_o    (rsp_cu_count)
  );

  assign xrsp_lane_o = RZ_LANE_NORMAL;

  // Write-backs leave from A
  logic [  WbDepth-1:0] wb_entry_valid;
  logic [LineAddrW-1:0] wb_entry_line  [WbDepth];

  rz_l2_wb_queue #(
      .Depth   (WbDepth),
      .mem_wb_t(mem_wb_t)
  ) u_wb_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .push_i       (a_valid_q && a_evict_q),
      .push_line_i  (a_evict_line_q),
      .push_data_i  (a_line_q),
      .push_strb_i  (a_evict_late_q ? late_dirty_row[a_way_q] : a_evict_mask_q),
      .wb_valid_o   (mem_wb_valid_o),
      .wb_ready_i   (mem_wb_ready_i),
      .wb_o         (mem_wb_o),
      .count_o      (wb_count),
      .entry_valid_o(wb_entry_valid),
      .entry_line_o (wb_entry_line)
  );

  // A memory read waits for any write-back of its line still in the bank.
  always_comb begin
    rd_block = (m_valid_q && m_evict_q && (m_evict_line_q == rd_line)) ||
        (a_valid_q && a_evict_q && (a_evict_line_q == rd_line));
    for (int unsigned i = 0; i < WbDepth; i++) begin
      if (wb_entry_valid[i] && (wb_entry_line[i] == rd_line)) rd_block = 1'b1;
    end
  end

  // W stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_set_q   <= '0;
      w_way_q   <= '0;
    end else begin
      w_valid_q <= a_valid_q && a_writes_line_q;
      w_set_q   <= a_set_q;
      w_way_q   <= a_way_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) w_line_q <= new_line;
  end

  // Memory drain is not used by the bank yet
  assign mem_drain_req_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{xreq_i, xrsp_credit_reserved_i, mem_drain_done_i, m_way_q,
                           a_req_q.kind, a_req_q.lane, fill_line};

`ifndef SYNTHESIS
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

  // No two live ways of a set hold one tag
  logic tags_unique;

  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned a = 0; a < L2Ways; a++) begin
      for (int unsigned b = a + 1; b < L2Ways; b++) begin
        if (((d_lines_q[a].state != L2_INVALID) || d_lines_q[a].pending) &&
            ((d_lines_q[b].state != L2_INVALID) || d_lines_q[b].pending) &&
            (tag_row[a] == tag_row[b])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  tags_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q && d_tags_read_q |-> tags_unique);
  hit_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q && d_tags_read_q |-> $onehot0(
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_evict_q |-> 32'(wb_count) < WbDepth);
  retire_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retire_count) <= RetireDepth);
  rsp_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rsp_count) <= RspDepth);
  alloc_way_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_alloc || dec_tag_write |-> !d_lines_q[dec_way].pending);
  replay_hits_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q && (d_src_q == L2_SRC_REPLAY) && !d_err_q |->
      d_lines_q[d_way_q].pending && l2_state_full(
      d_lines_q[d_way_q].state
  ));
`endif

endmodule
