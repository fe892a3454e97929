// Tag stage of the L2 bank and the D-stage register it loads. It picks an
// MSHR replay, then a walk-engine access, then the head of the input buffer,
// decodes the access and decides whether it reads the tag and dirty rows,
// takes them from the access ahead of it, waits, or goes on marked for retry.
// Line state, PLRU and the MSHR match are copied into D with the D-stage
// access's own update applied. Fill beats pass beside the pipeline in two
// registers on their way to the fill line.
module rz_l2_tag_stage
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned BankBits = 3,
    parameter int unsigned RspDepth = 8,
    parameter int unsigned RspCuLimit = 4,
    parameter int unsigned RetireDepth = 8,
    parameter type mem_fill_t = rz_mem_fill_t,
    localparam int unsigned RspCountW = $clog2(RspDepth + 1),
    localparam int unsigned RetireCountW = $clog2(RetireDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Crossbar flit at the head of the input buffer
    input  logic    xreq_valid_i,
    input  l2_req_t xreq_i,
    output logic    xreq_take_o,

    // MSHR replays
    input  logic                  replay_valid_i,
    input  l2_req_t               replay_target_i,
    input  logic    [MshrIdW-1:0] replay_index_i,
    input  logic    [L2SlotW-1:0] replay_slot_i,
    input  logic    [ L2WayW-1:0] replay_way_i,
    input  logic                  replay_err_i,
    input  logic                  replay_install_i,
    input  logic                  replay_merge_i,
    output logic                  replay_ready_o,

    // Walk engine
    input  logic                 walk_valid_i,
    input  l2_src_e              walk_src_i,
    input  l2_req_t              walk_req_i,
    input  logic    [L2WayW-1:0] walk_way_i,
    output logic                 walk_ready_o,

    // Fill beats
    input  logic                    fill_valid_i,
    input  mem_fill_t               fill_i,
    output logic                    fill_query_o,
    output logic      [MshrIdW-1:0] fill_mshr_o,
    output logic                    beat_valid_o,
    output logic      [MshrIdW-1:0] beat_mshr_o,
    output logic                    beat_last_o,
    output logic                    beat_err_o,
    output logic      [  BeatW-1:0] beat_data_o,

    // Lookups, and what the D-stage access changes this cycle
    input l2_line_t [ L2Ways-1:0] lookup_lines_i,
    input logic     [L2PlruW-1:0] lookup_plru_i,
    input logic                   cam_hit_i,
    input logic     [MshrIdW-1:0] cam_index_i,
    input logic                   update_valid_i,
    input logic     [ L2WayW-1:0] update_way_i,
    input l2_line_t               update_line_i,
    input logic                   update_touch_i,
    input logic     [L2PlruW-1:0] update_plru_i,
    input logic                   alloc_i,
    input logic     [MshrIdW-1:0] alloc_index_i,
    input logic                   replay_free_i,

    // Accesses further down the pipeline
    input logic                    m_valid_i,
    input logic [      L2SubW-1:0] m_sub_i,
    input logic                    m_tag_write_i,
    input logic                    m_dirty_access_i,
    input logic                    m_writer_i,
    input logic                    m_rsp_i,
    input logic [       CuIdW-1:0] m_cu_i,
    input logic                    a_rsp_i,
    input logic [       CuIdW-1:0] a_cu_i,
    input logic                    a_writer_i,
    input logic                    w_valid_i,
    input logic [   RspCountW-1:0] rsp_count_i,
    input logic [   RspCountW-1:0] rsp_cu_count_i  [NumCu],
    input logic [RetireCountW-1:0] retire_count_i,

    // Parked response offered by the detector
    input  logic             park_rsp_i,
    input  logic [CuIdW-1:0] park_cu_i,
    output logic             park_room_o,

    // Access in T as the detector sees it
    output logic    det_advance_o,
    output l2_req_t t_req_o,

    // Fill line read of an install leaving T
    output logic               install_read_o,
    output logic [MshrIdW-1:0] install_index_o,

    // Lookups in T
    output logic [LineAddrW-1:0] t_line_o,
    output logic [   L2SetW-1:0] t_set_o,
    output logic                 lookup_tags_o,
    output logic                 lookup_dirty_o,

    // D stage register
    output logic                   d_valid_o,
    output l2_src_e                d_src_o,
    output logic                   d_retry_o,
    output l2_req_t                d_req_o,
    output l2_req_t                d_decide_req_o,
    output logic     [ L2SetW-1:0] d_set_o,
    output logic                   d_uses_set_o,
    output logic                   d_legal_o,
    output logic                   d_tags_valid_o,
    output logic                   d_dirty_valid_o,
    output logic                   d_tags_bypass_o,
    output logic                   d_dirty_bypass_o,
    output logic                   d_cam_hit_o,
    output logic     [MshrIdW-1:0] d_cam_index_o,
    output l2_line_t [ L2Ways-1:0] d_lines_o,
    output logic     [L2PlruW-1:0] d_plru_o,
    output logic     [MshrIdW-1:0] d_mshr_o,
    output logic     [L2SlotW-1:0] d_slot_o,
    output logic     [ L2WayW-1:0] d_way_o,
    output logic                   d_err_o,
    output logic                   d_install_o,
    output logic                   d_data_read_o,
    output logic                   d_merged_o
);

  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;

  // Fill beats. The first register queries the MSHR and the saved line, and
  // the second writes the merged beat into the fill line.
  logic               fill_valid_q;
  logic [MshrIdW-1:0] fill_mshr_q;
  logic               fill_last_q;
  logic               fill_err_q;
  logic [  BeatW-1:0] fill_data_q;
  logic               beat_valid_q;
  logic [MshrIdW-1:0] beat_mshr_q;
  logic               beat_last_q;
  logic               beat_err_q;
  logic [  BeatW-1:0] beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_mshr_q  <= '0;
      fill_last_q  <= 1'b0;
      fill_err_q   <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_mshr_q  <= '0;
      beat_last_q  <= 1'b0;
      beat_err_q   <= 1'b0;
    end else begin
      fill_valid_q <= enable_i && fill_valid_i;
      fill_mshr_q  <= fill_i.mshr;
      fill_last_q  <= fill_i.last;
      fill_err_q   <= fill_i.err;
      beat_valid_q <= fill_valid_q;
      beat_mshr_q  <= fill_mshr_q;
      beat_last_q  <= fill_last_q;
      beat_err_q   <= fill_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_data_q <= fill_i.data;
    if (fill_valid_q) beat_data_q <= fill_data_q;
  end

  assign fill_query_o = fill_valid_q;
  assign fill_mshr_o  = fill_mshr_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_mshr_o  = beat_mshr_q;
  assign beat_last_o  = beat_last_q;
  assign beat_err_o   = beat_err_q;
  assign beat_data_o  = beat_data_q;

  // D stage register, declared ahead of the hazard logic that reads it
  logic                   d_valid_q;
  l2_src_e                d_src_q;
  logic                   d_retry_q;
  l2_req_t                d_req_q;
  rz_xreq_kind_e          d_decide_kind_q;
  logic     [    AddrW-1:0] d_decide_addr_q;
  logic     [LineBytes-1:0] d_decide_mask_q;
  rz_amo_e                d_decide_amo_q;
  logic                   d_decide_size64_q;
  rz_order_e              d_decide_order_q;
  rz_scope_e              d_decide_scope_q;
  logic     [ L2SetW-1:0] d_set_q;
  logic                   d_uses_set_q;
  logic                   d_writer_q;
  logic                   d_may_rsp_q;
  logic                   d_tags_valid_q;
  logic                   d_dirty_valid_q;
  logic                   d_tags_bypass_q;
  logic                   d_dirty_bypass_q;
  logic                   d_legal_q;
  logic                   d_cam_hit_q;
  logic     [MshrIdW-1:0] d_cam_index_q;
  l2_line_t [ L2Ways-1:0] d_lines_q;
  logic     [L2PlruW-1:0] d_plru_q;
  logic     [MshrIdW-1:0] d_mshr_q;
  logic     [L2SlotW-1:0] d_slot_q;
  logic     [ L2WayW-1:0] d_way_q;
  logic                   d_err_q;
  logic                   d_install_q;
  logic                   d_install_merge_q;
  logic                   d_data_read_q;

  // Tag stage register
  logic                   t_valid_q;
  l2_src_e                t_src_q;
  l2_req_t                t_req_q;
  logic     [MshrIdW-1:0] t_mshr_q;
  logic     [L2SlotW-1:0] t_slot_q;
  logic     [ L2WayW-1:0] t_way_q;
  logic                   t_err_q;
  logic                   t_install_q;
  logic                   t_install_merge_q;
  logic                   t_advance;
  logic                   t_free_next;
  logic                   xreq_load;

  assign t_free_next = !t_valid_q || t_advance;
  assign replay_ready_o = t_free_next;
  assign walk_ready_o = t_free_next && !replay_valid_i;
  assign xreq_take_o = enable_i && t_free_next && !replay_valid_i && !walk_valid_i;
  assign xreq_load = xreq_take_o && xreq_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_src_q <= L2_SRC_XREQ;
      t_mshr_q <= '0;
      t_slot_q <= '0;
      t_way_q <= '0;
      t_err_q <= 1'b0;
      t_install_q <= 1'b0;
      t_install_merge_q <= 1'b0;
    end else if (t_free_next) begin
      t_valid_q <= replay_valid_i || walk_valid_i || xreq_load;
      t_src_q <= replay_valid_i ? L2_SRC_REPLAY : (walk_valid_i ? walk_src_i : L2_SRC_XREQ);
      t_mshr_q <= replay_index_i;
      t_slot_q <= replay_slot_i;
      t_way_q <= replay_valid_i ? replay_way_i : walk_way_i;
      t_err_q <= replay_valid_i && replay_err_i;
      t_install_q <= replay_valid_i && replay_install_i;
      t_install_merge_q <= replay_merge_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_free_next) begin
      t_req_q <= replay_valid_i ? replay_target_i : (walk_valid_i ? walk_req_i : xreq_i);
    end
  end

  // Decode
  logic [LineAddrW-1:0] t_line;
  logic [   L2SetW-1:0] t_set;
  logic                 t_legal;
  logic                 t_read;
  logic                 t_uses_set;
  logic                 t_needs_dirty;
  logic                 t_writer;
  logic                 t_may_rsp;
  logic                 t_visit;
  logic                 t_access;
  logic [      CuW-1:0] t_cu;

  assign t_line = t_req_q.addr[AddrW-1:OffsetW];
  assign t_set = t_line[BankBits+:L2SetW];
  assign t_cu = t_req_q.cu[CuW-1:0];
  assign t_legal = l2_amo_legal(t_req_q.amo, t_req_q.size64, t_req_q.addr[2:0]);
  // A walk visit reads the rows and line of its way. A finish only answers.
  assign t_visit = (t_src_q == L2_SRC_WALK);
  assign t_access = (t_src_q != L2_SRC_WALK) && (t_src_q != L2_SRC_FINISH);
  assign t_read = t_access && (t_req_q.kind == RZ_XREQ_READ);
  assign t_uses_set = t_visit || t_read || (t_access && (t_req_q.kind == RZ_XREQ_WRITE)) ||
      (t_access && (t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal);
  assign t_needs_dirty = t_visit || (t_access && (t_req_q.kind == RZ_XREQ_WRITE)) ||
      (t_access && (t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal);
  assign t_writer = t_access && ((t_req_q.kind == RZ_XREQ_WRITE) ||
      ((t_req_q.kind == RZ_XREQ_ATOMIC) && t_legal && (t_req_q.amo != RZ_AMO_LOAD)));
  assign t_may_rsp = !t_visit && (t_req_q.kind != RZ_XREQ_DRAIN_DONE);

  // Response queue occupancy
  logic [RspCountW-1:0] rsp_inflight;
  logic [RspCountW-1:0] rsp_cu_inflight;
  logic [RspCountW-1:0] park_cu_inflight;
  logic                 pool_short;
  logic                 cu_short;
  logic [      CuW-1:0] park_cu;

  assign park_cu = park_cu_i[CuW-1:0];

  always_comb begin
    rsp_inflight = RspCountW'(d_valid_q && d_may_rsp_q) + RspCountW'(m_rsp_i) + RspCountW'(a_rsp_i);
    rsp_cu_inflight = RspCountW'(d_valid_q && d_may_rsp_q && (d_req_q.cu == t_req_q.cu)) +
        RspCountW'(m_rsp_i && (m_cu_i == t_req_q.cu)) + RspCountW'(a_rsp_i && (a_cu_i == t_req_q.cu));
    park_cu_inflight = RspCountW'(d_valid_q && d_may_rsp_q && (d_req_q.cu == park_cu_i)) +
        RspCountW'(m_rsp_i && (m_cu_i == park_cu_i)) + RspCountW'(a_rsp_i && (a_cu_i == park_cu_i));
  end

  // A parked response on offer holds a slot against the access in T, so the
  // queue has room for it and for every access already past T.
  assign pool_short = t_may_rsp &&
      ((32'(rsp_count_i) + 32'(rsp_inflight) + 32'(park_rsp_i)) >= RspDepth);
  assign cu_short = t_may_rsp && ((32'(rsp_cu_count_i[t_cu]) + 32'(rsp_cu_inflight) +
      32'(park_rsp_i && (park_cu_i == t_req_q.cu))) >= RspCuLimit);
  assign park_room_o = ((32'(rsp_count_i) + 32'(rsp_inflight)) < RspDepth) &&
      ((32'(rsp_cu_count_i[park_cu]) + 32'(park_cu_inflight)) < RspCuLimit);

  // Row source
  logic tags_bypass;
  logic dirty_bypass;

  // The access in D moves to M next cycle with the rows it leaves behind, so
  // a same-set access takes those instead of reading rows that are stale.
  assign tags_bypass  = d_valid_q && d_tags_valid_q && (d_set_q == t_set);
  assign dirty_bypass = d_valid_q && d_dirty_valid_q && (d_set_q == t_set);

  // Hazards
  logic       t_retry;
  logic       hazard_tag_port;
  logic       hazard_dirty_port;
  logic       hazard_read;
  logic       hazard_retire;
  logic       t_hold;
  logic [2:0] writers_inflight;

  assign writers_inflight = 3'(d_valid_q && d_writer_q) + 3'(m_writer_i) + 3'(a_writer_i) +
      3'(w_valid_i);

  // An M-stage row write or late read holds the row port of its sub-bank.
  assign hazard_tag_port = t_uses_set && !tags_bypass && m_valid_i && m_tag_write_i &&
      (m_sub_i == t_set[L2SubW-1:0]);
  assign hazard_dirty_port = t_needs_dirty && !dirty_bypass && m_valid_i && m_dirty_access_i &&
      (m_sub_i == t_set[L2SubW-1:0]);

  // A read right behind a same-set writer waits one cycle, so its line is
  // forwarded from W and never from the atomic unit in the same cycle.
  assign hazard_read = t_read && d_valid_q && d_writer_q && (d_set_q == t_set);
  assign hazard_retire = t_writer && ((32'(retire_count_i) + 32'(writers_inflight)) >= RetireDepth);

  assign t_retry = (t_src_q == L2_SRC_XREQ) && (pool_short || cu_short);
  assign t_hold = ((t_src_q != L2_SRC_XREQ) && (pool_short || cu_short)) ||
      (!t_retry && (hazard_tag_port || hazard_dirty_port || hazard_read || hazard_retire));
  assign t_advance = t_valid_q && !t_hold;

  // Line state, PLRU and MSHR match as the D-stage access leaves them. An
  // MSHR allocated in D this cycle is not in the CAM yet, and one freed by the
  // last replay is still there.
  l2_line_t [ L2Ways-1:0] t_lines;
  logic     [L2PlruW-1:0] t_plru;
  logic                   cam_alloc_here;
  logic                   cam_freed;

  always_comb begin
    t_lines = lookup_lines_i;
    t_plru  = lookup_plru_i;
    if (update_valid_i && (d_set_q == t_set)) t_lines[update_way_i] = update_line_i;
    if (update_touch_i && (d_set_q == t_set)) t_plru = update_plru_i;
  end

  logic t_cam_hit;

  assign cam_alloc_here = alloc_i && (d_req_q.addr[AddrW-1:OffsetW] == t_line);
  assign cam_freed = replay_free_i && (d_mshr_q == cam_index_i);
  assign t_cam_hit = (t_src_q == L2_SRC_XREQ) && ((cam_hit_i && !cam_freed) || cam_alloc_here);

  // D stage register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q         <= 1'b0;
      d_src_q           <= L2_SRC_XREQ;
      d_retry_q         <= 1'b0;
      d_set_q           <= '0;
      d_uses_set_q      <= 1'b0;
      d_writer_q        <= 1'b0;
      d_may_rsp_q       <= 1'b0;
      d_tags_valid_q    <= 1'b0;
      d_dirty_valid_q   <= 1'b0;
      d_tags_bypass_q   <= 1'b0;
      d_dirty_bypass_q  <= 1'b0;
      d_legal_q         <= 1'b0;
      d_cam_hit_q       <= 1'b0;
      d_cam_index_q     <= '0;
      d_lines_q         <= '0;
      d_plru_q          <= '0;
      d_mshr_q          <= '0;
      d_slot_q          <= '0;
      d_way_q           <= '0;
      d_err_q           <= 1'b0;
      d_install_q       <= 1'b0;
      d_install_merge_q <= 1'b0;
      d_data_read_q     <= 1'b0;
    end else begin
      d_valid_q <= t_advance;
      d_src_q <= t_src_q;
      d_retry_q <= t_retry;
      d_set_q <= t_set;
      d_uses_set_q <= t_uses_set && !t_retry;
      d_writer_q <= t_writer && !t_retry;
      d_may_rsp_q <= t_may_rsp && !t_retry;
      d_tags_valid_q <= t_uses_set && !t_retry;
      d_dirty_valid_q <= t_uses_set && !t_retry && (t_needs_dirty || dirty_bypass);
      d_tags_bypass_q <= tags_bypass;
      d_dirty_bypass_q <= dirty_bypass;
      d_legal_q <= t_legal;
      d_cam_hit_q <= t_cam_hit;
      d_cam_index_q <= cam_alloc_here ? alloc_index_i : cam_index_i;
      d_lines_q <= t_lines;
      d_plru_q <= t_plru;
      d_mshr_q <= t_mshr_q;
      d_slot_q <= t_slot_q;
      d_way_q <= t_way_q;
      d_err_q <= t_err_q;
      d_install_q <= t_advance && t_install_q;
      d_install_merge_q <= t_install_merge_q;
      // Data array read in D, made here so that its sub-bank select and the
      // retire buffer's pick start at one flop of their own
      d_data_read_q <= t_advance && t_uses_set && !t_retry && !t_cam_hit && !t_install_q;
    end
  end

  // The decision in D has a copy of the fields it reads, so that the tag
  // compare does not wait for the buffer tree of d_req_q, whose address
  // reaches every MSHR. Yosys merges equal flops, so both registers are kept.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (t_advance) d_req_q <= t_req_q;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (t_advance) begin
      d_decide_kind_q   <= t_req_q.kind;
      d_decide_addr_q   <= t_req_q.addr;
      d_decide_mask_q   <= t_req_q.mask;
      d_decide_amo_q    <= t_req_q.amo;
      d_decide_size64_q <= t_req_q.size64;
      d_decide_order_q  <= t_req_q.order;
      d_decide_scope_q  <= t_req_q.scope;
    end
  end

  // The fields the decision does not read are tied off
  always_comb begin
    d_decide_req_o        = '0;
    d_decide_req_o.kind   = d_decide_kind_q;
    d_decide_req_o.addr   = d_decide_addr_q;
    d_decide_req_o.mask   = d_decide_mask_q;
    d_decide_req_o.amo    = d_decide_amo_q;
    d_decide_req_o.size64 = d_decide_size64_q;
    d_decide_req_o.order  = d_decide_order_q;
    d_decide_req_o.scope  = d_decide_scope_q;
  end

  // The fill line is read once, as the install leaves T
  assign install_read_o = t_advance && t_install_q;
  assign install_index_o = t_mshr_q;

  // Walk visits never reach the detector. A walk finish does when
  // it answers a system-scope fence, which waits for drains after its walk.
  assign det_advance_o = t_advance && ((t_src_q == L2_SRC_XREQ) || (t_src_q == L2_SRC_REPLAY) ||
      ((t_src_q == L2_SRC_FINISH) && (t_req_q.kind == RZ_XREQ_FENCE)));
  assign t_req_o = t_req_q;

  // Outputs
  assign t_line_o = t_line;
  assign t_set_o = t_set;
  assign lookup_tags_o = t_valid_q && t_uses_set && !t_retry && !tags_bypass && !hazard_tag_port;
  assign lookup_dirty_o = t_valid_q && t_needs_dirty && !t_retry && !dirty_bypass &&
      !hazard_dirty_port;

  assign d_valid_o = d_valid_q;
  assign d_src_o = d_src_q;
  assign d_retry_o = d_retry_q;
  assign d_req_o = d_req_q;
  assign d_set_o = d_set_q;
  assign d_uses_set_o = d_uses_set_q;
  assign d_legal_o = d_legal_q;
  assign d_tags_valid_o = d_tags_valid_q;
  assign d_dirty_valid_o = d_dirty_valid_q;
  assign d_tags_bypass_o = d_tags_bypass_q;
  assign d_dirty_bypass_o = d_dirty_bypass_q;
  assign d_cam_hit_o = d_cam_hit_q;
  assign d_cam_index_o = d_cam_index_q;
  assign d_lines_o = d_lines_q;
  assign d_plru_o = d_plru_q;
  assign d_mshr_o = d_mshr_q;
  assign d_slot_o = d_slot_q;
  assign d_way_o = d_way_q;
  assign d_err_o = d_err_q;
  assign d_install_o = d_install_q;
  assign d_data_read_o = d_data_read_q;
  assign d_merged_o = d_install_merge_q;

`ifndef SYNTHESIS
  replay_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xreq_load |-> !replay_valid_i);
  walk_before_xreq_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xreq_load |-> !walk_valid_i);
  walk_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_i |-> (walk_src_i == L2_SRC_WALK) || (walk_src_i == L2_SRC_FINISH));
  replay_never_retries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t_valid_q && (t_src_q == L2_SRC_REPLAY) |-> !t_retry);
  advance_has_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t_advance && t_uses_set && !t_retry |-> tags_bypass || lookup_tags_o);
  install_is_first_replay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t_valid_q && t_install_q |-> (t_src_q == L2_SRC_REPLAY) && (t_slot_q == '0) && !t_err_q);
  advance_has_dirty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t_advance && t_needs_dirty && !t_retry |-> dirty_bypass || lookup_dirty_o);
`endif

endmodule
