// Unit testbench of rz_l2_bank, one test per run (+test=NAME)
module tb_rz_l2_bank #(
    parameter int unsigned XbarDepth = rz_pkg::RzDefaultCfg.xbar_depth
);
  import rz_pkg::*;

  localparam int unsigned NumCu = 16;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankIndex = 5;
  localparam int unsigned BankBits = 3;
  localparam int unsigned SetBits = 6;
  localparam rz_cfg_t Cfg = '{
      num_cu: NumCu,
      num_banks: NumBanks,
      det_entries: RzDefaultCfg.det_entries,
      sync_slots: RzDefaultCfg.sync_slots,
      xbar_depth: XbarDepth,
      wbq_depth: RzDefaultCfg.wbq_depth,
      addr_w: AddrW
  };
  localparam int unsigned Queues = NumCu * NumLanes;
  localparam int unsigned SyncSlots = Cfg.sync_slots;

  // Bounded waits of the interface specification, for the default build
  localparam longint unsigned WayWaitBound = 1536;
  localparam int unsigned WalksAheadBound = NumCu - 1;
  localparam int unsigned L2Ways = rz_l2_pkg::L2Ways;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineW-1:0] data_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic                     xreq_valid;
  logic                     xreq_ready;
  rz_xreq_t                 xreq;
  rz_lane_e                 xreq_lane;
  logic                     done_valid;
  logic         [CuIdW-1:0] done_cu;
  rz_lane_e                 done_lane;
  logic                     done_retry;
  logic                     xrsp_valid;
  rz_xrsp_t                 xrsp;
  logic         [CuIdW-1:0] xrsp_cu;
  rz_lane_e                 xrsp_lane;
  logic         [NumCu-1:0] credit_normal;
  logic         [NumCu-1:0] credit_reserved;
  logic                     rd_valid;
  logic                     rd_ready;
  rz_mem_rd_t               rd;
  logic                     fill_valid;
  rz_mem_fill_t             fill;
  logic                     wb_valid;
  logic                     wb_ready;
  rz_mem_wb_t               wb;
  logic                     drain_req;
  logic                     mem_drain_done;
  logic                     err_valid;
  logic         [AddrW-1:0] err_addr;
  logic         [CuIdW-1:0] err_cu;
  logic                     maint_req = 1'b0;
  logic                     maint_invalidate = 1'b0;
  logic                     maint_done;
  logic                     event_promotion;
  logic                     event_drain_cmd;
  logic                     event_evict_pending;

  rz_l2_bank #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .bank_index_i          (BankIdW'(BankIndex)),
      .xreq_valid_i          (xreq_valid),
      .xreq_ready_o          (xreq_ready),
      .xreq_i                (xreq),
      .xreq_lane_i           (xreq_lane),
      .xreq_done_valid_o     (done_valid),
      .xreq_done_cu_o        (done_cu),
      .xreq_done_lane_o      (done_lane),
      .xreq_done_retry_o     (done_retry),
      .xrsp_valid_o          (xrsp_valid),
      .xrsp_o                (xrsp),
      .xrsp_cu_o             (xrsp_cu),
      .xrsp_lane_o           (xrsp_lane),
      .xrsp_credit_normal_i  (credit_normal),
      .xrsp_credit_reserved_i(credit_reserved),
      .mem_rd_valid_o        (rd_valid),
      .mem_rd_ready_i        (rd_ready),
      .mem_rd_o              (rd),
      .mem_fill_valid_i      (fill_valid),
      .mem_fill_i            (fill),
      .mem_wb_valid_o        (wb_valid),
      .mem_wb_ready_i        (wb_ready),
      .mem_wb_o              (wb),
      .mem_drain_req_o       (drain_req),
      .mem_drain_done_i      (mem_drain_done),
      .err_valid_o           (err_valid),
      .err_addr_o            (err_addr),
      .err_cu_o              (err_cu),
      .maint_req_i           (maint_req),
      .maint_invalidate_i    (maint_invalidate),
      .maint_done_o          (maint_done),
      .event_promotion_o     (event_promotion),
      .event_drain_cmd_o     (event_drain_cmd),
      .event_evict_pending_o (event_evict_pending)
  );

  // Knobs, set per test
  int unsigned     offer_pct = 100;
  int unsigned     credit_pct = 100;
  int unsigned     rd_ready_pct = 100;
  int unsigned     wb_ready_pct = 100;
  int unsigned     lat_min = 4;
  int unsigned     lat_max = 40;
  bit              hold_fills = 1'b0;
  int unsigned     b_lat_max = 0;
  int unsigned     withdraw_pct = 0;
  bit              hold_answers = 1'b0;
  bit              hold_reserved_credit[NumCu];

  // Counters
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  int unsigned     commits = 0;
  int unsigned     retries = 0;
  int unsigned     responses = 0;
  int unsigned     mem_reads = 0;
  int unsigned     mem_wbs = 0;
  int unsigned     err_pulses = 0;
  int unsigned     fill_errors = 0;
  int unsigned     drains = 0;
  int unsigned     sys_checks = 0;
  int unsigned     commands = 0;
  int unsigned     merges = 0;
  int unsigned     merge_fills = 0;
  int unsigned     retire_fills = 0;
  int unsigned     drain_cmd_events = 0;
  bit              bank_was_reset = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  // Address helpers
  function automatic line_t make_line(int unsigned tag, int unsigned set);
    return line_t'((longint'(tag) << (BankBits + SetBits)) | (longint'(set) << BankBits) |
                   longint'(BankIndex));
  endfunction

  function automatic logic [AddrW-1:0] make_addr(line_t line, int unsigned offset);
    return {line, OffsetW'(offset)};
  endfunction

  // Memory contents before any write, the same in the memory model and golden
  function automatic data_t init_line(line_t line);
    data_t value;
    for (int unsigned i = 0; i < LineW / 32; i++) begin
      value[i*32+:32] = 32'(line) * 32'h9e37_79b1 ^ (32'(i) * 32'h85eb_ca6b) ^ 32'h1234_5678;
    end
    return value;
  endfunction

  // Golden image of every line, in commit order
  data_t gold[line_t];
  data_t mem[line_t];
  bit    touched[line_t];
  bit    poisoned[line_t];
  bit    poison_once[line_t];

  function automatic data_t gold_get(line_t line);
    return gold.exists(line) ? gold[line] : init_line(line);
  endfunction

  function automatic data_t mem_get(line_t line);
    return mem.exists(line) ? mem[line] : init_line(line);
  endfunction

  // Memory as seen once a write-back has its B response, and the cycle of
  // the last committed write to each line
  data_t acked[line_t];
  longint unsigned last_write[line_t];

  function automatic data_t acked_get(line_t line);
    return acked.exists(line) ? acked[line] : init_line(line);
  endfunction

  // Another master writes memory behind the bank
  task automatic external_write(line_t line, int unsigned offset, logic [63:0] value);
    data_t data;
    data = mem_get(line);
    data[offset*8+:64] = value;
    mem[line] = data;
    acked[line] = data;
  endtask

  // Request queues, one per (CU, lane), and the pipeline occupancy
  rz_xreq_t        pending     [Queues] [$];
  bit              in_pipe      [Queues];
  longint unsigned accept_cycle [Queues];
  longint unsigned t_entry_cycle[Queues];
  bit              retried_last [Queues];
  int unsigned     behind_retried = 0;
  int unsigned     next_id     [ NumCu];
  int unsigned     rr_cu = 0;

  function automatic int unsigned queue_of(int unsigned cu, rz_lane_e lane);
    return cu * NumLanes + int'(lane);
  endfunction

  // Expected responses by {cu, id}
  typedef struct {
    rz_xrsp_kind_e   kind;
    data_t           data;
    bit              err;
    bit              err_allowed;
    bit              inval;
    bit              inval_free;
    bit              acquire_type;
    longint unsigned commit_cycle;
    longint unsigned accept_cycle;
    int unsigned     sys;
    line_t           line;
    int unsigned     base;
    bit              size64;
    logic [63:0]     result;
  } expect_t;

  expect_t expected[int unsigned];
  int unsigned acquires_out[NumCu];
  logic [NumCu-1:0] stale_cus[longint unsigned];

  // Reserved response lane, one slot per CU, and drain-dones still to send.
  // The L1 answers a drain command once the crossbar has handed it over.
  typedef struct {
    int unsigned     cu;
    longint unsigned due;
  } answer_t;

  bit              command_slot         [NumCu];
  answer_t         answers              [    $];
  data_t           seen_data            [int unsigned];
  bit              seen_err             [int unsigned];
  int unsigned     outstanding_ids      [NumCu];
  longint unsigned last_rsp_latency = 0;
  longint unsigned max_hit_latency = 0;
  int unsigned     responses_to  [NumCu];
  longint unsigned command_cycle = 0;

  // Request builders
  task automatic push(int unsigned cu, rz_lane_e lane, rz_xreq_t flit);
    flit.cu = CuIdW'(cu);
    flit.id = TxnIdW'(next_id[cu]);
    next_id[cu] = (next_id[cu] + 1) % 256;
    pending[queue_of(cu, lane)].push_back(flit);
  endtask

  function automatic rz_xreq_t blank(rz_xreq_kind_e kind, logic [AddrW-1:0] addr);
    rz_xreq_t flit;
    flit = '0;
    flit.kind = kind;
    flit.addr = addr;
    flit.order = RZ_ORD_RELAXED;
    flit.scope = RZ_SCOPE_AGENT;
    return flit;
  endfunction

  task automatic read(int unsigned cu, line_t line);
    push(cu, RZ_LANE_NORMAL, blank(RZ_XREQ_READ, make_addr(line, 0)));
  endtask

  task automatic write(int unsigned cu, line_t line, logic [LineBytes-1:0] mask, data_t data,
                       bit drain = 1'b0);
    rz_xreq_t flit;
    flit = blank(RZ_XREQ_WRITE, make_addr(line, 0));
    flit.mask = mask;
    flit.data = data;
    flit.drain = drain;
    push(cu, drain ? RZ_LANE_RESERVED : RZ_LANE_NORMAL, flit);
  endtask

  task automatic atomic(int unsigned cu, line_t line, int unsigned offset, rz_amo_e amo, bit size64,
                        logic [63:0] operand, logic [63:0] compare = '0,
                        rz_order_e order = RZ_ORD_RELAXED, rz_scope_e scope = RZ_SCOPE_AGENT);
    rz_xreq_t flit;
    flit = blank(RZ_XREQ_ATOMIC, make_addr(line, offset));
    flit.amo = amo;
    flit.size64 = size64;
    flit.data[63:0] = operand;
    flit.data[127:64] = compare;
    flit.order = order;
    flit.scope = scope;
    push(cu, RZ_LANE_NORMAL, flit);
  endtask

  task automatic fence(int unsigned cu);
    rz_xreq_t flit;
    flit = blank(RZ_XREQ_FENCE, '0);
    flit.order = RZ_ORD_ACQUIRE;
    push(cu, RZ_LANE_NORMAL, flit);
  endtask

  task automatic fence_sys(int unsigned cu, rz_order_e order);
    rz_xreq_t flit;
    flit = blank(RZ_XREQ_FENCE, '0);
    flit.order = order;
    flit.scope = RZ_SCOPE_SYSTEM;
    push(cu, RZ_LANE_NORMAL, flit);
  endtask

  task automatic atomic_sys(int unsigned cu, line_t line, int unsigned offset, rz_amo_e amo,
                            bit size64, logic [63:0] operand, rz_order_e order = RZ_ORD_RELAXED);
    rz_xreq_t flit;
    flit = blank(RZ_XREQ_ATOMIC, make_addr(line, offset));
    flit.amo = amo;
    flit.size64 = size64;
    flit.data[63:0] = operand;
    flit.order = order;
    flit.scope = ($urandom_range(3) == 0) ? RZ_SCOPE_RSVD : RZ_SCOPE_SYSTEM;
    push(cu, RZ_LANE_NORMAL, flit);
  endtask

  task automatic drain_done(int unsigned cu);
    push(cu, RZ_LANE_RESERVED, blank(RZ_XREQ_DRAIN_DONE, '0));
  endtask

  function automatic data_t random_data();
    data_t value;
    for (int unsigned i = 0; i < LineW / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LineBytes-1:0] random_mask();
    logic [LineBytes-1:0] mask;
    int unsigned start;
    int unsigned length;
    unique case ($urandom_range(
        3
    ))
      0: mask = '1;
      1: mask = {$urandom, $urandom};
      2: begin
        start  = $urandom_range(63);
        length = $urandom_range(16, 1);
        mask   = '0;
        for (int unsigned b = start; b < start + length && b < 64; b++) mask[b] = 1'b1;
      end
      default: mask = LineBytes'(64'hff) << (8 * $urandom_range(7));
    endcase
    if (mask == '0) mask[0] = 1'b1;
    return mask;
  endfunction

  // Atomic reference, written from the operation table
  function automatic void amo_model(rz_amo_e amo, bit size64, logic [63:0] old,
                                    logic [63:0] operand, logic [63:0] compare,
                                    output logic [63:0] result, output bit writes);
    longint signed old_s;
    longint signed op_s;
    int signed old_w;
    int signed op_w;
    writes = 1'b1;
    if (!size64) begin
      old = {32'h0, old[31:0]};
      operand = {32'h0, operand[31:0]};
      compare = {32'h0, compare[31:0]};
    end
    old_s  = old;
    op_s   = operand;
    old_w  = old[31:0];
    op_w   = operand[31:0];
    result = old;
    case (amo)
      RZ_AMO_LOAD: writes = 1'b0;
      RZ_AMO_STORE: result = operand;
      RZ_AMO_ADD: result = old + operand;
      RZ_AMO_SMIN:
      result = size64 ? ((old_s < op_s) ? old : operand) : ((old_w < op_w) ? old : operand);
      RZ_AMO_SMAX:
      result = size64 ? ((old_s > op_s) ? old : operand) : ((old_w > op_w) ? old : operand);
      RZ_AMO_UMIN: result = (old < operand) ? old : operand;
      RZ_AMO_UMAX: result = (old > operand) ? old : operand;
      RZ_AMO_XCHG: result = operand;
      RZ_AMO_CAS: result = (old == compare) ? operand : old;
      default: writes = 1'b0;
    endcase
    if (!size64) result = {32'h0, result[31:0]};
  endfunction

  function automatic bit amo_illegal(rz_xreq_t flit);
    if (int'(flit.amo) > int'(RZ_AMO_CAS)) return 1'b1;
    if (flit.size64) return flit.addr[2:0] != 3'd0;
    return flit.addr[1:0] != 2'd0;
  endfunction

  // The bank performs accesses to one line in the order they commit (done
  // without retry), so we update the golden image at each commit and check
  // every response against the value recorded there.
  task automatic commit(rz_xreq_t flit, int unsigned queue);
    expect_t exp;
    line_t line;
    data_t value;
    logic [63:0] old;
    logic [63:0] result;
    bit writes;
    int unsigned base;

    commits++;
    line = flit.addr[AddrW-1:OffsetW];
    exp = '{
        kind: RZ_XRSP_READ,
        data: '0,
        err: 1'b0,
        err_allowed: 1'b0,
        inval: 1'b0,
        inval_free: 1'b0,
        acquire_type: 1'b0,
        commit_cycle: cycle,
        accept_cycle: accept_cycle[queue],
        sys: 0,
        line: line,
        base: 0,
        size64: 1'b0,
        result: '0
    };
    case (flit.kind)
      RZ_XREQ_READ: begin
        touched[line] = 1'b1;
        exp.kind = RZ_XRSP_READ;
        exp.data = gold_get(line);
        exp.err_allowed = poisoned.exists(line);
      end
      RZ_XREQ_WRITE: begin
        touched[line] = 1'b1;
        value = gold_get(line);
        for (int unsigned b = 0; b < LineBytes; b++) begin
          if (flit.mask[b]) value[b*8+:8] = flit.data[b*8+:8];
        end
        gold[line] = value;
        last_write[line] = cycle;
        exp.kind = RZ_XRSP_WRITE_ACK;
      end
      RZ_XREQ_ATOMIC: begin
        exp.kind = RZ_XRSP_ATOMIC;
        exp.inval = (flit.order == RZ_ORD_ACQUIRE) || (flit.order == RZ_ORD_ACQ_REL);
        exp.acquire_type = exp.inval;
        if (amo_illegal(flit)) begin
          exp.err = 1'b1;
          if (!(err_valid && err_addr == flit.addr && err_cu == flit.cu)) begin
            fail($sformatf(
                 "missing error pulse for illegal atomic cu %0d addr %h", flit.cu, flit.addr));
          end
        end else begin
          touched[line] = 1'b1;
          value = gold_get(line);
          base = flit.size64 ? 8 * int'(flit.addr[5:3]) : 4 * int'(flit.addr[5:2]);
          old = flit.size64 ? value[base*8+:64] : {32'h0, value[base*8+:32]};
          amo_model(flit.amo, flit.size64, old, flit.data[63:0], flit.data[127:64], result, writes);
          if (writes) begin
            if (flit.size64) value[base*8+:64] = result;
            else value[base*8+:32] = result[31:0];
            gold[line] = value;
            last_write[line] = cycle;
          end
          exp.data = data_t'(old);
          inval_model(flit, exp);
          if (flit.scope >= RZ_SCOPE_SYSTEM) begin
            exp.sys = 2;
            exp.base = base;
            exp.size64 = flit.size64;
            exp.result = writes ? result : old;
          end
        end
      end
      RZ_XREQ_FENCE: begin
        exp.kind = RZ_XRSP_FENCE;
        exp.inval = (flit.order == RZ_ORD_ACQUIRE) || (flit.order == RZ_ORD_ACQ_REL);
        exp.acquire_type = exp.inval;
        if (flit.scope >= RZ_SCOPE_SYSTEM && flit.order != RZ_ORD_RELAXED) exp.sys = 1;
      end
      default: return;
    endcase
    if (expected.exists({flit.cu, flit.id})) begin
      fail($sformatf("id %0d of cu %0d reused while outstanding", flit.id, flit.cu));
    end
    expected[{flit.cu, flit.id}] = exp;
    if (exp.acquire_type) acquires_out[flit.cu]++;
  endtask

  // When a system-scope response leaves, memory holds every write committed
  // before it, on each line not written since then
  task automatic check_memory(expect_t exp);
    data_t value;
    logic [63:0] word;
    if (exp.sys == 1) begin
      sys_checks++;
      foreach (touched[line]) begin
        if (poisoned.exists(line)) continue;
        if (last_write.exists(line) && last_write[line] >= exp.commit_cycle) continue;
        if (acked_get(line) != gold_get(line)) begin
          fail($sformatf("system fence answered before line %h reached memory", line));
        end
      end
    end else if (exp.sys == 2 && !exp.err && last_write.exists(
            exp.line
        ) && last_write[exp.line] == exp.commit_cycle) begin
      sys_checks++;
      value = acked_get(exp.line);
      word  = exp.size64 ? value[exp.base*8+:64] : {32'h0, value[exp.base*8+:32]};
      if (word != exp.result) begin
        fail($sformatf(
             "system atomic on %h answered with memory holding %h, expected %h",
             exp.line,
             word,
             exp.result
             ));
      end
    end
  endtask

  // An L1 keeps at most SyncSlots acquires and acquire fences outstanding
  function automatic bit acquire_kind(rz_xreq_t flit);
    return ((flit.kind == RZ_XREQ_ATOMIC) || (flit.kind == RZ_XREQ_FENCE)) &&
        ((flit.order == RZ_ORD_ACQUIRE) || (flit.order == RZ_ORD_ACQ_REL));
  endfunction

  // Invalidate flag of an acquire atomic. For each 4-byte half we keep the
  // CUs that another CU's atomic write has made stale since their last
  // acquire of it. A stale acquirer must get the flag, any other may skip it.
  // A CU's own store ends every other release sequence, so it clears its bit.
  task automatic inval_model(rz_xreq_t flit, ref expect_t exp);
    logic [1:0] halves;
    logic [NumCu-1:0] others;
    bit acquire;
    bit stale;
    longint unsigned key;
    halves  = flit.size64 ? 2'b11 : {flit.addr[2], !flit.addr[2]};
    others  = ~(NumCu'(1) << flit.cu);
    acquire = (flit.order == RZ_ORD_ACQUIRE) || (flit.order == RZ_ORD_ACQ_REL);
    stale   = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (!halves[h]) continue;
      key = {flit.addr[AddrW-1:3], 1'(h)};
      if (!stale_cus.exists(key)) stale_cus[key] = '0;
      if (acquire && stale_cus[key][flit.cu]) stale = 1'b1;
    end
    exp.inval_free = acquire && !stale;
    for (int unsigned h = 0; h < 2; h++) begin
      if (!halves[h]) continue;
      key = {flit.addr[AddrW-1:3], 1'(h)};
      if (acquire) stale_cus[key][flit.cu] = 1'b0;
      if (flit.amo != RZ_AMO_LOAD) stale_cus[key] = stale_cus[key] | others;
      if (flit.amo == RZ_AMO_STORE) stale_cus[key][flit.cu] = 1'b0;
    end
  endtask

  // A drain command on the reserved lane is answered with drain-done after a
  // few cycles, as an L1 with an empty write-combining buffer would.
  task automatic check_command();
    commands++;
    if (xrsp.kind != RZ_XRSP_DRAIN_CMD) begin
      fail($sformatf("kind %0d on the reserved lane", xrsp.kind));
      return;
    end
    if (xrsp.bank != BankIdW'(BankIndex)) fail("wrong bank field in a drain command");
    if (command_slot[xrsp_cu])
      fail($sformatf("drain command to cu %0d without credit", xrsp_cu));
    foreach (answers[i]) begin
      if (answers[i].cu == xrsp_cu) fail($sformatf("second drain command to cu %0d", xrsp_cu));
    end
    command_slot[xrsp_cu] = 1'b1;
    command_cycle = cycle;
  endtask

  // Response check
  task automatic check_response();
    expect_t exp;
    int unsigned key;
    key = {xrsp_cu, xrsp.id};
    if (xrsp_lane == RZ_LANE_RESERVED) begin
      check_command();
      return;
    end
    if (xrsp.kind == RZ_XRSP_DRAIN_CMD) fail("drain command on the normal lane");
    responses++;
    responses_to[xrsp_cu]++;
    if (slots_used[xrsp_cu] >= XbarDepth) begin
      fail($sformatf("response to cu %0d without credit", xrsp_cu));
    end
    if (!expected.exists(key)) begin
      fail($sformatf("unexpected response cu %0d id %0d kind %0d", xrsp_cu, xrsp.id, xrsp.kind));
      return;
    end
    exp = expected[key];
    expected.delete(key);
    if (exp.acquire_type) acquires_out[xrsp_cu]--;
    check_memory(exp);
    seen_data[key]   = xrsp.data;
    seen_err[key]    = xrsp.err;
    last_rsp_latency = cycle - exp.accept_cycle + 1;
    if (xrsp.kind != exp.kind) begin
      fail($sformatf("cu %0d id %0d kind %0d, expected %0d", xrsp_cu, xrsp.id, xrsp.kind, exp.kind
           ));
    end else if (xrsp.bank != BankIdW'(BankIndex)) begin
      fail("wrong bank field");
    end else if (xrsp.inval != exp.inval && !exp.inval_free) begin
      fail($sformatf("cu %0d id %0d inval %0b", xrsp_cu, xrsp.id, xrsp.inval));
    end else if (xrsp.err) begin
      if (!exp.err && !exp.err_allowed) fail($sformatf("cu %0d id %0d error", xrsp_cu, xrsp.id));
    end else if (exp.err) begin
      fail($sformatf("cu %0d id %0d expected an error", xrsp_cu, xrsp.id));
    end else if ((xrsp.kind == RZ_XRSP_READ || xrsp.kind == RZ_XRSP_ATOMIC) &&
                 xrsp.data != exp.data) begin
      fail($sformatf(
           "cu %0d id %0d data mismatch kind %0d\n  got %h\n  exp %h",
           xrsp_cu,
           xrsp.id,
           xrsp.kind,
           xrsp.data,
           exp.data
           ));
    end
  endtask

  // Crossbar model of the response network. A normal crosspoint holds
  // XbarDepth flits and a reserved one holds one. The crossbar's output
  // register for each L1 takes at most one flit per cycle, a drain command
  // first, with credit_pct percent chance, and its credit comes back as a
  // pulse in the next cycle. A reserved credit held back by
  // hold_reserved_credit is returned once the hold ends.
  int unsigned slots_used     [NumCu];
  bit          normal_pulse   [NumCu];
  bit          reserved_pulse [NumCu];
  int unsigned reserved_owed  [NumCu];

  // Memory model
  typedef struct {
    line_t              line;
    logic [MshrIdW-1:0] mshr;
    data_t              data;
    bit                 err0;
    bit                 err1;
    int unsigned        beat;
    longint unsigned    due;
  } read_t;

  read_t reads[$];
  bit    mshr_busy[NumMshr];

  // Write-backs wait for their B response in order, and a drain completes
  // once every write-back handed over up to its request has one
  typedef struct {
    line_t           line;
    data_t           data;
    logic [63:0]     strb;
    longint unsigned due;
  } bresp_t;

  bresp_t                 bresps             [     $];
  longint unsigned        wb_handed = 0;
  longint unsigned        wb_acked = 0;
  longint unsigned        drain_target = 0;
  bit                     drain_open = 1'b0;
  bit                     drain_pulse = 1'b0;
  logic            [63:0] wb_strb_seen       [line_t];

  // Waits of system-scope fences and atomics for the walk engine. A wait runs
  // from the first retry of the request to its commit, and counts the walk
  // requests of other CUs that commit meanwhile.
  bit              turn_waiting      [Queues];
  longint unsigned turn_start        [Queues];
  int unsigned     turn_ahead        [Queues];
  longint unsigned worst_turn_wait = 0;
  int unsigned     worst_turn_ahead = 0;
  int unsigned     turn_waits = 0;

  function automatic bit walk_request(rz_xreq_t flit);
    if (flit.scope < RZ_SCOPE_SYSTEM) return 1'b0;
    if (flit.kind == RZ_XREQ_FENCE) return flit.order != RZ_ORD_RELAXED;
    return (flit.kind == RZ_XREQ_ATOMIC) && !amo_illegal(flit);
  endfunction

  function automatic void track_walk_turns(int unsigned q, bit retry);
    if (pending[q].size() == 0 || !walk_request(pending[q][0])) return;
    if (retry) begin
      if (!turn_waiting[q]) begin
        turn_waiting[q] = 1'b1;
        turn_start[q]   = cycle;
        turn_ahead[q]   = 0;
      end
      return;
    end
    for (int unsigned other = 0; other < Queues; other++) begin
      if (other != q && turn_waiting[other]) turn_ahead[other]++;
    end
    if (turn_waiting[q]) begin
      turn_waits++;
      if (cycle - turn_start[q] > worst_turn_wait) worst_turn_wait = cycle - turn_start[q];
      if (turn_ahead[q] > worst_turn_ahead) worst_turn_ahead = turn_ahead[q];
      if (turn_ahead[q] > WalksAheadBound) begin
        fail($sformatf("queue %0d waited %0d cycles behind %0d walks of other CUs", q,
                       cycle - turn_start[q], turn_ahead[q]));
      end
      turn_waiting[q] = 1'b0;
    end
  endfunction

  // Waits of a fence walk on the ways of the set it visits. We count, per
  // way not yet visited, the cycles it has an MSHR while the walk visits its
  // set. That also counts ways the walk has no need to visit, so it can only
  // overstate the wait.
  logic            [L2Ways-1:0] walk_visited;
  longint unsigned              walk_way_wait    [L2Ways];
  int unsigned                  walk_set_seen = 0;
  bit                           walk_was_visiting = 1'b0;
  longint unsigned              worst_way_wait = 0;
  bit                           measure_way_wait = 1'b0;

  always @(posedge clk) begin
    bit visiting;
    visiting = rst_n && (dut.u_walk.state_q == dut.u_walk.WalkVisit) && !dut.u_walk.single_q;
    if (!visiting || !walk_was_visiting || (int'(dut.walk_set) != walk_set_seen)) begin
      walk_visited = '0;
      foreach (walk_way_wait[w]) walk_way_wait[w] = 0;
    end
    if (visiting) begin
      walk_set_seen = int'(dut.walk_set);
      for (int unsigned w = 0; w < L2Ways; w++) begin
        if (!walk_visited[w] && dut.walk_lines[w].pending) begin
          walk_way_wait[w]++;
          if (measure_way_wait && walk_way_wait[w] > worst_way_wait) begin
            worst_way_wait = walk_way_wait[w];
          end
        end
      end
      if (dut.d_valid && (dut.d_src == rz_l2_pkg::L2_SRC_WALK) && !dut.dec_walk_retry) begin
        walk_visited[dut.d_way] = 1'b1;
      end
    end
    walk_was_visiting = visiting;
  end

  // An offer the bank did not take stays, as in the crossbar's offer
  // register, unless withdraw_pct lets it go
  bit          offer_held = 1'b0;
  int unsigned offer_queue = 0;

  // Drive at the falling edge
  always @(negedge clk) begin
    int unsigned pick;
    bit found;
    int unsigned q;
    xreq_valid <= 1'b0;
    xreq <= '0;
    xreq_lane <= RZ_LANE_NORMAL;
    fill_valid <= 1'b0;
    fill <= '0;
    if (rst_n) begin
      // Offer a head: reserved lane first, then normal, round-robin over CUs
      found = 1'b0;
      if (offer_held && ($urandom_range(99) >= withdraw_pct)) begin
        found = 1'b1;
        xreq_valid <= 1'b1;
        xreq <= pending[offer_queue][0];
        xreq_lane <= rz_lane_e'(offer_queue % NumLanes);
      end
      offer_held = 1'b0;
      if (!found && $urandom_range(99) < offer_pct) begin
        for (int lane = NumLanes - 1; lane >= 0 && !found; lane--) begin
          for (int unsigned k = 0; k < NumCu && !found; k++) begin
            pick = (rr_cu + k) % NumCu;
            q = queue_of(pick, rz_lane_e'(lane));
            if (pending[q].size() != 0 && !in_pipe[q] && !(acquire_kind(
                    pending[q][0]
                ) && acquires_out[pick] >= SyncSlots)) begin
              found = 1'b1;
              offer_queue = q;
              xreq_valid <= 1'b1;
              xreq <= pending[q][0];
              xreq_lane <= rz_lane_e'(lane);
            end
          end
        end
        rr_cu = (rr_cu + 1) % NumCu;
      end

      // One fill beat per cycle from any read that is due
      if (!hold_fills && reads.size() != 0) begin
        int unsigned start;
        start = $urandom_range(reads.size() - 1);
        for (int unsigned k = 0; k < reads.size(); k++) begin
          int unsigned i;
          i = (start + k) % reads.size();
          if (reads[i].due <= cycle) begin
            fill_valid <= 1'b1;
            fill.mshr  <= reads[i].mshr;
            fill.last  <= (reads[i].beat == 1);
            fill.data  <= reads[i].data[reads[i].beat*BeatW+:BeatW];
            fill.err   <= (reads[i].beat == 0) ? reads[i].err0 : reads[i].err1;
            if (reads[i].beat == 0) begin
              reads[i].beat = 1;
              reads[i].due  = cycle + $urandom_range(3);
            end else begin
              mshr_busy[reads[i].mshr] = 1'b0;
              reads.delete(i);
            end
            break;
          end
        end
      end
    end

    for (int unsigned c = 0; c < NumCu; c++) begin
      credit_normal[c]   <= rst_n && normal_pulse[c];
      credit_reserved[c] <= rst_n && reserved_pulse[c];
    end
    mem_drain_done <= rst_n && drain_pulse;
    drain_pulse = 1'b0;
    rd_ready <= rst_n && ($urandom_range(99) < rd_ready_pct);
    wb_ready <= rst_n && ($urandom_range(99) < wb_ready_pct);
  end

  // Sample at the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (xreq_ready || done_valid || xrsp_valid || rd_valid || wb_valid || err_valid ||
          drain_req) begin
        fail("valid or ready output high in reset");
      end
      offer_held = 1'b0;
    end else begin
      cycle++;

      // Crossbar side
      if (xreq_valid && xreq_ready) begin
        int unsigned q;
        q = queue_of(xreq.cu, xreq_lane);
        if (in_pipe[q]) fail("accepted a second flit of one CU and lane");
        for (int unsigned i = 0; i < 2; i++) begin
          if (dut.u_req_input.valid_q[i] && (dut.u_req_input.req_q[i].cu != xreq.cu) &&
              retried_last[queue_of(dut.u_req_input.req_q[i].cu, dut.u_req_input.req_q[i].lane)]) begin
            behind_retried++;
          end
        end
        in_pipe[q] = 1'b1;
        accept_cycle[q] = cycle;
      end
      offer_held = xreq_valid && !xreq_ready;
      if (dut.u_tag_stage.xreq_load) begin
        t_entry_cycle[queue_of(dut.head_req.cu, dut.head_req.lane)] = cycle;
      end
      if (done_valid) begin
        int unsigned q;
        q = queue_of(done_cu, done_lane);
        if (!in_pipe[q]) begin
          fail($sformatf("done for cu %0d lane %0d with nothing in the pipeline", done_cu, done_lane
               ));
        end else begin
          in_pipe[q] = 1'b0;
          retried_last[q] = done_retry;
          track_walk_turns(q, done_retry);
          if (done_retry) begin
            retries++;
          end else begin
            commit(pending[q][0], q);
            void'(pending[q].pop_front());
          end
        end
      end
      if (err_valid) begin
        err_pulses++;
        if (!(done_valid && !done_retry)) fail("error pulse without a commit");
      end

      // Response side. A flit is taken from its crosspoint at the earliest
      // one cycle after it was written.
      for (int unsigned c = 0; c < NumCu; c++) begin
        normal_pulse[c]   = 1'b0;
        reserved_pulse[c] = 1'b0;
        if (command_slot[c] && $urandom_range(99) < credit_pct) begin
          command_slot[c] = 1'b0;
          answers.push_back('{cu: c, due: cycle + $urandom_range(20, 2)});
          reserved_owed[c]++;
        end else if (slots_used[c] != 0 && $urandom_range(99) < credit_pct) begin
          slots_used[c]--;
          normal_pulse[c] = 1'b1;
        end
        if (reserved_owed[c] != 0 && !hold_reserved_credit[c]) begin
          reserved_owed[c]--;
          reserved_pulse[c] = 1'b1;
        end
      end
      if (xrsp_valid) begin
        check_response();
        if (xrsp_lane == RZ_LANE_NORMAL) slots_used[xrsp_cu]++;
      end
      for (int i = int'(answers.size()) - 1; i >= 0; i--) begin
        if (!hold_answers && answers[i].due <= cycle) begin
          drain_done(answers[i].cu);
          answers.delete(i);
        end
      end

      // Memory side
      if (rd_valid && rd_ready) begin
        read_t entry;
        mem_reads++;
        if (rd.line[BankBits-1:0] != BankBits'(BankIndex)) fail("read of another bank's line");
        if (mshr_busy[rd.mshr]) fail($sformatf("MSHR %0d read twice", rd.mshr));
        foreach (reads[i]) begin
          if (reads[i].line == rd.line) fail($sformatf("two reads of line %h", rd.line));
        end
        mshr_busy[rd.mshr] = 1'b1;
        entry.line = rd.line;
        entry.mshr = rd.mshr;
        entry.data = mem_get(rd.line);
        entry.err0 = 1'b0;
        entry.err1 = 1'b0;
        if (poison_once.exists(rd.line)) begin
          unique case ($urandom_range(
              2
          ))
            0: entry.err0 = 1'b1;
            1: entry.err1 = 1'b1;
            default: begin
              entry.err0 = 1'b1;
              entry.err1 = 1'b1;
            end
          endcase
          poison_once.delete(rd.line);
          fill_errors++;
        end
        entry.beat = 0;
        entry.due  = cycle + $urandom_range(lat_max, lat_min);
        reads.push_back(entry);
      end
      if (wb_valid && wb_ready) begin
        data_t value;
        mem_wbs++;
        if (wb.line[BankBits-1:0] != BankBits'(BankIndex)) fail("write-back of another line");
        if (wb.strb == '0) fail("write-back with an empty strobe");
        value = mem_get(wb.line);
        for (int unsigned b = 0; b < LineBytes; b++) begin
          if (wb.strb[b]) value[b*8+:8] = wb.data[b*8+:8];
        end
        mem[wb.line] = value;
        wb_strb_seen[wb.line] = wb.strb;
        wb_handed++;
        bresps.push_back('{line: wb.line, data: wb.data, strb: wb.strb,
                         due: cycle + $urandom_range(b_lat_max)});
      end

      // B responses in order
      while (bresps.size() != 0 && bresps[0].due <= cycle) begin
        data_t value;
        value = acked_get(bresps[0].line);
        for (int unsigned b = 0; b < LineBytes; b++) begin
          if (bresps[0].strb[b]) value[b*8+:8] = bresps[0].data[b*8+:8];
        end
        acked[bresps[0].line] = value;
        wb_acked++;
        void'(bresps.pop_front());
      end

      // Drain requests
      if (mem_drain_done && !drain_open) fail("drain done without a request");
      if (drain_req) begin
        drains++;
        if (drain_open) fail("second drain request while one is outstanding");
        drain_open   = 1'b1;
        drain_target = wb_handed;
      end
      if (drain_open && !mem_drain_done && !drain_pulse && wb_acked >= drain_target) begin
        drain_pulse = 1'b1;
      end
      if (mem_drain_done) drain_open = 1'b0;
    end
  end

  // Coverage of the partial-line fill merge, read from the bank
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.dec_merge) merges++;
      if (dut.d_install && dut.d_install_merge) merge_fills++;
      if (dut.u_data.install_i && (dut.u_data.u_retire.access_match != '0)) retire_fills++;
    end
  end

  // Merges in flight, and merged last beats whose first beat was not the
  // fill beat just before them
  int unsigned          merge_peak = 0;
  int unsigned          merge_interleaved = 0;
  logic [MshrIdW-1:0]   last_fill_mshr = '0;
  bit                   last_fill_first = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (merges - merge_fills > merge_peak) merge_peak = merges - merge_fills;
      if (dut.beat_valid) begin
        if (dut.fill_merge && dut.beat_last &&
            !(last_fill_first && (last_fill_mshr == dut.beat_mshr))) begin
          merge_interleaved++;
        end
        last_fill_mshr  = dut.beat_mshr;
        last_fill_first = !dut.beat_last;
      end
    end
  end

  // Helpers for tests
  function automatic bit idle();
    for (int unsigned q = 0; q < Queues; q++) begin
      if (pending[q].size() != 0 || in_pipe[q]) return 1'b0;
    end
    return (expected.size() == 0) && (answers.size() == 0);
  endfunction

  // A stalled bank is caught by the stall limit long before the overall
  // limit, which keeps a hung run (a mutant, say) short.
  task automatic run_until_idle(string name, longint unsigned limit = 400000);
    longint unsigned start;
    longint unsigned last_change;
    longint unsigned stall_limit;
    longint unsigned activity;
    longint unsigned seen;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 20000;
    start = cycle;
    last_change = cycle;
    seen = 0;
    while (!idle()) begin
      @(posedge clk);
      activity = longint'(commits) + longint'(responses) + longint'(mem_reads) + longint'(mem_wbs);
      if (activity != seen) begin
        seen = activity;
        last_change = cycle;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: no progress after %0d cycles, %0d responses missing", name, limit, expected.size()
             ));
        return;
      end
      if (cycle - last_change > stall_limit) begin
        fail($sformatf("%s: nothing committed, answered or sent to memory for %0d cycles, %0d responses missing",
                       name, stall_limit, expected.size()));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Read every touched line back and compare with golden
  task automatic read_back(string name);
    int unsigned cu;
    cu = 0;
    foreach (touched[line]) begin
      read(cu, line);
      cu = (cu + 1) % NumCu;
    end
    run_until_idle({name, " read-back"});
  endtask

  task automatic reset_bank(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Random traffic over a small footprint, so sets overflow and lines collide
  task automatic random_traffic(int unsigned per_cu, int unsigned tags, int unsigned sets,
                                bit with_poison);
    line_t line;
    for (int unsigned n = 0; n < per_cu; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        int unsigned kind;
        line = make_line($urandom_range(tags - 1), $urandom_range(sets - 1));
        kind = $urandom_range(99);
        if (with_poison && kind < 10) begin
          line = make_line(1000 + $urandom_range(3), $urandom_range(sets - 1));
          if ($urandom_range(3) == 0) poison_once[line] = 1'b1;
          poisoned[line] = 1'b1;
          if ($urandom_range(1)) read(cu, line);
          else write(cu, line, random_mask(), random_data());
        end else if (kind < 45) begin
          read(cu, line);
        end else if (kind < 70) begin
          write(cu, line, random_mask(), random_data());
        end else if (kind < 74) begin
          write(cu, line, random_mask(), random_data(), 1'b1);
        end else if (kind < 95) begin
          rz_amo_e amo;
          bit size64;
          int unsigned offset;
          amo = rz_amo_e'($urandom_range(8));
          size64 = $urandom_range(1);
          offset = size64 ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
          if ($urandom_range(49) == 0) offset = offset + 2;
          if ($urandom_range(49) == 0) amo = rz_amo_e'(9 + $urandom_range(6));
          atomic(cu, line, offset, amo, size64, {$urandom, $urandom}, ($urandom_range(1
                 ) ? {$urandom, $urandom} : 64'h0), rz_order_e'($urandom_range(3)), $urandom_range(1
                 ) ? RZ_SCOPE_WG : RZ_SCOPE_AGENT);
        end else begin
          fence(cu);
        end
      end
    end
  endtask

  // Tests
  task automatic test_smoke();
    line_t line;
    line = make_line(1, 2);
    write(0, line, 64'h0000_0000_0000_00ff, random_data());
    read(1, line);
    read(2, make_line(2, 2));
    atomic(3, line, 0, RZ_AMO_ADD, 1'b1, 64'd5);
    atomic(4, line, 8, RZ_AMO_ADD, 1'b0, 64'd7, 64'd0, RZ_ORD_ACQUIRE);
    fence(5);
    run_until_idle("smoke");
    // A wg release by CU 6 and an acquire of it by CU 5 make one promotion
    atomic(6, line, 16, RZ_AMO_STORE, 1'b0, 64'd1, 64'd0, RZ_ORD_RELEASE, RZ_SCOPE_WG);
    run_until_idle("smoke release");
    atomic(5, line, 16, RZ_AMO_LOAD, 1'b0, 64'd0, 64'd0, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
    run_until_idle("smoke acquire");
    if (commands != 1) fail($sformatf("%0d drain commands for one promotion", commands));
    read_back("smoke");
  endtask

  // Back-to-back same-line partial writes, atomic then write, two write misses
  task automatic test_dr3();
    line_t line;
    for (int unsigned round = 0; round < 8; round++) begin
      line = make_line(10 + round, round);
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        write(cu, line, LineBytes'(64'hf) << (4 * cu), random_data());
      end
      run_until_idle("dr3 writes");
    end
    for (int unsigned round = 0; round < 8; round++) begin
      line = make_line(30 + round, 8 + round);
      for (int unsigned cu = 0; cu < NumCu; cu += 2) begin
        atomic(cu, line, 0, RZ_AMO_ADD, 1'b1, 64'(cu + 1));
        write(cu + 1, line, 64'h0000_0000_0000_ff0f, random_data());
      end
      run_until_idle("dr3 atomic then write");
    end
    // Reads right behind writes and atomics, so a stale line would show
    for (int unsigned round = 0; round < 8; round++) begin
      line = make_line(40 + round, 16 + round);
      for (int unsigned cu = 0; cu < NumCu; cu += 4) begin
        write(cu, line, LineBytes'(64'hff) << (8 * (cu / 4)), random_data());
        read(cu + 1, line);
        atomic(cu + 2, line, 32, RZ_AMO_XCHG, 1'b1, {$urandom, $urandom});
        read(cu + 3, line);
      end
      run_until_idle("dr3 reads behind writes");
    end
    for (int unsigned round = 0; round < 16; round++) begin
      line = make_line(50 + round, 20 + (round % 4));
      write(round % NumCu, line, 64'h0000_0000_ffff_0000, random_data());
      write((round + 1) % NumCu, line, 64'hffff_0000_0000_0000, random_data());
      write((round + 2) % NumCu, line, 64'h0000_ffff_0000_0000, random_data());
    end
    run_until_idle("dr3 write misses");
    read_back("dr3");
  endtask

  // A word access hits a partial line when its bytes are dirty
  task automatic test_dr14();
    line_t line;
    int unsigned reads_before;
    longint unsigned latency;
    line = make_line(77, 5);
    write(0, line, 64'h0000_0000_0000_0f00, random_data());
    run_until_idle("dr14 store");
    reads_before = mem_reads;
    atomic(1, line, 8, RZ_AMO_LOAD, 1'b0, 64'h0, 64'h0, RZ_ORD_ACQUIRE);
    run_until_idle("dr14 load");
    latency = last_rsp_latency;
    if (mem_reads != reads_before) fail("word access on a partial line went to memory");
    if (latency > 8) fail($sformatf("acquire load on a partial line took %0d cycles", latency));
    $display("INFO dr14 acquire load on a partial line: %0d cycles", latency);
    // A word that is not dirty misses, and the fetch merges the dirty bytes
    atomic(2, line, 16, RZ_AMO_ADD, 1'b1, 64'h10);
    atomic(3, line, 8, RZ_AMO_LOAD, 1'b0, 64'h0);
    run_until_idle("dr14 miss");
    if (mem_reads == reads_before) fail("word access on clean bytes did not fetch");
    read_back("dr14");
  endtask

  // Atomic store returns the old word, and fetches like any other atomic
  function automatic int unsigned last_key(int unsigned cu);
    return {CuIdW'(cu), TxnIdW'(next_id[cu] - 1)};
  endfunction

  task automatic expect_old(int unsigned key, logic [63:0] value, string what);
    if (!seen_data.exists(key)) fail({what, ": no response"});
    else if (seen_data[key] != data_t'(value)) begin
      fail($sformatf("%s: old value %h, expected %h", what, seen_data[key][63:0], value));
    end
  endtask

  task automatic test_amo_store();
    line_t line;
    data_t value;
    data_t init;
    int unsigned reads_before;
    int unsigned key;

    // Miss: fetched, old value from memory
    line = make_line(610, 12);
    init = init_line(line);
    reads_before = mem_reads;
    atomic(0, line, 16, RZ_AMO_STORE, 1'b1, 64'h0123_4567_89ab_cdef);
    key = last_key(0);
    run_until_idle("amo_store miss");
    expect_old(key, init[16*8+:64], "store on a miss");
    if (mem_reads == reads_before) fail("atomic store on a miss did not fetch");

    // Hit on a full line, 8 and 4 bytes
    atomic(1, line, 16, RZ_AMO_STORE, 1'b1, 64'hfeed_0000_0000_0001);
    key = last_key(1);
    run_until_idle("amo_store hit");
    expect_old(key, 64'h0123_4567_89ab_cdef, "store on a hit");
    atomic(2, line, 20, RZ_AMO_STORE, 1'b0, 64'hffff_ffff_5555_aaaa);
    key = last_key(2);
    run_until_idle("amo_store hit 4");
    expect_old(key, 64'h0000_0000_feed_0000, "4-byte store on a hit");

    // Partial line whose word is dirty: hit, old value is the written one
    line = make_line(611, 13);
    value = '0;
    value[63:0] = 64'h1122_3344_5566_7788;
    reads_before = mem_reads;
    write(3, line, 64'h0000_0000_0000_00ff, value);
    atomic(4, line, 0, RZ_AMO_STORE, 1'b1, 64'h9);
    key = last_key(4);
    run_until_idle("amo_store partial dirty");
    expect_old(key, 64'h1122_3344_5566_7788, "store on dirty bytes of a partial line");
    if (mem_reads != reads_before) fail("atomic store on dirty bytes went to memory");

    // Partial line whose word is not dirty: fetched, dirty bytes kept
    init = init_line(line);
    atomic(5, line, 8, RZ_AMO_STORE, 1'b1, 64'h7);
    key = last_key(5);
    run_until_idle("amo_store partial clean");
    expect_old(key, init[8*8+:64], "store on clean bytes of a partial line");
    if (mem_reads == reads_before) fail("atomic store on clean bytes did not fetch");
    atomic(6, line, 0, RZ_AMO_LOAD, 1'b1, 64'h0);
    key = last_key(6);
    run_until_idle("amo_store partial check");
    expect_old(key, 64'h9, "dirty word after the fetch");

    // Back-to-back stores from many CUs, each sees the one before it
    line = make_line(612, 14);
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      atomic(cu, line, 24, RZ_AMO_STORE, 1'b1, 64'(cu + 100));
    end
    run_until_idle("amo_store stream");
    read_back("amo_store");
  endtask

  // Read error with writes queued behind the miss
  task automatic test_dr15();
    line_t line;
    lat_min = 100;
    lat_max = 120;
    for (int unsigned round = 0; round < 6; round++) begin
      line = make_line(90 + round, round);
      poisoned[line] = 1'b1;
      poison_once[line] = 1'b1;
      read(0, line);
      write(1, line, 64'h0000_0000_0000_ffff, random_data());
      read(2, line);
      write(3, line, 64'hff00_0000_0000_0000, random_data());
    end
    run_until_idle("dr15");
    if (fill_errors == 0) fail("no read error was injected");
    lat_min = 4;
    lat_max = 40;
    // The writes must have been performed: read the lines again, now clean
    read_back("dr15");
  endtask

  // A write is acknowledged when it joins a target list
  task automatic test_dr10();
    line_t line;
    longint unsigned ack_wait;
    line = make_line(120, 9);
    hold_fills = 1'b1;
    read(0, line);
    repeat (20) @(posedge clk);
    write(1, line, 64'h00ff, random_data());
    ack_wait = cycle;
    while (expected.exists(
        {CuIdW'(1), TxnIdW'(next_id[1] - 1)}
    ) || pending[queue_of(
        1, RZ_LANE_NORMAL
    )].size() != 0) begin
      @(posedge clk);
      if (cycle - ack_wait > 200) begin
        fail("write behind a held miss was not acknowledged");
        break;
      end
    end
    if (expected.size() != 1) fail("the read was answered before its fill");
    $display("INFO dr10 write acknowledged %0d cycles after it was queued", cycle - ack_wait);
    hold_fills = 1'b0;
    run_until_idle("dr10");
    read_back("dr10");
  endtask

  // All MSHRs busy: misses retry, owed CUs get freed MSHRs, all complete
  task automatic test_mshr_full();
    int unsigned served[NumCu];
    hold_fills = 1'b1;
    for (int unsigned n = 0; n < 6; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        read(cu, make_line(200 + n * NumCu + cu, (n * NumCu + cu) % 64));
      end
    end
    repeat (600) @(posedge clk);
    if (retries == 0) fail("no retry with every MSHR busy");
    $display("INFO mshr_full: %0d retries while fills were held", retries);
    hold_fills = 1'b0;
    run_until_idle("mshr_full");
    read_back("mshr_full");
  endtask

  // MSHR occupancy while owed CUs are held up by something else. CUs 1 to 15
  // stream read misses with a long memory latency, and every fourth read of
  // each goes to a hot line that all of them read, so most of those readers
  // find its target list full. CU 0 reads the hot lines too and issues system
  // atomics that wait for their walk turn. We average the outstanding memory
  // reads per cycle while every streaming CU still has reads waiting.
  localparam int unsigned IdleStreamReads = 64;
  localparam int unsigned OccupancyBound = 56;
  localparam int unsigned OccupancyMinWindow = 2000;

  bit              measure_occupancy = 1'b0;
  longint unsigned occupancy_sum = 0;
  longint unsigned occupancy_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && measure_occupancy) begin
      occupancy_sum += reads.size();
      occupancy_cycles++;
    end
  end

  function automatic bit streams_waiting();
    for (int unsigned cu = 1; cu < NumCu; cu++) begin
      if (pending[queue_of(cu, RZ_LANE_NORMAL)].size() < 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_mshr_idle();
    line_t hot;
    int unsigned average;
    lat_min = 1000;
    lat_max = 1200;
    for (int unsigned n = 0; n < IdleStreamReads; n++) begin
      hot = make_line(3000 + n / 4, (n * 5) % 64);
      for (int unsigned cu = 1; cu < NumCu; cu++) begin
        if (n % 4 == 3) read(cu, hot);
        else read(cu, make_line(2000 + cu * IdleStreamReads + n, (cu * 7 + n) % 64));
      end
      if (n % 4 == 3) read(0, hot);
      if (n % 8 == 5) begin
        atomic_sys(0, make_line(3100 + n, (n * 3) % 64), 8, RZ_AMO_ADD, 1'b1, 64'(n + 1));
      end
    end

    repeat (1000) @(posedge clk);
    measure_occupancy = 1'b1;
    while (streams_waiting()) @(posedge clk);
    measure_occupancy = 1'b0;

    if (occupancy_cycles < OccupancyMinWindow) begin
      fail($sformatf("occupancy window of %0d cycles is too short", occupancy_cycles));
    end else begin
      average = int'(occupancy_sum / occupancy_cycles);
      $display("INFO mshr_idle: %0d reads outstanding on average over %0d cycles, bound %0d",
               average, occupancy_cycles, OccupancyBound);
      if (average < OccupancyBound) begin
        fail($sformatf("%0d reads outstanding on average, below %0d", average, OccupancyBound));
      end
    end

    run_until_idle("mshr_idle");
    read_back("mshr_idle");
  endtask

  // Owed CUs granted while their head waits on a full target list. The first
  // 64 misses take every MSHR for a whole memory latency, then CUs 2 to 13 miss
  // on one hot line and every CU queues a stream of misses behind, so all of
  // them are refused and owed. When the first fills free MSHRs, one owed CU
  // allocates the hot line, three join it and the other eight find its target
  // list full until its fill is back. We average the outstanding reads over a
  // window that ends before any of the new reads can return.
  localparam int unsigned OwedWindowStart = 1400;
  localparam int unsigned OwedWindowEnd = 2000;
  localparam int unsigned OwedBound = 60;

  task automatic test_mshr_owed();
    line_t hot;
    longint unsigned start;
    int unsigned average;
    lat_min = 1000;
    lat_max = 1200;
    start = cycle;
    for (int unsigned n = 0; n < 4; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        read(cu, make_line(4000 + cu * 4 + n, (cu * 4 + n) % 64));
      end
    end
    repeat (300) @(posedge clk);
    if (mem_reads != NumMshr) fail($sformatf("%0d reads out before the hot line", mem_reads));

    hot = make_line(4100, 9);
    for (int unsigned cu = 2; cu < 14; cu++) read(cu, hot);
    for (int unsigned n = 0; n < 24; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        read(cu, make_line(4200 + cu * 24 + n, (cu * 3 + n) % 64));
      end
    end

    while (cycle - start < OwedWindowStart) @(posedge clk);
    occupancy_sum = 0;
    occupancy_cycles = 0;
    measure_occupancy = 1'b1;
    while (cycle - start < OwedWindowEnd) @(posedge clk);
    measure_occupancy = 1'b0;
    average = int'(occupancy_sum / occupancy_cycles);
    $display("INFO mshr_owed: %0d reads outstanding on average over %0d cycles, bound %0d",
             average, occupancy_cycles, OwedBound);
    if (average < OwedBound) begin
      fail($sformatf("%0d reads outstanding on average, below %0d", average, OwedBound));
    end

    run_until_idle("mshr_owed");
    read_back("mshr_owed");
  endtask

  // Streams of atomics and writes to one line. Once the stream flows the bank
  // takes one per cycle, so 256 accesses finish within the pipeline depth.
  localparam int unsigned StreamSlack = 16;

  task automatic test_atomic_rate();
    line_t line;
    longint unsigned start;
    longint unsigned took;
    int unsigned first;
    line = make_line(300, 7);
    atomic(0, line, 0, RZ_AMO_STORE, 1'b1, 64'h0);
    run_until_idle("atomic warm");
    first = commits;
    start = cycle;
    for (int unsigned n = 0; n < 16; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        atomic(cu, line, 0, RZ_AMO_ADD, 1'b1, 64'd1);
      end
    end
    run_until_idle("atomic stream");
    took = cycle - start;
    $display("INFO atomic_rate: %0d atomics to one word in %0d cycles", commits - first, took);
    if (took > 256 + StreamSlack) fail($sformatf("atomic stream took %0d cycles", took));
    atomic(0, line, 0, RZ_AMO_LOAD, 1'b1, 64'h0);
    run_until_idle("atomic check");
    if (gold_get(line) [63:0] != 64'd256) fail("atomic stream lost an update");

    // Partial writes and atomics to one line, interleaved
    first = commits;
    start = cycle;
    for (int unsigned n = 0; n < 16; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if (cu % 2 == 0)
          write(cu, line, LineBytes'(64'hff) << (8 * (1 + (n + cu) % 7)), random_data());
        else atomic(cu, line, 8 * (1 + (n + cu) % 7), RZ_AMO_XCHG, 1'b1, {$urandom, $urandom});
      end
    end
    run_until_idle("write and atomic stream");
    took = cycle - start;
    $display("INFO atomic_rate: %0d writes and atomics to one line in %0d cycles", commits - first,
             took);
    if (took > 256 + StreamSlack) fail($sformatf("write and atomic stream took %0d cycles", took));
    read_back("atomic_rate");
  endtask

  // Read-hit latency from the offered flit to the response flit. The
  // response output register adds one cycle to the five of the pipeline.
  localparam int unsigned HitLatency = 6;

  task automatic test_latency();
    line_t line;
    line = make_line(400, 11);
    read(0, line);
    run_until_idle("latency warm");
    repeat (10) @(posedge clk);
    read(1, line);
    run_until_idle("latency");
    $display("INFO latency: read hit %0d cycles in the bank", last_rsp_latency);
    if (last_rsp_latency > HitLatency) begin
      fail($sformatf("read hit took %0d cycles, above %0d", last_rsp_latency, HitLatency));
    end
  endtask

  // Uniform read hits and a read/write mix, accepted flits per cycle
  task automatic test_throughput();
    longint unsigned start;
    int unsigned first;
    for (int unsigned i = 0; i < 256; i++) read(i % NumCu, make_line(500 + i / 64, i % 64));
    run_until_idle("throughput warm");
    first = commits;
    start = cycle;
    for (int unsigned n = 0; n < 40; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        read(cu, make_line(500 + $urandom_range(3), $urandom_range(63)));
      end
    end
    run_until_idle("throughput reads");
    $display("INFO throughput: read hits %0d commits in %0d cycles", commits - first,
             cycle - start);
    // One hit and one response per cycle, back to back
    if (cycle - start > longint'(commits - first) + 2 * StreamSlack) begin
      fail($sformatf("throughput: %0d read hits took %0d cycles", commits - first, cycle - start));
    end
    first = commits;
    start = cycle;
    for (int unsigned n = 0; n < 40; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if ($urandom_range(99) < 30) begin
          write(cu, make_line(500 + $urandom_range(3), $urandom_range(63)), random_mask(),
                random_data());
        end else begin
          read(cu, make_line(500 + $urandom_range(3), $urandom_range(63)));
        end
      end
    end
    run_until_idle("throughput mix");
    $display("INFO throughput: 30%% writes %0d commits in %0d cycles", commits - first,
             cycle - start);
  endtask

  task automatic test_random(bit with_poison);
    offer_pct = 90;
    credit_pct = 70;
    rd_ready_pct = 70;
    wb_ready_pct = 50;
    lat_min = 2;
    lat_max = 300;
    random_traffic(200, 24, 6, with_poison);
    run_until_idle("random", 2000000);
    if (merge_fills == 0) fail("no fill merged under a partial line");
    offer_pct = 100;
    credit_pct = 100;
    rd_ready_pct = 100;
    wb_ready_pct = 100;
    read_back("random");
  endtask

  // Credits come back rarely, so responses pile up in the queue until the
  // pool as a whole runs short, not just one CU's share
  task automatic test_rsp_pool();
    credit_pct = 10;
    random_traffic(40, 8, 4, 1'b0);
    run_until_idle("rsp_pool", 2000000);
    credit_pct = 100;
    read_back("rsp_pool");
  endtask

  // Reset in mid-traffic, then traffic again from the memory image
  task automatic test_reset();
    offer_pct = 90;
    credit_pct = 80;
    lat_min = 2;
    lat_max = 100;
    random_traffic(60, 24, 6, 1'b0);
    repeat (700) @(posedge clk);
    reset_bank(3);
    forget_bank();
    // First cycle out of reset
    read(0, make_line(3, 3));
    random_traffic(60, 24, 6, 1'b0);
    run_until_idle("reset", 1000000);
    read_back("reset");
  endtask

  // Dirty data in the bank is lost in a reset, and outstanding reads die
  // with it
  task automatic forget_bank();
    for (int unsigned q = 0; q < Queues; q++) begin
      pending[q].delete();
      in_pipe[q] = 1'b0;
    end
    expected.delete();
    reads.delete();
    bresps.delete();
    drain_open = 1'b0;
    drain_pulse = 1'b0;
    wb_handed = 0;
    wb_acked = 0;
    foreach (mem[line]) acked[line] = mem[line];
    foreach (mshr_busy[i]) mshr_busy[i] = 1'b0;
    for (int unsigned c = 0; c < NumCu; c++) begin
      slots_used[c]     = 0;
      normal_pulse[c]   = 1'b0;
      reserved_pulse[c] = 1'b0;
      reserved_owed[c]  = 0;
      acquires_out[c]   = 0;
      command_slot[c]   = 1'b0;
    end
    foreach (retried_last[q]) retried_last[q] = 1'b0;
    bank_was_reset = 1'b1;
    answers.delete();
    stale_cus.delete();
    gold.delete();
    foreach (mem[line]) gold[line] = mem[line];
  endtask

  // Wait for one response, with a watchdog
  task automatic wait_response(int unsigned key, string what, longint unsigned limit = 20000);
    longint unsigned start;
    start = cycle;
    while (!seen_data.exists(
        key
    )) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail({what, ": no response"});
        return;
      end
    end
  endtask

  // Flush walk: dirty bytes reach memory with their own strobes, lines stay
  task automatic test_walk_flush();
    line_t lines[$];
    logic [63:0] masks[$];
    line_t line;
    int unsigned reads_before;
    int unsigned wbs_before;
    int unsigned key;
    b_lat_max = 120;
    // Full dirty lines, partial lines, and clean lines
    for (int unsigned i = 0; i < 24; i++) begin
      line = make_line(700 + i, (i * 5) % 64);
      if (i % 3 == 0) begin
        read(i % NumCu, line);
        run_until_idle("walk_flush read");
        write(i % NumCu, line, 64'h0000_00ff_0000_0f0f << (i % 8), random_data());
        masks.push_back(64'h0000_00ff_0000_0f0f << (i % 8));
      end else if (i % 3 == 1) begin
        write(i % NumCu, line, 64'hf0f0 << (2 * i), random_data());
        masks.push_back(64'hf0f0 << (2 * i));
      end else begin
        read(i % NumCu, line);
        masks.push_back(64'h0);
      end
      lines.push_back(line);
    end
    run_until_idle("walk_flush fill");
    wb_strb_seen.delete();
    wbs_before = mem_wbs;
    fence_sys(3, RZ_ORD_RELEASE);
    key = {CuIdW'(3), TxnIdW'(next_id[3] - 1)};
    wait_response(key, "walk_flush fence");
    run_until_idle("walk_flush");
    if (drains == 0) fail("flush walk did not drain the memory port");
    if (mem_wbs - wbs_before != 16) begin
      fail($sformatf("flush wrote back %0d lines, expected 16", mem_wbs - wbs_before));
    end
    foreach (lines[i]) begin
      if (masks[i] == 0) begin
        if (wb_strb_seen.exists(lines[i])) fail($sformatf("clean line %h written back", lines[i]));
      end else if (!wb_strb_seen.exists(lines[i])) begin
        fail($sformatf("dirty line %h not written back", lines[i]));
      end else if (wb_strb_seen[lines[i]] != masks[i]) begin
        fail($sformatf("line %h strobe %h, expected %h", lines[i], wb_strb_seen[lines[i]], masks[i]
             ));
      end
    end
    // Dirty masks were cleared, so a second flush writes nothing back
    wbs_before = mem_wbs;
    fence_sys(4, RZ_ORD_RELEASE);
    run_until_idle("walk_flush again");
    if (mem_wbs != wbs_before) fail("second flush wrote back lines again");
    // Full lines stay cached, so memory changed behind the bank is not seen.
    // Partial lines were dropped, so the read-back fetches them.
    reads_before = mem_reads;
    foreach (lines[i]) begin
      if (i % 3 != 1) begin
        external_write(lines[i], 0, 64'hdead_beef_0000_0000 | 64'(i));
        read(i % NumCu, lines[i]);
      end
    end
    run_until_idle("walk_flush kept");
    if (mem_reads != reads_before) fail("flush dropped full lines");
    read_back("walk_flush");
  endtask

  // Invalidate walk: dirty bytes reach memory and every line is dropped
  task automatic test_walk_inval();
    line_t lines[$];
    line_t line;
    int unsigned reads_before;
    b_lat_max = 60;
    for (int unsigned i = 0; i < 40; i++) begin
      line = make_line(800 + i / 4, i % 16);
      lines.push_back(line);
      if (i % 2 == 0) read(i % NumCu, line);
      else write(i % NumCu, line, random_mask(), random_data());
    end
    run_until_idle("walk_inval fill");
    fence_sys(5, ($urandom_range(1) != 0) ? RZ_ORD_ACQUIRE : RZ_ORD_ACQ_REL);
    run_until_idle("walk_inval");
    if (drains == 0) fail("invalidate walk did not drain the memory port");
    // Another master changes every line, and reads must see it
    foreach (lines[i]) begin
      external_write(lines[i], 8 * (i % 8), {$urandom, $urandom});
      gold[lines[i]] = mem_get(lines[i]);
    end
    reads_before = mem_reads;
    foreach (lines[i]) read(i % NumCu, lines[i]);
    run_until_idle("walk_inval reads");
    if (mem_reads == reads_before) fail("invalidate kept lines");
    read_back("walk_inval");
  endtask

  // An invalidate walk meets a partial line whose fill is in flight, a
  // store joined to that miss, and a store joined to a plain read miss
  task automatic test_walk_dr17();
    line_t partial;
    line_t plain;
    int unsigned key;
    lat_min = 60;
    lat_max = 80;
    b_lat_max = 30;
    partial = make_line(900, 9);
    plain = make_line(901, 10);
    write(0, partial, 64'h0000_0000_ff00_00ff, random_data());
    run_until_idle("dr17 partial");
    hold_fills = 1'b1;
    read(1, partial);
    read(2, plain);
    repeat (30) @(posedge clk);
    write(3, partial, 64'h00ff_0000_0000_ff00, random_data());
    write(4, plain, 64'hff00_0000_0000_0000, random_data());
    repeat (20) @(posedge clk);
    fence_sys(5, RZ_ORD_ACQUIRE);
    key = {CuIdW'(5), TxnIdW'(next_id[5] - 1)};
    repeat (400) @(posedge clk);
    if (seen_data.exists(key)) fail("invalidate finished while fills were held");
    hold_fills = 1'b0;
    wait_response(key, "dr17 fence");
    run_until_idle("dr17");
    // Both stores are in memory, and the lines were dropped
    if (acked_get(partial) != gold_get(partial)) fail("partial line lost at the walk");
    if (acked_get(plain) != gold_get(plain)) fail("store joined to a miss lost at the walk");
    external_write(partial, 48, 64'h5555_0000_aaaa_0001);
    external_write(plain, 0, 64'h6666_0000_bbbb_0002);
    gold[partial] = mem_get(partial);
    gold[plain]   = mem_get(plain);
    read_back("dr17");
  endtask

  // System atomics read memory, not the L2 copy, and write through
  task automatic test_sys_atomic();
    line_t line;
    int unsigned key;
    int unsigned reads_before;
    b_lat_max = 80;
    // Clean copy in the L2, memory changed behind it
    line = make_line(950, 3);
    read(0, line);
    run_until_idle("sys_atomic warm");
    external_write(line, 8, 64'h0000_0000_0000_1000);
    gold[line]   = mem_get(line);
    reads_before = mem_reads;
    atomic_sys(1, line, 8, RZ_AMO_ADD, 1'b1, 64'h5);
    key = last_key(1);
    run_until_idle("sys_atomic clean");
    expect_old(key, 64'h1000, "system atomic on a clean copy");
    if (mem_reads == reads_before) fail("system atomic did not read memory");
    // Dirty copy in the L2, written back before the fresh read
    line = make_line(951, 4);
    write(2, line, 64'h0000_0000_0000_00ff, {448'h0, 64'h0000_0000_0000_0077});
    run_until_idle("sys_atomic dirty warm");
    atomic_sys(3, line, 0, RZ_AMO_XCHG, 1'b1, 64'h1234, RZ_ORD_ACQUIRE);
    key = last_key(3);
    run_until_idle("sys_atomic dirty");
    expect_old(key, 64'h77, "system atomic on a dirty copy");
    // Miss, every order, 4 and 8 bytes
    for (int unsigned i = 0; i < 16; i++) begin
      line = make_line(960 + i, i);
      atomic_sys(i, line, 4 * (i % 16) & ~((i % 2) * 4), rz_amo_e'(1 + i % 8), i % 2, {
                 $urandom, $urandom}, rz_order_e'(i % 4));
    end
    run_until_idle("sys_atomic misses");
    // Back to back on one word from every CU
    line = make_line(980, 7);
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      atomic_sys(cu, line, 16, RZ_AMO_ADD, 1'b0, 64'(cu + 1));
    end
    run_until_idle("sys_atomic stream");
    if (sys_checks < 2 + 16) fail($sformatf("only %0d system responses checked", sys_checks));
    if (gold_get(line) [16*8+:32] != acked_get(line) [16*8+:32])
      fail("stream result not in memory");
    read_back("sys_atomic");
  endtask

  // Walks and system atomics racing loads, stores and atomics
  task automatic test_walk_race();
    line_t line;
    offer_pct = 90;
    credit_pct = 70;
    rd_ready_pct = 70;
    wb_ready_pct = 50;
    lat_min = 2;
    lat_max = 200;
    b_lat_max = 100;
    for (int unsigned round = 0; round < 8; round++) begin
      random_traffic(12, 24, 6, 1'b0);
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if ($urandom_range(99) < 15) begin
          fence_sys(cu, rz_order_e'(1 + $urandom_range(2)));
        end else if ($urandom_range(99) < 20) begin
          line = make_line($urandom_range(23), $urandom_range(5));
          atomic_sys(cu, line, 8 * $urandom_range(7), rz_amo_e'($urandom_range(8)), 1'b1, {
                     $urandom, $urandom}, rz_order_e'($urandom_range(3)));
        end
      end
      random_traffic(12, 24, 6, 1'b0);
    end
    run_until_idle("walk_race", 3000000);
    if (drains == 0) fail("no drain in the race");
    $display("INFO walk_race: %0d drains, %0d system responses checked", drains, sys_checks);
    offer_pct = 100;
    credit_pct = 100;
    rd_ready_pct = 100;
    wb_ready_pct = 100;
    read_back("walk_race");
  endtask

  // Background misses into one set from a group of CUs, until stopped. Each
  // CU either reads a new line or writes part of a new line and reads it
  // back, which refetches the line into the way it already holds.
  bit stream_on = 1'b0;

  task automatic miss_stream(int unsigned first_cu, int unsigned cus, int unsigned set,
                             int unsigned tag_base, line_t extra = '0, bit use_extra = 1'b0);
    int unsigned tag;
    int unsigned q;
    line_t line;
    logic [LineBytes-1:0] mask;
    tag = tag_base;
    while (stream_on) begin
      for (int unsigned cu = first_cu; cu < first_cu + cus; cu++) begin
        q = queue_of(cu, RZ_LANE_NORMAL);
        if (pending[q].size() < 2) begin
          line = make_line(tag, set);
          tag++;
          if (use_extra && $urandom_range(2) == 0) line = extra;
          // The word at offset 8 of the extra line belongs to the atomics
          mask = random_mask() & ~64'hff00;
          if (mask == '0) mask[63] = 1'b1;
          unique case ($urandom_range(3))
            0: begin
              write(cu, line, mask, random_data());
              read(cu, line);
            end
            1: write(cu, line, mask, random_data());
            default: read(cu, line);
          endcase
        end
      end
      @(posedge clk);
    end
  endtask

  // A fence walk meets a set that a stream of misses from eight CUs keeps
  // filling, and must leave it within the bound
  task automatic test_walk_starve();
    int unsigned set;
    int unsigned key;
    longint unsigned start;
    longint unsigned latency;
    rz_order_e orders[4] = '{RZ_ORD_RELEASE, RZ_ORD_ACQUIRE, RZ_ORD_ACQ_REL, RZ_ORD_RELEASE};
    lat_min = 60;
    lat_max = 120;
    b_lat_max = 40;
    set = 12;
    for (int unsigned i = 0; i < L2Ways; i++) begin
      if (i % 3 == 0) write(i, make_line(1100 + i, set), random_mask(), random_data());
      else read(i, make_line(1100 + i, set));
    end
    run_until_idle("walk_starve warm");
    measure_way_wait = 1'b1;
    foreach (orders[n]) begin
      stream_on = 1'b1;
      fork
        miss_stream(0, 8, set, 2000 + 1000 * n);
        miss_stream(8, 4, set + 1, 6000 + 1000 * n);
      join_none
      repeat (300) @(posedge clk);
      fence_sys(12 + n, orders[n]);
      key = last_key(12 + n);
      start = cycle;
      wait_response(key, "walk_starve fence", 200000);
      latency = cycle - start;
      $display("INFO walk_starve: fence %0d (order %0d) answered after %0d cycles under the stream",
               n, orders[n], latency);
      stream_on = 1'b0;
      run_until_idle("walk_starve drain");
    end
    measure_way_wait = 1'b0;
    $display("INFO walk_starve: worst wait of the walk on one way %0d cycles (bound %0d)",
             worst_way_wait, WayWaitBound);
    if (worst_way_wait == 0) fail("the walk never waited on a way with an MSHR");
    if (worst_way_wait > WayWaitBound) begin
      fail($sformatf("walk waited %0d cycles on one way, bound %0d", worst_way_wait, WayWaitBound));
    end
    read_back("walk_starve");
  endtask

  // Read misses of new lines into one set from twelve CUs, two waiting per
  // CU, so every way of the set holds an MSHR and a miss takes each way the
  // moment its fill is done
  task automatic reuse_stream(int unsigned set, int unsigned tag_base);
    int unsigned tag;
    tag = tag_base;
    while (stream_on) begin
      for (int unsigned cu = 0; cu < 12; cu++) begin
        if (pending[queue_of(cu, RZ_LANE_NORMAL)].size() < 2) begin
          read(cu, make_line(tag, set));
          tag++;
        end
      end
      @(posedge clk);
    end
  endtask

  // A fence walk reaches a set whose sixteen ways all wait on fills of 700
  // to 900 cycles while more misses wait for each way that frees. If the
  // walk did not hold the ways it has not visited, a second fill would take
  // a way before the visit and the wait would pass the bound.
  task automatic test_walk_way_reuse();
    int unsigned set;
    int unsigned key;
    longint unsigned start;
    lat_min = 700;
    lat_max = 900;
    b_lat_max = 40;
    set = 33;
    measure_way_wait = 1'b1;
    for (int unsigned n = 0; n < 3; n++) begin
      stream_on = 1'b1;
      fork
        reuse_stream(set, 3000 + 1000 * n);
      join_none
      repeat (2500) @(posedge clk);
      fence_sys(12 + n, (n == 1) ? RZ_ORD_ACQ_REL : RZ_ORD_RELEASE);
      key = last_key(12 + n);
      start = cycle;
      wait_response(key, "walk_way_reuse fence", 60000);
      $display("INFO walk_way_reuse: fence %0d answered after %0d cycles, worst wait on one way so far %0d cycles",
               n, cycle - start, worst_way_wait);
      stream_on = 1'b0;
      run_until_idle("walk_way_reuse drain");
    end
    measure_way_wait = 1'b0;
    lat_min = 4;
    lat_max = 40;
    $display("INFO walk_way_reuse: worst wait of the walk on one way %0d cycles (bound %0d)",
             worst_way_wait, WayWaitBound);
    if (worst_way_wait < lat_min)
      fail($sformatf("the walk waited at most %0d cycles on a way, so it never met a fill",
                     worst_way_wait));
    if (worst_way_wait > WayWaitBound) begin
      fail($sformatf("walk waited %0d cycles on one way, bound %0d", worst_way_wait, WayWaitBound));
    end
    read_back("walk_way_reuse");
  endtask

  // System atomics from eight CUs to one word while the other CUs keep
  // missing to that line and its set, and one CU adds system fences
  task automatic test_sys_starve();
    line_t line;
    int unsigned set;
    set = 20;
    lat_min = 60;
    lat_max = 120;
    b_lat_max = 40;
    line = make_line(1300, set);
    read(0, line);
    run_until_idle("sys_starve warm");
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned cu = 0; cu < 8; cu++) begin
        atomic_sys(cu, line, 8, RZ_AMO_ADD, 1'b0, 64'(cu + 1), rz_order_e'($urandom_range(3)));
      end
      if (round % 2 == 0) fence_sys(8, rz_order_e'(1 + $urandom_range(2)));
    end
    stream_on = 1'b1;
    fork
      miss_stream(9, 7, set, 3000, line, 1'b1);
    join_none
    begin
      longint unsigned start;
      bit busy;
      start = cycle;
      busy  = 1'b1;
      while (busy && cycle - start < 400000) begin
        @(posedge clk);
        busy = 1'b0;
        for (int unsigned cu = 0; cu < 9; cu++) begin
          if (pending[queue_of(cu, RZ_LANE_NORMAL)].size() != 0) busy = 1'b1;
        end
      end
      if (busy) fail("sys_starve: system requests still waiting after 400000 cycles");
    end
    stream_on = 1'b0;
    run_until_idle("sys_starve");
    $display("INFO sys_starve: %0d waits, worst %0d cycles behind %0d walks of other CUs (bound %0d walks)",
             turn_waits, worst_turn_wait, worst_turn_ahead, WalksAheadBound);
    if (turn_waits == 0) fail("no system request was ever refused");
    if (gold_get(line) [8*8+:32] != acked_get(line) [8*8+:32]) fail("atomic result not in memory");
    read_back("sys_starve");
  endtask

  // Flush every dirty line and return the strobe each line was written with
  task automatic flush_strobes(int unsigned cu, string name);
    wb_strb_seen.delete();
    fence_sys(cu, RZ_ORD_RELEASE);
    run_until_idle(name);
  endtask

  // A full-line read of a partial line: one memory read, no write-back, the
  // line ends full and dirty with its own dirty mask
  task automatic test_merge_read();
    logic [LineBytes-1:0] masks[4];
    line_t lines[4];
    int unsigned reads_before;
    int unsigned wbs_before;
    longint unsigned latency;
    masks[0] = 64'h0000_0000_0000_ff00;
    masks[1] = 64'hff00_0000_0000_0000;
    masks[2] = 64'h0000_000f_f000_0000;
    masks[3] = 64'h8421_8421_8421_8421;
    lat_min = 40;
    lat_max = 40;
    foreach (lines[i]) begin
      lines[i] = make_line(1100 + i, 30 + i);
      write(i, lines[i], masks[i], random_data());
      run_until_idle("merge_read store");
      reads_before = mem_reads;
      wbs_before = mem_wbs;
      read(4 + i, lines[i]);
      run_until_idle("merge_read read");
      latency = last_rsp_latency;
      $display("INFO merge_read: full-line read of a partial line (mask %h) %0d cycles", masks[i],
               latency);
      if (mem_reads - reads_before != 1) begin
        fail($sformatf("%0d memory reads for one partial line", mem_reads - reads_before));
      end
      if (mem_wbs != wbs_before) fail("partial line written back before its read");
      // Now a full line, so a second read hits
      reads_before = mem_reads;
      read(8 + i, lines[i]);
      run_until_idle("merge_read hit");
      if (mem_reads != reads_before) fail("merged line missed again");
    end
    if (merge_fills != 4) fail($sformatf("%0d merged fills, expected 4", merge_fills));
    // Only the written bytes are dirty
    flush_strobes(12, "merge_read flush");
    foreach (lines[i]) begin
      if (!wb_strb_seen.exists(lines[i])) fail($sformatf("merged line %h not dirty", lines[i]));
      else if (wb_strb_seen[lines[i]] != masks[i]) begin
        fail($sformatf("line %h strobe %h, expected %h", lines[i], wb_strb_seen[lines[i]], masks[i]
             ));
      end
      if (acked_get(lines[i]) != gold_get(lines[i])) fail($sformatf("line %h wrong in memory", lines[i]));
    end
    read_back("merge_read");
  endtask

  // A second store and an atomic join the merge while its fill is held
  task automatic test_merge_join();
    line_t line;
    logic [LineBytes-1:0] mask;
    int unsigned reads_before;
    int unsigned wbs_before;
    int unsigned key_read;
    int unsigned key_write;
    int unsigned key_atomic;
    for (int unsigned round = 0; round < 4; round++) begin
      line = make_line(1200 + round, 40 + round);
      mask = LineBytes'(64'h00ff) << (8 * round);
      write(0, line, mask, random_data());
      run_until_idle("merge_join store");
      reads_before = mem_reads;
      wbs_before = mem_wbs;
      hold_fills = 1'b1;
      read(1, line);
      key_read = last_key(1);
      repeat (20) @(posedge clk);
      write(2, line, 64'h0ff0_0000_0000_0000 >> (4 * round), random_data());
      key_write = last_key(2);
      atomic(3, line, 32 + 8 * (round % 2), RZ_AMO_ADD, round % 2, 64'h1_0000_0001);
      key_atomic = last_key(3);
      repeat (40) @(posedge clk);
      if (!seen_data.exists(key_write)) fail("store was not acknowledged on joining");
      if (seen_data.exists(key_read) || seen_data.exists(key_atomic)) begin
        fail("target answered before the fill");
      end
      if (mem_reads - reads_before != 1) fail("no single memory read while the fill was held");
      hold_fills = 1'b0;
      run_until_idle("merge_join");
      if (mem_reads - reads_before != 1) begin
        fail($sformatf("%0d memory reads for one merge", mem_reads - reads_before));
      end
      if (mem_wbs != wbs_before) fail("partial line written back during the merge");
    end
    if (merge_fills != 4) fail($sformatf("%0d merged fills, expected 4", merge_fills));
    read_back("merge_join");
  endtask

  // A read error on a merge leaves the line partial with its dirty bytes,
  // errors the read and still performs the joined store
  task automatic test_merge_error();
    line_t lines[6];
    logic [LineBytes-1:0] masks[6];
    int unsigned key_read[6];
    int unsigned key_again[6];
    int unsigned wbs_before;
    lat_min = 60;
    lat_max = 80;
    foreach (lines[i]) begin
      lines[i] = make_line(1300 + i, 50 + i);
      masks[i] = (LineBytes'(64'hf) << (4 * i)) | (LineBytes'(64'hff) << (48 - 4 * i));
      write(i, lines[i], masks[i], random_data());
    end
    run_until_idle("merge_error store");
    wbs_before = mem_wbs;
    // A read that joins before the error gets it too, one that comes after
    // the MSHR has drained fetches again
    foreach (lines[i]) begin
      poison_once[lines[i]] = 1'b1;
      poisoned[lines[i]] = 1'b1;
      read(i, lines[i]);
      key_read[i] = last_key(i);
      write(6 + i, lines[i], LineBytes'(64'hff) << (8 * (i % 4) + 16), random_data());
      read(12 + (i % 4), lines[i]);
    end
    run_until_idle("merge_error");
    if (fill_errors != 6) fail($sformatf("%0d read errors injected, expected 6", fill_errors));
    if (mem_wbs != wbs_before) fail("partial line written back on a failed merge");
    foreach (lines[i]) begin
      if (!seen_err.exists(key_read[i]) || !seen_err[key_read[i]]) begin
        fail($sformatf("read of line %h got no error", lines[i]));
      end
      masks[i] |= LineBytes'(64'hff) << (8 * (i % 4) + 16);
    end
    // The line kept its dirty bytes and the store, and the next read merges
    foreach (lines[i]) begin
      read(i, lines[i]);
      key_again[i] = last_key(i);
    end
    run_until_idle("merge_error again");
    foreach (lines[i]) begin
      if (!seen_err.exists(key_again[i]) || seen_err[key_again[i]]) begin
        fail($sformatf("read of line %h after the error did not merge", lines[i]));
      end
    end
    if (mem_wbs != wbs_before) fail("partial line written back on the second merge");
    flush_strobes(7, "merge_error flush");
    foreach (lines[i]) begin
      if (!wb_strb_seen.exists(lines[i])) fail($sformatf("line %h lost its dirty bytes", lines[i]));
      else if (wb_strb_seen[lines[i]] != masks[i]) begin
        fail($sformatf("line %h strobe %h, expected %h", lines[i], wb_strb_seen[lines[i]], masks[i]
             ));
      end
    end
    read_back("merge_error");
  endtask

  // Fills that find their partial line still in the write-retire buffer. A
  // stream of read hits to the same data sub-bank keeps the buffer from
  // retiring the store before the fill arrives.
  task automatic test_merge_retire();
    line_t warm[16];
    line_t line;
    int unsigned reads_before;
    lat_min = 2;
    lat_max = 4;
    foreach (warm[i]) begin
      warm[i] = make_line(1400 + i % 4, 1 + 4 * (i / 4));
      read(i, warm[i]);
    end
    run_until_idle("merge_retire warm");
    for (int unsigned round = 0; round < 32; round++) begin
      line = make_line(1500 + round, 17 + 4 * (round % 4));
      reads_before = mem_reads;
      write(0, line, LineBytes'(64'hff) << (8 * (round % 8)), random_data());
      read(0, line);
      for (int unsigned n = 0; n < 6; n++) begin
        for (int unsigned cu = 1; cu < NumCu; cu++) read(cu, warm[(n * 5 + cu) % 16]);
      end
      run_until_idle("merge_retire");
      if (mem_reads - reads_before != 1) begin
        fail($sformatf("%0d memory reads in round %0d, expected 1", mem_reads - reads_before, round));
      end
    end
    $display("INFO merge_retire: %0d beats of %0d merged fills met their line in the retire buffer",
             retire_fills, merge_fills);
    if (retire_fills == 0) fail("no fill met its line in the retire buffer");
    read_back("merge_retire");
  endtask

  // Many partial lines merge at once, with their fill beats interleaved and
  // plain misses among them, so the saved lines of many MSHRs are in use
  // together. Some lines also get a store and an atomic that join the merge.
  task automatic test_merge_many();
    localparam int unsigned Lines = 48;
    line_t lines[Lines];
    logic [LineBytes-1:0] masks[Lines];
    logic [LineBytes-1:0] extra;
    int unsigned reads_before;
    int unsigned wbs_before;
    int unsigned fills_before;
    int unsigned misses;
    lat_min = 30;
    lat_max = 90;
    for (int unsigned round = 0; round < 3; round++) begin
      foreach (lines[i]) begin
        lines[i] = make_line(1600 + 64 * round + i, i);
        masks[i] = {$urandom(), $urandom()};
        if (masks[i] == '0 || masks[i] == '1) masks[i] = LineBytes'(64'h00f0_0000_0ff0_000f);
        write(i % NumCu, lines[i], masks[i], random_data());
      end
      run_until_idle("merge_many store");
      reads_before = mem_reads;
      wbs_before = mem_wbs;
      fills_before = merge_fills;
      misses = 0;
      foreach (lines[i]) begin
        read((i + 5) % NumCu, lines[i]);
        if (i % 3 == 0) begin
          extra = LineBytes'(64'hff) << (8 * ((i + round) % 8));
          write((i + 9) % NumCu, lines[i], extra, random_data());
          masks[i] |= extra;
        end
        if (i % 3 == 1) atomic((i + 11) % NumCu, lines[i], 8 * (i % 8), RZ_AMO_ADD, 1'b1, 64'd3);
        if (i % 2 == 0) begin
          read((i + 7) % NumCu, make_line(1900 + 64 * round + i, i));
          misses++;
        end
      end
      run_until_idle("merge_many");
      if (mem_reads - reads_before != Lines + misses) begin
        fail($sformatf("round %0d: %0d memory reads, expected %0d", round, mem_reads - reads_before,
                       Lines + misses));
      end
      if (mem_wbs != wbs_before) fail($sformatf("round %0d: partial line written back", round));
      if (merge_fills - fills_before != Lines) begin
        fail($sformatf("round %0d: %0d merged fills, expected %0d", round, merge_fills - fills_before,
                       Lines));
      end
      // An atomic's word is dirty too
      foreach (lines[i]) begin
        if (i % 3 == 1) masks[i] |= LineBytes'(64'hff) << (8 * (i % 8));
      end
      flush_strobes(round, "merge_many flush");
      foreach (lines[i]) begin
        if (!wb_strb_seen.exists(lines[i])) fail($sformatf("merged line %h not dirty", lines[i]));
        else if (wb_strb_seen[lines[i]] != masks[i]) begin
          fail($sformatf("line %h strobe %h, expected %h", lines[i], wb_strb_seen[lines[i]],
                         masks[i]));
        end
        if (acked_get(lines[i]) != gold_get(lines[i])) begin
          fail($sformatf("line %h wrong in memory", lines[i]));
        end
      end
    end
    $display("INFO merge_many: up to %0d merges in flight, %0d merged last beats after another line's beat",
             merge_peak, merge_interleaved);
    if (merge_peak < 8) fail($sformatf("only %0d merges in flight at once", merge_peak));
    if (merge_interleaved == 0) fail("no merged fill was interleaved with another fill");
    read_back("merge_many");
  endtask

  // Maintenance requests, one at a time as the control block sends them
  int unsigned maint_reqs = 0;
  int unsigned maint_dones = 0;
  bit          maint_stop = 1'b0;

  always @(posedge clk) begin
    if (rst_n && maint_done) maint_dones <= maint_dones + 1;
  end

  task automatic maint_pulse(bit invalidate);
    maint_reqs++;
    @(negedge clk);
    maint_req = 1'b1;
    maint_invalidate = invalidate;
    @(negedge clk);
    maint_req = 1'b0;
    maint_invalidate = 1'b0;
  endtask

  task automatic wait_maint(string what, longint unsigned limit = 200000);
    longint unsigned start;
    start = cycle;
    while (maint_dones != maint_reqs) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: maintenance walk not done after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // A maintenance invalidate queued behind a flush walk, then maintenance
  // walks under traffic with system fences and atomics
  task automatic test_walk_maint();
    line_t lines[$];
    line_t line;
    int unsigned key;
    int unsigned reads_before;
    int unsigned drains_before;
    longint unsigned start;
    b_lat_max = 60;
    for (int unsigned i = 0; i < 32; i++) begin
      line = make_line(950 + i / 4, i % 16);
      lines.push_back(line);
      if (i % 3 == 0) read(i % NumCu, line);
      else write(i % NumCu, line, random_mask(), random_data());
    end
    run_until_idle("walk_maint fill");

    drains_before = drains;
    fence_sys(2, RZ_ORD_RELEASE);
    key = {CuIdW'(2), TxnIdW'(next_id[2] - 1)};
    start = cycle;
    while (!walk_busy_now()) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        fail("walk_maint: the fence did not start a walk");
        break;
      end
    end
    maint_pulse(1'b1);
    while (maint_dones != maint_reqs) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        fail("walk_maint: queued walk not done");
        break;
      end
    end
    if (!seen_data.exists(key)) fail("walk_maint: the queued walk finished before the fence");
    run_until_idle("walk_maint queued");
    if (drains - drains_before < 2) fail("walk_maint: expected a drain for each walk");

    // The invalidate walk dropped every line, so reads see memory changed
    // behind the bank
    foreach (lines[i]) begin
      external_write(lines[i], 8 * (i % 8), {$urandom, $urandom});
      gold[lines[i]] = mem_get(lines[i]);
    end
    reads_before = mem_reads;
    foreach (lines[i]) read(i % NumCu, lines[i]);
    run_until_idle("walk_maint reads");
    if (mem_reads - reads_before != lines.size()) begin
      fail($sformatf("walk_maint: %0d of %0d lines read from memory", mem_reads - reads_before,
                     lines.size()));
    end
    read_back("walk_maint");

    // Under traffic
    offer_pct = 90;
    credit_pct = 70;
    wb_ready_pct = 60;
    lat_min = 2;
    lat_max = 150;
    maint_stop = 1'b0;
    fork
      while (!maint_stop) begin
        repeat ($urandom_range(20, 600)) @(posedge clk);
        if (!maint_stop && (maint_dones == maint_reqs)) maint_pulse($urandom_range(1));
      end
    join_none
    for (int unsigned round = 0; round < 10; round++) begin
      random_traffic(10, 24, 6, 1'b0);
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if ($urandom_range(99) < 15) fence_sys(cu, rz_order_e'(1 + $urandom_range(2)));
        else if ($urandom_range(99) < 10) begin
          atomic_sys(cu, make_line($urandom_range(23), $urandom_range(5)), 8 * $urandom_range(7),
                     rz_amo_e'($urandom_range(8)), 1'b1, {$urandom, $urandom});
        end
      end
      random_traffic(10, 24, 6, 1'b0);
    end
    run_until_idle("walk_maint traffic", 3000000);
    maint_stop = 1'b1;
    wait_maint("walk_maint traffic");
    if (maint_reqs < 4) fail($sformatf("walk_maint: only %0d maintenance walks", maint_reqs));
    $display("INFO walk_maint: %0d maintenance walks, %0d drains", maint_reqs, drains);
    offer_pct = 100;
    credit_pct = 100;
    wb_ready_pct = 100;
    read_back("walk_maint");
  endtask

  function automatic bit walk_busy_now();
    return dut.walk_busy;
  endfunction

  // Replacement order of one set. The testbench keeps its own tree PLRU of
  // the set (16 ways, 15 nodes, a node of 1 sends the victim to the upper
  // half) and predicts from it whether each read hits.
  localparam int unsigned ReuseWays = 16;
  localparam int unsigned ReuseSet = 41;

  bit          reuse_node   [ReuseWays-1];
  bit          reuse_valid  [ReuseWays];
  bit          reuse_pending[ReuseWays];
  int unsigned reuse_tag    [ReuseWays];
  int unsigned reuse_hits = 0;
  int unsigned reuse_misses = 0;

  function automatic int unsigned reuse_tree_victim();
    int unsigned node;
    int unsigned low;
    int unsigned span;
    node = 0;
    low  = 0;
    span = ReuseWays;
    while (span > 1) begin
      span = span / 2;
      if (reuse_node[node]) begin
        low  = low + span;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic void reuse_touch(int unsigned way);
    int unsigned node;
    int unsigned low;
    int unsigned span;
    bit upper;
    node = 0;
    low  = 0;
    span = ReuseWays;
    while (span > 1) begin
      span = span / 2;
      upper = (way >= low + span);
      reuse_node[node] = !upper;
      if (upper) begin
        low  = low + span;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
  endfunction

  // An invalid way first, then the tree's victim unless it waits for a
  // fill, then the lowest way without a fill in flight
  function automatic int unsigned reuse_victim();
    int unsigned way;
    for (int unsigned w = 0; w < ReuseWays; w++) begin
      if (!reuse_valid[w] && !reuse_pending[w]) return w;
    end
    way = reuse_tree_victim();
    if (!reuse_pending[way]) return way;
    for (int unsigned w = 0; w < ReuseWays; w++) begin
      if (!reuse_pending[w]) return w;
    end
    return ReuseWays;
  endfunction

  function automatic int reuse_find(int unsigned tag);
    for (int unsigned w = 0; w < ReuseWays; w++) begin
      if (reuse_valid[w] && reuse_tag[w] == tag) return w;
    end
    return -1;
  endfunction

  function automatic int unsigned reuse_install(int unsigned tag);
    int unsigned way;
    way = reuse_victim();
    reuse_valid[way] = 1'b1;
    reuse_tag[way] = tag;
    reuse_touch(way);
    return way;
  endfunction

  // One read at a time, so a miss shows as one more memory read
  task automatic reuse_read(int unsigned tag, string what);
    int way;
    int unsigned reads_before;
    bit missed;
    way = reuse_find(tag);
    reads_before = mem_reads;
    read(tag % NumCu, make_line(tag, ReuseSet));
    run_until_idle(what);
    missed = (mem_reads != reads_before);
    if (missed != (way < 0)) begin
      fail($sformatf("%s: tag %0d %s, the PLRU model has it %s", what, tag,
                     missed ? "missed" : "hit", (way < 0) ? "evicted" : $sformatf("in way %0d", way)));
    end
    if (way < 0) begin
      void'(reuse_install(tag));
      reuse_misses++;
    end else begin
      reuse_touch(way);
      reuse_hits++;
    end
  endtask

  task automatic reuse_wait_read(int unsigned reads_before, string what);
    longint unsigned start;
    start = cycle;
    while (mem_reads == reads_before) begin
      @(posedge clk);
      if (cycle - start > 500) begin
        fail({what, ": no memory read"});
        return;
      end
    end
  endtask

  task automatic test_plru_reuse();
    int unsigned way;
    int unsigned fresh;
    int unsigned tag;
    int unsigned reads_before;
    foreach (reuse_valid[w]) begin
      reuse_valid[w] = 1'b0;
      reuse_pending[w] = 1'b0;
    end
    foreach (reuse_node[n]) reuse_node[n] = 1'b0;

    // Fill the set, then keep six lines hot while new lines stream through
    for (int unsigned t = 0; t < ReuseWays; t++) reuse_read(t, "plru fill");
    fresh = ReuseWays;
    for (int unsigned round = 0; round < 12; round++) begin
      for (int unsigned k = 0; k < 6; k++) reuse_read(2 * k + 1, "plru hot");
      reuse_read(fresh, "plru stream");
      reuse_read(fresh + 1, "plru stream");
      fresh = fresh + 2;
    end

    // Random reuse over 24 tags, half the reads to a hot quarter
    for (int unsigned n = 0; n < 300; n++) begin
      if ($urandom_range(1)) tag = 100 + $urandom_range(5);
      else tag = 100 + $urandom_range(23);
      reuse_read(tag, "plru random");
    end

    // A system atomic that hits refetches its line into the same way, and a
    // miss to the set while that fill is held must pick its victim from the
    // tree as touched by the atomic. We first hit an upper-half way, so the
    // victim and the atomic's way are in the lower half.
    for (int unsigned round = 0; round < 4; round++) begin
      reuse_read(reuse_tag[ReuseWays-1-round], "plru upper hit");
      way = reuse_tree_victim();
      hold_fills = 1'b1;
      reads_before = mem_reads;
      atomic_sys(round, make_line(reuse_tag[way], ReuseSet), 8, RZ_AMO_ADD, 1'b1, 64'd1);
      reuse_wait_read(reads_before, "plru system atomic");
      reuse_pending[way] = 1'b1;
      reuse_touch(way);
      reads_before = mem_reads;
      read(NumCu - 1, make_line(200 + round, ReuseSet));
      reuse_wait_read(reads_before, "plru miss behind the atomic");
      reuse_pending[reuse_install(200 + round)] = 1'b1;
      hold_fills = 1'b0;
      run_until_idle("plru held fills");
      foreach (reuse_pending[w]) reuse_pending[w] = 1'b0;
      // The two replays touch in either order, so we read every way in
      // order, which sets the whole tree again.
      for (int unsigned w = 0; w < ReuseWays; w++) reuse_read(reuse_tag[w], "plru after the atomic");
    end
    $display("INFO plru_reuse: %0d hits and %0d misses as the model predicted", reuse_hits,
             reuse_misses);
    if (reuse_hits == 0 || reuse_misses == 0) fail("plru_reuse saw no hit or no miss");
    read_back("plru_reuse");
  endtask

  // A read that reaches the data array in the cycle the W stage pushes a
  // newer copy of its line into the retire buffer. The exec stage forwards
  // only from lines still in A or W a cycle later, so this read gets the new
  // data only from the buffer's forward of the push. We step the read from
  // zero to seven cycles behind a store or an atomic to the same line, so at
  // least one step meets the push, and we count the steps that did.
  int unsigned push_reads = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_data.read_i && dut.u_data.u_retire.push_hits_access) push_reads++;
  end

  task automatic test_retire_forward();
    line_t lines[4];
    line_t line;
    foreach (lines[i]) begin
      lines[i] = make_line(1700 + i, 3 + 4 * i);
      read(i, lines[i]);
    end
    run_until_idle("retire_forward warm");
    for (int unsigned round = 0; round < 64; round++) begin
      line = lines[round % 4];
      if (round % 2 == 0) write(0, line, random_mask(), random_data());
      else atomic(0, line, 8 * ((round / 2) % 8), RZ_AMO_ADD, 1'b1, {$urandom, $urandom});
      repeat ((round / 8) % 8) @(negedge clk);
      read(1, line);
      run_until_idle("retire_forward");
    end
    $display("INFO retire_forward: %0d reads met a push of their line", push_reads);
    if (push_reads == 0) fail("no read met a push of its line");
    read_back("retire_forward");
  endtask

  // A reset between the two beats of a fill. The first beat is in the fill
  // line of MSHR 0 when the reset comes, and memory changes the line behind
  // the bank. In the first cycle out of reset CU 0 reads the same line, which
  // takes MSHR 0 again, so a stale first half would be answered.
  task automatic test_fill_reset();
    line_t           line;
    line_t           other;
    int unsigned     first_beats;
    longint unsigned start;
    line = make_line(31, 9);
    other = make_line(32, 9);
    lat_min = 20;
    lat_max = 20;
    read(0, line);
    start = cycle;
    while (!(fill_valid && !fill.last && fill.mshr == '0)) begin
      @(posedge clk);
      if (cycle - start > 2000) begin
        fail("fill_reset: no first beat");
        return;
      end
    end
    hold_fills = 1'b1;
    first_beats = 0;
    repeat (3) begin
      @(posedge clk);
      if (dut.beat_valid && !dut.beat_last && (dut.beat_mshr == '0)) first_beats++;
    end
    if (dut.u_mshr.filled_q[0]) fail("fill_reset: the last beat landed before the reset");
    reset_bank(2);
    forget_bank();
    hold_fills = 1'b0;
    external_write(line, 0, 64'h5a5a_0000_1111_2222);
    external_write(line, 40, 64'h0123_4567_89ab_cdef);
    gold[line] = mem[line];
    read(0, line);
    read(2, line);
    run_until_idle("fill_reset");
    read(1, other);
    run_until_idle("fill_reset other line");
    read_back("fill_reset");
    if (first_beats != 1) fail($sformatf("fill_reset: %0d first beats before the reset", first_beats));
  endtask

  // Read misses with few response credits, so installs wait in T for room in
  // the response queue. The checker sees every response exactly once.
  longint unsigned install_held = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_tag_stage.t_valid_q && dut.u_tag_stage.t_install_q &&
        !dut.u_tag_stage.t_advance) begin
      install_held++;
    end
  end

  task automatic test_install_room();
    credit_pct = 10;
    lat_min = 4;
    lat_max = 60;
    for (int unsigned n = 0; n < 24; n++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        read(cu, make_line(3000 + n * NumCu + cu, (n * 7 + cu) % 64));
        if (n % 3 == 0) read((cu + 1) % NumCu, make_line(3000 + n * NumCu + cu, (n * 7 + cu) % 64));
      end
    end
    run_until_idle("install_room");
    $display("INFO install_room: installs held in T for %0d cycles", install_held);
    if (install_held == 0) fail("install_room: no install waited for response room");
    credit_pct = 100;
    read_back("install_room");
  endtask

  // A last fill beat and a join into another, filled MSHR in one cycle. CUs
  // 0 to 7 stream read misses, and CUs 8 to 15 read, write or add to lines
  // the stream missed a little earlier. With few response credits the filled
  // MSHRs wait long to replay, so those accesses join filled MSHRs while the
  // fills of newer lines keep landing.
  longint unsigned beat_join_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_mshr.fill_push && dut.u_mshr.join_push) beat_join_cycles++;
  end

  task automatic test_beat_join();
    line_t       line;
    int unsigned next;
    int unsigned lag;
    credit_pct = 30;
    lat_min = 20;
    lat_max = 40;
    next = 0;
    for (int unsigned n = 0; n < 3000; n++) begin
      for (int unsigned cu = 0; cu < NumCu / 2; cu++) begin
        if (pending[queue_of(cu, RZ_LANE_NORMAL)].size() < 2) begin
          read(cu, make_line(4000 + next, next % 64));
          next++;
        end
      end
      for (int unsigned cu = NumCu / 2; cu < NumCu; cu++) begin
        if (next > 16 && pending[queue_of(cu, RZ_LANE_NORMAL)].size() < 2) begin
          lag = 2 + $urandom_range(10);
          line = make_line(4000 + next - lag, (next - lag) % 64);
          case ($urandom_range(3))
            0: write(cu, line, random_mask(), random_data());
            1: atomic(cu, line, 8 * $urandom_range(7), RZ_AMO_ADD, 1'b1, 64'd3);
            default: read(cu, line);
          endcase
        end
      end
      @(posedge clk);
    end
    run_until_idle("beat_join");
    $display("INFO beat_join: %0d cycles with a last beat and a join to a filled MSHR",
             beat_join_cycles);
    if (beat_join_cycles == 0) fail("beat_join: no last beat met a join in one cycle");
    credit_pct = 100;
    read_back("beat_join");
  endtask

  // A drain line on the reserved lane while 64 MSHRs with four targets each
  // replay back to back and three CUs keep normal reads offered. The head
  // leaves T free for one cycle after each MSHR, and a reserved flit in the
  // input buffer goes to T ahead of normal ones. It can still meet two
  // normal flits in the buffer and one held in the offer, so it waits for at
  // most three MSHRs' replays with their free cycles, plus the cycle in which
  // it is offered. We measure from the offer to T.
  localparam int unsigned DrainWaitBound = 3 * (rz_l2_pkg::L2Targets + 1) + 1;

  bit normal_feed = 1'b0;

  task automatic feed_hits(line_t lines[3]);
    while (normal_feed) begin
      for (int unsigned cu = 0; cu < 3; cu++) begin
        if (pending[queue_of(cu, RZ_LANE_NORMAL)].size() < 2) read(cu, lines[cu]);
      end
      @(posedge clk);
    end
  endtask

  task automatic test_drain_wait();
    longint unsigned offered;
    longint unsigned waited;
    longint unsigned worst;
    int unsigned     queue;
    int unsigned     measured;
    line_t           drain_line;
    line_t           warm[3];
    foreach (warm[i]) begin
      warm[i] = make_line(5300 + i, 40 + i);
      read(i, warm[i]);
    end
    run_until_idle("drain_wait warm");
    hold_fills = 1'b1;
    lat_min = 1;
    lat_max = 1;
    for (int unsigned n = 0; n < NumMshr; n++) begin
      for (int unsigned k = 0; k < rz_l2_pkg::L2Targets; k++) begin
        read((n * rz_l2_pkg::L2Targets + k) % NumCu, make_line(5000 + n, n));
      end
    end
    while ($countones(dut.u_mshr.valid_q) < NumMshr || !idle_heads()) @(posedge clk);
    repeat (20) @(posedge clk);
    normal_feed = 1'b1;
    fork
      feed_hits(warm);
    join_none
    repeat (20) @(posedge clk);
    hold_fills = 1'b0;
    // Wait for the first installs, then offer drain lines one after another
    while (dut.u_mshr.queued_q == '0) @(posedge clk);
    worst = 0;
    measured = 0;
    queue = queue_of(NumCu - 1, RZ_LANE_RESERVED);
    for (int unsigned n = 0; n < 24; n++) begin
      drain_line = make_line(5200 + n, n);
      t_entry_cycle[queue] = 0;
      write(NumCu - 1, drain_line, random_mask(), random_data(), 1'b1);
      offered = cycle;
      while (t_entry_cycle[queue] == 0) @(posedge clk);
      waited = t_entry_cycle[queue] - offered;
      if (waited > worst) worst = waited;
      measured++;
      while (pending[queue].size() != 0) @(posedge clk);
      if (dut.u_mshr.queued_q == '0) break;
    end
    normal_feed = 1'b0;
    run_until_idle("drain_wait");
    $display("INFO drain_wait: %0d drain lines during the replays waited at most %0d cycles for T",
             measured, worst);
    $display("INFO drain_wait: bound %0d cycles", DrainWaitBound);
    if (measured < 8) fail($sformatf("drain_wait: only %0d drain lines met the replays", measured));
    if (worst > DrainWaitBound) begin
      fail($sformatf("drain_wait: a drain line waited %0d cycles, above %0d", worst,
                     DrainWaitBound));
    end
    read_back("drain_wait");
  endtask

  function automatic bit idle_heads();
    for (int unsigned q = 0; q < Queues; q++) begin
      if (pending[q].size() != 0 || in_pipe[q]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A write and an atomic to the line of a one-target MSHR, the first of them
  // entering T in the cycle that the install is in D. The MSHR is freed by
  // the install, so the write hits the line through the D-stage bypass and
  // reads the array one cycle after the install wrote it.
  longint unsigned behind_install = 0;

  always @(posedge clk) begin
    if (rst_n && dut.d_install && dut.replay_free && dut.u_tag_stage.t_valid_q &&
        (dut.u_tag_stage.t_src_q == rz_l2_pkg::L2_SRC_XREQ) &&
        (dut.t_line == dut.d_line) && (dut.t_req.kind != RZ_XREQ_READ)) begin
      behind_install++;
    end
  end

  task automatic test_install_atomic();
    line_t           line;
    longint unsigned start;
    lat_min = 30;
    lat_max = 30;
    for (int unsigned n = 0; n < 16; n++) begin
      line = make_line(6000 + n, (5 * n) % 64);
      read(0, line);
      start = cycle;
      while (!(dut.replay_valid && (dut.replay_slot == '0) &&
               (dut.u_mshr.line_q[dut.replay_index] == line))) begin
        @(posedge clk);
        if (cycle - start > 2000) begin
          fail("install_atomic: no replay of the read");
          return;
        end
      end
      write(1 + n % 4, line, random_mask(), random_data());
      atomic(5 + n % 4, line, 8 * (n % 8), RZ_AMO_ADD, 1'b1, 64'd1 + n);
      run_until_idle("install_atomic");
    end
    $display("INFO install_atomic: %0d writes or atomics entered T behind a freeing install",
             behind_install);
    if (behind_install == 0) fail("install_atomic: no access entered T in the install cycle");
    read_back("install_atomic");
  endtask

  // Read-miss streams from every CU over a footprint far beyond the bank,
  // with a fixed memory latency. We account each D-stage slot, and follow
  // every MSHR from allocation through its memory read and fill beats (as
  // they are written into the fill line) to the replay that frees it. The second half stores to 30% of the lines a
  // CU read a few reads earlier, so evictions carry dirty victims.
  localparam int unsigned StreamLatency = 200;
  localparam int unsigned StreamWarm = 1500;
  localparam int unsigned StreamWindow = 8000;
  localparam int unsigned StreamDepth = 4;
  localparam int unsigned StoreLag = 8;
  // Lines per cycle that one bank must finish to keep half a 256-bit port busy
  localparam real StreamTarget = 0.25;

  typedef enum int unsigned {
    SlotHeadMiss,
    SlotHeadJoin,
    SlotHeadHit,
    SlotRefused,
    SlotRetryRoom,
    SlotRetryOther,
    SlotReplayFirst,
    SlotReplayJoined,
    SlotWalk,
    SlotHeld,
    SlotEmpty,
    SlotKinds
  } slot_e;

  bit              stream_measure = 1'b0;
  longint unsigned slot_count   [SlotKinds];
  bit              t_held_before = 1'b0;
  longint unsigned stream_cycles = 0;
  longint unsigned inflight_sum = 0;
  longint unsigned lines_done = 0;
  longint unsigned lifetime_sum = 0;
  longint unsigned queue_sum = 0;
  longint unsigned memory_sum = 0;
  longint unsigned beats_sum = 0;
  longint unsigned replay_sum = 0;
  longint unsigned lifetime_max = 0;
  longint unsigned lifetimes_counted = 0;
  longint unsigned replay_stall = 0;
  longint unsigned replay_gap = 0;
  longint unsigned ready_sum = 0;
  longint unsigned granted_sum = 0;
  longint unsigned wbs_at_start = 0;
  longint unsigned beats_seen = 0;
  longint unsigned installs_seen = 0;
  longint unsigned mshr_alloc_at[NumMshr];
  longint unsigned mshr_read_at [NumMshr];
  longint unsigned mshr_first_at[NumMshr];
  longint unsigned mshr_last_at [NumMshr];
  bit              mshr_seen    [NumMshr];

  always @(posedge clk) begin
    slot_e slot;
    if (rst_n) begin
      // D-stage slot
      slot = SlotEmpty;
      if (!dut.d_valid) begin
        slot = t_held_before ? SlotHeld : SlotEmpty;
      end else begin
        unique case (dut.d_src)
          rz_l2_pkg::L2_SRC_REPLAY: slot = (dut.d_slot == '0) ? SlotReplayFirst : SlotReplayJoined;
          rz_l2_pkg::L2_SRC_WALK, rz_l2_pkg::L2_SRC_FINISH: slot = SlotWalk;
          default: begin
            if (dut.d_retry) slot = SlotRetryRoom;
            else if (dut.dec_refuse) slot = SlotRefused;
            else if (dut.dec_retry) slot = SlotRetryOther;
            else if (dut.dec_alloc) slot = SlotHeadMiss;
            else if (dut.dec_join) slot = SlotHeadJoin;
            else slot = SlotHeadHit;
          end
        endcase
      end
      t_held_before = dut.u_tag_stage.t_valid_q && !dut.u_tag_stage.t_advance;

      if (stream_measure) begin
        stream_cycles++;
        slot_count[slot]++;
        inflight_sum += $countones(dut.u_mshr.valid_q);
        if (dut.replay_valid && !dut.replay_ready) replay_stall++;
        if ((dut.u_mshr.queued_q != '0) && !dut.replay_valid) replay_gap++;
        ready_sum += $countones(dut.u_mshr.queued_q);
        if (dut.beat_valid) beats_seen++;
        if (dut.d_install) installs_seen++;
        granted_sum += dut.u_mshr.grant_count;
      end

      // MSHR life
      if (dut.dec_alloc) begin
        mshr_alloc_at[dut.alloc_index] = cycle;
        mshr_seen[dut.alloc_index] = stream_measure;
      end
      if (rd_valid && rd_ready) mshr_read_at[rd.mshr] = cycle;
      if (dut.beat_valid && !dut.beat_last) mshr_first_at[dut.beat_mshr] = cycle;
      if (dut.beat_valid && dut.beat_last) mshr_last_at[dut.beat_mshr] = cycle;
      if (dut.replay_free) begin
        longint unsigned life;
        life = cycle - mshr_alloc_at[dut.d_mshr];
        if (life > lifetime_max) lifetime_max = life;
        if (stream_measure) lines_done++;
        if (mshr_seen[dut.d_mshr]) begin
          lifetimes_counted++;
          lifetime_sum += life;
          queue_sum += mshr_read_at[dut.d_mshr] - mshr_alloc_at[dut.d_mshr];
          memory_sum += mshr_first_at[dut.d_mshr] - mshr_read_at[dut.d_mshr];
          beats_sum += mshr_last_at[dut.d_mshr] - mshr_first_at[dut.d_mshr];
          replay_sum += cycle - mshr_last_at[dut.d_mshr];
        end
        mshr_seen[dut.d_mshr] = 1'b0;
      end
    end
  end

  bit stream_feed = 1'b0;
  int unsigned stream_next = 0;
  int unsigned stream_cus = NumCu;

  task automatic feed_misses(int unsigned store_pct);
    line_t recent[NumCu][$];
    line_t line;
    int unsigned q;
    while (stream_feed) begin
      for (int unsigned cu = 0; cu < stream_cus; cu++) begin
        q = queue_of(cu, RZ_LANE_NORMAL);
        if (pending[q].size() < StreamDepth) begin
          if (recent[cu].size() > StoreLag && $urandom_range(99) < store_pct) begin
            write(cu, recent[cu][0], random_mask(), random_data());
          end else begin
            // Consecutive lines walk the sets, so every set sees new tags
            line = make_line(20000 + stream_next / 64, stream_next % 64);
            stream_next++;
            read(cu, line);
            recent[cu].push_back(line);
            if (recent[cu].size() > StoreLag + 1) void'(recent[cu].pop_front());
          end
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic miss_stream_phase(string name, int unsigned store_pct);
    real rate;
    real inflight;
    real lifetime;
    real little;
    foreach (slot_count[s]) slot_count[s] = 0;
    stream_cycles = 0;
    inflight_sum = 0;
    lines_done = 0;
    lifetime_sum = 0;
    queue_sum = 0;
    memory_sum = 0;
    beats_sum = 0;
    replay_sum = 0;
    lifetimes_counted = 0;
    replay_stall = 0;
    replay_gap = 0;
    ready_sum = 0;
    granted_sum = 0;
    beats_seen = 0;
    installs_seen = 0;

    stream_feed = 1'b1;
    fork
      feed_misses(store_pct);
    join_none
    repeat (StreamWarm) @(posedge clk);
    wbs_at_start = mem_wbs;
    stream_measure = 1'b1;
    repeat (StreamWindow) @(posedge clk);
    stream_measure = 1'b0;
    stream_feed = 1'b0;
    run_until_idle(name);

    rate = real'(lines_done) / real'(stream_cycles);
    inflight = real'(inflight_sum) / real'(stream_cycles);
    lifetime = lifetimes_counted ? real'(lifetime_sum) / real'(lifetimes_counted) : 0.0;
    $display("INFO %s: %0d lines in %0d cycles, %.3f lines per cycle (target %.2f)", name,
             lines_done, stream_cycles, rate, StreamTarget);
    $display("INFO %s: %.1f MSHRs in flight, lifetime %.1f cycles over %0d lines", name, inflight,
             lifetime, lifetimes_counted);
    if (lifetimes_counted != 0) begin
      $display("INFO %s: lifetime split: to read %.1f, memory %.1f, beats %.1f, replay %.1f", name,
               real'(queue_sum) / real'(lifetimes_counted),
               real'(memory_sum) / real'(lifetimes_counted),
               real'(beats_sum) / real'(lifetimes_counted),
               real'(replay_sum) / real'(lifetimes_counted));
    end
    $display("INFO %s: %0d write-backs, replay waited on T in %0d cycles", name,
             mem_wbs - wbs_at_start, replay_stall);
    $display("INFO %s: %.1f MSHRs queued to replay, none offered in %0d of those cycles", name,
             real'(ready_sum) / real'(stream_cycles), replay_gap);
    $display("INFO %s: %.1f MSHRs free and held for owed CUs", name,
             real'(granted_sum) / real'(stream_cycles));
    $display("INFO %s: slots head miss %0d, head join %0d, head hit %0d, refused %0d", name,
             slot_count[SlotHeadMiss], slot_count[SlotHeadJoin], slot_count[SlotHeadHit],
             slot_count[SlotRefused]);
    $display("INFO %s: slots retry for response room %0d, other retry %0d", name,
             slot_count[SlotRetryRoom], slot_count[SlotRetryOther]);
    $display("INFO %s: %0d fill beats beside the pipeline, %0d installs", name, beats_seen,
             installs_seen);
    $display("INFO %s: slots replay first %0d, replay joined %0d, walk %0d, held %0d, empty %0d",
             name, slot_count[SlotReplayFirst], slot_count[SlotReplayJoined], slot_count[SlotWalk],
             slot_count[SlotHeld], slot_count[SlotEmpty]);
    if (rate < StreamTarget) begin
      fail($sformatf("%s: %.3f lines per cycle is below the %.2f the port needs", name, rate,
                     StreamTarget));
    end

    // The measurement must add up: every cycle has one slot, and the
    // in-flight mean agrees with rate times lifetime (Little's law).
    if (slot_count.sum() != stream_cycles) fail($sformatf("%s: slots do not add up", name));
    if (lines_done == 0 || lifetimes_counted == 0) begin
      fail($sformatf("%s: no line finished in the window", name));
    end else begin
      little = rate * lifetime;
      if (little < 0.85 * inflight || little > 1.15 * inflight) begin
        fail($sformatf("%s: %.1f MSHRs in flight against %.1f from rate and lifetime", name,
                       inflight, little));
      end
    end
    if (lifetime_max > WayWaitBound) begin
      fail($sformatf("%s: an MSHR lived %0d cycles, above %0d", name, lifetime_max, WayWaitBound));
    end
  endtask

  task automatic test_miss_stream();
    if (!$value$plusargs("stream_cus=%d", stream_cus)) stream_cus = NumCu;
    lat_min = StreamLatency;
    lat_max = StreamLatency;
    miss_stream_phase("miss_stream reads", 0);
    miss_stream_phase("miss_stream 30% stores", 30);
  endtask

  // A flit offered while the input buffer holds a retried head of another
  // CU. No response credit comes back for a while, so the response queue
  // fills and crossbar flits are retried in T. A fill replay then waits in T
  // for room, and the retried heads, offered again, wait in the buffer.
  task automatic test_buffer_retry();
    line_t hot[4];
    line_t miss;
    int unsigned reads_before;
    longint unsigned start;
    foreach (hot[i]) begin
      hot[i] = make_line(7000 + i, 2 + i);
      read(i, hot[i]);
    end
    run_until_idle("buffer_retry warm");
    hold_fills = 1'b1;
    reads_before = mem_reads;
    miss = make_line(7100, 9);
    read(15, miss);
    start = cycle;
    while (mem_reads == reads_before && cycle - start < 200) @(posedge clk);
    credit_pct = 0;
    for (int unsigned n = 0; n < 6; n++) begin
      for (int unsigned cu = 0; cu < 8; cu++) read(cu, hot[cu % 4]);
    end
    repeat (200) @(posedge clk);
    if (retries == 0) fail("buffer_retry: nothing was retried with the response queue full");
    hold_fills = 1'b0;
    repeat (200) @(posedge clk);
    credit_pct = 100;
    run_until_idle("buffer_retry");
    $display("INFO buffer_retry: %0d flits taken while the buffer held a retried head of another CU",
             behind_retried);
    if (behind_retried == 0) fail("buffer_retry: no flit was taken behind a retried head");
    read_back("buffer_retry");
  endtask

  // Credit pulses that come back in the cycle in which the bank loads its
  // output register for the same CU and lane, both as the pulse on the port
  // and as the registered pulse that the load itself may spend. The first
  // needs a crosspoint of two or more.
  int unsigned race_port = 0;
  int unsigned race_registered = 0;

  always @(posedge clk) begin
    int unsigned c;
    if (rst_n && dut.u_rsp_port.queue_pop_i) begin
      c = int'(dut.u_rsp_port.queue_cu_i);
      if (credit_normal[c]) race_port++;
      if (dut.u_rsp_port.normal_pulse_q[c]) race_registered++;
    end
  end

  task automatic test_credit_race();
    line_t lines[8];
    foreach (lines[i]) begin
      lines[i] = make_line(7200 + i, 10 + i);
      read(i, lines[i]);
    end
    run_until_idle("credit_race warm");
    credit_pct = 50;
    for (int unsigned n = 0; n < 48; n++) begin
      for (int unsigned cu = 0; cu < 4; cu++) begin
        read(cu, lines[(n + cu) % 8]);
        if (n % 4 == 0) atomic(cu + 4, lines[n % 8], 8 * cu, RZ_AMO_ADD, 1'b1, 64'(n));
      end
    end
    run_until_idle("credit_race");
    credit_pct = 100;
    $display("INFO credit_race: %0d loads met a pulse on the port, %0d spent a registered pulse",
             race_port, race_registered);
    if (race_registered == 0) fail("credit_race: no load spent a registered pulse");
    if (XbarDepth > 1 && race_port == 0) fail("credit_race: no pulse arrived with a load");
    read_back("credit_race");
  endtask

  // A drain command that waits for its reserved credit while normal
  // responses to the same CU keep flowing. CU 6 releases, CU 5 acquires and
  // is promoted, and the command to CU 6 goes out. CU 6 releases again and
  // CU 7 acquires, which waits for CU 6's next drain. The crossbar holds back
  // CU 6's reserved credit, so when CU 6 answers the first command the
  // second one is ordered and has no credit. CU 6's reads must still be
  // answered, and the command must leave soon after the credit returns.
  localparam int unsigned CommandAfterCredit = 5;

  task automatic test_drain_cmd_wait();
    line_t flag;
    line_t lines[4];
    int unsigned key_first;
    int unsigned key_second;
    int unsigned answered;
    longint unsigned start;
    longint unsigned waited;
    longint unsigned released;
    flag = make_line(7300, 5);
    foreach (lines[i]) begin
      lines[i] = make_line(7310 + i, 20 + i);
      read(6, lines[i]);
    end
    read(5, flag);
    run_until_idle("drain_cmd_wait warm");
    hold_reserved_credit[6] = 1'b1;
    hold_answers = 1'b1;

    atomic(6, flag, 16, RZ_AMO_STORE, 1'b0, 64'd1, 64'd0, RZ_ORD_RELEASE, RZ_SCOPE_WG);
    wait_response(last_key(6), "drain_cmd_wait first release");
    atomic(5, flag, 16, RZ_AMO_LOAD, 1'b0, 64'd0, 64'd0, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
    key_first = last_key(5);
    start = cycle;
    while (commands == 0 && cycle - start < 500) @(posedge clk);
    if (commands != 1) fail("drain_cmd_wait: no drain command for the first promotion");
    while (command_slot[6] && cycle - start < 500) @(posedge clk);

    atomic(6, flag, 16, RZ_AMO_STORE, 1'b0, 64'd2, 64'd0, RZ_ORD_RELEASE, RZ_SCOPE_WG);
    wait_response(last_key(6), "drain_cmd_wait second release");
    atomic(7, flag, 16, RZ_AMO_LOAD, 1'b0, 64'd0, 64'd0, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
    key_second = last_key(7);
    repeat (30) @(posedge clk);
    if (seen_data.exists(key_first) || seen_data.exists(key_second)) begin
      fail("drain_cmd_wait: an acquire left before its drain");
    end

    // CU 6 answers the first command, and the second one is ordered
    hold_answers = 1'b0;
    wait_response(key_first, "drain_cmd_wait first acquire");
    repeat (10) @(posedge clk);
    if (!dut.cmd_valid[6]) fail("drain_cmd_wait: no second command waiting");

    // Reads of CU 6 flow while the command waits
    answered = responses_to[6];
    waited = 0;
    for (int unsigned n = 0; n < 24; n++) read(6, lines[n % 4]);
    start = cycle;
    while (responses_to[6] - answered < 24 && cycle - start < 2000) begin
      @(posedge clk);
      if (dut.cmd_valid[6]) waited++;
    end
    $display("INFO drain_cmd_wait: %0d responses to cu 6 in %0d cycles while its command waited %0d cycles",
             responses_to[6] - answered, cycle - start, waited);
    if (responses_to[6] - answered != 24) fail("drain_cmd_wait: reads of cu 6 held behind the command");
    if (commands != 1) fail("drain_cmd_wait: second command sent without a reserved credit");
    if (!dut.cmd_valid[6]) fail("drain_cmd_wait: second command no longer waiting");
    if (seen_data.exists(key_second)) fail("drain_cmd_wait: second acquire left before its drain");

    // The credit returns and the command leaves
    hold_reserved_credit[6] = 1'b0;
    released = cycle;
    while (commands == 1 && cycle - released < 100) @(posedge clk);
    if (commands != 2) begin
      fail("drain_cmd_wait: second command not sent after its credit returned");
    end else begin
      $display("INFO drain_cmd_wait: second command sent %0d cycles after the credit was released",
               command_cycle - released);
      if (command_cycle - released > CommandAfterCredit) begin
        fail($sformatf("drain_cmd_wait: command sent %0d cycles after its credit, above %0d",
                       command_cycle - released, CommandAfterCredit));
      end
    end
    run_until_idle("drain_cmd_wait");
    if (!seen_data.exists(key_second)) fail("drain_cmd_wait: second acquire not answered");
    read_back("drain_cmd_wait");
  endtask

  // Every credit is back in the bank's counters once the crosspoints of the
  // model are empty, and the detector's command event counted each command
  always @(posedge clk) begin
    if (rst_n && event_drain_cmd) drain_cmd_events++;
  end

  `include "dv/l2/tb_rz_l2_bank_wb_atomic.svh"

  task automatic check_credits();
    longint unsigned start;
    bit busy;
    foreach (hold_reserved_credit[c]) hold_reserved_credit[c] = 1'b0;
    hold_answers = 1'b0;
    credit_pct = 100;
    start = cycle;
    busy = 1'b1;
    while (busy && cycle - start < 10000) begin
      @(posedge clk);
      busy = xrsp_valid;
      for (int unsigned c = 0; c < NumCu; c++) begin
        if (slots_used[c] != 0 || command_slot[c] || reserved_owed[c] != 0 || normal_pulse[c] ||
            reserved_pulse[c]) begin
          busy = 1'b1;
        end
      end
    end
    repeat (4) @(posedge clk);
    for (int unsigned c = 0; c < NumCu; c++) begin
      if (32'(dut.u_rsp_port.normal_count_q[c]) != XbarDepth) begin
        fail($sformatf("cu %0d: %0d normal response credits at the end, expected %0d", c,
                       dut.u_rsp_port.normal_count_q[c], XbarDepth));
      end
      if (!dut.u_rsp_port.reserved_q[c]) fail($sformatf("cu %0d: reserved credit lost", c));
    end
    if (!bank_was_reset && drain_cmd_events != commands) begin
      fail($sformatf("%0d drain command events for %0d commands", drain_cmd_events, commands));
    end
  endtask

  // Main
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    for (int unsigned c = 0; c < NumCu; c++) begin
      next_id[c] = 0;
      slots_used[c] = 0;
      normal_pulse[c] = 1'b0;
      reserved_pulse[c] = 1'b0;
      reserved_owed[c] = 0;
      hold_reserved_credit[c] = 1'b0;
      responses_to[c] = 0;
      acquires_out[c] = 0;
      command_slot[c] = 1'b0;
    end
    for (int unsigned q = 0; q < Queues; q++) begin
      in_pipe[q] = 1'b0;
      retried_last[q] = 1'b0;
    end
    for (int unsigned q = 0; q < Queues; q++) turn_waiting[q] = 1'b0;
    foreach (mshr_busy[i]) mshr_busy[i] = 1'b0;
    xreq_valid = 1'b0;
    fill_valid = 1'b0;
    credit_normal = '0;
    credit_reserved = '0;
    rd_ready = 1'b0;
    wb_ready = 1'b0;
    // Assert reset with an edge, so the asynchronous resets see it
    #1 rst_n = 1'b0;
    reset_bank(5);
    @(posedge clk);

    // Each test runs in its own fork, so that Verilator makes it a coroutine
    // of its own. Called directly, every test is inlined into this block and
    // gcc takes tens of minutes over the one huge function.
    case (test_name)
      "smoke": fork test_smoke(); join
      "dr3": fork test_dr3(); join
      "dr14": fork test_dr14(); join
      "amo_store": fork test_amo_store(); join
      "dr15": fork test_dr15(); join
      "dr10": fork test_dr10(); join
      "mshr_full": fork test_mshr_full(); join
      "mshr_idle": fork test_mshr_idle(); join
      "mshr_owed": fork test_mshr_owed(); join
      "atomic_rate": fork test_atomic_rate(); join
      "latency": fork test_latency(); join
      "throughput": fork test_throughput(); join
      "random": fork test_random(1'b0); join
      "random_errors": fork test_random(1'b1); join
      "rsp_pool": fork test_rsp_pool(); join
      "reset": fork test_reset(); join
      "walk_flush": fork test_walk_flush(); join
      "walk_inval": fork test_walk_inval(); join
      "walk_dr17": fork test_walk_dr17(); join
      "sys_atomic": fork test_sys_atomic(); join
      "walk_race": fork test_walk_race(); join
      "walk_starve": fork test_walk_starve(); join
      "sys_starve": fork test_sys_starve(); join
      "merge_read": fork test_merge_read(); join
      "merge_join": fork test_merge_join(); join
      "merge_error": fork test_merge_error(); join
      "merge_retire": fork test_merge_retire(); join
      "merge_many": fork test_merge_many(); join
      "walk_maint": fork test_walk_maint(); join
      "plru_reuse": fork test_plru_reuse(); join
      "walk_way_reuse": fork test_walk_way_reuse(); join
      "retire_forward": fork test_retire_forward(); join
      "miss_stream": fork test_miss_stream(); join
      "fill_reset": fork test_fill_reset(); join
      "install_room": fork test_install_room(); join
      "beat_join": fork test_beat_join(); join
      "drain_wait": fork test_drain_wait(); join
      "install_atomic": fork test_install_atomic(); join
      "buffer_retry": fork test_buffer_retry(); join
      "credit_race": fork test_credit_race(); join
      "drain_cmd_wait": fork test_drain_cmd_wait(); join
      "sys_atomic_wb_room": fork test_sys_atomic_wb_room(); join
      default: fail({"unknown test ", test_name});
    endcase

    check_credits();

    if (commits == 0) fail("nothing committed");
    $display("INFO %s: %0d commits, %0d retries, %0d responses, %0d reads, %0d write-backs",
             test_name, commits, retries, responses, mem_reads, mem_wbs);
    $display("INFO %s: %0d drain commands", test_name, commands);
    $display("INFO %s: %0d merges, %0d merged fills, %0d fill beats into the retire buffer",
             test_name, merges, merge_fills, retire_fills);
    if (errors == 0) $display("PASS l2/%s", test_name);
    else $display("FAIL l2/%s (%0d errors)", test_name, errors);
    $finish;
  end

  `include "dv/l2/tb_rz_l2_bank_trace.svh"

endmodule
