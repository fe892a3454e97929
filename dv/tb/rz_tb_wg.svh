  // Cross-CU wg synchronization and the event counters, included in rz_tb_tests

  // High-water mark at 16 lines and the longest age limit, so stores stay
  // in the WCB until a drain or for 65,535 cycles
  localparam bit [31:0] WcbKeep = 32'hFFFF_0010;

  task automatic wg_dispatch(string test, output bit found);
    found = 1'b1;
    case (test)
      "dr5_inval_detector": test_dr5_inval_detector();
      "wg_mp_random": test_wg_mp_random();
      "evt_counters": test_evt_counters();
      default: found = 1'b0;
    endcase
  endtask

  function bit [511:0] masked_bytes(bit [511:0] data, bit [63:0] mask);
    bit [511:0] out = '0;
    for (int b = 0; b < 64; b++) if (mask[b]) out[8*b+:8] = data[8*b+:8];
    return out;
  endfunction

  function bit [63:0] random_mask();
    bit [63:0] mask = rng64() & rng64();
    if (mask == '0) mask[rng_below(64)] = 1'b1;
    return mask;
  endfunction

  // A load whose masked bytes must equal data. The model checks the same
  // load on its own.
  task automatic expect_line(int cu, int wf, longint unsigned addr, bit [63:0] mask,
                             bit [511:0] data, string what, output bit stale);
    rz_tb_txn t = make_load(addr, '1);
    access(cu, wf, t);
    stale = masked_bytes(t.rsp_data, mask) != masked_bytes(data, mask);
    if (stale)
      tb_error($sformatf("%s: cu %0d loads 0x%010h after its acquire and misses the released bytes\n  got %h\n  exp %h (mask %h)",
                         what, cu, addr, masked_bytes(t.rsp_data, mask), masked_bytes(data, mask),
                         mask));
  endtask

  // DR5. Y stores a line and wg-releases a flag while an invalidate-all
  // runs, each round at another point of the command. After the command X
  // loads the line, which gives it a stale copy while the store is still in
  // Y's WCB, and then acquires the flag at wg scope. Only the detector entry
  // that the release left can get the acquire promoted, so X's next load
  // shows whether the command kept it.
  //
  // The banks start their walks only when every L1 has drained, so we hold
  // X's drain up. X misses on a line with a slow memory read, four relaxed
  // atomics from Y fill the miss's target list, and X's WCB holds a store to
  // that line, which the bank cannot take until the fill is back. Early
  // rounds release in that window, later ones while the walks run or after
  // them.
  task test_dr5_inval_detector();
    int x = 0;
    int y = 1;
    int delays[$] = '{0, 30, 100, 200, 400, 700, 1000, 1300, 1700, 2400};
    int useful = 0;
    int latency = env.mem.latency;
    reg_write("WCB_CTRL", WcbKeep);
    promo_quiet_drivers();

    foreach (delays[r]) begin
      longint unsigned base = promo_region(20 + r);
      longint unsigned flag = bank_line(base, r, 0);
      longint unsigned data = bank_line(base, r + 1, 1);
      longint unsigned hold = bank_line(promo_region(40 + r), 0, 2);
      bit [511:0] new_line = rng_line();
      bit [63:0] old_word;
      longint start;
      longint busy_until;
      longint release_done;
      longint cycles;
      bit in_wcb;
      bit stale;
      rz_tb_txn t;

      env.mem.set_word(flag, 0, 8);
      old_word = memory_word(data);
      access(y, 0, relaxed_load(flag), 0);

      env.mem.latency = 1500;
      env.wave_op(x, 2, make_load(hold, '1));
      env.wait_cycles(20);
      for (int w = 4; w < 8; w++)
        env.wave_op(y, w, make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, hold + 16, 1'b1,
                                      1, 0));
      env.wait_cycles(20);
      access(x, 3, make_store(hold, 64'hFF, rng_line()));

      fork
        begin
          start = env.cycle;
          maint_command(1'b1, cycles);
          busy_until = env.cycle;
        end
        begin
          env.wait_cycles(delays[r]);
          access(y, 0, make_store(data, '1, new_line));
          t = release_store(RZ_SCOPE_WG, flag, 1);
          access(y, 0, t, 0);
          release_done = t.rsp_cycle;
        end
      join
      env.wave_join(x, 2);
      for (int w = 4; w < 8; w++) env.wave_join(y, w);
      env.mem.latency = latency;

      // The word at the L2 tells whether the store is still in Y's WCB
      t = relaxed_load(data);
      access(x, 1, t, 0);
      in_wcb = t.word() == old_word;
      access(x, 0, make_load(data, '1));

      t = acquire_load(RZ_SCOPE_WG, flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "dr5_inval_detector");
      expect_line(x, 0, data, '1, new_line, $sformatf("dr5_inval_detector round %0d", r), stale);

      $display("dr5 round %0d: release answered %0d cycles into a %0d-cycle invalidate-all (%s), store %s at the acquire, acquire %0d cycles",
               r, release_done - start, cycles,
               (release_done < busy_until) ? "during" : "after", in_wcb ? "in the WCB" : "at the L2",
               latency_of(t));
      if (in_wcb && release_done < busy_until) useful++;
    end

    // A round counts only when the release was answered while BUSY was set
    // and the data was still in Y's WCB, otherwise the acquire needs no
    // promotion to read it
    $display("dr5_inval_detector: %0d of %0d rounds released during the command with the store still in the WCB",
             useful, delays.size());
    if (useful == 0)
      tb_error("dr5_inval_detector: no round released during the command with its store in the WCB");
  endtask

  // Random message passing at wg scope between CUs. Every round each
  // consumer warms its L1 with the payload lines, the producer on another CU
  // stores into them and wg-releases a flag, and the consumer acquires the
  // flag at wg scope in one of three ways and loads the payload. The model
  // checks every load, and the payload bytes are also compared with what the
  // producer stored.
  typedef struct {
    int producer;
    int producer_wf;
    int consumer;
    int consumer_wf;
    longint unsigned flag;
    bit flag64;
    longint unsigned lines[$];
    bit [63:0] masks[$];
    bit [511:0] values[$];
    int release_kind;
    int acquire_kind;
  } wg_message_t;

  int wg_stale_loads;
  int wg_messages_done;

  task automatic wg_run_message(wg_message_t m, int round);
    semaphore warm = new(0);
    string what = $sformatf("wg_mp_random round %0d cu %0d to cu %0d", round, m.producer,
                            m.consumer);
    fork
      // Consumer: stale copies, then the acquire and the payload
      begin
        rz_tb_txn t;
        bit stale;
        load_lines(m.consumer, m.consumer_wf, m.lines);
        warm.put();
        env.wait_cycles(rng_range(0, 60));
        case (m.acquire_kind)
          0: spin_until(m.consumer, m.consumer_wf, m.flag, m.flag64, 1, RZ_ORD_ACQUIRE,
                        RZ_SCOPE_WG);
          1: begin
            spin_until(m.consumer, m.consumer_wf, m.flag, m.flag64, 1, RZ_ORD_RELAXED,
                       RZ_SCOPE_WG);
            access(m.consumer, m.consumer_wf, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 0);
          end
          default: begin
            longint start = env.cycle;
            forever begin
              t = make_atomic(RZ_AMO_ADD, RZ_ORD_ACQ_REL, RZ_SCOPE_WG, m.flag, m.flag64, 0, 0);
              access(m.consumer, m.consumer_wf, t, 0);
              if (!t.rsp_err && t.word() == 1) break;
              if (env.cycle - start > env.watchdog_cycles)
                env.fail_now($sformatf("%s: flag 0x%010h never read 1", what, m.flag));
            end
          end
        endcase
        foreach (m.lines[i]) begin
          expect_line(m.consumer, m.consumer_wf, m.lines[i], m.masks[i], m.values[i], what, stale);
          if (stale) wg_stale_loads++;
        end
      end
      // Producer: payload into the WCB, then the wg release of the flag
      begin
        rz_tb_txn t;
        warm.get();
        env.wait_cycles(rng_range(0, 30));
        foreach (m.lines[i]) access(m.producer, m.producer_wf, make_store(m.lines[i], m.masks[i],
                                                                          m.values[i]));
        case (m.release_kind)
          0: t = make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, RZ_SCOPE_WG, m.flag, m.flag64, 1, 0);
          1: t = make_atomic(RZ_AMO_ADD, RZ_ORD_RELEASE, RZ_SCOPE_WG, m.flag, m.flag64, 1, 0);
          2: t = make_atomic(RZ_AMO_XCHG, RZ_ORD_RELEASE, RZ_SCOPE_WG, m.flag, m.flag64, 1, 0);
          default:
          t = make_atomic(RZ_AMO_CAS, RZ_ORD_ACQ_REL, RZ_SCOPE_WG, m.flag, m.flag64, 1, 0);
        endcase
        access(m.producer, m.producer_wf, t, 0);
      end
    join
    wg_messages_done++;
  endtask

  task test_wg_mp_random();
    int rounds = arg_int("rounds", 12);
    int age = arg_int("wcb_age", 0);
    semaphore done = new(0);
    wg_stale_loads = 0;
    wg_messages_done = 0;
    if (age == 0) age = rng_range(1024, 65535);
    reg_write("WCB_CTRL", {16'(age), 16'h0010});
    $display("wg_mp_random: %0d rounds, WCB age limit %0d cycles", rounds, age);

    for (int round = 0; round < rounds; round++) begin
      wg_message_t messages[$];
      int waves_used[NumCu];
      longint unsigned base = promo_region(40 + round);
      int line_index = 0;
      foreach (waves_used[c]) waves_used[c] = 0;

      // Each CU consumes one or two messages from producers on other CUs
      for (int c = 0; c < NumCu; c++) begin
        int count = rng_range(1, 2);
        for (int k = 0; k < count; k++) begin
          wg_message_t m;
          m.consumer = c;
          m.producer = (c + rng_range(1, NumCu - 1)) % NumCu;
          if (waves_used[c] >= MaxWaves - 2 || waves_used[m.producer] >= MaxWaves - 2) continue;
          m.consumer_wf = waves_used[c]++;
          m.producer_wf = waves_used[m.producer]++;
          m.flag64 = rng_pct(50);
          m.flag = bank_line(base, rng_below(NumBanks), line_index++) + 8 * rng_below(2) +
              (m.flag64 ? 0 : 4 * rng_below(2));
          env.mem.set_word(m.flag & ~64'h7, 0, 8);
          for (int i = rng_range(1, 4); i > 0; i--) begin
            m.lines.push_back(bank_line(base, rng_below(NumBanks), line_index++));
            m.masks.push_back(random_mask());
            m.values.push_back(rng_line());
          end
          m.release_kind = rng_below(4);
          m.acquire_kind = rng_below(3);
          messages.push_back(m);
        end
      end

      foreach (messages[i]) begin
        fork
          automatic wg_message_t m = messages[i];
          automatic int r = round;
          begin
            wg_run_message(m, r);
            done.put();
          end
        join_none
      end
      done.get(messages.size());
    end
    $display("wg_mp_random: %0d messages, %0d payload loads missed released bytes",
             wg_messages_done, wg_stale_loads);
  endtask

  // Event counters against the register table. The detector slices are
  // empty after reset, so every count below follows from the detector
  // rules and the meaning of each counter.
  typedef struct {
    bit [31:0] promotions;
    bit [31:0] drain_cmds;
    bit [31:0] evictions;
  } evt_t;

  task automatic evt_read(output evt_t value);
    env.wait_cycles(4);
    reg_read("EVT_PROMOTIONS", value.promotions);
    reg_read("EVT_DRAIN_CMDS", value.drain_cmds);
    reg_read("EVT_DET_EVICTIONS", value.evictions);
  endtask

  task automatic evt_expect(evt_t want, string what);
    evt_t got;
    evt_read(got);
    $display("evt_counters %s: promotions %0d, drain commands %0d, evictions %0d", what,
             got.promotions, got.drain_cmds, got.evictions);
    if (got != want)
      tb_error($sformatf("evt_counters %s: counters read %0d, %0d, %0d, expected %0d, %0d, %0d",
                         what, got.promotions, got.drain_cmds, got.evictions, want.promotions,
                         want.drain_cmds, want.evictions));
  endtask

  // One promoted message from Y to X with stale copies at X
  task automatic evt_promoted_message(int x, int y, longint unsigned flag, longint unsigned data,
                                      bit use_fence);
    bit [511:0] value = rng_line();
    bit stale;
    rz_tb_txn t;
    env.mem.set_word(flag, 0, 8);
    access(x, 0, make_load(data, '1));
    access(y, 0, make_store(data, '1, value));
    access(y, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);
    if (use_fence) begin
      t = relaxed_load(flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "evt_counters relaxed read");
      access(x, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 0);
    end else begin
      t = acquire_load(RZ_SCOPE_WG, flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "evt_counters acquire");
    end
    expect_line(x, 0, data, '1, value, "evt_counters", stale);
  endtask

  task test_evt_counters();
    int x = 0;
    int y = 1;
    int z = (NumCu > 2) ? 2 : 1;
    longint unsigned set_base = promo_region(60);
    longint unsigned base = promo_region(61);
    longint unsigned words[10];
    evt_t want = '{0, 0, 0};
    bit [31:0] data;
    bit slverr;

    reg_write("WCB_CTRL", WcbKeep);
    promo_quiet_drivers();
    evt_expect(want, "after reset");

    // Ten words of one detector set in bank 0. Four agent releases fill the
    // empty set, so nothing is replaced.
    foreach (words[j]) begin
      words[j] = set_base + longint'(j) * DetSetStride;
      env.mem.set_word(words[j], 0, 8);
    end
    for (int j = 0; j < 4; j++) access(z, 0, release_store(RZ_SCOPE_AGENT, words[j], 1), 0);
    evt_expect(want, "four allocations into an empty set");

    // Four wg releases replace the four entries, none of which has a
    // pending CU, so the eviction counter stays
    for (int j = 4; j < 8; j++) access(z, 0, release_store(RZ_SCOPE_WG, words[j], 1), 0);
    evt_expect(want, "four replacements of entries without pending CUs");

    // The next wg release finds every way pending on Z and evicts one. Z is
    // ordered a drain at once, which clears its pending bits everywhere in
    // the slice when it is done.
    access(z, 0, release_store(RZ_SCOPE_WG, words[8], 1), 0);
    want.drain_cmds++;
    want.evictions++;
    env.wait_cycles(200);
    evt_expect(want, "eviction of a pending entry");

    // After that drain no entry is pending, so one more allocation evicts
    // nothing that counts
    access(z, 0, release_store(RZ_SCOPE_AGENT, words[9], 1), 0);
    evt_expect(want, "replacement after the drain cleared the pending bits");

    // A promoted acquire atomic: one parked response, one drain command
    evt_promoted_message(x, y, bank_line(base, 0, 0), bank_line(base, 1, 1), 1'b0);
    want.promotions++;
    want.drain_cmds++;
    evt_expect(want, "promoted acquire");

    // A relaxed read and an acquire fence. The fence reaches every bank but
    // only the flag's bank has Y pending, so one response waits.
    evt_promoted_message(x, y, bank_line(base, 1, 2), bank_line(base, 0, 3), 1'b1);
    want.promotions++;
    want.drain_cmds++;
    evt_expect(want, "promoted acquire fence");

    // No promotion: an acquire of the CU's own wg release, and an agent
    // release with an agent acquire from another CU
    access(x, 0, release_store(RZ_SCOPE_WG, bank_line(base, 0, 4), 1), 0);
    access(x, 0, acquire_load(RZ_SCOPE_WG, bank_line(base, 0, 4)), 0);
    access(y, 0, release_store(RZ_SCOPE_AGENT, bank_line(base, 1, 5), 1), 0);
    access(x, 0, acquire_load(RZ_SCOPE_AGENT, bank_line(base, 1, 5)), 0);
    evt_expect(want, "acquires that need no drain");

    // Writes preset the counters, and a clear without PSTRB[0] is ignored
    env.apb.write(reg_offset("EVT_PROMOTIONS"), 32'hFFFF_FFFF, slverr);
    if (slverr) tb_error("write to EVT_PROMOTIONS answered PSLVERR");
    env.apb.write(reg_offset("EVT_DRAIN_CMDS"), 32'h0, slverr);
    if (slverr) tb_error("write to EVT_DRAIN_CMDS answered PSLVERR");
    env.apb.write(reg_offset("EVT_DET_EVICTIONS"), 32'h0, slverr);
    if (slverr) tb_error("write to EVT_DET_EVICTIONS answered PSLVERR");
    want = '{32'hFFFF_FFFF, 0, 0};
    reg_write("EVT_CLEAR", 32'h7, 4'hE);
    evt_expect(want, "writes to the counters and a clear without PSTRB[0]");

    // One counter at a time
    reg_write("EVT_CLEAR", reg_field("EVT_CLEAR.PROMOTIONS"));
    want.promotions = 0;
    evt_expect(want, "clear of EVT_PROMOTIONS");
    reg_read("EVT_CLEAR", data);
    if (data != 0) tb_error($sformatf("EVT_CLEAR reads %08h", data));
    reg_write("EVT_CLEAR", reg_field("EVT_CLEAR.DRAIN_CMDS"));
    want.drain_cmds = 0;
    evt_expect(want, "clear of EVT_DRAIN_CMDS");
    reg_write("EVT_CLEAR", reg_field("EVT_CLEAR.DET_EVICTIONS"));
    want.evictions = 0;
    evt_expect(want, "clear of EVT_DET_EVICTIONS");

    // Counting goes on from zero
    evt_promoted_message(x, y, bank_line(base, 0, 6), bank_line(base, 1, 7), 1'b0);
    want.promotions++;
    want.drain_cmds++;
    evt_expect(want, "promoted acquire after the clears");
    reg_write("EVT_CLEAR", 32'h7);
    want = '{0, 0, 0};
    evt_expect(want, "clear of all three");
  endtask
