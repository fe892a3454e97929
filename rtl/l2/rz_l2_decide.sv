// Hit, miss and commit decision of the L2 bank's D stage, without state.
// It compares the tag row read in T, picks a victim, and decides whether the
// access hits, joins an MSHR, allocates one, installs a partial line or is
// answered with retry, with every row, state and data action that follows.
// A read or atomic that needs clean bytes of a partial line allocates an
// MSHR on the line's own way, and the fill merges under the dirty bytes.
// It also decides walk visits and the start of system-scope fences and
// atomics, which the walk engine finishes.
module rz_l2_decide
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter  int unsigned BankBits  = 3,
    localparam int unsigned TagBits   = LineAddrW - L2SetW - BankBits
) (
    input logic [BankIdW-1:0] bank_index_i,

    // Access in D
    input logic valid_i,
    input l2_src_e src_i,
    input logic retry_i,
    input l2_req_t req_i,
    input logic [L2SetW-1:0] set_i,
    input logic legal_i,
    input logic cam_hit_i,
    input l2_line_t [L2Ways-1:0] lines_i,
    input logic [L2PlruW-1:0] plru_i,
    input logic [L2WayW-1:0] replay_way_i,
    input logic replay_err_i,
    input logic install_i,
    input logic install_merge_i,

    // Rows, MSHR and queue state
    input logic [L2Ways-1:0][TagBits-1:0] tag_row_i,
    input logic [L2Ways-1:0][LineBytes-1:0] dirty_row_i,
    input logic [L2CountW-1:0] query_count_i,
    input logic query_err_i,
    input logic alloc_ok_i,
    input logic wb_room_i,
    input logic replay_free_i,

    // Walk engine
    input logic walk_busy_i,
    input logic walk_invalidate_i,
    input logic [L2Ways-1:0] walk_held_i,
    input logic walk_turn_i,
    input logic walk_locked_i,

    // Decision
    output logic [TagBits-1:0] tag_o,
    output logic [L2Ways-1:0] way_match_o,
    output logic retry_o,
    output logic refuse_o,
    output logic commit_o,
    output logic join_o,
    output logic alloc_o,
    output logic merge_o,
    output logic [L2WayW-1:0] way_o,
    output logic data_read_o,
    output logic state_write_o,
    output l2_line_t line_state_o,
    output logic touch_o,
    output logic tag_write_o,
    output logic dirty_write_o,
    output logic dirty_read_o,
    output logic [LineBytes-1:0] new_mask_o,
    output logic evict_o,
    output logic evict_late_o,
    output logic [LineBytes-1:0] evict_mask_o,
    output logic [LineAddrW-1:0] evict_line_o,
    output l2_op_e op_o,
    output l2_rsp_e rsp_o,
    output logic rsp_atomic_o,
    output logic writes_line_o,
    output logic err_pulse_o,
    output logic replay_done_o,
    output logic walk_retry_o,
    output logic walk_fence_o,
    output logic walk_atomic_o,
    output logic walk_request_o
);

  function automatic logic [LineAddrW-1:0] line_of(logic [TagBits-1:0] tag, logic [L2SetW-1:0] set);
    logic [LineAddrW-1:0] line;
    line = LineAddrW'(bank_index_i);
    line[BankBits+:L2SetW] = set;
    line[LineAddrW-1-:TagBits] = tag;
    return line;
  endfunction

  // D stage decode
  logic [  TagBits-1:0] d_tag;
  logic [LineBytes-1:0] d_word_mask;
  logic [LineBytes-1:0] d_write_mask;
  logic                 d_read;
  logic                 d_write;
  logic                 d_atomic;
  logic                 d_amo_load;
  logic [   L2Ways-1:0] way_match;
  logic [   L2Ways-1:0] way_full;
  logic [   L2Ways-1:0] way_word_dirty;
  logic                 hit_any;
  logic                 hit_full;
  logic                 hit_word_dirty;
  logic [   L2WayW-1:0] hit_way;
  logic [   L2WayW-1:0] plru_victim;
  logic [  L2PlruW-1:0] unused_plru_next;
  logic                 free_found;
  logic [   L2WayW-1:0] free_way;
  logic                 open_found;
  logic [   L2WayW-1:0] open_way;
  logic [   L2WayW-1:0] victim_way;
  logic                 victim_dirty;

  assign d_tag = req_i.addr[AddrW-1-:TagBits];
  assign d_word_mask = l2_word_mask(req_i.addr[OffsetW-1:2], req_i.size64);
  assign d_read = (req_i.kind == RZ_XREQ_READ);
  assign d_write = (req_i.kind == RZ_XREQ_WRITE);
  assign d_atomic = (req_i.kind == RZ_XREQ_ATOMIC);
  assign d_amo_load = d_atomic && (req_i.amo == RZ_AMO_LOAD);
  assign d_write_mask = d_write ? req_i.mask : d_word_mask;

  // Tag compare. Fullness and word bytes are checked on every way next to
  // the compare and picked by the one-hot match, which keeps the hit way
  // encoder off the hit decision.
  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      way_match[w] = (lines_i[w].state != L2_INVALID) && (tag_row_i[w] == d_tag);
      way_full[w] = l2_state_full(lines_i[w].state);
      way_word_dirty[w] = ((dirty_row_i[w] & d_word_mask) == d_word_mask);
      if (way_match[w]) hit_way = L2WayW'(w);
    end
  end

  assign hit_any = (way_match != '0);
  assign hit_full = ((way_match & way_full) != '0);
  assign hit_word_dirty = ((way_match & way_word_dirty) != '0);

  // Victim: an invalid way, else PLRU, else any way without an MSHR. Ways
  // the walk still has to visit are never taken.
  rz_plru_tree #(
      .Ways(L2Ways)
  ) u_plru_victim (
      .state_i    (plru_i),
      .touch_way_i('0),
      .state_o    (unused_plru_next),
      .victim_o   (plru_victim)
  );

  always_comb begin
    free_found = 1'b0;
    free_way   = '0;
    open_found = 1'b0;
    open_way   = '0;
    for (int w = L2Ways - 1; w >= 0; w--) begin
      if (!lines_i[w].pending && !walk_held_i[w] && (lines_i[w].state == L2_INVALID)) begin
        free_found = 1'b1;
        free_way   = L2WayW'(w);
      end
      if (!lines_i[w].pending && !walk_held_i[w]) begin
        open_found = 1'b1;
        open_way   = L2WayW'(w);
      end
    end
    if (free_found) victim_way = free_way;
    else if (!lines_i[plru_victim].pending && !walk_held_i[plru_victim]) victim_way = plru_victim;
    else victim_way = open_way;
  end

  assign victim_dirty = l2_state_dirty(lines_i[victim_way].state);

  // D stage decision
  logic                      dec_retry;
  logic                      dec_refuse;
  logic                      dec_commit;
  logic                      dec_join;
  logic                      dec_alloc;
  logic                      dec_merge;
  logic      [   L2WayW-1:0] dec_way;
  logic                      dec_data_read;
  logic                      dec_state_write;
  l2_line_t                  dec_line;
  logic                      dec_touch;
  logic                      dec_tag_write;
  logic                      dec_dirty_write;
  logic                      dec_dirty_read;
  logic      [LineBytes-1:0] dec_new_mask;
  logic                      dec_evict;
  logic                      dec_evict_late;
  logic      [LineBytes-1:0] dec_evict_mask;
  logic      [LineAddrW-1:0] dec_evict_line;
  l2_op_e                    dec_op;
  l2_rsp_e                   dec_rsp;
  logic                      dec_rsp_atomic;
  logic                      dec_writes_line;
  logic                      dec_err_pulse;
  logic                      dec_replay_done;
  logic                      dec_walk_retry;
  logic                      dec_walk_drop;
  logic                      dec_walk_fence;
  logic                      dec_walk_atomic;
  logic                      d_system;
  logic                      sys_fence;
  logic                      sys_atomic;
  logic      [LineBytes-1:0] base_mask;
  l2_state_e                 way_state;

  // An installing replay finds the way as the fill leaves it
  always_comb begin
    way_state = lines_i[dec_way].state;
    if (install_i) way_state = install_merge_i ? L2_DIRTY : L2_CLEAN;
  end

  assign base_mask  = l2_state_dirty(way_state) ? dirty_row_i[dec_way] : '0;

  // Relaxed fences have nothing to wait for, even at system scope
  assign d_system   = l2_scope_system(req_i.scope);
  assign sys_fence  = (req_i.kind == RZ_XREQ_FENCE) && d_system && (req_i.order != RZ_ORD_RELAXED);
  assign sys_atomic = d_atomic && d_system;

  always_comb begin
    dec_retry       = 1'b0;
    dec_refuse      = 1'b0;
    dec_commit      = 1'b0;
    dec_join        = 1'b0;
    dec_alloc       = 1'b0;
    dec_merge       = 1'b0;
    dec_way         = hit_way;
    dec_data_read   = 1'b0;
    dec_state_write = 1'b0;
    dec_touch       = 1'b0;
    dec_tag_write   = 1'b0;
    dec_dirty_write = 1'b0;
    dec_dirty_read  = 1'b0;
    dec_evict       = 1'b0;
    dec_evict_late  = 1'b0;
    dec_op          = L2_OP_NONE;
    dec_rsp         = L2_RSP_NONE;
    dec_rsp_atomic  = 1'b0;
    dec_writes_line = 1'b0;
    dec_err_pulse   = 1'b0;
    dec_replay_done = 1'b0;
    dec_walk_retry  = 1'b0;
    dec_walk_drop   = 1'b0;
    dec_walk_fence  = 1'b0;
    dec_walk_atomic = 1'b0;

    if (valid_i && (src_i == L2_SRC_WALK)) begin
      // Write back a dirty way. A flush keeps a full line clean, while an
      // invalidate, or a partial line that has no clean bytes, is dropped.
      // A way with an MSHR is visited again after its targets are done.
      dec_way = replay_way_i;
      if (lines_i[dec_way].pending) begin
        dec_walk_retry = 1'b1;
      end else if (l2_state_dirty(way_state)) begin
        if (!wb_room_i) begin
          dec_walk_retry = 1'b1;
        end else begin
          dec_data_read = 1'b1;
          dec_evict = 1'b1;
          dec_state_write = 1'b1;
          dec_walk_drop = walk_invalidate_i || (way_state == L2_PARTIAL);
        end
      end else if ((way_state != L2_INVALID) && walk_invalidate_i) begin
        dec_state_write = 1'b1;
        dec_walk_drop   = 1'b1;
      end
    end else if (valid_i && (src_i == L2_SRC_FINISH)) begin
      dec_rsp = L2_RSP_PARKED;
    end else if (valid_i && (src_i == L2_SRC_REPLAY)) begin
      // Targets replay on the way their MSHR reserved
      dec_way = replay_way_i;
      dec_replay_done = 1'b1;
      dec_touch = 1'b1;
      dec_state_write = 1'b1;
      if (d_read) begin
        if (replay_err_i) begin
          dec_rsp = L2_RSP_READ_ERR;
        end else begin
          dec_data_read = 1'b1;
          dec_rsp = L2_RSP_READ;
        end
      end else if (d_atomic) begin
        if (replay_err_i) begin
          dec_rsp = L2_RSP_ATOMIC_ERR;
        end else begin
          dec_data_read = 1'b1;
          dec_op = L2_OP_ATOMIC;
          dec_rsp_atomic = 1'b1;
          dec_writes_line = !d_amo_load;
          dec_dirty_write = !d_amo_load;
        end
      end else begin
        dec_data_read = 1'b1;
        dec_op = L2_OP_MERGE;
        dec_writes_line = 1'b1;
        dec_dirty_write = 1'b1;
      end
    end else if (valid_i && (src_i == L2_SRC_XREQ)) begin
      if (retry_i) begin
        dec_retry = 1'b1;
      end else if (sys_fence) begin
        // Answered by the walk engine once its walk and drain are done
        if (walk_busy_i || !walk_turn_i) begin
          dec_retry = 1'b1;
        end else begin
          dec_commit = 1'b1;
          dec_walk_fence = 1'b1;
        end
      end else if (req_i.kind == RZ_XREQ_FENCE) begin
        dec_commit = 1'b1;
        dec_rsp = L2_RSP_FENCE;
      end else if (req_i.kind == RZ_XREQ_DRAIN_DONE) begin
        dec_commit = 1'b1;
      end else if (d_atomic && !legal_i) begin
        dec_commit = 1'b1;
        dec_rsp = L2_RSP_ATOMIC_ERR;
        dec_err_pulse = 1'b1;
      end else if (sys_atomic && (walk_busy_i || !walk_turn_i || cam_hit_i)) begin
        dec_retry = 1'b1;
      end else if (sys_atomic && hit_any) begin
        // Write back any dirty copy and refetch the line into its own way
        if (alloc_ok_i && (wb_room_i || !l2_state_dirty(lines_i[hit_way].state))) begin
          dec_commit = 1'b1;
          dec_alloc = 1'b1;
          dec_touch = 1'b1;
          dec_state_write = 1'b1;
          dec_data_read = 1'b1;
          dec_evict = l2_state_dirty(lines_i[hit_way].state);
          dec_walk_atomic = 1'b1;
        end else begin
          dec_retry  = 1'b1;
          dec_refuse = !alloc_ok_i;
        end
      end else if (cam_hit_i) begin
        // Join the target list, unless it is full or its fill failed
        if (query_err_i || (32'(query_count_i) >= L2Targets)) begin
          dec_retry = 1'b1;
        end else begin
          dec_join   = 1'b1;
          dec_commit = 1'b1;
          if (d_write) dec_rsp = L2_RSP_WRITE_ACK;
        end
      end else if (hit_full || (hit_any && (d_write || (d_atomic && hit_word_dirty)))) begin
        // Hit; an atomic on a partial line needs its own word's bytes
        dec_commit = 1'b1;
        dec_touch = 1'b1;
        dec_data_read = 1'b1;
        if (d_read) begin
          dec_rsp = L2_RSP_READ;
        end else if (d_write) begin
          dec_op = L2_OP_MERGE;
          dec_rsp = L2_RSP_WRITE_ACK;
          dec_writes_line = 1'b1;
          dec_dirty_write = 1'b1;
          dec_state_write = 1'b1;
        end else begin
          dec_op = L2_OP_ATOMIC;
          dec_rsp_atomic = 1'b1;
          dec_writes_line = !d_amo_load;
          dec_dirty_write = !d_amo_load;
          dec_state_write = !d_amo_load;
        end
      end else if (hit_any) begin
        // Partial line without the bytes asked for. The way stays partial
        // and keeps its dirty bytes while the fill brings in the rest. The
        // dirty row is read late in M for the MSHR's keep mask.
        if (walk_held_i[hit_way] || walk_locked_i) begin
          dec_retry = 1'b1;
        end else if (alloc_ok_i) begin
          dec_commit = 1'b1;
          dec_alloc = 1'b1;
          dec_merge = 1'b1;
          dec_touch = 1'b1;
          dec_state_write = 1'b1;
          dec_dirty_read = 1'b1;
        end else begin
          dec_retry  = 1'b1;
          dec_refuse = 1'b1;
        end
      end else begin
        // Miss
        dec_way = victim_way;
        if (!open_found || (victim_dirty && !wb_room_i)) begin
          dec_retry = 1'b1;
        end else if (d_write) begin
          // Write-allocate without fetch, the line becomes partial
          dec_commit = 1'b1;
          dec_touch = 1'b1;
          dec_state_write = 1'b1;
          dec_tag_write = 1'b1;
          dec_dirty_write = 1'b1;
          dec_data_read = 1'b1;
          dec_evict = victim_dirty;
          dec_writes_line = 1'b1;
          dec_op = L2_OP_MERGE;
          dec_rsp = L2_RSP_WRITE_ACK;
        end else if (walk_locked_i) begin
          dec_retry = 1'b1;
        end else if (!alloc_ok_i) begin
          dec_retry  = 1'b1;
          dec_refuse = 1'b1;
        end else begin
          dec_commit = 1'b1;
          dec_alloc = 1'b1;
          dec_walk_atomic = sys_atomic;
          dec_touch = 1'b1;
          dec_state_write = 1'b1;
          dec_tag_write = 1'b1;
          dec_data_read = victim_dirty;
          dec_evict = victim_dirty;
          dec_evict_late = victim_dirty && d_read;
          dec_dirty_read = victim_dirty && d_read;
        end
      end
    end
  end

  // New line state and dirty mask of the way
  always_comb begin
    dec_new_mask = d_write_mask;
    dec_line = lines_i[dec_way];
    dec_line.state = way_state;
    if (dec_alloc) begin
      dec_line.pending = 1'b1;
      if (!dec_merge) dec_line.state = L2_INVALID;
    end else if (dec_dirty_write) begin
      if (!dec_tag_write) dec_new_mask = base_mask | d_write_mask;
      if (dec_new_mask == '1) dec_line.state = L2_DIRTY;
      else if (l2_state_full(way_state) && !dec_tag_write) dec_line.state = L2_DIRTY;
      else dec_line.state = L2_PARTIAL;
    end
    if (dec_replay_done) dec_line.pending = !replay_free_i;
    if (src_i == L2_SRC_WALK) begin
      dec_line.state = dec_walk_drop ? L2_INVALID : L2_CLEAN;
    end
  end

  assign dec_evict_mask = dirty_row_i[dec_way];
  assign dec_evict_line = line_of(tag_row_i[dec_way], set_i);

  // Only kind, address, mask, atomic opcode and size matter here
  logic unused_req;
  assign unused_req = ^req_i;

  // Outputs
  assign tag_o = d_tag;
  assign way_match_o = way_match;
  assign retry_o = dec_retry;
  assign refuse_o = dec_refuse;
  assign commit_o = dec_commit;
  assign join_o = dec_join;
  assign alloc_o = dec_alloc;
  assign merge_o = dec_merge;
  assign way_o = dec_way;
  assign data_read_o = dec_data_read;
  assign state_write_o = dec_state_write;
  assign line_state_o = dec_line;
  assign touch_o = dec_touch;
  assign tag_write_o = dec_tag_write;
  assign dirty_write_o = dec_dirty_write;
  assign dirty_read_o = dec_dirty_read;
  assign new_mask_o = dec_new_mask;
  assign evict_o = dec_evict;
  assign evict_late_o = dec_evict_late;
  assign evict_mask_o = dec_evict_mask;
  assign evict_line_o = dec_evict_line;
  assign op_o = dec_op;
  assign rsp_o = dec_rsp;
  assign rsp_atomic_o = dec_rsp_atomic;
  assign writes_line_o = dec_writes_line;
  assign err_pulse_o = dec_err_pulse;
  assign replay_done_o = dec_replay_done;
  assign walk_retry_o = dec_walk_retry;
  assign walk_fence_o = dec_walk_fence;
  assign walk_atomic_o = dec_walk_atomic;
  assign walk_request_o = valid_i && (src_i == L2_SRC_XREQ) && (sys_fence || (sys_atomic && legal_i));

endmodule
