// Scope-mismatch detector slice of one L2 bank. Per 8-byte sync word and
// 4-byte half it keeps the CUs with an undrained wg release (pending), the
// writers of the current release sequence and the CUs invalidated since.
// The set is read in T beside the L2 tags, decided in D and written in M, and
// the accesses behind see the write through bypasses instead of a stall. An
// acquire that finds another CU pending orders its drain and parks the
// response until that drain is done.
module rz_scope_detector
  import rz_pkg::*;
  import rz_det_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned SlotCount = Cfg.num_cu * Cfg.sync_slots,
    localparam int unsigned SlotW = rz_clog2(SlotCount)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,

    // T stage, the access beside the L2 tag read
    input logic                      t_advance_i,  // moves to D at this edge
    input rz_xreq_kind_e             t_kind_i,
    input logic          [CuIdW-1:0] t_cu_i,
    // The bank bits are fixed within a slice and an atomic is 4-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [AddrW-1:0] t_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      t_size64_i,
    input rz_amo_e                   t_amo_i,
    input rz_order_e                 t_order_i,
    input rz_scope_e                 t_scope_i,

    // D stage
    input  logic              d_perform_i,  // D access performs or commits
    input  logic [TxnIdW-1:0] d_id_i,       // its transaction id
    output logic              d_park_o,     // its response waits in the buffer
    output logic [ SlotW-1:0] d_slot_o,     // buffer entry of that response
    output logic              d_inval_o,    // invalidate flag of its response

    // Old value of a parked atomic, from A
    input logic             park_valid_i,
    input logic [SlotW-1:0] park_slot_i,
    input logic [WordW-1:0] park_data_i,

    // Parked responses leaving, normal response lane
    output logic              rsp_valid_o,
    input  logic              rsp_ready_i,
    output logic  [CuIdW-1:0] rsp_cu_o,
    output xrsp_t             rsp_o,

    // Drain commands, reserved response lane
    output logic [NumCu-1:0] cmd_valid_o,
    input  logic [NumCu-1:0] cmd_ready_i,

    // Event pulses
    output logic event_promotion_o,
    output logic event_drain_cmd_o,
    output logic event_evict_o,
    output logic event_evict_pending_o
);

  localparam int unsigned Entries = Cfg.det_entries / Cfg.num_banks;
  localparam int unsigned Sets = Entries / DetWays;
  localparam int unsigned SetW = rz_clog2(Sets);
  localparam int unsigned BankBits = (Cfg.num_banks > 1) ? $clog2(Cfg.num_banks) : 0;
  localparam int unsigned SliceLineW = LineAddrW - BankBits;
  localparam int unsigned WordInLineW = OffsetW - 3;
  localparam int unsigned DetTagW = SliceLineW - SetW + WordInLineW;
  localparam int unsigned CuW = rz_clog2(NumCu);

  if (Sets < 2 || (Sets & (Sets - 1)) != 0 || Entries != Sets * DetWays) begin : g_bad_size
    $error("rz_scope_detector: det_entries / num_banks must be 8 or more and a power of two");
  end

  typedef logic [NumCu-1:0] cu_mask_t;

  typedef struct packed {
    logic valid;
    cu_mask_t [DetHalves-1:0] pending;
    cu_mask_t [DetHalves-1:0] writer;
    cu_mask_t [DetHalves-1:0] seen;
  } entry_t;

  typedef struct packed {
    entry_t [DetWays-1:0] way;
    logic [DetLruW-1:0]   lru;
  } set_t;

  // Word-in-line bit i is folded into set bit i mod SetW, so the flags of one
  // line spread over the sets
  function automatic logic [SetW-1:0] set_of(logic [SetW-1:0] line_low,
                                             logic [WordInLineW-1:0] word);
    logic [SetW-1:0] set;
    set = line_low;
    for (int unsigned b = 0; b < WordInLineW; b++) set[b%SetW] ^= word[b];
    return set;
  endfunction

  function automatic logic is_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic logic is_release(rz_order_e order);
    return (order == RZ_ORD_RELEASE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  // Table
  set_t                     table_q         [Sets];
  logic     [  DetTagW-1:0] tag_q           [Sets] [DetWays];

  // D register
  logic                     d_valid_q;
  det_op_e                  d_op_q;
  logic     [    CuIdW-1:0] d_cu_q;
  logic                     d_acquire_q;
  logic                     d_release_q;
  logic                     d_wg_q;
  det_aop_e                 d_aop_q;
  logic     [DetHalves-1:0] d_halves_q;
  logic     [     SetW-1:0] d_set_q;
  logic     [  DetTagW-1:0] d_tag_q;
  logic     [  DetWays-1:0] d_hit_q;
  logic                     d_key_q;
  set_t                     d_copy_q;

  // Per-CU drain state
  cu_mask_t                 cmd_out_q;
  cu_mask_t                 cmd_unsent_q;
  cu_mask_t                 fresh_q;
  cu_mask_t                 evict_current_q;
  cu_mask_t                 evict_fresh_q;

  // M register: the table update of the access that was in D
  logic                     m_valid_q;
  logic                     m_perform_q;
  logic                     m_touch_q;
  logic                     m_alloc_q;
  logic                     m_writes_q;
  logic     [    CuIdW-1:0] m_cu_q;
  logic     [DetHalves-1:0] m_halves_q;
  logic     [     SetW-1:0] m_set_q;
  logic     [  DetWayW-1:0] m_way_q;
  logic     [  DetTagW-1:0] m_tag_q;
  entry_t                   m_entry_q;
  logic     [  DetLruW-1:0] m_lru_q;
  cu_mask_t                 m_clear_q;

  // Seen bit of the parked response that left last cycle
  logic                     seen_valid_q;
  logic     [    CuIdW-1:0] seen_cu_q;
  logic     [     SetW-1:0] seen_set_q;
  logic     [  DetWayW-1:0] seen_way_q;
  logic     [DetHalves-1:0] seen_halves_q;

  // Table writes of this cycle
  logic                     m_commit;
  logic                     m_write;
  logic                     m_alloc_commit;
  cu_mask_t                 clear_mask;
  logic     [DetHalves-1:0] seen_halves;

  assign m_commit = m_valid_q && m_perform_q;
  assign m_write = m_commit && m_touch_q;
  assign m_alloc_commit = m_commit && m_alloc_q;
  assign clear_mask = m_commit ? m_clear_q : '0;

  // The buffer cancels a seen bit for the writes it has seen, but not for the
  // access in D in the cycle the response left. That access is in M now, so
  // its cancel is applied here.
  always_comb begin
    seen_halves = seen_halves_q;
    if (m_commit && (seen_set_q == m_set_q) && (seen_way_q == m_way_q)) begin
      if (m_alloc_q) seen_halves = '0;
      if (m_touch_q && m_writes_q && (seen_cu_q != m_cu_q)) seen_halves = seen_halves & ~m_halves_q;
    end
  end

  // Everything that writes a set this cycle, applied to one set's contents.
  // Every input is a register, so d_perform_i reaches the table a cycle late.
  function automatic set_t set_next(set_t current, logic [SetW-1:0] set);
    set_t next;
    next = current;
    if (m_write && (m_set_q == set)) begin
      next.way[m_way_q] = m_entry_q;
      next.lru = m_lru_q;
    end
    for (int unsigned w = 0; w < DetWays; w++) begin
      for (int unsigned h = 0; h < DetHalves; h++) begin
        next.way[w].pending[h] = next.way[w].pending[h] & ~clear_mask;
        if (seen_valid_q && (seen_set_q == set) && (seen_way_q == DetWayW'(w)) && seen_halves[h]) begin
          next.way[w].seen[h] = next.way[w].seen[h] | (cu_mask_t'(1) << seen_cu_q);
        end
      end
    end
    return next;
  endfunction

  set_t table_next[Sets];

  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) table_next[s] = set_next(table_q[s], SetW'(s));
  end

  // T stage: set read with the M-stage write of this cycle
  logic [       SetW-1:0] t_set;
  logic [    DetTagW-1:0] t_tag;
  logic                   t_acquire_fence;
  logic                   t_op;
  logic [    DetWays-1:0] t_hit;
  logic [    DetWays-1:0] t_stored_hit;
  logic                   t_d_key;
  set_t                   t_copy;

  logic [ SliceLineW-1:0] t_line;
  logic [WordInLineW-1:0] t_word;

  assign t_line = t_addr_i[AddrW-1:OffsetW+BankBits];
  assign t_word = t_addr_i[OffsetW-1:3];
  assign t_set = set_of(t_line[SetW-1:0], t_word);
  assign t_tag = {t_line[SliceLineW-1:SetW], t_word};
  assign t_acquire_fence = (t_kind_i == RZ_XREQ_FENCE) && is_acquire(t_order_i);
  assign t_op = (t_kind_i == RZ_XREQ_ATOMIC) || (t_kind_i == RZ_XREQ_DRAIN_DONE) || t_acquire_fence;
  assign t_copy = table_next[t_set];

  // An allocation in M has not written its tag yet. The key of the access in
  // D is compared too, for the D stage to use once that access is in M.
  assign t_d_key = (d_tag_q == t_tag);

  always_comb begin
    for (int unsigned w = 0; w < DetWays; w++) begin
      t_stored_hit[w] = table_q[t_set].way[w].valid && (tag_q[t_set][w] == t_tag);
      if (m_alloc_commit && (m_set_q == t_set) && (m_way_q == DetWayW'(w))) begin
        t_hit[w] = (m_tag_q == t_tag);
      end else begin
        t_hit[w] = t_stored_hit[w];
      end
    end
  end

  // D register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_op_q      <= DET_OP_ATOMIC;
      d_cu_q      <= '0;
      d_acquire_q <= 1'b0;
      d_release_q <= 1'b0;
      d_wg_q      <= 1'b0;
      d_aop_q     <= DET_AOP_LOAD;
      d_halves_q  <= '0;
      d_set_q     <= '0;
      d_tag_q     <= '0;
      d_hit_q     <= '0;
      d_key_q     <= 1'b0;
      d_copy_q    <= '0;
    end else begin
      d_valid_q <= t_advance_i && t_op;
      if (t_advance_i && t_op) begin
        unique case (t_kind_i)
          RZ_XREQ_FENCE: d_op_q <= DET_OP_FENCE;
          RZ_XREQ_DRAIN_DONE: d_op_q <= DET_OP_DONE;
          default: d_op_q <= DET_OP_ATOMIC;
        endcase
        unique case (t_amo_i)
          RZ_AMO_LOAD: d_aop_q <= DET_AOP_LOAD;
          RZ_AMO_STORE: d_aop_q <= DET_AOP_STORE;
          default: d_aop_q <= DET_AOP_RMW;
        endcase
        d_cu_q      <= t_cu_i;
        d_acquire_q <= is_acquire(t_order_i);
        d_release_q <= is_release(t_order_i);
        d_wg_q      <= (t_scope_i == RZ_SCOPE_WG);
        d_halves_q  <= t_size64_i ? 2'b11 : {t_addr_i[2], !t_addr_i[2]};
        d_set_q     <= t_set;
        d_tag_q     <= t_tag;
        d_hit_q     <= t_hit;
        d_key_q     <= t_d_key;
        d_copy_q    <= t_copy;
      end
    end
  end

  // D stage: the set and hit as the M-stage write leaves them
  set_t                 d_view;
  logic [DetWays-1:0]   d_hit;

  assign d_view = set_next(d_copy_q, d_set_q);

  always_comb begin
    for (int unsigned w = 0; w < DetWays; w++) begin
      if (m_alloc_commit && (m_set_q == d_set_q) && (m_way_q == DetWayW'(w))) begin
        d_hit[w] = d_key_q;
      end else begin
        d_hit[w] = d_hit_q[w];
      end
    end
  end

  // Hit way or victim
  cu_mask_t               x_mask;
  logic                   d_atomic;
  logic                   d_fence;
  logic                   d_done;
  logic                   hit;
  logic     [DetWayW-1:0] hit_way;
  logic     [DetWays-1:0] free_ways;
  logic     [DetWays-1:0] quiet_ways;
  logic                   alloc;
  logic                   touch;
  logic     [DetWayW-1:0] d_victim;
  logic     [DetWayW-1:0] way;
  entry_t                 old_entry;
  entry_t                 new_entry;
  cu_mask_t               evict_pending;

  assign x_mask = cu_mask_t'(1) << d_cu_q;
  assign d_atomic = (d_op_q == DET_OP_ATOMIC);
  assign d_fence = (d_op_q == DET_OP_FENCE);
  assign d_done = (d_op_q == DET_OP_DONE);
  assign hit = (d_hit != '0);

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < DetWays; w++) begin
      if (d_hit[w]) hit_way = DetWayW'(w);
      free_ways[w]  = !d_view.way[w].valid;
      quiet_ways[w] = ((d_view.way[w].pending[0] | d_view.way[w].pending[1]) == '0);
    end
  end

  // Invalid way, else the least recently used way with no pending CU, else
  // the least recently used way
  always_comb begin
    d_victim = '0;
    if (free_ways != '0) begin
      for (int unsigned w = DetWays; w > 0; w--) begin
        if (free_ways[w-1]) d_victim = DetWayW'(w - 1);
      end
    end else if (quiet_ways != '0) begin
      d_victim = det_lru_pick(d_view.lru, quiet_ways);
    end else begin
      d_victim = det_lru_pick(d_view.lru, '1);
    end
  end

  assign alloc = d_atomic && d_release_q && !hit;
  assign touch = d_atomic && (hit || alloc);
  assign way = hit ? hit_way : d_victim;
  assign old_entry = d_view.way[way];

  // The hit way comes one-hot from T, so it reads its entry without a mux
  entry_t hit_entry;

  always_comb begin
    hit_entry = '0;
    for (int unsigned w = 0; w < DetWays; w++) begin
      if (d_hit[w]) hit_entry = hit_entry | d_view.way[w];
    end
  end

  // A victim with pending CUs is the least recently used way of a set whose
  // ways are all valid and pending. We take it so instead of through the
  // victim choice, because the drain and park logic hangs off this mask.
  cu_mask_t               lru_pending;
  logic     [DetWayW-1:0] lru_way;

  assign lru_way = det_lru_pick(d_view.lru, '1);
  assign lru_pending = d_view.way[lru_way].pending[0] | d_view.way[lru_way].pending[1];
  assign evict_pending = (alloc && (free_ways == '0) && (quiet_ways == '0)) ? lru_pending : '0;

  // Invalidate flag, taken from the writer and seen bits as the access read
  // them. For an RMW or a load this is the writer mask after the access's own
  // update. For an acquiring store it keeps the value it returns covered.
  logic clean_read;

  always_comb begin
    clean_read = hit;
    for (int unsigned h = 0; h < DetHalves; h++) begin
      if (d_halves_q[h] && ((hit_entry.writer[h] & ~x_mask) != '0) && !hit_entry.seen[h][d_cu_q[CuW-1:0]]) begin
        clean_read = 1'b0;
      end
    end
  end

  // CUs pending on the accessed halves, or anywhere in the slice for a fence
  cu_mask_t hit_pending;
  cu_mask_t slice_pending;
  cu_mask_t acquire_pending;
  logic     acquire_op;
  logic     atomic_inval;

  always_comb begin
    hit_pending = '0;
    for (int unsigned h = 0; h < DetHalves; h++) begin
      if (d_halves_q[h]) hit_pending = hit_pending | hit_entry.pending[h];
    end
  end

  always_comb begin
    slice_pending = '0;
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < DetWays; w++) begin
        if (table_next[s].way[w].valid) begin
          slice_pending = slice_pending | table_next[s].way[w].pending[0] |
              table_next[s].way[w].pending[1];
        end
      end
    end
  end

  assign acquire_op = (d_atomic && d_acquire_q) || d_fence;
  assign acquire_pending = d_atomic ? hit_pending : slice_pending;
  assign atomic_inval = !clean_read;

  // Drains: a CU with a command outstanding and a release processed after it
  // was sent needs a fresh one
  cu_mask_t need_drain;
  cu_mask_t order_fresh;
  cu_mask_t issue;
  cu_mask_t evict_current_next;
  cu_mask_t evict_fresh_next;
  cu_mask_t wait_current;
  cu_mask_t wait_fresh;
  logic     park;

  assign need_drain = (acquire_op ? acquire_pending & ~x_mask : '0) | evict_pending;
  assign order_fresh = cmd_out_q & fresh_q;
  assign issue = need_drain & ~cmd_out_q;
  assign evict_fresh_next = evict_fresh_q | (evict_pending & order_fresh);
  assign evict_current_next = (evict_current_q | (evict_pending & ~order_fresh)) & ~evict_fresh_next;

  always_comb begin
    wait_current = '0;
    wait_fresh   = '0;
    if (acquire_op) begin
      wait_fresh = ((acquire_pending & order_fresh) | evict_fresh_next) & ~x_mask;
      wait_current = ((acquire_pending & ~order_fresh) | evict_current_next) & ~x_mask & ~wait_fresh;
    end
  end

  assign park = acquire_op && ((wait_current | wait_fresh) != '0);

  // New contents of the entry
  logic [DetHalves-1:0] seen_earned;

  assign seen_earned = (d_atomic && d_acquire_q && touch && atomic_inval) ? d_halves_q : '0;

  always_comb begin
    new_entry = old_entry;
    if (alloc) begin
      new_entry.valid = 1'b1;
      for (int unsigned h = 0; h < DetHalves; h++) begin
        new_entry.pending[h] = '0;
        new_entry.writer[h] = '1;
        new_entry.seen[h] = '0;
      end
    end
    for (int unsigned h = 0; h < DetHalves; h++) begin
      if (d_halves_q[h]) begin
        if (d_release_q && d_wg_q) new_entry.pending[h] = new_entry.pending[h] | x_mask;
        if (d_aop_q == DET_AOP_STORE) new_entry.writer[h] = x_mask;
        if (d_aop_q == DET_AOP_RMW) new_entry.writer[h] = new_entry.writer[h] | x_mask;
        if (d_aop_q != DET_AOP_LOAD) new_entry.seen[h] = new_entry.seen[h] & x_mask;
        if (seen_earned[h] && !park) new_entry.seen[h] = new_entry.seen[h] | x_mask;
      end
    end
  end

  // Commit
  logic     d_commit;
  logic     d_write;
  logic     d_alloc_commit;
  logic     d_park_commit;
  cu_mask_t done_mask;
  cu_mask_t reissue;
  cu_mask_t issue_all;
  cu_mask_t cmd_sent;
  cu_mask_t fresh_set;
  cu_mask_t promo_wait;
  cu_mask_t promo_fresh_wait;

  assign d_commit = d_valid_q && d_perform_i;
  assign d_write = d_commit && touch;
  assign d_alloc_commit = d_commit && alloc;
  assign d_park_commit = d_commit && park;
  assign done_mask = (d_commit && d_done) ? x_mask : '0;
  assign reissue = done_mask & (promo_fresh_wait | evict_fresh_q);
  assign issue_all = (d_commit ? issue : '0) | reissue;
  assign cmd_sent = cmd_unsent_q & cmd_ready_i;
  assign fresh_set = (d_commit && d_atomic && d_release_q && d_wg_q) ?
      x_mask & cmd_out_q & ~cmd_unsent_q : '0;

  // M register. d_perform_i goes into a flop of its own and nothing else of
  // the table waits for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q   <= 1'b0;
      m_perform_q <= 1'b0;
      m_touch_q   <= 1'b0;
      m_alloc_q   <= 1'b0;
      m_writes_q  <= 1'b0;
      m_cu_q      <= '0;
      m_halves_q  <= '0;
      m_set_q     <= '0;
      m_way_q     <= '0;
      m_tag_q     <= '0;
      m_entry_q   <= '0;
      m_lru_q     <= '0;
      m_clear_q   <= '0;
    end else begin
      m_valid_q   <= d_valid_q;
      m_perform_q <= d_perform_i;
      m_touch_q   <= touch;
      m_alloc_q   <= alloc;
      m_writes_q  <= (d_aop_q != DET_AOP_LOAD);
      m_cu_q      <= d_cu_q;
      m_halves_q  <= d_halves_q;
      m_set_q     <= d_set_q;
      m_way_q     <= way;
      m_tag_q     <= d_tag_q;
      m_entry_q   <= new_entry;
      m_lru_q     <= det_lru_touch(d_view.lru, way);
      m_clear_q   <= d_done ? x_mask & ~fresh_q : '0;
    end
  end

  // Seen register
  logic                 leave_valid;
  logic [    CuIdW-1:0] leave_cu;
  logic [     SetW-1:0] leave_set;
  logic [  DetWayW-1:0] leave_way;
  logic [DetHalves-1:0] leave_halves;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q  <= 1'b0;
      seen_cu_q     <= '0;
      seen_set_q    <= '0;
      seen_way_q    <= '0;
      seen_halves_q <= '0;
    end else begin
      seen_valid_q  <= leave_valid;
      seen_cu_q     <= leave_cu;
      seen_set_q    <= leave_set;
      seen_way_q    <= leave_way;
      seen_halves_q <= leave_halves;
    end
  end

  // Table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) table_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < Sets; s++) table_q[s] <= table_next[s];
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_alloc_commit) tag_q[m_set_q][m_way_q] <= m_tag_q;
  end

  // Per-CU drain state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_out_q       <= '0;
      cmd_unsent_q    <= '0;
      fresh_q         <= '0;
      evict_current_q <= '0;
      evict_fresh_q   <= '0;
    end else begin
      cmd_out_q    <= (cmd_out_q & ~done_mask) | issue_all;
      cmd_unsent_q <= (cmd_unsent_q & ~cmd_sent) | issue_all;
      fresh_q      <= (fresh_q | fresh_set) & ~done_mask;
      if (d_commit && d_atomic) begin
        evict_current_q <= evict_current_next;
        evict_fresh_q   <= evict_fresh_next;
      end else if (d_commit && d_done) begin
        evict_current_q <= (evict_current_q & ~done_mask) | (evict_fresh_q & done_mask);
        evict_fresh_q   <= evict_fresh_q & ~done_mask;
      end
    end
  end

  assign cmd_valid_o = cmd_unsent_q;

  // Promotion buffer
  logic alloc_room;

  rz_det_promo #(
      .NumCu (NumCu),
      .Slots (Cfg.sync_slots),
      .SetW  (SetW),
      .xrsp_t(xrsp_t)
  ) u_promo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bank_index_i   (bank_index_i),
      .alloc_i        (d_park_commit),
      .alloc_cu_i     (d_cu_q),
      .alloc_fence_i  (d_fence),
      .alloc_id_i     (d_id_i),
      .alloc_inval_i  (d_inval_o),
      .alloc_current_i(wait_current),
      .alloc_fresh_i  (wait_fresh),
      .alloc_seen_i   (seen_earned),
      .alloc_set_i    (d_set_q),
      .alloc_way_i    (way),
      .alloc_room_o   (alloc_room),
      .alloc_slot_o   (d_slot_o),
      .done_i         (d_commit && d_done),
      .done_cu_i      (d_cu_q),
      .wait_o         (promo_wait),
      .fresh_wait_o   (promo_fresh_wait),
      .cancel_write_i (d_write && (d_aop_q != DET_AOP_LOAD)),
      .cancel_evict_i (d_alloc_commit),
      .cancel_cu_i    (d_cu_q),
      .cancel_set_i   (d_set_q),
      .cancel_way_i   (way),
      .cancel_halves_i(d_halves_q),
      .park_valid_i   (park_valid_i),
      .park_slot_i    (park_slot_i),
      .park_data_i    (park_data_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_cu_o       (rsp_cu_o),
      .rsp_o          (rsp_o),
      .seen_valid_o   (leave_valid),
      .seen_cu_o      (leave_cu),
      .seen_set_o     (leave_set),
      .seen_way_o     (leave_way),
      .seen_halves_o  (leave_halves)
  );

  // Outputs
  assign d_park_o = d_valid_q && park;
  assign d_inval_o = d_valid_q && (d_fence || (d_atomic && d_acquire_q && atomic_inval));
  assign event_promotion_o = d_park_commit;
  assign event_drain_cmd_o = (cmd_sent != '0);
  assign event_evict_o = d_alloc_commit && old_entry.valid;
  assign event_evict_pending_o = d_alloc_commit && (evict_pending != '0);

`ifndef SYNTHESIS
  // Tags of the valid ways of the D-stage set are distinct
  logic tags_unique;

  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned a = 0; a < DetWays; a++) begin
      for (int unsigned b = a + 1; b < DetWays; b++) begin
        if (table_q[d_set_q].way[a].valid && table_q[d_set_q].way[b].valid &&
            (tag_q[d_set_q][a] == tag_q[d_set_q][b])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  // Commands that were waiting last cycle
  cu_mask_t cmd_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_waiting_q <= '0;
    else cmd_waiting_q <= cmd_valid_o & ~cmd_ready_i;
  end

  // Hit vector recomputed from the stored table, which lags the D stage by
  // the M-stage write, and from the table as that write leaves it
  logic [DetWays-1:0] d_match;
  logic [DetWays-1:0] d_view_match;
  logic [DetTagW-1:0] d_tag_view;

  always_comb begin
    for (int unsigned w = 0; w < DetWays; w++) begin
      d_match[w] = table_q[d_set_q].way[w].valid && (tag_q[d_set_q][w] == d_tag_q);
      d_tag_view = tag_q[d_set_q][w];
      if (m_alloc_commit && (m_set_q == d_set_q) && (m_way_q == DetWayW'(w))) d_tag_view = m_tag_q;
      d_view_match[w] = table_next[d_set_q].way[w].valid && (d_tag_view == d_tag_q);
    end
  end

  hit_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q |-> $onehot0(d_hit));
  hit_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q && d_atomic |-> d_hit_q == d_match);
  hit_view_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q && d_atomic |-> d_hit == d_view_match);
  hit_is_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q && d_atomic && hit |-> d_view.way[hit_way].valid);
  tags_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_unique);
  copy_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q |-> d_copy_q == table_q[d_set_q]);
  view_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q |-> d_view == table_next[d_set_q]);
  park_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_park_commit |-> alloc_room);
  done_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_commit && d_done |-> cmd_out_q[d_cu_q[CuW-1:0]] && !cmd_unsent_q[d_cu_q[CuW-1:0]]);
  unsent_is_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_unsent_q & ~cmd_out_q) == '0);
  fresh_after_send_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fresh_q & ~(cmd_out_q & ~cmd_unsent_q)) == '0);
  waits_have_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((promo_wait | evict_current_q | evict_fresh_q) & ~cmd_out_q) == '0);
  fresh_waits_need_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((promo_fresh_wait | evict_fresh_q) & ~fresh_q) == '0);
  evict_wait_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (evict_current_q & evict_fresh_q) == '0);
  evict_pending_is_evict_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_evict_pending_o |-> event_evict_o);
  command_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_waiting_q & ~cmd_valid_o) == '0);
  one_command_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmd_sent));
  no_issue_while_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_all & cmd_out_q & ~done_mask) == '0);
  victim_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q |-> evict_pending ==
      ((alloc && old_entry.valid) ? (old_entry.pending[0] | old_entry.pending[1]) : '0));
  hit_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q && hit |-> hit_entry == old_entry);
  quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid_o && (cmd_valid_o == '0) &&
      !event_promotion_o && !event_drain_cmd_o && !event_evict_o && !event_evict_pending_o);
`endif

endmodule
