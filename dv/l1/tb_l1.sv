// Unit testbench for rz_l1 with a behavioural crossbar and bank model
module tb_l1;
  import rz_pkg::*;

  parameter int unsigned NumBanks = 8;
  parameter int unsigned SyncSlots = 4;
  parameter int unsigned XbarDepth = 2;

  localparam rz_cfg_t Cfg = '{
      num_cu: 16,
      num_banks: NumBanks,
      det_entries: 256,
      sync_slots: SyncSlots,
      xbar_depth: XbarDepth,
      wbq_depth: 16,
      addr_w: AddrW
  };
  localparam int unsigned BankW = rz_clog2(NumBanks);
  localparam int unsigned NormalDepth = XbarDepth;
  localparam int unsigned ReservedDepth = XreqReservedDepth;
  localparam int unsigned NumWaves = 8;

  // Clock, reset and DUT
  // The reset needs a falling edge for the asynchronous flops, whatever the
  // random initial state.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic                cu_req_valid;
  logic                cu_req_ready;
  rz_cu_req_t          cu_req;
  logic                cu_rsp_valid;
  rz_cu_rsp_t          cu_rsp;
  logic                xreq_valid;
  rz_xreq_t            xreq;
  logic [NumBanks-1:0] xreq_banks;
  rz_lane_e            xreq_lane;
  logic [NumBanks-1:0] credit_normal;
  logic [NumBanks-1:0] credit_reserved;
  logic                xrsp_valid;
  rz_xrsp_t            xrsp;
  logic [4:0]          cfg_high_water;
  logic [15:0]         cfg_age_limit;
  logic                flush_req;
  logic                flush_done;
  logic                inval_req;

  rz_l1 #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cu_req_valid_i        (cu_req_valid),
      .cu_req_ready_o        (cu_req_ready),
      .cu_req_i              (cu_req),
      .cu_rsp_valid_o        (cu_rsp_valid),
      .cu_rsp_o              (cu_rsp),
      .xreq_valid_o          (xreq_valid),
      .xreq_o                (xreq),
      .xreq_banks_o          (xreq_banks),
      .xreq_lane_o           (xreq_lane),
      .xreq_credit_normal_i  (credit_normal),
      .xreq_credit_reserved_i(credit_reserved),
      .xrsp_valid_i          (xrsp_valid),
      .xrsp_i                (xrsp),
      .cfg_wcb_high_water_i  (cfg_high_water),
      .cfg_wcb_age_limit_i   (cfg_age_limit),
      .flush_req_i           (flush_req),
      .flush_done_o          (flush_done),
      .inval_req_i           (inval_req)
  );

  // ---------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------

  string   test_name;
  longint  cycle = 0;
  int      errors = 0;
  int      checks = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s", cycle, message);
  endfunction

  // Model knobs
  int  credit_stall_pct = 0;
  int  bank_stall_pct = 0;
  int  latency_min = 4;
  int  latency_max = 4;
  int  ack_latency_extra = 0;
  int  credit_delay = 0;
  bit  pulse_on_send = 0;
  int  pulse_hold_max = 6;
  int  drain_cmd_pct = 0;
  int  inval_pct = 0;
  int  foreign_pct = 0;
  int  inval_req_pct = 0;
  int  flush_pct = 0;
  longint slow_line = -1;
  int  slow_latency = 0;
  bit  hold_acquires = 0;
  int  hold_acquire_cycles = 0;
  int  fence_spread = 0;
  int  hold_normal_bank = -1;

  // Responses of these lines stay in the bank model until the flag is cleared
  bit  hold_line[longint];

  function automatic bit response_held(longint line);
    return hold_line.exists(line) && hold_line[line];
  endfunction

  // ---------------------------------------------------------------------
  // Address map of the random tests
  // ---------------------------------------------------------------------

  function automatic longint make_line(int set, int tag);
    return longint'(tag) * 64 + set + (longint'(1) << 20);
  endfunction

  longint plain_lines[$];
  longint foreign_lines[$];
  longint atomic_lines[$];

  typedef enum int {
    REGION_NONE,
    REGION_PLAIN,
    REGION_FOREIGN,
    REGION_ATOMIC
  } region_e;

  region_e region_of_line[longint];

  initial begin
    int plain_sets[4] = '{1, 10, 19, 28};
    int foreign_sets[2] = '{36, 45};
    int atomic_sets[2] = '{50, 59};
    foreach (plain_sets[s]) for (int t = 1; t <= 6; t++) plain_lines.push_back(make_line(plain_sets[s], t));
    foreach (foreign_sets[s]) for (int t = 1; t <= 4; t++) foreign_lines.push_back(make_line(foreign_sets[s], t));
    foreach (atomic_sets[s]) for (int t = 1; t <= 2; t++) atomic_lines.push_back(make_line(atomic_sets[s], t));
    foreach (plain_lines[i]) region_of_line[plain_lines[i]] = REGION_PLAIN;
    foreach (foreign_lines[i]) region_of_line[foreign_lines[i]] = REGION_FOREIGN;
    foreach (atomic_lines[i]) region_of_line[atomic_lines[i]] = REGION_ATOMIC;
  end

  // ---------------------------------------------------------------------
  // Golden memory and per-byte write history
  // ---------------------------------------------------------------------

  byte unsigned memory[longint];

  function automatic byte unsigned init_byte(longint addr);
    return byte'((addr * 37 + 11) ^ (addr >> 7));
  endfunction

  function automatic byte unsigned mem_read(longint addr);
    if (memory.exists(addr)) return memory[addr];
    return init_byte(addr);
  endfunction

  // seq orders the writes to one byte, visible is the first cycle after
  // which a load issued later must see the write or a newer one.
  typedef struct {
    longint       seq;
    longint       visible;
    byte unsigned value;
  } write_rec_t;

  write_rec_t history[longint][$];

  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  function automatic void add_write(longint addr, byte unsigned value, longint seq, longint visible);
    write_rec_t rec;
    rec.seq = seq;
    rec.visible = visible;
    rec.value = value;
    history[addr].push_back(rec);
  endfunction

  // A load of byte addr issued at issue_time and answered at answer_time
  function automatic bit load_allowed(longint addr, byte unsigned value, longint issue_time,
                                      longint answer_time);
    longint floor_seq;
    bit     have_floor;
    have_floor = 0;
    floor_seq = -1;
    if (history.exists(addr)) begin
      foreach (history[addr][i]) begin
        if (history[addr][i].visible < issue_time && history[addr][i].seq > floor_seq) begin
          floor_seq = history[addr][i].seq;
          have_floor = 1;
        end
      end
    end
    if (!have_floor && value == init_byte(addr)) return 1;
    if (history.exists(addr)) begin
      foreach (history[addr][i]) begin
        if (history[addr][i].seq >= floor_seq && history[addr][i].seq < answer_time &&
            history[addr][i].value == value) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Memory must hold every plain store answered at or before limit, or a newer one
  function automatic void check_memory_covers(longint limit, string what);
    foreach (history[addr]) begin
      longint floor_seq;
      bit     found;
      bit     ok;
      if (region_of_line.exists(addr >> 6) && region_of_line[addr >> 6] != REGION_PLAIN) continue;
      floor_seq = -1;
      found = 0;
      foreach (history[addr][i]) begin
        if (history[addr][i].visible <= limit && history[addr][i].seq > floor_seq) begin
          floor_seq = history[addr][i].seq;
          found = 1;
        end
      end
      if (!found) continue;
      ok = 0;
      foreach (history[addr][i]) begin
        if (history[addr][i].seq >= floor_seq && history[addr][i].value == mem_read(addr)) ok = 1;
      end
      checks++;
      if (!ok) begin
        fail($sformatf("%s: byte %0h holds %0h, older than a store answered by cycle %0d", what,
                       addr, mem_read(addr), limit));
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // CU side: operations, driver and response check
  // ---------------------------------------------------------------------

  typedef struct {
    rz_cu_req_t   req;
    int           wave;
    longint       issue_time;
    longint       answer_time;
    bit           accepted;
    bit           done;
    logic [511:0] data;
    bit           err;
  } cu_op_t;

  cu_op_t ops[$];
  int     pending[$];
  int     driving = -1;
  int     tag_owner[256];
  bit     tag_busy[256];
  int     outstanding[NumWaves];
  longint last_response = 0;

  // Atomic results at the bank, matched by address and operand
  typedef struct {
    longint       addr;
    logic [63:0]  operand;
    logic [63:0]  old_value;
    bit           err;
    bit           used;
    longint       commit;
    bit           size64;
  } atomic_rec_t;

  atomic_rec_t atomic_results[$];

  // Acquires that invalidate: foreign writes before commit become visible
  typedef struct {
    longint       addr;
    logic [63:0]  operand;
    longint       commit;
    bit           inval;
  } acquire_rec_t;

  acquire_rec_t acquire_commits[$];

  function automatic int new_op(rz_cu_req_t req, int wave);
    cu_op_t op;
    op.req = req;
    op.wave = wave;
    op.issue_time = 0;
    op.answer_time = 0;
    op.accepted = 0;
    op.done = 0;
    op.data = '0;
    op.err = 0;
    ops.push_back(op);
    return ops.size() - 1;
  endfunction

  // Issue from a wavefront; returns the op index once accepted
  task automatic issue(input rz_cu_req_t req, input int wave, output int index);
    int tag;
    tag = -1;
    while (tag < 0) begin
      for (int t = wave * 32; t < wave * 32 + 32; t++) begin
        if (!tag_busy[t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(posedge clk);
    end
    tag_busy[tag] = 1;
    req.tag = 8'(tag);
    index = new_op(req, wave);
    tag_owner[tag] = index;
    outstanding[wave]++;
    pending.push_back(index);
    while (!ops[index].accepted) @(posedge clk);
  endtask

  task automatic wait_op(input int index);
    while (!ops[index].done) @(posedge clk);
  endtask

  task automatic wait_wave_idle(input int wave);
    while (outstanding[wave] != 0) @(posedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic rz_cu_req_t plain_req(rz_op_e op, longint line, logic [63:0] mask);
    rz_cu_req_t req;
    req = '0;
    req.op = op;
    req.addr = AddrW'(line << 6);
    req.mask = mask;
    for (int i = 0; i < 16; i++) req.data[32*i+:32] = $urandom;
    return req;
  endfunction

  logic [63:0] operand_counter = 64'h1000;

  function automatic rz_cu_req_t atomic_req(longint addr, rz_amo_e amo, bit size64, rz_order_e order,
                                            rz_scope_e scope);
    rz_cu_req_t req;
    req = '0;
    req.op = RZ_OP_ATOMIC;
    req.addr = AddrW'(addr);
    req.amo = amo;
    req.size64 = size64;
    operand_counter = operand_counter + 1;
    req.operand = size64 ? {$urandom, 4'h0, operand_counter[27:0]} : {32'h0, 4'h0, operand_counter[27:0]};
    req.compare = (amo == RZ_AMO_CAS && $urandom_range(1, 0)) ? 64'h0 : {$urandom, $urandom};
    req.order = order;
    req.scope = scope;
    return req;
  endfunction

  function automatic rz_cu_req_t fence_req(rz_order_e order, rz_scope_e scope);
    rz_cu_req_t req;
    req = '0;
    req.op = RZ_OP_FENCE;
    req.order = order;
    req.scope = scope;
    return req;
  endfunction

  function automatic bit is_acquire(rz_order_e order);
    return order == RZ_ORD_ACQUIRE || order == RZ_ORD_ACQ_REL;
  endfunction

  function automatic bit is_release(rz_order_e order);
    return order == RZ_ORD_RELEASE || order == RZ_ORD_ACQ_REL;
  endfunction

  function automatic int find_op_by_operand(longint addr, logic [63:0] operand);
    for (int i = ops.size() - 1; i >= 0; i--) begin
      if (ops[i].req.op == RZ_OP_ATOMIC && longint'(ops[i].req.addr) == addr &&
          ops[i].req.operand == operand) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Response checks
  task automatic handle_cu_response();
    int index;
    rz_cu_req_t req;
    if (!tag_busy[cu_rsp.tag]) begin
      fail($sformatf("response with idle tag %0d", cu_rsp.tag));
      return;
    end
    index = tag_owner[cu_rsp.tag];
    if (!ops[index].accepted) begin
      fail($sformatf("response for tag %0d before its request was taken", cu_rsp.tag));
      return;
    end
    req = ops[index].req;
    ops[index].done = 1;
    ops[index].answer_time = cycle;
    ops[index].data = cu_rsp.data;
    ops[index].err = cu_rsp.err;
    tag_busy[cu_rsp.tag] = 0;
    outstanding[ops[index].wave]--;
    last_response = cycle;
    checks++;

    unique case (req.op)
      RZ_OP_LOAD: begin
        longint base;
        base = longint'(req.addr) & ~longint'(63);
        if (cu_rsp.err) fail("load answered with an error");
        for (int b = 0; b < 64; b++) begin
          if (req.mask[b] && !load_allowed(base + b, cu_rsp.data[8*b+:8], ops[index].issue_time, cycle)) begin
            fail($sformatf("load tag %0d line %0h byte %0d returned %0h (issued %0d)", req.tag,
                           base >> 6, b, cu_rsp.data[8*b+:8], ops[index].issue_time));
            break;
          end
        end
      end
      RZ_OP_STORE: begin
        longint base;
        base = longint'(req.addr) & ~longint'(63);
        if (cu_rsp.data != '0 || cu_rsp.err) fail("store response not zero");
        for (int b = 0; b < 64; b++) begin
          if (req.mask[b]) add_write(base + b, req.data[8*b+:8], cycle, cycle);
        end
      end
      RZ_OP_ATOMIC: begin
        bit found;
        found = 0;
        if (cu_rsp.data[511:64] != '0) fail("atomic response upper data not zero");
        foreach (atomic_results[i]) begin
          if (!atomic_results[i].used && atomic_results[i].addr == longint'(req.addr) &&
              atomic_results[i].operand == req.operand) begin
            atomic_results[i].used = 1;
            found = 1;
            // The atomic's own write is visible to loads issued from now on
            for (int b = 0; b < (atomic_results[i].size64 ? 8 : 4); b++) begin
              longint byte_addr;
              byte_addr = atomic_results[i].addr + b;
              if (history.exists(byte_addr)) begin
                foreach (history[byte_addr][k]) begin
                  if (history[byte_addr][k].seq == atomic_results[i].commit) history[byte_addr][k].visible = cycle;
                end
              end
            end
            if (cu_rsp.data[63:0] != atomic_results[i].old_value || cu_rsp.err != atomic_results[i].err) begin
              fail($sformatf("atomic tag %0d returned %0h err %0b, bank gave %0h err %0b", req.tag,
                             cu_rsp.data[63:0], cu_rsp.err, atomic_results[i].old_value,
                             atomic_results[i].err));
            end
            break;
          end
        end
        if (!found) fail($sformatf("atomic tag %0d answered but never performed", req.tag));
        // An acquire that invalidates makes earlier foreign writes visible
        if (is_acquire(req.order)) begin
          foreach (acquire_commits[i]) begin
            if (acquire_commits[i].addr == longint'(req.addr) && acquire_commits[i].operand == req.operand &&
                (acquire_commits[i].inval || req.scope != RZ_SCOPE_WG)) begin
              publish_foreign(acquire_commits[i].commit, cycle);
            end
          end
        end
      end
      default: begin
        if (cu_rsp.data != '0) fail("fence response data not zero");
        if (is_release(req.order)) check_memory_covers(ops[index].issue_time - 1, "release fence");
        if (is_acquire(req.order)) publish_foreign(fence_commit_min(index), cycle);
      end
    endcase
  endtask

  // Foreign writes are other CUs' data, released before the acquire committed
  longint foreign_pending[$];

  function automatic void publish_foreign(longint commit, longint answer);
    foreach (history[addr]) begin
      if (!region_of_line.exists(addr >> 6) || region_of_line[addr >> 6] != REGION_FOREIGN) continue;
      foreach (history[addr][i]) begin
        if (history[addr][i].seq < commit && history[addr][i].visible > answer) history[addr][i].visible = answer;
      end
    end
  endfunction

  // Fence flits carry the miss id only, so the earliest fence commit after
  // the fence was issued stands for all of them.
  longint fence_commits[$];

  function automatic longint fence_commit_min(int index);
    longint best;
    best = Never;
    foreach (fence_commits[i]) begin
      if (fence_commits[i] > ops[index].issue_time && fence_commits[i] < best) best = fence_commits[i];
    end
    return (best == Never) ? ops[index].issue_time : best;
  endfunction

  // ---------------------------------------------------------------------
  // Crossbar and bank model
  // ---------------------------------------------------------------------

  typedef struct {
    rz_xreq_t flit;
    rz_lane_e lane;
  } flit_t;

  typedef struct {
    rz_xrsp_t rsp;
    longint   ready;
    longint   line;
    int       lane;
    bit       nondrain_normal;
  } rsp_t;

  flit_t  normal_buffer  [NumBanks][$];
  longint normal_return  [NumBanks][$];
  longint reserved_return[NumBanks][$];
  longint normal_pulsed  [NumBanks][$];
  longint reserved_pulsed[NumBanks][$];
  int     pulses_at_send[2];
  flit_t  reserved_buffer[NumBanks][$];
  rsp_t   completions    [NumBanks][$];
  rsp_t   response_normal[NumBanks][$];
  rsp_t   response_reserved[NumBanks][$];

  // Lane bookkeeping: outstanding flits per line and lane
  int     line_normal[longint];
  int     line_reserved[longint];
  int     nondrain_normal[NumBanks];
  bit     line_nondrain_since_drain[longint];

  // Drain commands
  bit     command_out[NumBanks];
  longint command_time[NumBanks];
  int     drain_dones = 0;
  int     drain_lines_normal = 0;
  int     drain_lines_reserved = 0;
  longint drain_write_lines[$];
  rz_lane_e drain_write_lanes[$];

  // Flush
  bit     flush_out = 0;
  longint flush_time = 0;
  int     flush_dones = 0;

  // Traffic counters
  longint write_flit_lines[$];
  int     reads_sent[longint];
  int     acquires_at_bank = 0;
  int     acquires_max = 0;
  longint first_read_sent = -1;
  longint first_read_answered = -1;

  // Flit and answer logs for the ordering checks
  // One record per bank copy. banks is the flit's whole mask, and
  // free_normal the banks whose normal lane had a free slot for it.
  typedef struct {
    longint              cycle;
    rz_xreq_kind_e       kind;
    rz_lane_e            lane;
    int                  bank;
    logic [NumBanks-1:0] banks;
    logic [NumBanks-1:0] free_normal;
    longint              line;
    int                  id;
    rz_order_e           order;
    rz_scope_e           scope;
    logic [63:0]         operand;
  } flit_rec_t;

  typedef struct {
    longint        cycle;
    rz_xrsp_kind_e kind;
    int            bank;
    int            id;
  } answer_rec_t;

  flit_rec_t   flit_log[$];
  answer_rec_t answer_log[$];

  function automatic bit line_is_counted(rz_xreq_kind_e kind);
    return kind == RZ_XREQ_READ || kind == RZ_XREQ_WRITE || kind == RZ_XREQ_ATOMIC;
  endfunction

  function automatic int unusable_pulses(int bank, rz_lane_e lane);
    if (lane == RZ_LANE_NORMAL) begin
      while (normal_pulsed[bank].size() != 0 && normal_pulsed[bank][0] < cycle - 3) begin
        void'(normal_pulsed[bank].pop_front());
      end
      return normal_pulsed[bank].size();
    end
    while (reserved_pulsed[bank].size() != 0 && reserved_pulsed[bank][0] < cycle - 3) begin
      void'(reserved_pulsed[bank].pop_front());
    end
    return reserved_pulsed[bank].size();
  endfunction

  int fence_group_flits = 0;
  int fence_single_flits = 0;

  function automatic bit normal_slot_free(int bank);
    return normal_buffer[bank].size() + normal_return[bank].size() + unusable_pulses(bank, RZ_LANE_NORMAL) <
        NormalDepth;
  endfunction

  // A flit goes to every bank in its mask. Only a normal-lane fence may name
  // more than one bank, and each copy needs a slot of its own bank.
  task automatic take_flit();
    int                  copies;
    logic [NumBanks-1:0] free_normal;
    copies = $countones(xreq_banks);
    checks++;
    if (copies == 0) fail("flit with an empty bank mask");
    if (copies > 1 && !(xreq_lane == RZ_LANE_NORMAL && xreq.kind == RZ_XREQ_FENCE)) begin
      fail($sformatf("%s flit on lane %s sent to banks %b", xreq.kind.name(), xreq_lane.name(), xreq_banks));
    end
    if (xreq.kind == RZ_XREQ_FENCE) begin
      if (copies > 1) fence_group_flits++;
      else fence_single_flits++;
    end
    for (int bank = 0; bank < NumBanks; bank++) free_normal[bank] = normal_slot_free(bank);
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (xreq_banks[bank]) take_copy(bank, free_normal);
    end
  endtask

  task automatic take_copy(input int bank, input logic [NumBanks-1:0] free_normal);
    flit_t  flit;
    longint line;
    flit.flit = xreq;
    flit.lane = xreq_lane;
    begin
      flit_rec_t rec;
      rec.cycle = cycle;
      rec.kind = xreq.kind;
      rec.lane = xreq_lane;
      rec.bank = bank;
      rec.banks = xreq_banks;
      rec.free_normal = free_normal;
      rec.line = longint'(xreq.addr) >> 6;
      rec.id = int'(xreq.id);
      rec.order = xreq.order;
      rec.scope = xreq.scope;
      rec.operand = xreq.data[63:0];
      flit_log.push_back(rec);
    end
    line = longint'(xreq.addr) >> 6;
    // A slot is a flit in the buffer, a credit not yet returned, or a
    // returned credit that the L1 cannot have used yet: a pulse decided at
    // edge d is registered at d + 1, picked from at the earliest in the
    // cycle after, read into the output register and taken here at d + 4.
    if (xreq_lane == RZ_LANE_NORMAL) begin
      if (normal_buffer[bank].size() + normal_return[bank].size() >= NormalDepth) fail("normal buffer overrun");
      if (normal_buffer[bank].size() + normal_return[bank].size() + unusable_pulses(bank, RZ_LANE_NORMAL) >=
          NormalDepth) begin
        fail($sformatf("normal flit to bank %0d without credit", bank));
      end
      normal_buffer[bank].push_back(flit);
    end else begin
      if (reserved_buffer[bank].size() + reserved_return[bank].size() >= ReservedDepth) fail("reserved buffer overrun");
      if (reserved_buffer[bank].size() + reserved_return[bank].size() + unusable_pulses(bank, RZ_LANE_RESERVED) >=
          ReservedDepth) begin
        fail($sformatf("reserved flit to bank %0d without credit", bank));
      end
      if (!(xreq.kind == RZ_XREQ_DRAIN_DONE || (xreq.kind == RZ_XREQ_WRITE && xreq.drain))) begin
        fail("reserved lane carries a flit that is not drain traffic");
      end
      reserved_buffer[bank].push_back(flit);
    end
    if (xreq.kind != RZ_XREQ_DRAIN_DONE && xreq.kind != RZ_XREQ_FENCE && NumBanks > 1 &&
        int'(line % NumBanks) != bank) begin
      fail($sformatf("line %0h sent to bank %0d", line, bank));
    end
    if (line_is_counted(xreq.kind)) begin
      if (xreq_lane == RZ_LANE_NORMAL && line_reserved.exists(line) && line_reserved[line] > 0) begin
        fail($sformatf("line %0h sent on the normal lane while in flight on the reserved lane", line));
      end
      if (xreq_lane == RZ_LANE_RESERVED && line_normal.exists(line) && line_normal[line] > 0) begin
        fail($sformatf("line %0h sent on the reserved lane while in flight on the normal lane", line));
      end
      if (xreq_lane == RZ_LANE_NORMAL) line_normal[line] = line_normal.exists(line) ? line_normal[line] + 1 : 1;
      else line_reserved[line] = line_reserved.exists(line) ? line_reserved[line] + 1 : 1;
    end
    if (xreq.kind == RZ_XREQ_WRITE) write_flit_lines.push_back(line);
    if (xreq.kind == RZ_XREQ_WRITE && xreq.drain) begin
      drain_write_lines.push_back(line);
      drain_write_lanes.push_back(xreq_lane);
      if (xreq_lane == RZ_LANE_NORMAL) begin
        drain_lines_normal++;
        if (nondrain_normal[bank] != 0 && !(line_normal[line] > 1) &&
            !(line_nondrain_since_drain.exists(line) && line_nondrain_since_drain[line])) begin
          // Allowed only behind an outstanding request of the same line
          fail($sformatf("drain line %0h took the normal lane to bank %0d behind other traffic", line, bank));
        end
      end else begin
        drain_lines_reserved++;
      end
      // The L1 picks the lane when it queues the line, and a same-line
      // request outstanding then may have finished before the line leaves.
      // So a drain line resets the exemption only once no other normal-lane
      // flit of its line is outstanding.
      if (!(line_normal.exists(line) && line_normal[line] > ((xreq_lane == RZ_LANE_NORMAL) ? 1 : 0))) begin
        line_nondrain_since_drain[line] = 0;
      end
    end else if (xreq_lane == RZ_LANE_NORMAL && line_is_counted(xreq.kind)) begin
      line_nondrain_since_drain[line] = 1;
    end
    if (xreq_lane == RZ_LANE_NORMAL && !(xreq.kind == RZ_XREQ_WRITE && xreq.drain)) nondrain_normal[bank]++;
    if (xreq.kind == RZ_XREQ_READ) begin
      reads_sent[line] = reads_sent.exists(line) ? reads_sent[line] + 1 : 1;
      if (first_read_sent < 0) first_read_sent = cycle;
    end
    if (xreq.kind == RZ_XREQ_ATOMIC && is_acquire(xreq.order)) begin
      acquires_at_bank++;
      if (acquires_at_bank > acquires_max) acquires_max = acquires_at_bank;
    end
    if (xreq.kind == RZ_XREQ_FENCE) begin
      if (fence_left[xreq.id] == 0) begin
        fence_left[xreq.id] = NumBanks;
        acquires_at_bank++;
        if (acquires_at_bank > acquires_max) acquires_max = acquires_at_bank;
      end
    end
  endtask

  function automatic logic [63:0] word_read(longint addr, bit size64);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < (size64 ? 8 : 4); b++) value[8*b+:8] = mem_read(addr + b);
    return value;
  endfunction

  task automatic perform(input int bank, input flit_t flit);
    rsp_t   rsp;
    longint line;
    longint base;
    int     latency;
    rz_xreq_t req;
    req = flit.flit;
    line = longint'(req.addr) >> 6;
    base = line << 6;
    latency = $urandom_range(latency_max, latency_min);
    rsp.rsp = '0;
    rsp.rsp.bank = BankIdW'(bank);
    rsp.rsp.id = req.id;
    rsp.line = line;
    rsp.lane = int'(flit.lane);
    rsp.nondrain_normal = (flit.lane == RZ_LANE_NORMAL) && !(req.kind == RZ_XREQ_WRITE && req.drain);
    unique case (req.kind)
      RZ_XREQ_READ: begin
        rsp.rsp.kind = RZ_XRSP_READ;
        for (int b = 0; b < 64; b++) rsp.rsp.data[8*b+:8] = mem_read(base + b);
        if (line == slow_line) latency = slow_latency;
      end
      RZ_XREQ_WRITE: begin
        rsp.rsp.kind = RZ_XRSP_WRITE_ACK;
        for (int b = 0; b < 64; b++) if (req.mask[b]) memory[base + b] = req.data[8*b+:8];
        latency = latency + ack_latency_extra;
      end
      RZ_XREQ_ATOMIC: begin
        atomic_rec_t result;
        logic [63:0] old_value;
        logic [63:0] new_value;
        logic [63:0] operand;
        longint      addr;
        bit          size64;
        int          op_index;
        addr = longint'(req.addr);
        size64 = req.size64;
        operand = size64 ? req.data[63:0] : {32'h0, req.data[31:0]};
        rsp.rsp.kind = RZ_XRSP_ATOMIC;
        result.addr = addr;
        result.operand = req.data[63:0];
        result.used = 0;
        result.err = (addr % (size64 ? 8 : 4)) != 0 || req.amo > RZ_AMO_CAS;
        old_value = result.err ? '0 : word_read(addr, size64);
        new_value = old_value;
        if (!result.err) begin
          unique case (req.amo)
            RZ_AMO_LOAD:  new_value = old_value;
            RZ_AMO_STORE, RZ_AMO_XCHG: new_value = operand;
            RZ_AMO_ADD:   new_value = old_value + operand;
            RZ_AMO_SMIN:  new_value = size64 ? (($signed(old_value) < $signed(operand)) ? old_value : operand) :
                ((int'(old_value[31:0]) < int'(operand[31:0])) ? old_value : operand);
            RZ_AMO_SMAX:  new_value = size64 ? (($signed(old_value) > $signed(operand)) ? old_value : operand) :
                ((int'(old_value[31:0]) > int'(operand[31:0])) ? old_value : operand);
            RZ_AMO_UMIN:  new_value = (old_value < operand) ? old_value : operand;
            RZ_AMO_UMAX:  new_value = (old_value > operand) ? old_value : operand;
            default:      new_value = (old_value == (size64 ? req.data[127:64] : {32'h0, req.data[95:64]})) ?
                operand : old_value;
          endcase
          if (!size64) new_value[63:32] = '0;
          for (int b = 0; b < (size64 ? 8 : 4); b++) begin
            if (new_value[8*b+:8] != old_value[8*b+:8] || req.amo != RZ_AMO_LOAD) begin
              memory[addr + b] = new_value[8*b+:8];
            end
          end
        end
        result.old_value = old_value;
        result.commit = cycle;
        result.size64 = size64;
        atomic_results.push_back(result);
        rsp.rsp.data[63:0] = old_value;
        rsp.rsp.err = result.err;
        op_index = find_op_by_operand(addr, req.data[63:0]);
        if (op_index < 0) begin
          fail("atomic flit without a CU request");
        end else begin
          // Writes of the atomic, visible once its response is delivered
          if (!result.err && req.amo != RZ_AMO_LOAD) begin
            for (int b = 0; b < (size64 ? 8 : 4); b++) add_write(addr + b, new_value[8*b+:8], cycle, Never);
          end
          if (is_release(req.order) && req.scope != RZ_SCOPE_WG) begin
            check_memory_covers(ops[op_index].issue_time - 1, "release atomic");
          end
        end
        if (is_acquire(req.order)) begin
          acquire_rec_t acquire;
          acquire.addr = addr;
          acquire.operand = req.data[63:0];
          acquire.commit = cycle;
          acquire.inval = ($urandom_range(99, 0) < inval_pct);
          rsp.rsp.inval = acquire.inval;
          acquire_commits.push_back(acquire);
          if (hold_acquires) latency = hold_acquire_cycles;
        end
      end
      RZ_XREQ_FENCE: begin
        rsp.rsp.kind = RZ_XRSP_FENCE;
        fence_commits.push_back(cycle);
        if (fence_spread != 0) latency = fence_spread * (NumBanks - bank);
        if (hold_acquires) latency = hold_acquire_cycles;
      end
      default: begin
        // Drain-done: every store answered before the command must be here
        if (!command_out[bank]) fail($sformatf("drain-done from bank %0d without a command", bank));
        check_memory_covers(command_time[bank], $sformatf("drain-done to bank %0d", bank));
        command_out[bank] = 0;
        drain_dones++;
        return;
      end
    endcase
    rsp.ready = cycle + latency;
    completions[bank].push_back(rsp);
  endtask

  task automatic bank_step();
    for (int bank = 0; bank < NumBanks; bank++) begin
      // Completions leave in order of their time
      for (int i = 0; i < completions[bank].size(); i++) begin
        if (completions[bank][i].ready <= cycle && !response_held(completions[bank][i].line)) begin
          response_normal[bank].push_back(completions[bank][i]);
          completions[bank].delete(i);
          i--;
        end
      end
      if ($urandom_range(99, 0) < bank_stall_pct) continue;
      if (reserved_buffer[bank].size() != 0) begin
        perform(bank, reserved_buffer[bank].pop_front());
        reserved_return[bank].push_back(cycle + credit_delay);
      end else if (normal_buffer[bank].size() != 0) begin
        perform(bank, normal_buffer[bank].pop_front());
        normal_return[bank].push_back(cycle + credit_delay);
      end
    end
  endtask

  rz_xrsp_t next_rsp;
  bit       next_rsp_valid;

  task automatic deliver_step();
    int start;
    next_rsp_valid = 0;
    next_rsp = '0;
    // New drain commands
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!command_out[bank] && drain_cmd_pct != 0 && $urandom_range(999, 0) < drain_cmd_pct) send_command(bank);
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (response_reserved[bank].size() != 0) begin
        rsp_t rsp;
        rsp = response_reserved[bank].pop_front();
        next_rsp = rsp.rsp;
        next_rsp_valid = 1;
        command_time[bank] = cycle;
        return;
      end
    end
    start = $urandom_range(NumBanks - 1, 0);
    for (int k = 0; k < NumBanks; k++) begin
      int bank;
      bank = (start + k) % NumBanks;
      if (response_normal[bank].size() != 0) begin
        rsp_t rsp;
        rsp = response_normal[bank].pop_front();
        next_rsp = rsp.rsp;
        next_rsp_valid = 1;
        begin
          answer_rec_t rec;
          rec.cycle = cycle;
          rec.kind = rsp.rsp.kind;
          rec.bank = bank;
          rec.id = int'(rsp.rsp.id);
          answer_log.push_back(rec);
        end
        if (rsp.rsp.kind != RZ_XRSP_FENCE) begin
          if (rsp.lane == int'(RZ_LANE_NORMAL)) line_normal[rsp.line]--;
          else line_reserved[rsp.line]--;
        end
        if (rsp.nondrain_normal) nondrain_normal[bank]--;
        if (rsp.rsp.kind == RZ_XRSP_READ && first_read_answered < 0) first_read_answered = cycle;
        if (rsp.rsp.kind == RZ_XRSP_ATOMIC || rsp.rsp.kind == RZ_XRSP_FENCE) begin
          if (rsp.rsp.kind == RZ_XRSP_FENCE) begin
            fence_left[rsp.rsp.id]--;
            if (fence_left[rsp.rsp.id] == 0) acquires_at_bank--;
          end else if (was_acquire(rsp)) begin
            acquires_at_bank--;
          end
        end
        return;
      end
    end
  endtask

  // Atomic ids of acquires still counted at the bank
  bit acquire_id[NumBanks][256];
  int fence_left[256];

  function automatic bit was_acquire(rsp_t rsp);
    bit result;
    result = acquire_id[rsp.rsp.bank][rsp.rsp.id];
    acquire_id[rsp.rsp.bank][rsp.rsp.id] = 0;
    return result;
  endfunction

  task automatic send_command(int bank);
    rsp_t rsp;
    rsp.rsp = '0;
    rsp.rsp.kind = RZ_XRSP_DRAIN_CMD;
    rsp.rsp.bank = BankIdW'(bank);
    rsp.ready = cycle;
    rsp.line = 0;
    rsp.lane = int'(RZ_LANE_RESERVED);
    rsp.nondrain_normal = 0;
    command_out[bank] = 1;
    command_time[bank] = Never;
    response_reserved[bank].push_back(rsp);
  endtask

  // Foreign writes change memory behind the L1
  task automatic foreign_write(longint line, int byte_idx, byte unsigned value);
    memory[(line << 6) + byte_idx] = value;
    add_write((line << 6) + byte_idx, value, cycle, Never);
  endtask

  // ---------------------------------------------------------------------
  // Cycle loop: sample, model, drive
  // ---------------------------------------------------------------------

  // Sends the oldest due credit back unless it is stalled. With
  // pulse_on_send it waits for a send on its lane, or pulse_hold_max cycles.
  function automatic bit return_pulse(int bank, rz_lane_e lane, bit send);
    longint due;
    if (lane == RZ_LANE_NORMAL) begin
      if (normal_return[bank].size() == 0) return 0;
      due = normal_return[bank][0];
    end else begin
      if (reserved_return[bank].size() == 0) return 0;
      due = reserved_return[bank][0];
    end
    if (due > cycle) return 0;
    if (lane == RZ_LANE_NORMAL && bank == hold_normal_bank) return 0;
    if (pulse_on_send) begin
      if (!send && cycle - due < longint'(pulse_hold_max)) return 0;
    end else if ($urandom_range(99, 0) < credit_stall_pct) begin
      return 0;
    end
    if (lane == RZ_LANE_NORMAL) begin
      void'(normal_return[bank].pop_front());
      normal_pulsed[bank].push_back(cycle);
    end else begin
      void'(reserved_return[bank].pop_front());
      reserved_pulsed[bank].push_back(cycle);
    end
    return 1;
  endfunction

  logic [NumBanks-1:0] next_credit_normal;
  logic [NumBanks-1:0] next_credit_reserved;
  bit                  next_flush;
  bit                  next_inval;
  bit                  force_inval = 0;
  bit                  force_flush = 0;

  int fill_handshakes = 0;
  bit output_in_reset = 0;
  bit ready_at_edge[1:4];

  always @(posedge clk) begin
    if (!rst_n && (cu_req_ready || xreq_valid || cu_rsp_valid || flush_done)) output_in_reset = 1;
    if (rst_n) begin
      cycle++;
      if (cycle <= 4) ready_at_edge[cycle] = cu_req_ready;
      // A registered response takes the front end in a cycle with a CU handshake
      if (cu_req_valid && cu_req_ready && dut.u_front.select_item) fill_handshakes++;
      if (cu_req_valid && cu_req_ready) begin
        ops[driving].accepted = 1;
        ops[driving].issue_time = cycle;
        driving = -1;
      end
      if (cu_rsp_valid) handle_cu_response();
      if (flush_done) begin
        if (!flush_out) fail("flush done without a flush");
        check_memory_covers(flush_time, "flush");
        flush_out = 0;
        flush_dones++;
      end
      if (xreq_valid) begin
        if (xreq.kind == RZ_XREQ_ATOMIC && is_acquire(xreq.order)) begin
          for (int b = 0; b < NumBanks; b++) if (xreq_banks[b]) acquire_id[b][xreq.id] = 1;
        end
        take_flit();
      end
      bank_step();
      deliver_step();
      if (foreign_pct != 0 && $urandom_range(999, 0) < foreign_pct) begin
        foreign_write(foreign_lines[$urandom_range(foreign_lines.size() - 1, 0)], $urandom_range(63, 0),
                      byte'($urandom));
      end
      next_flush = 0;
      if (flush_pct != 0 && !flush_out && $urandom_range(999, 0) < flush_pct) begin
        next_flush = 1;
        flush_out = 1;
        flush_time = cycle;
      end
      next_inval = force_inval || (inval_req_pct != 0 && $urandom_range(999, 0) < inval_req_pct);
      force_inval = 0;
      if (force_flush) begin
        next_flush = 1;
        force_flush = 0;
      end
      // One return pulse per bank and lane and cycle, possibly late
      for (int bank = 0; bank < NumBanks; bank++) begin
        next_credit_normal[bank] = 0;
        next_credit_reserved[bank] = 0;
        if (!pulse_on_send) begin
          next_credit_normal[bank] = return_pulse(bank, RZ_LANE_NORMAL, 0);
          next_credit_reserved[bank] = return_pulse(bank, RZ_LANE_RESERVED, 0);
        end
      end
      if (driving < 0 && pending.size() != 0) begin
        int pick;
        pick = $urandom_range(pending.size() - 1, 0);
        driving = pending[pick];
        pending.delete(pick);
      end
    end
    #1;
    // Pulses held back for a send on their own bank and lane, which shows
    // on the port now, go out in the cycle of that send.
    if (rst_n && pulse_on_send) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        bit send_normal;
        bit send_reserved;
        send_normal = xreq_valid && xreq_banks[bank] && (xreq_lane == RZ_LANE_NORMAL);
        send_reserved = xreq_valid && xreq_banks[bank] && (xreq_lane == RZ_LANE_RESERVED);
        next_credit_normal[bank] = return_pulse(bank, RZ_LANE_NORMAL, send_normal);
        next_credit_reserved[bank] = return_pulse(bank, RZ_LANE_RESERVED, send_reserved);
        if (next_credit_normal[bank] && send_normal) pulses_at_send[0]++;
        if (next_credit_reserved[bank] && send_reserved) pulses_at_send[1]++;
      end
    end
    cu_req_valid = rst_n && (driving >= 0);
    cu_req = (driving >= 0) ? ops[driving].req : '0;
    xrsp_valid = rst_n && next_rsp_valid;
    xrsp = next_rsp;
    credit_normal = rst_n ? next_credit_normal : '0;
    credit_reserved = rst_n ? next_credit_reserved : '0;
    flush_req = rst_n && next_flush;
    inval_req = rst_n && next_inval;
  end

  // ---------------------------------------------------------------------
  // Wavefronts
  // ---------------------------------------------------------------------

  function automatic logic [63:0] random_mask();
    unique case ($urandom_range(3, 0))
      0: return '1;
      1: return {$urandom, $urandom};
      2: return 64'hff << (8 * $urandom_range(7, 0));
      default: return {$urandom, $urandom} & {$urandom, $urandom};
    endcase
  endfunction

  task automatic random_wave(input int wave, input int count, input int atomic_pct, input int fence_pct);
    int index;
    for (int n = 0; n < count; n++) begin
      int dice;
      rz_cu_req_t req;
      dice = $urandom_range(99, 0);
      while (outstanding[wave] >= 6) @(posedge clk);
      if (dice < atomic_pct) begin
        rz_order_e order;
        rz_scope_e scope;
        bit size64;
        longint addr;
        order = rz_order_e'($urandom_range(3, 0));
        scope = rz_scope_e'($urandom_range(3, 0));
        size64 = $urandom_range(1, 0);
        addr = (atomic_lines[$urandom_range(atomic_lines.size() - 1, 0)] << 6) +
            (size64 ? 8 : 4) * $urandom_range(size64 ? 7 : 15, 0);
        if ($urandom_range(49, 0) == 0) addr = addr + 2;
        req = atomic_req(addr, rz_amo_e'($urandom_range(9, 0)), size64, order, scope);
        if (is_release(order)) wait_wave_idle(wave);
        issue(req, wave, index);
        if (is_acquire(order)) wait_op(index);
      end else if (dice < atomic_pct + fence_pct) begin
        rz_order_e order;
        order = rz_order_e'($urandom_range(3, 0));
        req = fence_req(order, rz_scope_e'($urandom_range(3, 0)));
        if (is_release(order)) wait_wave_idle(wave);
        issue(req, wave, index);
        if (is_acquire(order)) wait_op(index);
      end else if (dice < 60) begin
        int region;
        longint line;
        region = $urandom_range(9, 0);
        if (region < 6) line = plain_lines[$urandom_range(plain_lines.size() - 1, 0)];
        else if (region < 8) line = foreign_lines[$urandom_range(foreign_lines.size() - 1, 0)];
        else line = atomic_lines[$urandom_range(atomic_lines.size() - 1, 0)];
        issue(plain_req(RZ_OP_LOAD, line, random_mask()), wave, index);
      end else if (dice < 95) begin
        issue(plain_req(RZ_OP_STORE, plain_lines[$urandom_range(plain_lines.size() - 1, 0)], random_mask()),
              wave, index);
      end else begin
        wait_wave_idle(wave);
      end
      if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(6, 1));
    end
    wait_wave_idle(wave);
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  longint line_a;
  longint line_b;
  longint flag_line;

  task automatic expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  task automatic test_smoke();
    int index;
    int first;
    issue(plain_req(RZ_OP_LOAD, plain_lines[0], '1), 0, first);
    wait_op(first);
    issue(plain_req(RZ_OP_STORE, plain_lines[0], 64'h00ff), 0, index);
    wait_op(index);
    issue(plain_req(RZ_OP_LOAD, plain_lines[0], '1), 0, index);
    wait_op(index);
    expect_true(ops[index].data[15:0] == ops[index - 1].req.data[15:0], "load after store misses the store");
    expect_true(reads_sent[plain_lines[0]] == 1, "second load of a resident line went to the bank");
  endtask

  task automatic test_latency();
    int     index;
    longint l1_share;
    latency_min = 4;
    latency_max = 4;
    issue(plain_req(RZ_OP_LOAD, plain_lines[3], '1), 0, index);
    wait_op(index);
    // Times are sampling edges. The request and the flit were on their
    // ports in the cycle before their edge, and the response was driven in
    // the cycle after first_read_answered.
    l1_share = (first_read_sent - ops[index].issue_time) + (ops[index].answer_time - 1 - first_read_answered);
    $display("INFO latency: request taken %0d, flit %0d, response in %0d, CU answer %0d, L1 share %0d cycles",
             ops[index].issue_time, first_read_sent, first_read_answered, ops[index].answer_time, l1_share);
    // Seven of the 20 cycles of an L1 miss that hits in the L2 belong to the
    // L1: stage 0, stage 1, the bank pick and the flit read ahead of the
    // output register, then the response register and stages 0 and 1 ahead
    // of the answer from stage 2.
    expect_true(l1_share <= 7, $sformatf("L1 share of a miss is %0d cycles", l1_share));
  endtask

  task automatic test_hits_under_misses();
    int     slow;
    int     hits[$];
    int     index;
    // Make line b resident, then miss slowly on line a and hit on b meanwhile
    issue(plain_req(RZ_OP_LOAD, plain_lines[1], '1), 1, index);
    wait_op(index);
    slow_line = plain_lines[0];
    slow_latency = 300;
    issue(plain_req(RZ_OP_LOAD, plain_lines[0], '1), 0, slow);
    issue(plain_req(RZ_OP_LOAD, plain_lines[0], 64'hf0), 2, index);
    hits.push_back(index);
    for (int i = 0; i < 8; i++) begin
      issue(plain_req(RZ_OP_LOAD, plain_lines[1], random_mask()), 1, index);
      hits.push_back(index);
    end
    for (int i = 1; i < hits.size(); i++) wait_op(hits[i]);
    expect_true(!ops[slow].done, "hits were not answered under the outstanding miss");
    wait_op(slow);
    wait_op(hits[0]);
    expect_true(reads_sent[plain_lines[0]] == 1, "same-line load did not wait on the miss");
    expect_true(ops[hits[0]].answer_time > ops[slow].answer_time, "waiter answered before the fill");
  endtask

  task automatic test_dr1();
    int load_old;
    int acquire;
    int load_new;
    longint addr;
    // Miss on a foreign line with slow data, then a foreign write, then an
    // invalidating acquire, then a load that must see the new data
    line_a = foreign_lines[0];
    slow_line = line_a;
    slow_latency = 250;
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_old);
    while (!reads_sent.exists(line_a)) @(posedge clk);
    wait_cycles(8);
    for (int b = 0; b < 64; b++) foreign_write(line_a, b, byte'(b + 8'h40));
    inval_pct = 100;
    addr = atomic_lines[0] << 6;
    issue(atomic_req(addr, RZ_AMO_LOAD, 0, RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 1, acquire);
    wait_op(acquire);
    expect_true(!ops[load_old].done, "old miss finished before the acquire");
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 1, load_new);
    wait_op(load_new);
    expect_true(ops[load_new].data[7:0] == 8'h40, "load after the acquire returned stale data");
    expect_true(reads_sent[line_a] == 2, "load after the acquire joined the no-install miss");
    wait_op(load_old);
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 1, load_new);
    wait_op(load_new);
    expect_true(ops[load_new].data[7:0] == 8'h40, "old fill was installed over newer data");
  endtask

  task automatic test_dr2();
    int load_first;
    int store;
    int load_second;
    line_a = plain_lines[2];
    slow_line = line_a;
    slow_latency = 200;
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_first);
    while (!reads_sent.exists(line_a)) @(posedge clk);
    issue(plain_req(RZ_OP_STORE, line_a, 64'h0000_0000_0000_ff00), 0, store);
    wait_op(store);
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_second);
    wait_op(load_second);
    wait_op(load_first);
    expect_true(ops[load_second].data[127:64] == ops[store].req.data[127:64], "load after store lost the store");
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_second);
    wait_op(load_second);
    expect_true(ops[load_second].data[127:64] == ops[store].req.data[127:64], "old fill installed over the store");
  endtask

  task automatic test_dr7();
    int store;
    int atomic;
    int load;
    longint addr;
    addr = (atomic_lines[1] << 6) + 16;
    // Resident copy first, so a missing drop would show
    issue(plain_req(RZ_OP_LOAD, atomic_lines[1], '1), 0, load);
    wait_op(load);
    begin
      rz_cu_req_t req;
      req = plain_req(RZ_OP_STORE, atomic_lines[1], 64'hff << 16);
      req.data[191:128] = 64'd5;
      issue(req, 0, store);
    end
    wait_op(store);
    issue(atomic_req(addr, RZ_AMO_ADD, 1, RZ_ORD_RELAXED, RZ_SCOPE_WG), 0, atomic);
    wait_op(atomic);
    expect_true(ops[atomic].data[63:0] == 64'd5, "atomic did not see the earlier store");
    issue(plain_req(RZ_OP_LOAD, atomic_lines[1], '1), 0, load);
    wait_op(load);
    expect_true(ops[load].data[191:128] == 64'd5 + ops[atomic].req.operand, "load after the atomic missed its result");
    wait_cycles(3000);
    expect_true(word_read(addr, 1) == 64'd5 + ops[atomic].req.operand, "store overwrote the atomic's sum");
  endtask

  task automatic test_dr8();
    int     store;
    longint deadline;
    bit     seen;
    cfg_age_limit = 16'd200;
    cfg_high_water = 5'd31;
    begin
      rz_cu_req_t req;
      req = plain_req(RZ_OP_STORE, plain_lines[5], 64'h1);
      req.data[7:0] = 8'h5a;
      issue(req, 0, store);
    end
    wait_op(store);
    deadline = cycle + 200 + 40;
    seen = 0;
    while (cycle < deadline && !seen) begin
      @(posedge clk);
      if (mem_read(plain_lines[5] << 6) == 8'h5a) seen = 1;
    end
    expect_true(seen, "plain-store flag never left the WCB (watchdog)");
    $display("INFO dr8: flag visible %0d cycles after the store answer", cycle - ops[store].answer_time);
  endtask

  task automatic test_dr6();
    int store_before;
    int store_after;
    int bank0;
    int bank1;
    bank0 = int'(plain_lines[0] % NumBanks);
    bank1 = int'(plain_lines[1] % NumBanks);
    if (bank1 == bank0) bank1 = (bank0 + 1) % NumBanks;
    ack_latency_extra = 150;
    issue(plain_req(RZ_OP_STORE, plain_lines[0], 64'hff), 0, store_before);
    wait_op(store_before);
    send_command(bank0);
    wait_cycles(20);
    // The first drain has its snapshot and waits for slow acknowledgments
    issue(plain_req(RZ_OP_STORE, plain_lines[1], 64'hff00), 1, store_after);
    wait_op(store_after);
    if (NumBanks > 1) begin
      send_command(bank1);
      while (command_out[bank1]) @(posedge clk);
      expect_true(drain_dones == 2, "second command answered before the first drain ended");
      expect_true(mem_read((plain_lines[1] << 6) + 8) == ops[store_after].req.data[71:64],
                  "drain-done to the second bank without the later store");
    end else begin
      while (command_out[bank0]) @(posedge clk);
      send_command(bank0);
      while (command_out[bank0]) @(posedge clk);
    end
    expect_true(drain_write_lines.size() >= 2, "drains sent no drain lines");
  endtask

  task automatic test_lane_behind();
    int load;
    int store;
    line_a = plain_lines[4];
    slow_line = line_a;
    slow_latency = 120;
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load);
    while (!reads_sent.exists(line_a)) @(posedge clk);
    issue(plain_req(RZ_OP_STORE, line_a, 64'hff), 1, store);
    wait_op(store);
    send_command(int'(line_a % NumBanks));
    while (command_out[int'(line_a % NumBanks)]) @(posedge clk);
    expect_true(drain_write_lines.size() == 1 && drain_write_lines[0] == line_a, "drain line missing");
    if (drain_write_lanes.size() != 0) begin
      expect_true(drain_write_lanes[0] == RZ_LANE_NORMAL, "drain line overtook its line's read on the reserved lane");
    end
    wait_op(load);
  endtask

  task automatic test_dr9();
    int index;
    longint start;
    int bank;
    bank = 3 % NumBanks;
    cfg_high_water = 5'd31;
    latency_min = 8;
    latency_max = 8;
    credit_delay = 8;
    for (int i = 0; i < 16; i++) begin
      issue(plain_req(RZ_OP_STORE, make_line(bank + 8 * (i % 8), 1 + i / 8), 64'hffff), i % NumWaves, index);
    end
    for (int w = 0; w < NumWaves; w++) wait_wave_idle(w);
    start = cycle;
    send_command(bank);
    while (command_out[bank]) @(posedge clk);
    $display("INFO dr9: 16 lines in one bank drained in %0d cycles, %0d on the normal lane, %0d reserved",
             cycle - start, drain_lines_normal, drain_lines_reserved);
    expect_true(drain_lines_normal + drain_lines_reserved == 16, "not every line was drained");
    expect_true(drain_lines_normal > 0, "drain lines never used the idle normal lane");
  endtask

  task automatic test_sync_slots();
    int index[8];
    hold_acquires = 1;
    hold_acquire_cycles = 100;
    for (int w = 0; w < 8; w++) begin
      automatic int wave = w;
      fork
        begin
          if (wave % 3 == 0) issue(fence_req(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), wave, index[wave]);
          else issue(atomic_req((atomic_lines[0] << 6) + 8 * wave, RZ_AMO_ADD, 1,
                                (wave % 2) ? RZ_ORD_ACQUIRE : RZ_ORD_ACQ_REL, RZ_SCOPE_WG), wave, index[wave]);
          wait_op(index[wave]);
        end
      join_none
    end
    wait fork;
    $display("INFO sync_slots: at most %0d acquire-type accesses at the banks (limit %0d)", acquires_max, SyncSlots);
    expect_true(acquires_max <= int'(SyncSlots), "more acquire-type accesses outstanding than sync slots");
    expect_true(acquires_max == int'(SyncSlots), "sync slots never filled");
  endtask

  // An acquire atomic that waits for a sync slot while a reserved-lane write
  // of its line is out. Every slot is held by an acquire to another line,
  // one of them in the line's own bank so that the drain line takes the
  // reserved lane. Freeing one slot hands the atomic on while the write is
  // still unacknowledged, and its flit must wait for the acknowledgment.
  task automatic test_atomic_behind_reserved();
    int     bank;
    int     free_slot;
    int     store;
    int     atomic;
    int     holders[SyncSlots];
    longint line;
    longint held[SyncSlots];
    longint deadline;
    longint write_cycle;
    longint ack_cycle;
    longint sent;
    int     write_id;
    bit     waited;
    logic [63:0] stored;
    bank = 4 % NumBanks;
    line = make_line(48 + bank, 7);
    free_slot = (SyncSlots > 1) ? 1 : 0;
    cfg_high_water = 5'd31;
    cfg_age_limit = 16'd0;
    for (int s = 0; s < int'(SyncSlots); s++) begin
      held[s] = make_line(24 + (bank + s) % int'(NumBanks), 8 + s);
      hold_line[held[s]] = 1;
    end
    hold_line[line] = 1;
    clear_logs();

    issue(plain_req(RZ_OP_STORE, line, 64'hff), 6, store);
    wait_op(store);
    stored = ops[store].req.data[63:0];

    // Fill every sync slot
    for (int s = 0; s < int'(SyncSlots); s++) begin
      automatic int slot = s;
      fork
        begin
          issue(atomic_req(held[slot] << 6, RZ_AMO_ADD, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_WG), slot, holders[slot]);
          wait_op(holders[slot]);
        end
      join_none
    end
    deadline = cycle + 200;
    while (cycle < deadline && acquires_at_bank != int'(SyncSlots)) @(posedge clk);
    expect_true(acquires_at_bank == int'(SyncSlots),
                $sformatf("only %0d of %0d sync slots in use at the banks", acquires_at_bank, SyncSlots));

    // Give the line up on the reserved lane
    send_command(bank);
    write_cycle = -1;
    write_id = -1;
    deadline = cycle + 200;
    while (cycle < deadline && write_cycle < 0) begin
      @(posedge clk);
      foreach (flit_log[i]) begin
        if (flit_log[i].kind == RZ_XREQ_WRITE && flit_log[i].line == line) begin
          write_cycle = flit_log[i].cycle;
          write_id = flit_log[i].id;
          expect_true(flit_log[i].lane == RZ_LANE_RESERVED,
                      "the drain line left on the normal lane, so no reserved write is out");
        end
      end
    end
    if (write_cycle < 0) begin
      fail("the drain command sent no write of the line");
      return;
    end

    // The atomic finds every slot held and the write unacknowledged
    atomic = ops.size();
    fork
      issue(atomic_req(line << 6, RZ_AMO_ADD, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 7, atomic);
    join_none
    #0;
    deadline = cycle + 100;
    while (cycle < deadline && !ops[atomic].accepted) @(posedge clk);
    wait_cycles(30);
    waited = ops[atomic].accepted && !ops[atomic].done &&
        atomic_flit_cycle(ops[atomic].req.operand) == Never && acquires_at_bank == int'(SyncSlots) &&
        line_reserved.exists(line) && line_reserved[line] == 1;

    // Free one slot and keep the write unacknowledged for a while
    hold_line[held[free_slot]] = 0;
    deadline = cycle + 200;
    while (cycle < deadline && !ops[holders[free_slot]].done) @(posedge clk);
    expect_true(ops[holders[free_slot]].done, "the released acquire was never answered");
    wait_cycles(60);
    waited = waited && ops[holders[free_slot]].done && line_reserved[line] == 1;
    expect_true(waited, $sformatf("scenario not reached: atomic taken %0b, slot freed %0b, %0d reserved writes out",
                                  ops[atomic].accepted, ops[holders[free_slot]].done,
                                  line_reserved.exists(line) ? line_reserved[line] : 0));
    sent = atomic_flit_cycle(ops[atomic].req.operand);
    expect_true(sent == Never, $sformatf("atomic sent at %0d while the reserved write of its line was unacknowledged",
                                         sent));

    // Let the acknowledgment through
    hold_line[line] = 0;
    deadline = cycle + 300;
    while (cycle < deadline && !ops[atomic].done) @(posedge clk);
    if (!ops[atomic].done) begin
      fail("watchdog: atomic not answered 300 cycles after the write acknowledgment");
      return;
    end
    ack_cycle = Never;
    foreach (answer_log[i]) begin
      if (answer_log[i].kind == RZ_XRSP_WRITE_ACK && answer_log[i].bank == bank && answer_log[i].id == write_id &&
          answer_log[i].cycle >= write_cycle && answer_log[i].cycle < ack_cycle) begin
        ack_cycle = answer_log[i].cycle;
      end
    end
    sent = atomic_flit_cycle(ops[atomic].req.operand);
    expect_true(ack_cycle != Never, "write acknowledgment not found in the answer log");
    expect_true(sent != Never && sent > ack_cycle,
                $sformatf("atomic flit at %0d, write acknowledgment delivered at %0d", sent, ack_cycle));
    expect_true(ops[atomic].data[63:0] == stored,
                $sformatf("atomic returned %0h, the store before it wrote %0h", ops[atomic].data[63:0], stored));
    expect_true(word_read(line << 6, 1) == stored + ops[atomic].req.operand, "atomic's sum missing from memory");
    $display("INFO atomic_behind_reserved: write %0d, atomic taken %0d, slot freed %0d, acknowledgment %0d, flit %0d",
             write_cycle, ops[atomic].issue_time, ops[holders[free_slot]].answer_time, ack_cycle, sent);

    for (int s = 0; s < int'(SyncSlots); s++) hold_line[held[s]] = 0;
    wait fork;
    while (command_out[bank]) @(posedge clk);
  endtask

  task automatic test_flash_fill();
    int load_slow;
    int load_again;
    int index;
    line_a = plain_lines[6];
    issue(plain_req(RZ_OP_LOAD, plain_lines[7], '1), 1, index);
    wait_op(index);
    slow_line = line_a;
    slow_latency = 100;
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_slow);
    while (!reads_sent.exists(line_a)) @(posedge clk);
    force_inval = 1;
    @(posedge clk);
    wait_cycles(2);
    wait_op(load_slow);
    slow_line = -1;
    issue(plain_req(RZ_OP_LOAD, line_a, '1), 0, load_again);
    wait_op(load_again);
    expect_true(reads_sent[line_a] == 2, "fill in flight during a flash invalidate was installed");
    issue(plain_req(RZ_OP_LOAD, plain_lines[7], '1), 1, index);
    wait_op(index);
    expect_true(reads_sent[plain_lines[7]] == 2, "flash invalidate left a resident line valid");
  endtask

  task automatic test_flush();
    int index;
    for (int i = 0; i < 6; i++) begin
      issue(plain_req(RZ_OP_STORE, plain_lines[i], random_mask()), i % NumWaves, index);
    end
    for (int w = 0; w < NumWaves; w++) wait_wave_idle(w);
    flush_out = 1;
    flush_time = cycle;
    force_flush = 1;
    while (flush_out) @(posedge clk);
    expect_true(flush_dones == 1, "flush did not finish");
  endtask

  // Full WCB with the high-water mark at 16 or above and no age limit
  int late_store;

  task automatic wcb_full_round(input logic [4:0] high_water, input int tag);
    int     stores[16];
    int     late;
    longint lines[17];
    longint deadline;
    cfg_high_water = high_water;
    cfg_age_limit = 16'd0;
    write_flit_lines.delete();
    for (int i = 0; i < 17; i++) lines[i] = make_line(2 + i, tag);
    for (int i = 0; i < 16; i++) begin
      issue(plain_req(RZ_OP_STORE, lines[i], 64'hff << (8 * (i % 8))), i % NumWaves, stores[i]);
      wait_op(stores[i]);
    end
    wait_cycles(300);
    expect_true(write_flit_lines.size() == 0,
                $sformatf("high-water %0d, age limit 0: %0d lines left a WCB that is not over its mark",
                          high_water, write_flit_lines.size()));

    // The seventeenth line needs an entry
    late = ops.size();
    fork
      issue(plain_req(RZ_OP_STORE, lines[16], '1), 0, late_store);
    join_none
    deadline = cycle + 400;
    while (cycle < deadline && !(ops.size() > late && ops[late].done)) @(posedge clk);
    if (!(ops.size() > late && ops[late].done)) begin
      fail($sformatf("watchdog: store to a full WCB (high-water %0d) not answered in 400 cycles", high_water));
      return;
    end
    expect_true(write_flit_lines.size() == 1, $sformatf("full WCB drained %0d lines for one store",
                                                        write_flit_lines.size()));
    if (write_flit_lines.size() != 0) begin
      expect_true(write_flit_lines[0] == lines[0], "full WCB did not drain its oldest line");
    end

    // Flush the rest and check memory
    flush_out = 1;
    flush_time = cycle;
    force_flush = 1;
    while (flush_out) @(posedge clk);
    expect_true(write_flit_lines.size() == 17, $sformatf("flush after the full WCB sent %0d of 17 lines",
                                                         write_flit_lines.size()));
  endtask

  task automatic test_wcb_full();
    wcb_full_round(5'd16, 20);
    wcb_full_round(5'd31, 30);
  endtask

  // Flit order of one system-scope atomic, issued after the logs were cleared.
  // A release sends a system release fence to every bank once the WCB drain
  // is acknowledged, and the atomic only after every fence answer. An
  // acquire sends a system acquire fence to every bank after the atomic's
  // response, and the CU answer comes after every fence answer.
  task automatic check_system_atomic(input int index, input bit expect_writes);
    rz_cu_req_t req;
    int         id;
    longint     sent;
    longint     answered;
    longint     first_fence;
    int         release_fences[NumBanks];
    int         acquire_fences[NumBanks];
    int         answers_before_send;
    int         answers_before_reply;
    int         writes_before_fence;
    req = ops[index].req;
    id = -1;
    sent = -1;
    answered = -1;
    first_fence = Never;
    foreach (flit_log[i]) begin
      if (flit_log[i].kind == RZ_XREQ_ATOMIC && flit_log[i].operand == req.operand) begin
        expect_true(sent < 0, "system atomic sent twice");
        sent = flit_log[i].cycle;
        id = flit_log[i].id;
      end
    end
    if (sent < 0) begin
      fail("system atomic never sent");
      return;
    end
    foreach (answer_log[i]) begin
      if (answered < 0 && answer_log[i].kind == RZ_XRSP_ATOMIC && answer_log[i].id == id &&
          answer_log[i].cycle >= sent) begin
        answered = answer_log[i].cycle;
      end
    end
    expect_true(answered >= 0, "system atomic never answered by its bank");

    // Fences of the entry, split at the atomic flit
    for (int b = 0; b < NumBanks; b++) begin
      release_fences[b] = 0;
      acquire_fences[b] = 0;
    end
    foreach (flit_log[i]) begin
      if (flit_log[i].kind != RZ_XREQ_FENCE || flit_log[i].id != id) continue;
      if (flit_log[i].cycle < first_fence) first_fence = flit_log[i].cycle;
      expect_true(flit_log[i].scope == RZ_SCOPE_SYSTEM, "fence of a system atomic without system scope");
      if (flit_log[i].cycle < sent) begin
        release_fences[flit_log[i].bank]++;
        expect_true(flit_log[i].order == RZ_ORD_RELEASE, "fence before a system atomic is not a release");
      end else begin
        acquire_fences[flit_log[i].bank]++;
        expect_true(flit_log[i].order == RZ_ORD_ACQUIRE, "fence after a system atomic is not an acquire");
        expect_true(flit_log[i].cycle > answered, "acquire fence sent before the atomic's response");
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      expect_true(release_fences[b] == (is_release(req.order) ? 1 : 0),
                  $sformatf("%0d release fences to bank %0d for order %s", release_fences[b], b, req.order.name()));
      expect_true(acquire_fences[b] == (is_acquire(req.order) ? 1 : 0),
                  $sformatf("%0d acquire fences to bank %0d for order %s", acquire_fences[b], b, req.order.name()));
    end

    // Fence answers that the L1 had before it sent the atomic and before it answered the CU
    answers_before_send = 0;
    answers_before_reply = 0;
    foreach (answer_log[i]) begin
      if (answer_log[i].kind != RZ_XRSP_FENCE || answer_log[i].id != id) continue;
      if (answer_log[i].cycle < sent) answers_before_send++;
      else if (answer_log[i].cycle < ops[index].answer_time) answers_before_reply++;
    end
    expect_true(answers_before_send == (is_release(req.order) ? int'(NumBanks) : 0),
                $sformatf("atomic sent after %0d of its release fence answers", answers_before_send));
    expect_true(answers_before_reply == (is_acquire(req.order) ? int'(NumBanks) : 0),
                $sformatf("CU answered after %0d of its acquire fence answers", answers_before_reply));

    // Release fences wait for the drain writes and their acknowledgments
    if (is_release(req.order)) begin
      writes_before_fence = 0;
      foreach (flit_log[i]) if (flit_log[i].kind == RZ_XREQ_WRITE && flit_log[i].cycle < first_fence) writes_before_fence++;
      if (expect_writes) expect_true(writes_before_fence != 0, "no WCB write left before the release fences");
      foreach (answer_log[i]) begin
        if (answer_log[i].kind == RZ_XRSP_WRITE_ACK) begin
          expect_true(answer_log[i].cycle < first_fence, "release fence sent before a write acknowledgment");
        end
      end
    end
  endtask

  task automatic clear_logs();
    flit_log.delete();
    answer_log.delete();
  endtask

  task automatic test_system_release();
    rz_order_e orders[2] = '{RZ_ORD_RELEASE, RZ_ORD_ACQ_REL};
    int store;
    int atomic;
    fence_spread = 12;
    ack_latency_extra = 60;
    cfg_high_water = 5'd31;
    foreach (orders[k]) begin
      issue(plain_req(RZ_OP_STORE, plain_lines[k], 64'hff), 0, store);
      wait_op(store);
      clear_logs();
      issue(atomic_req((atomic_lines[0] << 6) + 8 * k, RZ_AMO_ADD, 1, orders[k], RZ_SCOPE_SYSTEM), 0, atomic);
      wait_op(atomic);
      check_system_atomic(atomic, 1);
      expect_true(mem_read((plain_lines[k] << 6)) == ops[store].req.data[7:0],
                  "store before a system release missing from memory");
    end
  endtask

  task automatic test_system_acquire();
    rz_order_e orders[3] = '{RZ_ORD_ACQUIRE, RZ_ORD_ACQ_REL, RZ_ORD_RELAXED};
    int     load;
    int     atomic;
    longint line;
    fence_spread = 12;
    foreach (orders[k]) begin
      line = foreign_lines[k];
      issue(plain_req(RZ_OP_LOAD, line, '1), 0, load);
      wait_op(load);
      foreign_write(line, 5, 8'h60 + 8'(k));
      clear_logs();
      issue(atomic_req((atomic_lines[1] << 6) + 8 * k, RZ_AMO_ADD, 1, orders[k], RZ_SCOPE_SYSTEM), 0, atomic);
      wait_op(atomic);
      if (orders[k] == RZ_ORD_RELAXED) begin
        int fences;
        fences = 0;
        foreach (flit_log[i]) if (flit_log[i].kind == RZ_XREQ_FENCE) fences++;
        expect_true(fences == 0, "relaxed system atomic sent fences");
        continue;
      end
      check_system_atomic(atomic, 0);

      // The line read before the acquire must be read again
      issue(plain_req(RZ_OP_LOAD, line, '1), 0, load);
      wait_op(load);
      expect_true(reads_sent[line] == 2, "system acquire left a resident line valid");
      expect_true(ops[load].data[47:40] == 8'h60 + 8'(k), "load after a system acquire returned stale data");
    end
  endtask

  // Acquire fences below system scope go to every bank exactly once, and the
  // CU answer waits for the last bank and the flash invalidate. A release
  // fence below system scope only drains the WCB.
  task automatic test_acquire_fence();
    rz_scope_e scopes[2] = '{RZ_SCOPE_WG, RZ_SCOPE_AGENT};
    rz_order_e orders[2] = '{RZ_ORD_ACQUIRE, RZ_ORD_ACQ_REL};
    int     load;
    int     store;
    int     fence;
    int     fences[NumBanks];
    longint last_answer;
    longint line;
    fence_spread = 12;
    foreach (scopes[k]) begin
      line = foreign_lines[k];
      issue(plain_req(RZ_OP_LOAD, line, '1), 0, load);
      wait_op(load);
      foreign_write(line, 9, 8'h70 + 8'(k));
      clear_logs();
      issue(fence_req(orders[k], scopes[k]), 0, fence);
      wait_op(fence);

      foreach (fences[b]) fences[b] = 0;
      foreach (flit_log[i]) begin
        if (flit_log[i].kind != RZ_XREQ_FENCE) continue;
        fences[flit_log[i].bank]++;
        expect_true(flit_log[i].order == orders[k] && flit_log[i].scope == scopes[k],
                    $sformatf("fence flit carries %s %s", flit_log[i].order.name(), flit_log[i].scope.name()));
      end
      foreach (fences[b]) begin
        expect_true(fences[b] == 1, $sformatf("%s acquire fence sent %0d fences to bank %0d",
                                              scopes[k].name(), fences[b], b));
      end
      last_answer = -1;
      foreach (answer_log[i]) begin
        if (answer_log[i].kind == RZ_XRSP_FENCE && answer_log[i].cycle > last_answer) last_answer = answer_log[i].cycle;
      end
      expect_true(last_answer >= 0 && ops[fence].answer_time > last_answer,
                  $sformatf("fence answered at %0d, last bank answer %0d", ops[fence].answer_time, last_answer));

      issue(plain_req(RZ_OP_LOAD, line, '1), 0, load);
      wait_op(load);
      expect_true(reads_sent[line] == 2, "acquire fence left a resident line valid");
      expect_true(ops[load].data[79:72] == 8'h70 + 8'(k), "load after an acquire fence returned stale data");
    end

    issue(plain_req(RZ_OP_STORE, plain_lines[0], 64'hff), 0, store);
    wait_op(store);
    clear_logs();
    issue(fence_req(RZ_ORD_RELEASE, RZ_SCOPE_WG), 0, fence);
    wait_op(fence);
    foreach (flit_log[i]) begin
      expect_true(flit_log[i].kind != RZ_XREQ_FENCE, "wg release fence sent a fence to a bank");
    end
    expect_true(mem_read(plain_lines[0] << 6) == ops[store].req.data[7:0],
                "store before a wg release fence missing from memory");
  endtask

  // Credit pulses held back until the L1 sends on their own bank and lane,
  // first for a stream of misses into one bank, then for drains of lines
  // that all map to it. The model checks every flit against its slots, and
  // the end of the test checks the L1's counters.
  task automatic test_credit_send_cycle();
    int     index;
    int     bank;
    longint lines[$];
    bank = 3 % NumBanks;
    pulse_on_send = 1;
    pulse_hold_max = 6;
    latency_min = 2;
    latency_max = 6;
    cfg_high_water = 5'd31;
    cfg_age_limit = 16'd0;
    for (int t = 10; t < 16; t++) for (int k = 0; k < 8; k++) lines.push_back(make_line(bank + 8 * k, t));
    foreach (lines[i]) issue(plain_req(RZ_OP_LOAD, lines[i], '1), i % NumWaves, index);
    for (int w = 0; w < NumWaves; w++) wait_wave_idle(w);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 16; i++) begin
        issue(plain_req(RZ_OP_STORE, lines[16 * round + i], random_mask()), i % NumWaves, index);
      end
      for (int w = 0; w < NumWaves; w++) wait_wave_idle(w);
      send_command(bank);
      while (command_out[bank]) @(posedge clk);
    end
    foreach (lines[i]) issue(plain_req(RZ_OP_LOAD, lines[i], '1), i % NumWaves, index);
    for (int w = 0; w < NumWaves; w++) wait_wave_idle(w);
    $display("INFO credit_send_cycle: %0d normal and %0d reserved credits returned in a send cycle of their lane",
             pulses_at_send[0], pulses_at_send[1]);
    // A one-entry normal lane has no credit left to send with when one returns
    if (NormalDepth > 1) expect_true(pulses_at_send[0] >= 8, "too few normal credits returned in a send cycle");
    expect_true(pulses_at_send[1] >= 4, "too few reserved credits returned in a send cycle");
  endtask

  // Fence groups
  // Checks the copies of one fence step sent in [from_cycle, to_cycle), with
  // no other fence in that window and nothing else in the bank queues. Every
  // bank gets one copy, and a bank left out of a flit while its copy is owed
  // must have had no free normal slot, or a reserved-lane flit that leaves
  // before its copy. Returns the number of flits and the first flit's mask,
  // its free slots and the banks that a reserved send kept out of it.
  task automatic check_fence_copies(input longint from_cycle, input longint to_cycle, input string what,
                                    output int flits, output logic [NumBanks-1:0] first_banks,
                                    output logic [NumBanks-1:0] first_free,
                                    output logic [NumBanks-1:0] first_reserved);
    int     copies[NumBanks];
    longint copy_cycle[NumBanks];
    longint flit_cycles[$];
    int     id;
    flits = 0;
    first_banks = '0;
    first_free = '0;
    first_reserved = '0;
    id = -1;
    for (int b = 0; b < NumBanks; b++) begin
      copies[b] = 0;
      copy_cycle[b] = Never;
    end
    foreach (flit_log[i]) begin
      if (flit_log[i].kind != RZ_XREQ_FENCE || flit_log[i].cycle < from_cycle || flit_log[i].cycle >= to_cycle) continue;
      if (id < 0) id = flit_log[i].id;
      expect_true(flit_log[i].id == id, $sformatf("%s: fence copies of entries %0d and %0d in one window", what, id,
                                                  flit_log[i].id));
      copies[flit_log[i].bank]++;
      copy_cycle[flit_log[i].bank] = flit_log[i].cycle;
      if (flit_cycles.size() == 0 || flit_cycles[$] != flit_log[i].cycle) flit_cycles.push_back(flit_log[i].cycle);
    end
    flits = flit_cycles.size();
    for (int b = 0; b < NumBanks; b++) begin
      expect_true(copies[b] == 1, $sformatf("%s: %0d copies to bank %0d", what, copies[b], b));
    end
    foreach (flit_cycles[k]) begin
      logic [NumBanks-1:0] banks;
      logic [NumBanks-1:0] free;
      banks = '0;
      free = '0;
      foreach (flit_log[i]) begin
        if (flit_log[i].kind == RZ_XREQ_FENCE && flit_log[i].cycle == flit_cycles[k]) begin
          banks = flit_log[i].banks;
          free = flit_log[i].free_normal;
        end
      end
      if (k == 0) begin
        first_banks = banks;
        first_free = free;
      end
      for (int b = 0; b < NumBanks; b++) begin
        bit reserved_between;
        if (banks[b] || !free[b] || copy_cycle[b] <= flit_cycles[k]) continue;
        reserved_between = 0;
        foreach (flit_log[i]) begin
          if (flit_log[i].lane == RZ_LANE_RESERVED && flit_log[i].bank == b && flit_log[i].cycle > flit_cycles[k] &&
              flit_log[i].cycle < copy_cycle[b]) begin
            reserved_between = 1;
          end
        end
        if (k == 0 && reserved_between) first_reserved[b] = 1;
        expect_true(reserved_between, $sformatf(
                    "%s: copy to bank %0d had a free slot but stayed out of the flit at %0d to banks %b", what, b,
                    flit_cycles[k], banks));
      end
    end
  endtask

  task automatic wait_credits_home();
    while (any_return_due()) @(posedge clk);
    wait_cycles(6);
  endtask

  function automatic longint atomic_flit_cycle(logic [63:0] operand);
    foreach (flit_log[i]) if (flit_log[i].kind == RZ_XREQ_ATOMIC && flit_log[i].operand == operand) return flit_log[i].cycle;
    return Never;
  endfunction

  // With every bank queue empty and every credit home, a fence leaves as one
  // flit to every bank, as soon after its handshake as a load miss leaves
  // for its bank, and each fence step of a system atomic leaves as one flit.
  task automatic test_fence_group();
    rz_scope_e           scopes[2] = '{RZ_SCOPE_WG, RZ_SCOPE_AGENT};
    int                  load;
    int                  fence;
    int                  atomic;
    int                  flits;
    longint              sent;
    longint              miss_delay;
    logic [NumBanks-1:0] banks;
    logic [NumBanks-1:0] free;
    logic [NumBanks-1:0] reserved;
    clear_logs();
    issue(plain_req(RZ_OP_LOAD, plain_lines[3], '1), 0, load);
    wait_op(load);
    miss_delay = flit_log[0].cycle - ops[load].issue_time;
    foreach (scopes[k]) begin
      wait_credits_home();
      clear_logs();
      issue(fence_req(RZ_ORD_ACQUIRE, scopes[k]), 0, fence);
      wait_op(fence);
      check_fence_copies(0, Never, $sformatf("%s acquire fence", scopes[k].name()), flits, banks, free, reserved);
      expect_true(free == '1, $sformatf("slots free at the fence %b, the test needs every bank", free));
      expect_true(flits == 1 && banks == free,
                  $sformatf("%s acquire fence with empty queues left in %0d flits, the first to banks %b",
                            scopes[k].name(), flits, banks));
      expect_true(flit_log[0].cycle - ops[fence].issue_time == miss_delay,
                  $sformatf("fence left %0d cycles after its handshake, a load miss %0d",
                            flit_log[0].cycle - ops[fence].issue_time, miss_delay));
      $display("INFO fence_group: %s acquire fence taken at %0d, one flit to banks %b at %0d", scopes[k].name(),
               ops[fence].issue_time, banks, flit_log[0].cycle);
    end

    wait_credits_home();
    clear_logs();
    issue(atomic_req(atomic_lines[0] << 6, RZ_AMO_ADD, 1, RZ_ORD_ACQ_REL, RZ_SCOPE_SYSTEM), 0, atomic);
    wait_op(atomic);
    check_system_atomic(atomic, 0);
    sent = atomic_flit_cycle(ops[atomic].req.operand);
    check_fence_copies(0, sent, "system release fence step", flits, banks, free, reserved);
    expect_true(free == '1 && flits == 1 && banks == free,
                $sformatf("release fence step in %0d flits, the first to banks %b with slots %b", flits, banks, free));
    check_fence_copies(sent, Never, "system acquire fence step", flits, banks, free, reserved);
    expect_true(free == '1 && flits == 1 && banks == free,
                $sformatf("acquire fence step in %0d flits, the first to banks %b with slots %b", flits, banks, free));
  endtask

  // A copy that cannot join the others leaves later on its own, first for a
  // bank without a normal credit and then for a bank with a drain-done to
  // send. The drain command is moved against the fence over a range of
  // cycles, so that some round has the drain-done pending at the pick.
  task automatic test_fence_split();
    int                  bank;
    int                  index;
    int                  fence;
    int                  flits;
    int                  hits;
    logic [NumBanks-1:0] banks;
    logic [NumBanks-1:0] free;
    logic [NumBanks-1:0] reserved;
    bank = 5 % NumBanks;

    // No normal credit: the loads' credits are held by the model
    hold_normal_bank = bank;
    for (int i = 0; i < int'(NormalDepth); i++) begin
      issue(plain_req(RZ_OP_LOAD, make_line(bank + int'(NumBanks) * i, 41), '1), 0, index);
      wait_op(index);
    end
    wait_cycles(6);
    clear_logs();
    issue(fence_req(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 0, fence);
    while (flit_log.size() == 0) @(posedge clk);
    wait_cycles(20);
    foreach (flit_log[i]) expect_true(flit_log[i].bank != bank, "fence copy sent to a bank without a normal credit");
    hold_normal_bank = -1;
    wait_op(fence);
    check_fence_copies(0, Never, "fence at a bank without credit", flits, banks, free, reserved);
    expect_true(free == ~(NumBanks'(1) << bank), $sformatf("slots free at the fence %b, the test needs all but bank %0d",
                                                           free, bank));
    expect_true(flits == 2 && banks == free, $sformatf("fence left in %0d flits, the first to banks %b", flits, banks));
    $display("INFO fence_split: no credit at bank %0d, %0d flits, the first to banks %b", bank, flits, banks);
    foreach (flit_log[i]) begin
      if (flit_log[i].bank == bank) begin
        expect_true(flit_log[i].banks == (NumBanks'(1) << bank),
                    $sformatf("late copy went to banks %b", flit_log[i].banks));
      end
    end

    // A drain-done picked ahead of the copy
    hits = 0;
    for (int lead = -6; lead <= 14; lead++) begin
      wait_credits_home();
      clear_logs();
      fork
        begin
          wait_cycles((lead > 0) ? lead : 0);
          issue(fence_req(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 0, fence);
        end
        begin
          wait_cycles((lead < 0) ? -lead : 0);
          send_command(bank);
        end
      join
      wait_op(fence);
      while (command_out[bank]) @(posedge clk);
      check_fence_copies(0, Never, $sformatf("fence with a drain command %0d cycles ahead", lead), flits, banks, free,
                         reserved);
      $display("INFO fence_split: command %0d cycles ahead, %0d flits, the first to banks %b", lead, flits, banks);
      if (reserved[bank]) begin
        hits++;
        foreach (flit_log[i]) begin
          if (flit_log[i].kind == RZ_XREQ_FENCE && flit_log[i].bank == bank) begin
            expect_true(flit_log[i].banks == (NumBanks'(1) << bank),
                        $sformatf("copy after the drain-done went to banks %b", flit_log[i].banks));
          end
        end
      end
    end
    expect_true(hits != 0, "no round had a drain-done picked ahead of the fence copy");
  endtask

  // A request offered from the first cycle out of reset is taken at the
  // first edge at which the ready is high, which is the second edge
  task automatic test_reset_first();
    int     first;
    int     index;
    rz_cu_req_t req;
    req = plain_req(RZ_OP_STORE, plain_lines[0], 64'hff);
    tag_busy[0] = 1;
    req.tag = 8'd0;
    first = new_op(req, 0);
    tag_owner[0] = first;
    outstanding[0]++;
    driving = first;
    cu_req = req;
    cu_req_valid = 1;
    wait_op(first);
    expect_true(!ready_at_edge[1], "ready high at the first edge out of reset");
    expect_true(ready_at_edge[2], "ready still low at the second edge out of reset");
    expect_true(ops[first].accepted && ops[first].issue_time == 2,
                $sformatf("first request taken at edge %0d, not at edge 2", ops[first].issue_time));
    issue(plain_req(RZ_OP_LOAD, plain_lines[0], '1), 1, index);
    wait_op(index);
    expect_true(ops[index].data[7:0] == req.data[7:0], "load after the first store missed it");
  endtask

  // Loads stream from the CU while misses come back one per cycle, so the
  // front end gives cycles with a CU handshake to the fills
  task automatic test_fill_handshake();
    int     index;
    longint hits[4];
    latency_min = 20;
    latency_max = 20;
    for (int i = 0; i < 4; i++) begin
      hits[i] = plain_lines[i];
      issue(plain_req(RZ_OP_LOAD, hits[i], '1), 0, index);
      wait_op(index);
    end
    for (int w = 0; w < NumWaves; w++) begin
      automatic int wave = w;
      fork
        begin
          int op;
          for (int n = 0; n < 30; n++) begin
            if (wave < 4) issue(plain_req(RZ_OP_LOAD, make_line(20 + (n % 40), 30 + wave), random_mask()), wave, op);
            else issue(plain_req(RZ_OP_LOAD, hits[n % 4], random_mask()), wave, op);
          end
          wait_wave_idle(wave);
        end
      join_none
    end
    wait fork;
    $display("INFO fill_handshake: %0d cycles with a fill in the front end and a CU handshake", fill_handshakes);
    expect_true(fill_handshakes >= 10, "fills rarely met a CU handshake");
  endtask

  task automatic test_random(int seed);
    credit_stall_pct = 30;
    bank_stall_pct = 20;
    latency_min = 4;
    latency_max = 40;
    ack_latency_extra = 0;
    drain_cmd_pct = 8;
    inval_pct = 40;
    foreign_pct = 60;
    inval_req_pct = 2;
    flush_pct = 2;
    cfg_high_water = 5'($urandom_range(16, 2));
    cfg_age_limit = 16'($urandom_range(400, 30));
    for (int w = 0; w < NumWaves; w++) begin
      automatic int wave = w;
      fork
        random_wave(wave, 400, 12, 4);
      join_none
    end
    wait fork;
    drain_cmd_pct = 0;
    flush_pct = 0;
    $display("INFO random: %0d fence flits to several banks, %0d to one bank", fence_group_flits, fence_single_flits);
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    int     seed;
    longint start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int t = 0; t < 256; t++) begin
      tag_busy[t] = 0;
      fence_left[t] = 0;
      for (int b = 0; b < NumBanks; b++) acquire_id[b][t] = 0;
    end
    for (int w = 0; w < NumWaves; w++) outstanding[w] = 0;
    for (int b = 0; b < NumBanks; b++) begin
      command_out[b] = 0;
      nondrain_normal[b] = 0;
    end
    cfg_high_water = 5'd8;
    cfg_age_limit = 16'd1024;
    cu_req_valid = 0;
    cu_req = '0;
    xrsp_valid = 0;
    xrsp = '0;
    credit_normal = '0;
    credit_reserved = '0;
    flush_req = 0;
    inval_req = 0;
    next_rsp_valid = 0;
    next_flush = 0;
    next_inval = 0;
    #1 rst_n = 0;
    repeat (5) @(posedge clk);
    #2 rst_n = 1;

    fork
      begin
        unique case (test_name)
          "smoke":            test_smoke();
          "latency":          test_latency();
          "hits_under_misses": test_hits_under_misses();
          "dr1":              test_dr1();
          "dr2":              test_dr2();
          "dr6":              test_dr6();
          "dr7":              test_dr7();
          "dr8":              test_dr8();
          "dr9":              test_dr9();
          "lane_behind":      test_lane_behind();
          "sync_slots":       test_sync_slots();
          "atomic_behind_reserved": test_atomic_behind_reserved();
          "flash_fill":       test_flash_fill();
          "flush":            test_flush();
          "wcb_full":         test_wcb_full();
          "system_release":   test_system_release();
          "system_acquire":   test_system_acquire();
          "acquire_fence":    test_acquire_fence();
          "random":           test_random(seed);
          "credit_send_cycle": test_credit_send_cycle();
          "reset_first":      test_reset_first();
          "fill_handshake":   test_fill_handshake();
          "fence_group":      test_fence_group();
          "fence_split":      test_fence_split();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        // Cycle watchdog
        while (cycle < 200000) @(posedge clk);
        fail("watchdog: test did not finish in 200000 cycles");
      end
    join_any
    disable fork;

    // Quiesce and final checks
    start = cycle;
    while (cycle - start < 4000 && (pending.size() != 0 || driving >= 0 || any_outstanding())) @(posedge clk);
    if (any_outstanding() || pending.size() != 0) fail("requests left without a response");
    start = cycle;
    while (cycle - start < 3000 && any_command_out()) @(posedge clk);
    if (any_command_out()) fail("drain command never answered");
    foreach (atomic_results[i]) if (!atomic_results[i].used) fail("atomic performed but never answered");
    if (output_in_reset) fail("a valid or ready output was high in reset");

    // Every credit is home once a flush has emptied the WCB and the model
    // has returned all of them
    start = cycle;
    while (cycle - start < 4000 && flush_out) @(posedge clk);
    flush_out = 1;
    flush_time = cycle;
    force_flush = 1;
    while (cycle - start < 4000 && flush_out) @(posedge clk);
    if (flush_out) fail("final flush never finished");
    while (cycle - start < 5000 && any_return_due()) @(posedge clk);
    wait_cycles(4);
    for (int b = 0; b < NumBanks; b++) begin
      expect_true(32'(dut.u_issue.normal_count_q[b]) == NormalDepth && !dut.u_issue.return_normal_q[b],
                  $sformatf("bank %0d holds %0d normal credits at the end, not %0d", b,
                            dut.u_issue.normal_count_q[b], NormalDepth));
      expect_true(32'(dut.u_issue.reserved_count_q[b]) == ReservedDepth && !dut.u_issue.return_reserved_q[b],
                  $sformatf("bank %0d holds %0d reserved credits at the end, not %0d", b,
                            dut.u_issue.reserved_count_q[b], ReservedDepth));
    end
    if (checks == 0) fail("test checked nothing");
    if (errors == 0) $display("PASS %s seed %0d (%0d checks, %0d requests, %0d cycles)", test_name, seed, checks,
                              ops.size(), cycle);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  function automatic bit any_outstanding();
    foreach (outstanding[w]) if (outstanding[w] != 0) return 1;
    return 0;
  endfunction

  function automatic bit any_return_due();
    for (int b = 0; b < NumBanks; b++) begin
      if (normal_buffer[b].size() != 0 || reserved_buffer[b].size() != 0) return 1;
      if (normal_return[b].size() != 0 || reserved_return[b].size() != 0) return 1;
    end
    return 0;
  endfunction

  function automatic bit any_command_out();
    foreach (command_out[b]) if (command_out[b]) return 1;
    return 0;
  endfunction

endmodule
