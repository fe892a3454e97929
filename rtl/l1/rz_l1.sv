// L1 data cache: 16 KiB, 4-way, write-through with a write-combining buffer
// A three-stage pipeline serves CU requests, fills, waiter replays and
// internal responses: the first stage picks one operation and reads the
// tags, the second compares and uses the data RAM, and the third answers the
// CU. Because every answer leaves from the third stage, the CU port never
// sees two responses in one cycle, and a request is only taken when its
// slot is free. Misses, atomics and fences go to the banks through per-bank
// queues, and the drain engine serves bank commands, releases and flushes.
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
    output logic [BankW-1:0]    xreq_bank_o,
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

  function automatic logic [BankW-1:0] line_bank(logic [BankW-1:0] low_bits);
    return (NumBanks > 1) ? low_bits : '0;
  endfunction

  function automatic logic has_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic logic has_release(rz_order_e order);
    return (order == RZ_ORD_RELEASE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  // Ports stay closed for the first cycle out of reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Unit interconnect
  logic                  array_hit;
  logic [WayW-1:0]       array_hit_way;
  logic [WayW-1:0]       victim_way;
  logic [LineW-1:0]      data_rdata;

  logic                  wcb_free;
  logic                  wcb_s1_open_hit;
  logic [WcbIdxW-1:0]    wcb_s1_open_idx;
  logic                  wcb_s1_reserved_hit;
  logic [WcbIdxW-1:0]    wcb_s1_reserved_idx;
  logic                  wcb_side_open_hit;
  logic [WcbIdxW-1:0]    wcb_side_open_idx;
  logic                  wcb_side_reserved_hit;
  logic [WcbIdxW-1:0]    wcb_side_reserved_idx;
  logic                  wcb_side_normal_hit;
  logic                  wcb_pick_valid;
  logic [WcbIdxW-1:0]    wcb_pick_idx;
  logic                  wcb_snap_any;
  wcb_state_e            wcb_state  [WcbEntries];
  line_t                 wcb_line   [WcbEntries];
  logic [LineBytes-1:0]  wcb_mask   [WcbEntries];
  logic [LineW-1:0]      wcb_data   [WcbEntries];
  logic [WcbEntries-1:0] wcb_snap;
  logic [WcbEntries-1:0] wcb_drain_line;
  logic [WcbEntries-1:0] wcb_hazard;
  logic [NumBanks-1:0]   wcb_bank_busy;

  logic                  miss_joinable;
  logic [MissIdxW-1:0]   miss_joinable_idx;
  logic [MissCountW-1:0] miss_free_count;
  logic [MissIdxW-1:0]   miss_alloc_idx;
  logic                  miss_slot_free;
  logic                  waiter_free;
  logic                  replay_found;
  logic [TagW-1:0]       replay_tag;
  logic                  miss_pick_valid;
  logic [MissIdxW-1:0]   miss_pick_idx;
  logic                  miss_done_valid;
  logic [MissIdxW-1:0]   miss_done_idx;
  logic                  miss_drain_request;
  logic                  miss_side_normal_hit;
  logic [NumBanks-1:0]   miss_bank_busy;
  miss_entry_t           miss_entry [MissEntries];
  logic [MissEntries-1:0] miss_no_install;
  logic [MissEntries-1:0] miss_hazard;
  logic [MissEntries-1:0] miss_sent;
  logic [MissEntries-1:0] miss_out;
  logic [MissEntries-1:0] miss_err;

  logic                  fill_valid;
  fill_rec_t             fill_head;
  logic [LineW-1:0]      fill_data;

  logic                  drain_snapshot;
  logic                  drain_finish;
  logic [NumBanks-1:0]   done_pending;
  logic [NumBanks-1:0]   done_sent;

  logic                  wcb_send;
  logic [WcbIdxW-1:0]    wcb_send_idx;
  logic                  wcb_send_reserved;
  logic                  miss_send;
  logic [MissIdxW-1:0]   miss_send_idx;

  // Responses from the network
  logic                  rsp_data_kind;
  logic                  rsp_write_ack;
  logic                  rsp_fence;
  logic                  rsp_command;
  logic [MissIdxW-1:0]   rsp_miss_idx;
  logic [WcbIdxW-1:0]    rsp_wcb_idx;
  logic [BankW-1:0]      rsp_bank;

  assign rsp_data_kind = xrsp_valid_i && ((xrsp_i.kind == RZ_XRSP_READ) || (xrsp_i.kind == RZ_XRSP_ATOMIC));
  assign rsp_write_ack = xrsp_valid_i && (xrsp_i.kind == RZ_XRSP_WRITE_ACK);
  assign rsp_fence = xrsp_valid_i && (xrsp_i.kind == RZ_XRSP_FENCE);
  assign rsp_command = xrsp_valid_i && (xrsp_i.kind == RZ_XRSP_DRAIN_CMD);
  assign rsp_miss_idx = xrsp_i.id[MissIdxW-1:0];
  assign rsp_wcb_idx = xrsp_i.id[WcbIdxW-1:0];
  assign rsp_bank = (NumBanks > 1) ? BankW'(xrsp_i.bank) : '0;

  // ---------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------

  logic                 s1_valid_q;
  l1_op_e               s1_op_q;
  logic [AddrW-1:0]     s1_addr_q;
  logic [LineBytes-1:0] s1_mask_q;
  logic [LineW-1:0]     s1_data_q;
  rz_amo_e              s1_amo_q;
  logic                 s1_size64_q;
  logic [WordW-1:0]     s1_operand_q;
  logic [WordW-1:0]     s1_compare_q;
  rz_order_e            s1_order_q;
  rz_scope_e            s1_scope_q;
  logic [TagW-1:0]      s1_tag_q;
  logic [WayW-1:0]      s1_way_q;
  logic                 s1_err_q;
  logic                 s1_flash_q;
  logic                 s1_from_fill_q;
  logic                 s1_word_q;
  logic [MissIdxW-1:0]  s1_miss_q;

  logic                 s2_valid_q;
  logic                 s2_respond_q;
  logic                 s2_use_ram_q;
  logic                 s2_zero_q;
  logic                 s2_store_write_q;
  logic [TagW-1:0]      s2_tag_q;
  logic                 s2_err_q;
  logic                 s2_flash_q;
  logic [SetW-1:0]      s2_set_q;
  logic [WayW-1:0]      s2_way_q;
  logic [LineBytes-1:0] s2_mask_q;
  logic [LineW-1:0]     s2_data_q;

  // Fill engine: the fill being replayed to its waiters
  logic                 current_valid_q;
  logic [MissIdxW-1:0]  current_idx_q;
  logic [SetW-1:0]      current_set_q;
  logic [WayW-1:0]      current_way_q;
  logic                 current_err_q;

  // ---------------------------------------------------------------------
  // Stage 0: pick one operation
  // ---------------------------------------------------------------------

  // A store uses the data RAM in stage 2, so the slot after it stays empty.
  // Fill work goes first, then internal responses, then the CU.
  logic      s1_is_store;
  logic      engine_replay;
  logic      engine_finish;
  logic      bypass_item;
  logic      item_avail;
  logic      select_replay;
  logic      select_item;
  logic      select_done;
  logic      cu_slot;
  fill_rec_t item;
  line_t     item_line;
  logic      item_install;

  assign s1_is_store = s1_valid_q && (s1_op_q == OP_STORE);
  assign engine_replay = current_valid_q && replay_found;
  assign engine_finish = current_valid_q && !replay_found;
  assign bypass_item = !fill_valid && rsp_data_kind;
  assign item_avail = fill_valid || bypass_item;
  assign select_replay = !s1_is_store && engine_replay;
  assign select_item = !s1_is_store && !engine_replay && item_avail;
  assign select_done = !s1_is_store && !engine_replay && !item_avail && miss_done_valid;
  assign cu_slot = !s1_is_store && !engine_replay && !item_avail && !miss_done_valid;

  always_comb begin
    if (fill_valid) begin
      item = fill_head;
    end else begin
      item.atomic = (xrsp_i.kind == RZ_XRSP_ATOMIC);
      item.miss_idx = rsp_miss_idx;
      item.err = xrsp_i.err;
      item.inval = xrsp_i.inval;
    end
  end

  assign item_line = miss_entry[item.miss_idx].addr[AddrW-1:OffsetW];
  assign item_install = select_item && !item.atomic;

  // CU request admission
  logic s1_may_alloc;
  logic miss_room;
  logic cu_room;
  logic cu_fire;

  assign s1_may_alloc = s1_valid_q && ((s1_op_q == OP_LOAD) || (s1_op_q == OP_ATOMIC) ||
      ((s1_op_q == OP_FENCE) && (s1_order_q != RZ_ORD_RELAXED)));
  assign miss_room = (miss_free_count > MissCountW'(s1_may_alloc));

  always_comb begin
    unique case (cu_req_i.op)
      RZ_OP_STORE: cu_room = wcb_free;
      RZ_OP_FENCE: cu_room = (cu_req_i.order == RZ_ORD_RELAXED) || miss_room;
      default:     cu_room = miss_room;
    endcase
  end

  assign cu_req_ready_o = running_q && cu_slot && cu_room;
  assign cu_fire = cu_req_valid_i && cu_req_ready_o;

  // Tag port
  logic            tag_read;
  logic            tag_write;
  logic [SetW-1:0] tag_set;

  // An atomic response looks its line up again, because a fill fetched
  // before the atomic was performed may have been installed meanwhile.
  assign tag_read = (cu_fire && (cu_req_i.op != RZ_OP_FENCE)) || (select_item && item.atomic);
  assign tag_write = item_install && !item.err;
  assign tag_set = select_item ? item_line[SetW-1:0] : cu_req_i.addr[OffsetW+:SetW];

  // ---------------------------------------------------------------------
  // Stage 1: compare, miss table, WCB and data RAM
  // ---------------------------------------------------------------------

  line_t            s1_line;
  logic [SetW-1:0]  s1_set;
  logic [LineW-1:0] s1_fill_line;
  logic             s1_load;
  logic             s1_store;
  logic             s1_atomic;
  logic             s1_fence;
  logic             s1_install;
  logic             s1_replay;
  logic             s1_respond;
  logic             s1_atomic_done;
  logic             s1_load_hit;
  logic             s1_load_miss;
  logic             s1_join;
  logic             s1_load_alloc;
  logic             s1_fence_alloc;
  logic             s1_alloc;
  logic             s1_direct;
  logic             s1_enqueue;
  logic             s1_write_ahead;
  logic             s1_reserved_live;
  logic             s1_store_write;
  logic             s1_installs;
  miss_entry_t      s1_entry;
  logic             flash_now;

  assign s1_line = s1_addr_q[AddrW-1:OffsetW];
  assign s1_set = s1_addr_q[OffsetW+:SetW];
  assign s1_fill_line = s1_from_fill_q ? fill_data : s1_data_q;

  assign s1_load = s1_valid_q && (s1_op_q == OP_LOAD);
  assign s1_store = s1_valid_q && (s1_op_q == OP_STORE);
  assign s1_atomic = s1_valid_q && (s1_op_q == OP_ATOMIC);
  assign s1_fence = s1_valid_q && (s1_op_q == OP_FENCE);
  assign s1_install = s1_valid_q && (s1_op_q == OP_INSTALL);
  assign s1_replay = s1_valid_q && (s1_op_q == OP_REPLAY);
  assign s1_respond = s1_valid_q && (s1_op_q == OP_RESPOND);
  assign s1_atomic_done = s1_respond && s1_word_q;

  assign s1_load_hit = s1_load && array_hit;
  assign s1_load_miss = s1_load && !array_hit;
  assign s1_join = s1_load_miss && miss_joinable && waiter_free;
  assign s1_load_alloc = s1_load_miss && !s1_join;
  assign s1_fence_alloc = s1_fence && (s1_order_q != RZ_ORD_RELAXED);
  assign s1_alloc = s1_load_alloc || s1_atomic || s1_fence_alloc;

  // Entry for a new miss, atomic or fence. Agent and system releases wait
  // for a drain; acquire-type accesses need a sync slot.
  always_comb begin
    s1_entry = '0;
    s1_entry.addr = s1_addr_q;
    s1_entry.tag = s1_tag_q;
    s1_entry.amo = s1_amo_q;
    s1_entry.size64 = s1_size64_q;
    s1_entry.operand = s1_operand_q;
    s1_entry.compare = s1_compare_q;
    s1_entry.order = s1_order_q;
    s1_entry.scope = s1_scope_q;
    if (s1_atomic) begin
      s1_entry.kind = MISS_ATOMIC;
      s1_entry.wait_drain = has_release(s1_order_q) && (s1_scope_q != RZ_SCOPE_WG);
      s1_entry.needs_slot = has_acquire(s1_order_q);
    end else if (s1_fence) begin
      s1_entry.kind = MISS_FENCE;
      s1_entry.addr = '0;
      s1_entry.wait_drain = has_release(s1_order_q);
      s1_entry.bank_part = has_acquire(s1_order_q) ||
          (has_release(s1_order_q) && (s1_scope_q >= RZ_SCOPE_SYSTEM));
      s1_entry.needs_slot = s1_entry.bank_part;
    end else begin
      s1_entry.kind = MISS_READ;
      s1_entry.addr = {s1_line, OffsetW'(0)};
    end
  end

  assign s1_direct = !s1_entry.wait_drain && (!s1_entry.needs_slot || miss_slot_free) &&
      (!s1_fence || s1_entry.bank_part);
  assign s1_enqueue = s1_load_alloc || ((s1_atomic || s1_fence_alloc) && s1_direct);
  assign s1_write_ahead = (s1_load_alloc || (s1_atomic && s1_direct)) && wcb_s1_open_hit;

  // A reserved-lane write acknowledged this cycle no longer blocks anything
  assign s1_reserved_live = wcb_s1_reserved_hit &&
      !(rsp_write_ack && (rsp_wcb_idx == wcb_s1_reserved_idx));

  assign s1_store_write = s1_store && array_hit;
  assign s1_installs = s1_install && !s1_err_q && !miss_no_install[s1_miss_q] && !flash_now;

  // ---------------------------------------------------------------------
  // Side queueing: waiting entries and WCB drains, when stage 1 does not queue
  // ---------------------------------------------------------------------

  line_t            side_line;
  logic             side_miss;
  logic             side_fence_banks;
  logic             side_fence_done;
  logic             side_atomic;
  logic             side_wcb;
  logic             side_wcb_reserved;
  logic             side_reserved_live;

  assign side_miss = !s1_enqueue && miss_pick_valid;
  assign side_fence_banks = side_miss && (miss_entry[miss_pick_idx].kind == MISS_FENCE) && miss_entry[miss_pick_idx].bank_part;
  assign side_fence_done = side_miss && (miss_entry[miss_pick_idx].kind == MISS_FENCE) && !miss_entry[miss_pick_idx].bank_part;
  assign side_atomic = side_miss && (miss_entry[miss_pick_idx].kind != MISS_FENCE);
  assign side_wcb = !s1_enqueue && !miss_pick_valid && wcb_pick_valid;
  assign side_line = miss_pick_valid ? miss_entry[miss_pick_idx].addr[AddrW-1:OffsetW] : wcb_line[wcb_pick_idx];
  assign side_wcb_reserved = wcb_snap[wcb_pick_idx] && !miss_side_normal_hit && !wcb_side_normal_hit;
  assign side_reserved_live = wcb_side_reserved_hit &&
      !(rsp_write_ack && (rsp_wcb_idx == wcb_side_reserved_idx));

  // Queue pushes, WCB closes and hazards
  logic [NumBanks-1:0] normal_push;
  issue_desc_t         normal_desc;
  logic                drain_push;
  logic [BankW-1:0]    drain_bank;
  logic                wcb_close;
  logic [WcbIdxW-1:0]  wcb_close_idx;
  logic                wcb_close_reserved;
  logic                hazard_live;
  logic [WcbIdxW-1:0]  hazard_idx;
  logic                miss_hazard_set;
  logic [MissIdxW-1:0] miss_hazard_idx;

  always_comb begin
    normal_push = '0;
    normal_desc = '0;
    drain_push = 1'b0;
    drain_bank = '0;
    wcb_close = 1'b0;
    wcb_close_idx = '0;
    wcb_close_reserved = 1'b0;
    hazard_live = 1'b0;
    hazard_idx = '0;
    miss_hazard_set = 1'b0;
    miss_hazard_idx = '0;

    if (s1_enqueue) begin
      normal_desc.req_valid = 1'b1;
      normal_desc.miss_idx = miss_alloc_idx;
      if (s1_fence) begin
        normal_push = '1;
      end else begin
        normal_push[line_bank(s1_line[BankW-1:0])] = 1'b1;
        normal_desc.write_valid = s1_write_ahead;
        normal_desc.wcb_idx = wcb_s1_open_idx;
        wcb_close = s1_write_ahead;
        wcb_close_idx = wcb_s1_open_idx;
        hazard_live = s1_reserved_live;
        hazard_idx = wcb_s1_reserved_idx;
        miss_hazard_set = s1_reserved_live;
        miss_hazard_idx = miss_alloc_idx;
      end
    end else if (side_fence_banks) begin
      normal_push = '1;
      normal_desc.req_valid = 1'b1;
      normal_desc.miss_idx = miss_pick_idx;
    end else if (side_atomic) begin
      normal_push[line_bank(side_line[BankW-1:0])] = 1'b1;
      normal_desc.req_valid = 1'b1;
      normal_desc.miss_idx = miss_pick_idx;
      normal_desc.write_valid = wcb_side_open_hit;
      normal_desc.wcb_idx = wcb_side_open_idx;
      wcb_close = wcb_side_open_hit;
      wcb_close_idx = wcb_side_open_idx;
      hazard_live = side_reserved_live;
      hazard_idx = wcb_side_reserved_idx;
      miss_hazard_set = side_reserved_live;
      miss_hazard_idx = miss_pick_idx;
    end else if (side_wcb) begin
      wcb_close = 1'b1;
      wcb_close_idx = wcb_pick_idx;
      wcb_close_reserved = side_wcb_reserved;
      if (side_wcb_reserved) begin
        drain_push = 1'b1;
        drain_bank = line_bank(side_line[BankW-1:0]);
      end else begin
        normal_push[line_bank(side_line[BankW-1:0])] = 1'b1;
        normal_desc.write_valid = 1'b1;
        normal_desc.wcb_idx = wcb_pick_idx;
        hazard_live = side_reserved_live;
        hazard_idx = wcb_side_reserved_idx;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Data RAM and array updates
  // ---------------------------------------------------------------------

  logic             data_read;
  logic             data_write;
  logic [SetW-1:0]  data_set;
  logic [WayW-1:0]  data_way;
  logic [LineW-1:0] data_wdata;
  logic [LineW-1:0] merged_line;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      merged_line[8*byte_idx+:8] = s2_mask_q[byte_idx] ? s2_data_q[8*byte_idx+:8] :
          data_rdata[8*byte_idx+:8];
    end
  end

  always_comb begin
    data_read = 1'b0;
    data_write = 1'b0;
    data_set = s1_set;
    data_way = s1_way_q;
    data_wdata = s1_fill_line;
    if (s2_valid_q && s2_store_write_q) begin
      data_write = 1'b1;
      data_set = s2_set_q;
      data_way = s2_way_q;
      data_wdata = merged_line;
    end else if (s1_load_hit || s1_store_write) begin
      data_read = 1'b1;
      data_way = array_hit_way;
    end else if (s1_replay) begin
      data_read = 1'b1;
    end else if (s1_install && !s1_err_q) begin
      data_write = 1'b1;
    end
  end

  assign flash_now = inval_req_i || (s2_valid_q && s2_flash_q);

  rz_l1_array u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_read_i   (tag_read),
      .tag_write_i  (tag_write),
      .tag_set_i    (tag_set),
      .tag_way_i    (victim_way),
      .tag_wdata_i  (item_line[LineAddrW-1:SetW]),
      .lookup_i     (s1_load || s1_store || s1_atomic || s1_atomic_done),
      .lookup_set_i (s1_set),
      .lookup_tag_i (s1_line[LineAddrW-1:SetW]),
      .lookup_hit_o (array_hit),
      .lookup_way_o (array_hit_way),
      .hold_i       (s1_install),
      .hold_set_i   (s1_set),
      .hold_way_i   (s1_way_q),
      .victim_way_o (victim_way),
      .data_req_i   (data_read || data_write),
      .data_write_i (data_write),
      .data_set_i   (data_set),
      .data_way_i   (data_way),
      .data_wdata_i (data_wdata),
      .data_rdata_o (data_rdata),
      .evict_i      (tag_write),
      .drop_i       ((s1_atomic || s1_atomic_done) && array_hit),
      .drop_set_i   (s1_set),
      .drop_way_i   (array_hit_way),
      .install_i    (s1_installs),
      .install_set_i(s1_set),
      .install_way_i(s1_way_q),
      .touch_i      (s1_load_hit || s1_installs),
      .touch_set_i  (s1_set),
      .touch_way_i  (s1_load_hit ? array_hit_way : s1_way_q),
      .flash_i      (flash_now)
  );

  // ---------------------------------------------------------------------
  // Write-combining buffer
  // ---------------------------------------------------------------------

  rz_l1_wcb #(
      .NumBanks(NumBanks)
  ) u_wcb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .store_i            (s1_store && (s1_mask_q != '0)),
      .store_line_i       (s1_line),
      .store_mask_i       (s1_mask_q),
      .store_data_i       (s1_data_q),
      .free_o             (wcb_free),
      .s1_line_i          (s1_line),
      .s1_open_hit_o      (wcb_s1_open_hit),
      .s1_open_idx_o      (wcb_s1_open_idx),
      .s1_reserved_hit_o  (wcb_s1_reserved_hit),
      .s1_reserved_idx_o  (wcb_s1_reserved_idx),
      .side_line_i        (side_line),
      .side_open_hit_o    (wcb_side_open_hit),
      .side_open_idx_o    (wcb_side_open_idx),
      .side_reserved_hit_o(wcb_side_reserved_hit),
      .side_reserved_idx_o(wcb_side_reserved_idx),
      .side_normal_hit_o  (wcb_side_normal_hit),
      .cfg_high_water_i   (cfg_wcb_high_water_i),
      .cfg_age_limit_i    (cfg_wcb_age_limit_i),
      .pick_valid_o       (wcb_pick_valid),
      .pick_idx_o         (wcb_pick_idx),
      .close_i            (wcb_close),
      .close_idx_i        (wcb_close_idx),
      .close_reserved_i   (wcb_close_reserved),
      .close_drain_i      (side_wcb && wcb_snap[wcb_pick_idx]),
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

  // ---------------------------------------------------------------------
  // Miss table
  // ---------------------------------------------------------------------

  logic                retire;
  logic [MissIdxW-1:0] retire_idx;

  assign retire = (select_item && item.atomic) || select_done;
  assign retire_idx = select_done ? miss_done_idx : item.miss_idx;

  rz_l1_miss #(
      .NumBanks (NumBanks),
      .SyncSlots(Cfg.sync_slots)
  ) u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s1_line_i         (s1_line),
      .s1_joinable_o     (miss_joinable),
      .s1_joinable_idx_o (miss_joinable_idx),
      .mark_line_i       (s1_store || s1_atomic || s1_atomic_done),
      .flash_i           (flash_now),
      .free_count_o      (miss_free_count),
      .alloc_idx_o       (miss_alloc_idx),
      .alloc_i           (s1_alloc),
      .alloc_entry_i     (s1_entry),
      .alloc_out_i       (s1_enqueue),
      .alloc_no_install_i(s1_load_alloc && miss_joinable),
      .slot_free_o       (miss_slot_free),
      .waiter_free_o     (waiter_free),
      .join_i            (s1_join),
      .join_idx_i        (miss_joinable_idx),
      .join_tag_i        (s1_tag_q),
      .replay_idx_i      (current_idx_q),
      .replay_found_o    (replay_found),
      .replay_tag_o      (replay_tag),
      .replay_take_i     (select_replay),
      .pick_valid_o      (miss_pick_valid),
      .pick_idx_o        (miss_pick_idx),
      .pick_take_i       (side_miss),
      .pick_done_i       (side_fence_done),
      .hazard_set_i      (miss_hazard_set),
      .hazard_set_idx_i  (miss_hazard_idx),
      .hazard_wcb_idx_i  (hazard_idx),
      .hazard_clear_i    (rsp_write_ack),
      .hazard_clear_wcb_i(rsp_wcb_idx),
      .sent_i            (miss_send),
      .sent_idx_i        (miss_send_idx),
      .fill_i            (rsp_data_kind),
      .fill_idx_i        (rsp_miss_idx),
      .fence_rsp_i       (rsp_fence),
      .fence_idx_i       (rsp_miss_idx),
      .fence_bank_i      (rsp_bank),
      .fence_err_i       (xrsp_i.err),
      .retire_i          (retire),
      .retire_idx_i      (retire_idx),
      .fill_done_i       (engine_finish),
      .fill_done_idx_i   (current_idx_q),
      .done_valid_o      (miss_done_valid),
      .done_idx_o        (miss_done_idx),
      .drain_request_o   (miss_drain_request),
      .drain_snapshot_i  (drain_snapshot),
      .drain_finish_i    (drain_finish),
      .side_line_i       (side_line),
      .side_normal_hit_o (miss_side_normal_hit),
      .bank_busy_o       (miss_bank_busy),
      .entry_o           (miss_entry),
      .no_install_o      (miss_no_install),
      .hazard_o          (miss_hazard),
      .sent_o            (miss_sent),
      .out_o             (miss_out),
      .err_o             (miss_err)
  );

  // ---------------------------------------------------------------------
  // Fill buffer
  // ---------------------------------------------------------------------

  fill_rec_t fill_push_rec;

  assign fill_push_rec.atomic = (xrsp_i.kind == RZ_XRSP_ATOMIC);
  assign fill_push_rec.miss_idx = rsp_miss_idx;
  assign fill_push_rec.err = xrsp_i.err;
  assign fill_push_rec.inval = xrsp_i.inval;

  rz_l1_fill u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_data_kind && !(select_item && bypass_item)),
      .push_rec_i (fill_push_rec),
      .push_data_i(xrsp_i.data),
      .valid_o    (fill_valid),
      .head_o     (fill_head),
      .pop_i      (select_item && fill_valid),
      .pop_data_o (fill_data)
  );

  // ---------------------------------------------------------------------
  // Drain engine and issue
  // ---------------------------------------------------------------------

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

  // Normal-lane busy state from the previous cycle. Anything that became
  // busy since then is still in its bank queue, which the issue unit checks.
  logic [NumBanks-1:0] bank_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_busy_q <= '0;
    else bank_busy_q <= miss_bank_busy | wcb_bank_busy;
  end

  rz_l1_issue #(
      .NumBanks(NumBanks),
      .xreq_t  (xreq_t)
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
      .wcb_send_o            (wcb_send),
      .wcb_send_idx_o        (wcb_send_idx),
      .wcb_send_reserved_o   (wcb_send_reserved),
      .miss_send_o           (miss_send),
      .miss_send_idx_o       (miss_send_idx),
      .xreq_valid_o          (xreq_valid_o),
      .xreq_o                (xreq_o),
      .xreq_bank_o           (xreq_bank_o),
      .xreq_lane_o           (xreq_lane_o),
      .xreq_credit_normal_i  (xreq_credit_normal_i),
      .xreq_credit_reserved_i(xreq_credit_reserved_i)
  );

  // ---------------------------------------------------------------------
  // Stage registers and the fill engine
  // ---------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s1_op_q         <= OP_LOAD;
      s1_addr_q       <= '0;
      s1_mask_q       <= '0;
      s1_amo_q        <= RZ_AMO_LOAD;
      s1_size64_q     <= 1'b0;
      s1_operand_q    <= '0;
      s1_compare_q    <= '0;
      s1_order_q      <= RZ_ORD_RELAXED;
      s1_scope_q      <= RZ_SCOPE_WG;
      s1_tag_q        <= '0;
      s1_way_q        <= '0;
      s1_err_q        <= 1'b0;
      s1_flash_q      <= 1'b0;
      s1_from_fill_q  <= 1'b0;
      s1_word_q       <= 1'b0;
      s1_miss_q       <= '0;
      current_valid_q <= 1'b0;
      current_idx_q   <= '0;
      current_set_q   <= '0;
      current_way_q   <= '0;
      current_err_q   <= 1'b0;
    end else begin
      s1_valid_q <= cu_fire || select_replay || select_item || select_done;
      s1_err_q <= 1'b0;
      s1_flash_q <= 1'b0;
      s1_from_fill_q <= 1'b0;
      s1_word_q <= 1'b0;

      if (cu_fire) begin
        unique case (cu_req_i.op)
          RZ_OP_LOAD:   s1_op_q <= OP_LOAD;
          RZ_OP_STORE:  s1_op_q <= OP_STORE;
          RZ_OP_ATOMIC: s1_op_q <= OP_ATOMIC;
          default:      s1_op_q <= OP_FENCE;
        endcase
        s1_addr_q    <= cu_req_i.addr;
        s1_mask_q    <= cu_req_i.mask;
        s1_amo_q     <= cu_req_i.amo;
        s1_size64_q  <= cu_req_i.size64;
        s1_operand_q <= cu_req_i.operand;
        s1_compare_q <= cu_req_i.compare;
        s1_order_q   <= cu_req_i.order;
        s1_scope_q   <= cu_req_i.scope;
        s1_tag_q     <= cu_req_i.tag;
      end else if (select_replay) begin
        s1_op_q <= OP_REPLAY;
        s1_addr_q <= AddrW'({current_set_q, OffsetW'(0)});
        s1_way_q <= current_way_q;
        s1_tag_q <= replay_tag;
        s1_err_q <= current_err_q;
      end else if (select_item) begin
        s1_op_q <= item.atomic ? OP_RESPOND : OP_INSTALL;
        s1_addr_q <= {item_line, OffsetW'(0)};
        s1_way_q <= victim_way;
        s1_tag_q <= miss_entry[item.miss_idx].tag;
        s1_err_q <= item.err;
        s1_flash_q <= item.atomic && has_acquire(miss_entry[item.miss_idx].order) &&
            (item.inval || (miss_entry[item.miss_idx].scope != RZ_SCOPE_WG));
        s1_from_fill_q <= fill_valid;
        s1_word_q <= item.atomic;
        s1_miss_q <= item.miss_idx;
      end else if (select_done) begin
        s1_op_q <= OP_RESPOND;
        s1_tag_q <= miss_entry[miss_done_idx].tag;
        s1_err_q <= miss_err[miss_done_idx];
        s1_flash_q <= has_acquire(miss_entry[miss_done_idx].order);
      end

      if (item_install) begin
        current_valid_q <= 1'b1;
        current_idx_q <= item.miss_idx;
        current_set_q <= item_line[SetW-1:0];
        current_way_q <= victim_way;
        current_err_q <= item.err;
      end else if (engine_finish) begin
        current_valid_q <= 1'b0;
      end
    end
  end

  // Line data of stage 1: store data, a bypassed response, or zero
  always_ff @(posedge clk_i) begin
    if (cu_fire) s1_data_q <= cu_req_i.data;
    else if (select_item) s1_data_q <= xrsp_i.data;
    else if (select_done) s1_data_q <= '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q       <= 1'b0;
      s2_respond_q     <= 1'b0;
      s2_use_ram_q     <= 1'b0;
      s2_zero_q        <= 1'b0;
      s2_store_write_q <= 1'b0;
      s2_tag_q         <= '0;
      s2_err_q         <= 1'b0;
      s2_flash_q       <= 1'b0;
      s2_set_q         <= '0;
      s2_way_q         <= '0;
      s2_mask_q        <= '0;
    end else begin
      s2_valid_q       <= s1_valid_q;
      s2_respond_q     <= s1_load_hit || s1_store || (s1_fence && !s1_fence_alloc) || s1_install ||
          s1_replay || s1_respond;
      s2_use_ram_q     <= s1_load_hit || s1_replay;
      s2_zero_q        <= s1_store || s1_fence;
      s2_store_write_q <= s1_store_write;
      s2_tag_q         <= s1_tag_q;
      s2_err_q         <= s1_err_q;
      s2_flash_q       <= s1_respond && s1_flash_q;
      s2_set_q         <= s1_set;
      s2_way_q         <= array_hit_way;
      s2_mask_q        <= s1_mask_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      if (s1_word_q) s2_data_q <= LineW'(s1_fill_line[WordW-1:0]);
      else s2_data_q <= s1_fill_line;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: the CU response
  // ---------------------------------------------------------------------

  always_comb begin
    cu_rsp_o = '0;
    cu_rsp_o.tag = s2_tag_q;
    cu_rsp_o.err = s2_err_q;
    if (s2_use_ram_q) cu_rsp_o.data = data_rdata;
    else if (!s2_zero_q) cu_rsp_o.data = s2_data_q;
  end

  assign cu_rsp_valid_o = s2_valid_q && s2_respond_q;

`ifndef SYNTHESIS
  // No line is in flight on both lanes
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
  data_port_free_after_store_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_store_write_q |-> !s1_valid_q);
  one_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({cu_fire, select_replay, select_item, select_done}));
  alloc_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_alloc |-> (miss_free_count != '0));
  response_id_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xrsp_valid_i && (xrsp_i.kind != RZ_XRSP_DRAIN_CMD) |->
      (xrsp_i.kind == RZ_XRSP_WRITE_ACK) ? (32'(xrsp_i.id) < WcbEntries) : (32'(xrsp_i.id) < MissEntries));
  cu_request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cu_req_valid_i && !cu_req_ready_o |=> cu_req_valid_i);
  install_entry_filled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_install |-> !miss_out[s1_miss_q]);
`endif

endmodule
