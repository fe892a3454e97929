// Scope-mismatch detector unit testbench: bank pipeline, L1s and a reference
module tb_rz_scope_detector;
  import rz_pkg::*;

  parameter int unsigned NumCu = 16;
  parameter int unsigned NumBanks = 8;
  parameter int unsigned DetEntries = 256;
  parameter int unsigned SyncSlots = 4;

  localparam rz_cfg_t Cfg = '{
      num_cu: NumCu,
      num_banks: NumBanks,
      det_entries: DetEntries,
      sync_slots: SyncSlots,
      xbar_depth: RzDefaultCfg.xbar_depth,
      wbq_depth: RzDefaultCfg.wbq_depth,
      addr_w: AddrW
  };
  localparam int unsigned BankIndex = NumBanks - 1;
  localparam int unsigned BankBits = (NumBanks > 1) ? $clog2(NumBanks) : 0;
  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = DetEntries / NumBanks / Ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned BufferEntries = NumCu * SyncSlots;
  localparam int unsigned SlotW = rz_clog2(BufferEntries);
  localparam int WaitNone = 0;
  localparam int WaitCurrent = 1;
  localparam int WaitFresh = 2;
  localparam longint WatchdogCycles = 400000;

  typedef bit [NumCu-1:0] cu_mask_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // The reset needs a falling edge to reach the asynchronous resets
  initial #1 rst_n = 1'b0;

  // Device under test
  logic                       t_advance;
  rz_xreq_kind_e              t_kind;
  logic          [ CuIdW-1:0] t_cu;
  logic          [ AddrW-1:0] t_addr;
  logic                       t_size64;
  rz_amo_e                    t_amo;
  rz_order_e                  t_order;
  rz_scope_e                  t_scope;
  logic                       d_perform;
  logic          [TxnIdW-1:0] d_id;
  logic                       d_park;
  logic          [ SlotW-1:0] d_slot;
  logic                       d_inval;
  logic                       park_valid;
  logic          [ SlotW-1:0] park_slot;
  logic          [ WordW-1:0] park_data;
  logic                       rsp_valid;
  logic                       rsp_ready;
  logic          [ CuIdW-1:0] rsp_cu;
  rz_xrsp_t                   rsp;
  logic          [ NumCu-1:0] cmd_valid;
  logic          [ NumCu-1:0] cmd_ready;
  logic                       event_promotion;
  logic                       event_drain_cmd;
  logic                       event_evict;
  logic                       event_evict_pending;

  rz_scope_detector #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bank_index_i     (BankIdW'(BankIndex)),
      .t_advance_i      (t_advance),
      .t_kind_i         (t_kind),
      .t_cu_i           (t_cu),
      .t_addr_i         (t_addr),
      .t_size64_i       (t_size64),
      .t_amo_i          (t_amo),
      .t_order_i        (t_order),
      .t_scope_i        (t_scope),
      .d_perform_i      (d_perform),
      .d_id_i           (d_id),
      .d_park_o         (d_park),
      .d_slot_o         (d_slot),
      .d_inval_o        (d_inval),
      .park_valid_i     (park_valid),
      .park_slot_i      (park_slot),
      .park_data_i      (park_data),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .rsp_cu_o         (rsp_cu),
      .rsp_o            (rsp),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (cmd_ready),
      .event_promotion_o(event_promotion),
      .event_drain_cmd_o(event_drain_cmd),
      .event_evict_o    (event_evict),
      .event_evict_pending_o(event_evict_pending)
  );

  // Checks
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  string test_name = "random";

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // With +no_model only the end-to-end checks run, which shows that they
  // catch unsafe faults on their own
  bit compare_model = 1;

  function automatic void check_model(bit condition, string message);
    if (compare_model) check(condition, message);
  endfunction

  function automatic bit is_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic bit is_release(rz_order_e order);
    return (order == RZ_ORD_RELEASE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  // One request to the bank and what became of it
  class Req;
    int unsigned serial;
    rz_xreq_kind_e kind;
    int cu;
    logic [AddrW-1:0] addr;
    bit size64;
    rz_amo_e amo;
    rz_order_e order;
    rz_scope_e scope;
    logic [TxnIdW-1:0] id;

    bit performed;
    bit parked;
    bit delivered;
    bit rsp_inval;
    longint perform_cycle;
    longint deliver_cycle;
    logic [WordW-1:0] old_value;

    // What the acquire read, for the end-to-end checks
    int need[NumCu];
    bit other_writer[NumCu];
    longint write_time[NumCu];

    function bit detector_op();
      return (kind == RZ_XREQ_ATOMIC) || (kind == RZ_XREQ_DRAIN_DONE) ||
          ((kind == RZ_XREQ_FENCE) && is_acquire(order));
    endfunction

    function bit acquire_type();
      return ((kind == RZ_XREQ_ATOMIC) || (kind == RZ_XREQ_FENCE)) && is_acquire(order);
    endfunction

    function string describe();
      return $sformatf(
          "#%0d %s cu%0d addr %h size64 %0d amo %s %s %s",
          serial,
          kind.name(),
          cu,
          addr,
          size64,
          amo.name(),
          order.name(),
          scope.name()
      );
    endfunction
  endclass

  // Address helpers, from the set-index function of the detector document
  function automatic int set_of(logic [AddrW-1:0] addr);
    longint unsigned slice_line;
    int set;
    slice_line = addr >> (OffsetW + BankBits);
    set = int'(slice_line % Sets);
    for (int i = 0; i < 3; i++) if (addr[3+i]) set ^= 1 << (i % SetBits);
    return set;
  endfunction

  function automatic logic [AddrW-1:0] word_addr(longint unsigned slice_line, int word);
    return AddrW'((((slice_line << BankBits) | BankIndex) << OffsetW) | (word << 3));
  endfunction

  // The n-th word (n from 0) whose set is the given one, word-in-line first
  function automatic logic [AddrW-1:0] word_in_set(int set, int n, int word = 0);
    longint unsigned high;
    int fold;
    fold = 0;
    for (int i = 0; i < 3; i++) if (word[i]) fold ^= 1 << (i % SetBits);
    high = longint'(n + 1) * 37;
    return word_addr(high * Sets + longint'(set ^ fold), word);
  endfunction

  // Reference model of the detector slice
  typedef struct {
    bit valid;
    longint unsigned key;
    cu_mask_t pending[2];
    cu_mask_t writer[2];
    cu_mask_t seen[2];
  } m_entry_t;

  typedef struct {
    bit valid;
    bit ready;
    bit fence;
    bit inval;
    int waits[NumCu];
    bit [1:0] seen_halves;
    longint unsigned seen_key;
    longint unsigned age;
    logic [WordW-1:0] data;
    Req req;
  } m_parked_t;

  class DetModel;
    m_entry_t entry[Sets][Ways];
    int recency[Sets][$];
    bit cmd_out[NumCu];
    bit unsent[NumCu];
    bit fresh[NumCu];
    int evict_wait[NumCu];
    m_parked_t parked[BufferEntries];
    longint unsigned next_age;

    bit park;
    bit inval;
    bit evicted;
    bit evicted_pending;
    int slot;

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < Sets; s++) begin
        recency[s].delete();
        for (int w = Ways - 1; w >= 0; w--) recency[s].push_back(w);
        for (int w = 0; w < Ways; w++) begin
          entry[s][w].valid = 0;
          entry[s][w].key   = 0;
          for (int h = 0; h < 2; h++) begin
            entry[s][w].pending[h] = '0;
            entry[s][w].writer[h] = '0;
            entry[s][w].seen[h] = '0;
          end
        end
      end
      for (int y = 0; y < NumCu; y++) begin
        cmd_out[y] = 0;
        unsent[y] = 0;
        fresh[y] = 0;
        evict_wait[y] = WaitNone;
      end
      for (int p = 0; p < BufferEntries; p++) begin
        parked[p].valid = 0;
        parked[p].req   = null;
      end
      next_age = 0;
    endfunction

    function bit any_wait(int waits[NumCu]);
      foreach (waits[y]) if (waits[y] != WaitNone) return 1;
      return 0;
    endfunction

    function int max_wait(int a, int b);
      return (a > b) ? a : b;
    endfunction

    function int order_drain(int y);
      if (cmd_out[y]) return fresh[y] ? WaitFresh : WaitCurrent;
      cmd_out[y] = 1;
      unsent[y]  = 1;
      fresh[y]   = 0;
      return WaitCurrent;
    endfunction

    function int find(int set, longint unsigned key);
      for (int w = 0; w < Ways; w++) begin
        if (entry[set][w].valid && (entry[set][w].key == key)) return w;
      end
      return -1;
    endfunction

    function void touch(int set, int way);
      foreach (recency[set][i]) begin
        if (recency[set][i] == way) begin
          recency[set].delete(i);
          break;
        end
      end
      recency[set].push_back(way);
    endfunction

    function int victim(int set);
      for (int w = 0; w < Ways; w++) if (!entry[set][w].valid) return w;
      foreach (recency[set][i]) begin
        int w;
        w = recency[set][i];
        if ((entry[set][w].pending[0] | entry[set][w].pending[1]) == '0) return w;
      end
      return recency[set][0];
    endfunction

    // A write by another CU, or the loss of the entry, cancels the seen bit
    // a parked response would set
    function void cancel_seen(longint unsigned key, bit [1:0] halves, int writer, bit all);
      for (int p = 0; p < BufferEntries; p++) begin
        if (parked[p].valid && (parked[p].seen_key == key)) begin
          if (all) parked[p].seen_halves = '0;
          else if (parked[p].req.cu != writer) parked[p].seen_halves &= ~halves;
        end
      end
    endfunction

    function void do_park(Req r, int waits[NumCu], bit [1:0] seen_halves, longint unsigned key);
      slot = -1;
      for (int k = 0; k < SyncSlots; k++) begin
        if (!parked[r.cu*SyncSlots+k].valid) begin
          slot = r.cu * SyncSlots + k;
          break;
        end
      end
      check_model(slot >= 0, $sformatf("model: CU %0d parks more than sync_slots responses", r.cu));
      if (slot < 0) return;
      park = 1;
      parked[slot].valid = 1;
      parked[slot].ready = (r.kind == RZ_XREQ_FENCE);
      parked[slot].fence = (r.kind == RZ_XREQ_FENCE);
      parked[slot].inval = inval;
      parked[slot].waits = waits;
      parked[slot].seen_halves = seen_halves;
      parked[slot].seen_key = key;
      parked[slot].age = next_age++;
      parked[slot].data = '0;
      parked[slot].req = r;
    endfunction

    function void atomic(Req r);
      int set;
      int way;
      int x;
      longint unsigned key;
      bit [1:0] halves;
      bit hit;
      bit clean;
      bit touched;
      cu_mask_t x_mask;
      cu_mask_t read_pending;
      int waits[NumCu];
      bit acquire;
      bit releasing;
      bit wg;

      x = r.cu;
      x_mask = cu_mask_t'(1) << x;
      set = set_of(r.addr);
      key = r.addr >> 3;
      halves = r.size64 ? 2'b11 : (r.addr[2] ? 2'b10 : 2'b01);
      acquire = is_acquire(r.order);
      releasing = is_release(r.order);
      wg = (r.scope == RZ_SCOPE_WG);
      park = 0;
      inval = 0;
      evicted = 0;
      evicted_pending = 0;
      slot = -1;
      foreach (waits[y]) waits[y] = WaitNone;

      // Flag and pending CUs as the access reads the entry
      way = find(set, key);
      hit = (way >= 0);
      clean = hit;
      read_pending = '0;
      if (hit) begin
        for (int h = 0; h < 2; h++) begin
          if (halves[h]) begin
            if (((entry[set][way].writer[h] & ~x_mask) != '0) && !entry[set][way].seen[h][x])
              clean = 0;
            read_pending |= entry[set][way].pending[h];
          end
        end
      end

      // Allocation by a release that misses
      if (releasing && !hit) begin
        way = victim(set);
        if (entry[set][way].valid) begin
          cu_mask_t victims;
          evicted = 1;
          cancel_seen(entry[set][way].key, 2'b11, x, 1);
          victims = entry[set][way].pending[0] | entry[set][way].pending[1];
          evicted_pending = (victims != '0);
          for (int y = 0; y < NumCu; y++) begin
            if (victims[y]) evict_wait[y] = max_wait(evict_wait[y], order_drain(y));
          end
        end
        entry[set][way].valid = 1;
        entry[set][way].key   = key;
        for (int h = 0; h < 2; h++) begin
          entry[set][way].pending[h] = '0;
          entry[set][way].writer[h] = '1;
          entry[set][way].seen[h] = '0;
        end
      end
      touched = hit || releasing;

      // Pending and writer masks
      if (touched) begin
        for (int h = 0; h < 2; h++) begin
          if (halves[h]) begin
            if (releasing && wg) entry[set][way].pending[h] |= x_mask;
            if (r.amo == RZ_AMO_STORE) entry[set][way].writer[h] = x_mask;
            else if (r.amo != RZ_AMO_LOAD) entry[set][way].writer[h] |= x_mask;
            if (r.amo != RZ_AMO_LOAD) entry[set][way].seen[h] &= x_mask;
          end
        end
        if (releasing && wg && cmd_out[x] && !unsent[x]) fresh[x] = 1;
        if (r.amo != RZ_AMO_LOAD) cancel_seen(key, halves, x, 0);
        touch(set, way);
      end

      // Acquire
      if (acquire) begin
        inval = !clean;
        for (int y = 0; y < NumCu; y++) begin
          if (y != x) begin
            if (read_pending[y]) waits[y] = order_drain(y);
            waits[y] = max_wait(waits[y], evict_wait[y]);
          end
        end
        if (any_wait(waits)) begin
          do_park(r, waits, (touched && inval) ? halves : 2'b00, key);
        end else if (touched && inval) begin
          for (int h = 0; h < 2; h++) if (halves[h]) entry[set][way].seen[h][x] = 1;
        end
      end
    endfunction

    function void fence(Req r);
      cu_mask_t slice_pending;
      int waits[NumCu];
      park = 0;
      inval = 1;
      evicted = 0;
      evicted_pending = 0;
      slot = -1;
      slice_pending = '0;
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          if (entry[s][w].valid) slice_pending |= entry[s][w].pending[0] | entry[s][w].pending[1];
        end
      end
      for (int y = 0; y < NumCu; y++) begin
        waits[y] = WaitNone;
        if (y != r.cu) begin
          if (slice_pending[y]) waits[y] = order_drain(y);
          waits[y] = max_wait(waits[y], evict_wait[y]);
        end
      end
      if (any_wait(waits)) do_park(r, waits, 2'b00, 0);
    endfunction

    function void done(int y);
      bit need_fresh;
      park = 0;
      inval = 0;
      evicted = 0;
      evicted_pending = 0;
      check_model(cmd_out[y] && !unsent[y], $sformatf(
                  "model: drain-done from CU %0d without a sent command", y));
      cmd_out[y] = 0;
      need_fresh = 0;
      for (int p = 0; p < BufferEntries; p++) begin
        if (parked[p].valid) begin
          if (parked[p].waits[y] == WaitCurrent) parked[p].waits[y] = WaitNone;
          if (parked[p].waits[y] == WaitFresh) need_fresh = 1;
        end
      end
      if (evict_wait[y] == WaitCurrent) evict_wait[y] = WaitNone;
      if (evict_wait[y] == WaitFresh) need_fresh = 1;
      if (!fresh[y]) begin
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            entry[s][w].pending[0][y] = 0;
            entry[s][w].pending[1][y] = 0;
          end
        end
      end
      fresh[y] = 0;
      if (need_fresh) begin
        cmd_out[y] = 1;
        unsent[y]  = 1;
        for (int p = 0; p < BufferEntries; p++) begin
          if (parked[p].valid && (parked[p].waits[y] == WaitFresh))
            parked[p].waits[y] = WaitCurrent;
        end
        if (evict_wait[y] == WaitFresh) evict_wait[y] = WaitCurrent;
      end
    endfunction

    function void send(int y);
      check_model(unsent[y], $sformatf("drain command to CU %0d sent but not ordered", y));
      unsent[y] = 0;
    endfunction

    function bit eligible(int p);
      if (!parked[p].valid || !parked[p].ready) return 0;
      foreach (parked[p].waits[y]) if (parked[p].waits[y] != WaitNone) return 0;
      return 1;
    endfunction

    function void depart(int p);
      if (parked[p].seen_halves != 0) begin
        longint unsigned key;
        int set;
        int way;
        key = parked[p].seen_key;
        set = set_of(AddrW'(key << 3));
        way = find(set, key);
        check_model(way >= 0, "model: seen bit for an entry that is gone");
        if (way >= 0) begin
          for (int h = 0; h < 2; h++) begin
            if (parked[p].seen_halves[h]) entry[set][way].seen[h][parked[p].req.cu] = 1;
          end
        end
      end
      parked[p].valid = 0;
      parked[p].req   = null;
    endfunction

    function int find_parked(int cu, logic [TxnIdW-1:0] id);
      for (int p = 0; p < BufferEntries; p++) begin
        if (parked[p].valid && (parked[p].req.cu == cu) && (parked[p].req.id == id)) return p;
      end
      return -1;
    endfunction

    function bit idle();
      for (int p = 0; p < BufferEntries; p++) if (parked[p].valid) return 0;
      for (int y = 0; y < NumCu; y++) if (cmd_out[y] || (evict_wait[y] != WaitNone)) return 0;
      return 1;
    endfunction
  endclass

  // Release sequence of one 4-byte half, for the end-to-end checks
  class HalfSequence;
    bit member[NumCu];
    int release_number[NumCu];
    longint write_time[NumCu];
  endclass

  DetModel model = new();

  // Bank pipeline and L1 state
  Req t_req;
  Req d_req;
  Req normal_q[$];
  Req reserved_q[$];
  longint reserved_at[$];
  Req replay_q[$];
  longint replay_at[$];
  int handover_slot[$];
  logic [WordW-1:0] handover_data[$];
  longint handover_at[$];
  int outstanding[NumCu];
  int unsigned next_serial = 0;
  int unsigned next_id = 0;

  // Knobs
  int hold_pct = 20;
  int miss_pct = 10;
  int rsp_ready_pct = 70;
  int cmd_ready_pct = 60;
  int done_delay_min = 2;
  int done_delay_max = 20;
  bit auto_done = 1;
  bit cmd_hold[NumCu];

  // End-to-end state: wg releases per CU, what each drain covers, sequences
  int g_release[NumCu];
  int g_mark[NumCu];
  int g_covered[NumCu];
  longint g_cover_time[NumCu][int];
  HalfSequence g_sequence[longint unsigned];
  int g_relaxed[NumCu][NumCu];
  longint g_last_inval[NumCu];

  // Response presentation
  bit presenting = 0;
  int presented = -1;
  bit eligible_prev[BufferEntries];
  bit eligible_now[BufferEntries];
  bit free_prev = 0;
  bit free_now = 0;
  Req dut_parked[$];
  int deliveries = 0;
  int promotions = 0;
  int drain_commands = 0;
  int evictions = 0;

  function automatic void reset_environment();
    t_req = null;
    d_req = null;
    normal_q.delete();
    reserved_q.delete();
    reserved_at.delete();
    replay_q.delete();
    replay_at.delete();
    handover_slot.delete();
    handover_data.delete();
    handover_at.delete();
    for (int y = 0; y < NumCu; y++) begin
      outstanding[y] = 0;
      cmd_hold[y] = 0;
      g_release[y] = 0;
      g_mark[y] = 0;
      g_covered[y] = 0;
      g_cover_time[y].delete();
      g_last_inval[y] = -1;
      for (int z = 0; z < NumCu; z++) g_relaxed[y][z] = 0;
    end
    g_sequence.delete();
    dut_parked.delete();
    presenting = 0;
    presented  = -1;
    free_prev  = 0;
    foreach (eligible_prev[p]) eligible_prev[p] = 0;
    model.reset();
  endfunction

  // Requests
  function automatic Req new_req(rz_xreq_kind_e kind, int cu);
    Req r;
    r = new();
    r.serial = next_serial++;
    r.kind = kind;
    r.cu = cu;
    r.addr = '0;
    r.size64 = 0;
    r.amo = RZ_AMO_LOAD;
    r.order = RZ_ORD_RELAXED;
    r.scope = RZ_SCOPE_WG;
    r.id = TxnIdW'(next_id++);
    return r;
  endfunction

  function automatic Req atomic(int cu, logic [AddrW-1:0] addr, rz_amo_e amo, rz_order_e order,
                                rz_scope_e scope = RZ_SCOPE_WG, bit size64 = 0);
    Req r;
    r = new_req(RZ_XREQ_ATOMIC, cu);
    r.addr = addr;
    r.amo = amo;
    r.order = order;
    r.scope = scope;
    r.size64 = size64;
    return r;
  endfunction

  function automatic Req fence(int cu, rz_order_e order = RZ_ORD_ACQUIRE);
    Req r;
    r = new_req(RZ_XREQ_FENCE, cu);
    r.order = order;
    return r;
  endfunction

  function automatic void issue(Req r);
    if (r.acquire_type()) outstanding[r.cu]++;
    normal_q.push_back(r);
  endfunction

  // End-to-end bookkeeping at the point an access is performed
  function automatic void ghost_atomic(Req r);
    bit [1:0] halves;
    bit release_wg;
    halves = r.size64 ? 2'b11 : (r.addr[2] ? 2'b10 : 2'b01);
    release_wg = is_release(r.order) && (r.scope == RZ_SCOPE_WG);
    foreach (r.need[y]) begin
      r.need[y] = 0;
      r.other_writer[y] = 0;
      r.write_time[y] = -1;
    end
    for (int h = 0; h < 2; h++) begin
      longint unsigned half_key;
      HalfSequence seq;
      if (!halves[h]) continue;
      half_key = ((r.addr >> 3) << 1) | h;
      if (!g_sequence.exists(half_key)) g_sequence[half_key] = new();
      seq = g_sequence[half_key];
      for (int y = 0; y < NumCu; y++) begin
        if (!seq.member[y]) continue;
        if (is_acquire(r.order)) begin
          if (seq.release_number[y] > r.need[y]) r.need[y] = seq.release_number[y];
          if (y != r.cu) r.other_writer[y] = 1;
          if (seq.write_time[y] > r.write_time[y]) r.write_time[y] = seq.write_time[y];
        end else if ((r.amo != RZ_AMO_STORE) && (seq.release_number[y] > g_relaxed[r.cu][y])) begin
          g_relaxed[r.cu][y] = seq.release_number[y];
        end
      end
    end
    if (release_wg) g_release[r.cu]++;
    for (int h = 0; h < 2; h++) begin
      longint unsigned half_key;
      HalfSequence seq;
      if (!halves[h] || (r.amo == RZ_AMO_LOAD)) continue;
      half_key = ((r.addr >> 3) << 1) | h;
      seq = g_sequence[half_key];
      if (r.amo == RZ_AMO_STORE) begin
        for (int y = 0; y < NumCu; y++) begin
          seq.member[y] = 0;
          seq.release_number[y] = 0;
        end
      end
      seq.member[r.cu] = 1;
      if (release_wg) seq.release_number[r.cu] = g_release[r.cu];
      seq.write_time[r.cu] = cycle;
    end
  endfunction

  // A response reaches its L1
  function automatic void deliver(Req r, bit inval_flag, logic [WordW-1:0] value);
    r.delivered = 1;
    r.deliver_cycle = cycle;
    r.rsp_inval = inval_flag;
    r.old_value = value;
    deliveries++;
    if (r.acquire_type()) begin
      outstanding[r.cu]--;
      for (int y = 0; y < NumCu; y++) begin
        int need;
        if (y == r.cu) continue;
        need = r.need[y];
        check(need <= g_covered[y], $sformatf(
              "%s answered before the drain of CU %0d covering its release %0d (covered %0d)",
              r.describe(),
              y,
              need,
              g_covered[y]
              ));
        if ((r.kind == RZ_XREQ_ATOMIC) && !inval_flag && r.other_writer[y]) begin
          longint visible;
          visible = r.write_time[y];
          if ((r.need[y] > 0) && g_cover_time[y].exists(
                  r.need[y]
              ) && (g_cover_time[y][r.need[y]] > visible)) begin
            visible = g_cover_time[y][r.need[y]];
          end
          check(visible < g_last_inval[r.cu], $sformatf(
                "%s has no invalidate flag, but CU %0d wrote the value at %0d after the last invalidate at %0d",
                r.describe(),
                y,
                visible,
                g_last_inval[r.cu]
                ));
        end
      end
      if (inval_flag) g_last_inval[r.cu] = cycle;
    end
  endfunction

  // Drive the pipeline inputs for the cycle that ends at the next edge
  bit t_go;
  Req t_next;
  bit perform_now;
  bit hand_now;
  int hand_slot;
  logic [WordW-1:0] hand_data;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic Req arbitrate();
    Req r;
    foreach (reserved_q[i]) begin
      if (reserved_at[i] <= cycle) begin
        r = reserved_q[i];
        reserved_q.delete(i);
        reserved_at.delete(i);
        return r;
      end
    end
    foreach (replay_q[i]) begin
      if (replay_at[i] <= cycle) begin
        r = replay_q[i];
        replay_q.delete(i);
        replay_at.delete(i);
        return r;
      end
    end
    if (normal_q.size() > 0) return normal_q.pop_front();
    return null;
  endfunction

  function automatic void drive_inputs();
    // T stage
    t_go = (t_req != null) && !chance(hold_pct);
    t_advance = t_go;
    t_kind = RZ_XREQ_READ;
    t_cu = '0;
    t_addr = '0;
    t_size64 = 1'b0;
    t_amo = RZ_AMO_LOAD;
    t_order = RZ_ORD_RELAXED;
    t_scope = RZ_SCOPE_WG;
    if (t_req != null) begin
      t_kind = t_req.kind;
      t_cu = CuIdW'(t_req.cu);
      t_addr = t_req.addr;
      t_size64 = t_req.size64;
      t_amo = t_req.amo;
      t_order = t_req.order;
      t_scope = t_req.scope;
    end else begin
      // Idle T still shows an address, which must not matter
      t_addr = AddrW'({$urandom, $urandom});
      t_kind = RZ_XREQ_WRITE;
    end

    // D stage
    perform_now = 1'b0;
    d_id = '0;
    if (d_req != null) begin
      d_id = d_req.id;
      perform_now = (d_req.kind == RZ_XREQ_DRAIN_DONE) || !chance(miss_pct);
    end
    d_perform = perform_now;

    // Old values from A
    hand_now  = 1'b0;
    if ((handover_slot.size() > 0) && (handover_at[0] <= cycle)) begin
      hand_now  = 1'b1;
      hand_slot = handover_slot[0];
      hand_data = handover_data[0];
    end
    park_valid = hand_now;
    park_slot  = hand_now ? SlotW'(hand_slot) : SlotW'($urandom);
    park_data  = hand_now ? hand_data : {$urandom, $urandom};

    // Response port and the reserved lane, one drain command per cycle
    rsp_ready  = chance(rsp_ready_pct);
    cmd_ready  = '0;
    if (chance(cmd_ready_pct)) begin
      int candidates[$];
      for (int y = 0; y < NumCu; y++) if (cmd_valid[y] && !cmd_hold[y]) candidates.push_back(y);
      if (candidates.size() > 0) cmd_ready[candidates[$urandom_range(candidates.size()-1)]] = 1'b1;
    end
  endfunction

  function automatic void drive_idle();
    t_advance = 1'b0;
    t_kind = RZ_XREQ_READ;
    t_cu = '0;
    t_addr = '0;
    t_size64 = 1'b0;
    t_amo = RZ_AMO_LOAD;
    t_order = RZ_ORD_RELAXED;
    t_scope = RZ_SCOPE_WG;
    d_perform = 1'b0;
    d_id = '0;
    park_valid = 1'b0;
    park_slot = '0;
    park_data = '0;
    rsp_ready = 1'b0;
    cmd_ready = '0;
  endfunction

  // Compare the outputs with the model and drive the inputs of this cycle
  function automatic void cycle_before();
    bit any_eligible;
    bit started;

    // Drain commands waiting match the model
    for (int y = 0; y < NumCu; y++) begin
      check_model(cmd_valid[y] == model.unsent[y], $sformatf(
                  "drain command to CU %0d: valid %0b, model %0b", y, cmd_valid[y], model.unsent[y]
                  ));
    end

    // A response shown for the first time was the oldest one allowed to leave
    started = rsp_valid && !presenting;
    if (started) begin
      int p;
      p = model.find_parked(int'(rsp_cu), rsp.id);
      check_model(p >= 0, $sformatf("response for CU %0d id %0d that is not parked", rsp_cu, rsp.id
                  ));
      if (p >= 0) begin
        check_model(free_prev && eligible_prev[p], $sformatf(
                    "CU %0d id %0d left before it could", rsp_cu, rsp.id));
        for (int q = 0; q < BufferEntries; q++) begin
          if (eligible_prev[q] && (q != p) && model.parked[q].valid) begin
            check_model(model.parked[q].age > model.parked[p].age, $sformatf(
                        "CU %0d id %0d left ahead of the older CU %0d id %0d",
                        rsp_cu,
                        rsp.id,
                        model.parked[q].req.cu,
                        model.parked[q].req.id
                        ));
          end
        end
        presented = p;
      end
      presenting = 1;
    end else if (!rsp_valid) begin
      any_eligible = 0;
      foreach (eligible_prev[q]) any_eligible |= eligible_prev[q];
      check_model(!(free_prev && any_eligible), "a parked response could leave but was not shown");
    end
    if (presenting && (presented >= 0)) begin
      m_parked_t entry;
      entry = model.parked[presented];
      check_model(rsp.kind == (entry.fence ? RZ_XRSP_FENCE : RZ_XRSP_ATOMIC), "response kind");
      check_model(
          rsp.inval == entry.inval, $sformatf(
          "%s: parked invalidate flag %0b, model %0b", entry.req.describe(), rsp.inval, entry.inval
          ));
      check_model(rsp.data[WordW-1:0] == entry.data, "parked response data");
      check(rsp.bank == BankIdW'(BankIndex), "response bank");
      check(!rsp.err, "parked response with an error");
    end

    // What may be picked for next cycle
    for (int p = 0; p < BufferEntries; p++) begin
      eligible_now[p] = model.eligible(p) && !(presenting && (p == presented));
    end

    drive_inputs();
    free_now = !rsp_valid || rsp_ready;
  endfunction

  // Advance the model and the environment past the edge
  function automatic void cycle_after();
    bit expected_park;
    bit expected_evict;
    bit expected_evict_pending;
    bit took;

    // D stage
    expected_park  = 0;
    expected_evict = 0;
    expected_evict_pending = 0;
    if (d_req != null) begin
      if (!d_req.detector_op()) begin
        d_req.performed = 1;
        d_req.perform_cycle = cycle;
        deliver(d_req, 1'b0, '0);
      end else if (!perform_now) begin
        replay_q.push_back(d_req);
        replay_at.push_back(cycle + $urandom_range(3, 20));
      end else begin
        d_req.performed = 1;
        d_req.perform_cycle = cycle;
        if (d_req.kind == RZ_XREQ_ATOMIC) begin
          ghost_atomic(d_req);
          model.atomic(d_req);
        end else if (d_req.kind == RZ_XREQ_FENCE) begin
          foreach (d_req.need[y]) d_req.need[y] = g_relaxed[d_req.cu][y];
          model.fence(d_req);
        end else begin
          // Drain-done covers every release processed before its command left
          for (int k = g_covered[d_req.cu] + 1; k <= g_mark[d_req.cu]; k++) begin
            g_cover_time[d_req.cu][k] = cycle;
          end
          if (g_mark[d_req.cu] > g_covered[d_req.cu]) g_covered[d_req.cu] = g_mark[d_req.cu];
          model.done(d_req.cu);
        end
        expected_park  = model.park;
        expected_evict = model.evicted;
        expected_evict_pending = model.evicted_pending;
        if (d_req.kind != RZ_XREQ_DRAIN_DONE) begin
          check_model(d_park == model.park, $sformatf(
                      "%s: park %0b, model %0b", d_req.describe(), d_park, model.park));
          if (d_req.acquire_type()) begin
            check_model(d_inval == model.inval, $sformatf(
                        "%s: invalidate flag %0b, model %0b", d_req.describe(), d_inval, model.inval
                        ));
          end
          if (model.park) begin
            check_model(int'(d_slot) == model.slot, $sformatf(
                        "%s: slot %0d, model %0d", d_req.describe(), d_slot, model.slot));
          end
        end
        d_req.parked = d_park;
        if (d_park) begin
          promotions++;
          dut_parked.push_back(d_req);
          if (d_req.kind == RZ_XREQ_ATOMIC) begin
            handover_slot.push_back(int'(d_slot));
            handover_data.push_back({$urandom, $urandom});
            handover_at.push_back(cycle + 2);
          end
        end else if (d_req.kind != RZ_XREQ_DRAIN_DONE) begin
          deliver(d_req, d_req.acquire_type() ? d_inval : 1'b0, '0);
        end
      end
    end
    if (expected_evict) evictions++;
    check_model(event_promotion == expected_park, "promotion event");
    check_model(event_evict == expected_evict, "eviction event");
    check_model(event_evict_pending == expected_evict_pending, "pending eviction event");

    // Parked response leaves
    took = rsp_valid && rsp_ready;
    if (took) begin
      int found;
      found = -1;
      foreach (dut_parked[i]) begin
        if ((dut_parked[i].cu == int'(rsp_cu)) && (dut_parked[i].id == rsp.id)) found = i;
      end
      check(found >= 0, $sformatf("response for CU %0d id %0d that was never parked", rsp_cu, rsp.id
            ));
      if (found >= 0) begin
        deliver(dut_parked[found], rsp.inval, rsp.data[WordW-1:0]);
        dut_parked.delete(found);
      end
    end
    if (took && (presented >= 0)) begin
      check_model(model.eligible(presented), $sformatf(
                  "%s left with a wait set", model.parked[presented].req.describe()));
      model.depart(presented);
    end
    if (took) begin
      presenting = 0;
      presented  = -1;
    end

    // Drain commands leave and reach the L1s
    check(event_drain_cmd == ((cmd_valid & cmd_ready) != '0), "drain command event");
    for (int y = 0; y < NumCu; y++) begin
      if (cmd_valid[y] && cmd_ready[y]) begin
        drain_commands++;
        model.send(y);
        g_mark[y] = g_release[y];
        if (auto_done) begin
          reserved_q.push_back(new_req(RZ_XREQ_DRAIN_DONE, y));
          reserved_at.push_back(cycle + $urandom_range(done_delay_min, done_delay_max));
        end
      end
    end

    // Old value handed over
    if (hand_now) begin
      if (model.parked[hand_slot].valid) begin
        model.parked[hand_slot].ready = 1;
        model.parked[hand_slot].data  = hand_data;
      end
      void'(handover_slot.pop_front());
      void'(handover_data.pop_front());
      void'(handover_at.pop_front());
    end

    // Pipeline registers
    t_next = t_req;
    d_req  = t_go ? t_req : null;
    if ((t_req == null) || t_go) t_next = arbitrate();
    t_req = t_next;

    free_prev = free_now;
    eligible_prev = eligible_now;
  endfunction

  // One process runs every cycle, and tests wait for it with step()
  event cycle_done;

  initial begin
    drive_idle();
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle_before();
        #1;
        cycle_after();
        cycle++;
        if (cycle > WatchdogCycles) begin
          check(0, "watchdog");
          finish_test();
        end
      end else begin
        drive_idle();
      end
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Wait for the response of a request
  task automatic wait_delivered(Req r, int limit = 2000);
    int waited;
    waited = 0;
    while (!r.delivered && (waited < limit)) begin
      step();
      waited++;
    end
    check(r.delivered, $sformatf("%s got no response", r.describe()));
  endtask

  // Run until the pipeline and the buffer are empty
  task automatic drain_all(int limit = 20000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      step();
      waited++;
      busy = (t_req != null) || (d_req != null) || (normal_q.size() > 0) || (replay_q.size() > 0) ||
          (reserved_q.size() > 0) || (handover_slot.size() > 0) || (dut_parked.size() > 0) ||
          (compare_model && !model.idle()) || rsp_valid;
      for (int y = 0; y < NumCu; y++) busy |= (outstanding[y] != 0);
    end while (busy && (waited < limit));
    check(!busy, "traffic did not drain");
    check(cmd_valid == '0, "drain commands left after the traffic");
  endtask

  // Reset edges fall between the negative edges at which the testbench acts
  task automatic apply_reset();
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    reset_environment();
    check(!rsp_valid && (cmd_valid == '0), "outputs quiet in reset");
    rst_n = 1'b1;
  endtask

  function automatic void finish_test();
    if ((errors == 0) && (checks > 0)) begin
      $display(
          "PASS det/%s (%0d checks, %0d deliveries, %0d promotions, %0d drain commands, %0d evictions)",
          test_name, checks, deliveries, promotions, drain_commands, evictions);
    end else begin
      $display("FAIL det/%s (%0d errors, %0d checks)", test_name, errors, checks);
    end
    $finish;
  endfunction

  // Deterministic pipeline for directed tests
  task automatic quiet_knobs();
    hold_pct = 0;
    miss_pct = 0;
    rsp_ready_pct = 100;
    cmd_ready_pct = 100;
    done_delay_min = 4;
    done_delay_max = 4;
    auto_done = 1;
  endtask

  // Run until the pipeline has taken every issued request
  task automatic settle();
    int waited;
    waited = 0;
    while (((normal_q.size() > 0) || (t_req != null) || (d_req != null)) && (waited < 1000)) begin
      step();
      waited++;
    end
    run(3);
  endtask

  // Send drain-done for a CU by hand
  task automatic send_done(int cu);
    reserved_q.push_back(new_req(RZ_XREQ_DRAIN_DONE, cu));
    reserved_at.push_back(cycle);
  endtask

  `include "tb_rz_scope_detector_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if ($test$plusargs("no_model")) compare_model = 0;
    reset_environment();
    apply_reset();
    run_test(test_name);
    finish_test();
  end

endmodule
