  // Scope promotion, included in rz_tb_tests

  // Age limit at its default, high-water mark at 16 lines, so a WCB line
  // leaves only on a drain or after 1,024 cycles
  localparam bit [31:0] WcbHold = 32'h0400_0010;

  // Bytes between two words of one detector set in one bank
  localparam longint unsigned DetSetStride = 64'd16 * longint'(TbCfg.det_entries);
  localparam int DetSets = TbCfg.det_entries / NumBanks / 4;

  task automatic promo_dispatch(string test, output bit found);
    found = 1'b1;
    case (test)
      "promo_mp_wcb": test_promo_mp_wcb();
      "promo_own_acquire": test_promo_own_acquire();
      "promo_two_promoters": test_promo_two_promoters();
      "promo_evict_race": test_promo_evict_race();
      "promo_drain_mshr_full": test_promo_drain_mshr_full();
      "promo_dr4_barrier": test_promo_dr4_barrier();
      "promo_dr6_two_banks": test_promo_dr6_two_banks();
      "promo_dr18_fence": test_promo_dr18_fence();
      "promo_latency": test_promo_latency();
      "promo_acquire_latency": test_promo_acquire_latency();
      default: found = 1'b0;
    endcase
  endtask

  // Addresses
  function longint unsigned promo_region(int index);
    return ((64'h60 + longint'(index)) << 32) | ((rng64() & 64'hFF) << 20);
  endfunction

  function longint unsigned bank_line(longint unsigned base, int bank, int index);
    return base + (longint'(index) * NumBanks + longint'(bank % NumBanks)) * 64;
  endfunction

  function bit [63:0] memory_word(longint unsigned addr);
    bit [511:0] data;
    env.mem.touch(addr);
    data = env.mem.lines[line_of(addr)];
    return data[8*int'(addr&64'h38)+:64];
  endfunction

  function void promo_quiet_drivers();
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
  endfunction

  function int reads_outstanding(int bank);
    int port = (NumBanks > 1) ? bank / 2 : 0;
    int count = 0;
    for (int id = 0; id < 64; id++) if (env.mem.ports[port].rd_busy[(bank%2)*64+id]) count++;
    return count;
  endfunction

  // Accesses
  function rz_tb_txn acquire_load(int scope, longint unsigned addr);
    return make_atomic(RZ_AMO_LOAD, RZ_ORD_ACQUIRE, scope, addr, 1'b1, 0, 0);
  endfunction

  function rz_tb_txn relaxed_load(longint unsigned addr);
    return make_atomic(RZ_AMO_LOAD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, addr, 1'b1, 0, 0);
  endfunction

  function rz_tb_txn release_store(int scope, longint unsigned addr, longint unsigned value);
    return make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, scope, addr, 1'b1, value, 0);
  endfunction

  function longint latency_of(rz_tb_txn t);
    return t.rsp_cycle - t.issue_cycle;
  endfunction

  task automatic load_lines(int cu, int wf, longint unsigned lines[$]);
    foreach (lines[i]) env.wave_op(cu, wf, make_load(lines[i], '1));
    env.wave_join(cu, wf);
  endtask

  task automatic store_lines(int cu, int wf, longint unsigned lines[$]);
    foreach (lines[i]) env.wave_op(cu, wf, make_store(lines[i], '1, rng_line()));
  endtask

  task automatic expect_value(rz_tb_txn t, longint unsigned value, string what);
    if (t.rsp_err || t.word() != value)
      tb_error($sformatf("%s: %s read %0h (err %0d), expected %0h", what, t.describe(), t.word(),
                         t.rsp_err, value));
  endtask

  // A relaxed atomic load reads the L2 copy with no ordering work. While the
  // releaser's stores sit in its WCB it must return the old memory value, which
  // shows that only a drain can bring them to the acquirer.
  task automatic expect_in_wcb(int cu, int wf, longint unsigned addr, bit [63:0] old_value,
                               string what);
    rz_tb_txn t = relaxed_load(addr);
    access(cu, wf, t, 0);
    if (t.word() != old_value)
      tb_error($sformatf("%s: 0x%010h reads %016h at the L2 before the acquire, expected the old %016h (the store left the WCB early)",
                         what, addr, t.word(), old_value));
  endtask

  // Message passing with wg flags between every tried pair of CUs
  task test_promo_mp_wcb();
    int consumers[$] = '{0, 1};
    int producers[$] = '{1, 0};
    reg_write("WCB_CTRL", WcbHold);
    if (NumCu > 2) begin
      consumers.push_back(NumCu - 1);
      producers.push_back(NumCu - 2);
    end

    foreach (consumers[p]) begin
      int x = consumers[p];
      int y = producers[p];
      longint unsigned base = promo_region(1 + p);
      longint unsigned flag = bank_line(base, p, 0);
      longint unsigned lines[$];
      bit [63:0] old_value;
      bit [31:0] promotions_before;
      bit [31:0] promotions_after;
      rz_tb_txn t;
      for (int i = 0; i < 4; i++) lines.push_back(bank_line(base, i, 1 + i));
      env.mem.set_word(flag, 0, 8);
      old_value = memory_word(lines[0]);

      // X keeps stale copies, Y's new data stays in its WCB
      access(x, 0, relaxed_load(flag), 0);
      load_lines(x, 0, lines);
      store_lines(y, 0, lines);
      access(y, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);
      expect_in_wcb(x, 1, lines[0], old_value, "promo_mp_wcb");
      access(x, 0, make_load(lines[0], '1));

      // Promoted acquire, then the data. It is the only promotion, so the
      // promotion counter moves by exactly one.
      reg_read("EVT_PROMOTIONS", promotions_before);
      t = acquire_load(RZ_SCOPE_WG, flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "promo_mp_wcb");
      env.wait_cycles(4);
      reg_read("EVT_PROMOTIONS", promotions_after);
      if (promotions_after != promotions_before + 1)
        tb_error($sformatf("promo_mp_wcb: EVT_PROMOTIONS went from %0d to %0d for one promoted acquire",
                           promotions_before, promotions_after));
      $display("latency promo_mp_wcb_cu%0d_from_cu%0d %0d cycles", x, y, latency_of(t));
      load_lines(x, 0, lines);
    end
  endtask

  // An acquire of the CU's own release is not promoted. The L1 keeps its
  // lines, the releaser's WCB is not drained, and the acquire costs no more
  // than a relaxed atomic to the same bank.
  task test_promo_own_acquire();
    int x = 0;
    int z = 1;
    longint unsigned base = promo_region(8);
    longint unsigned flag = bank_line(base, 0, 0);
    longint unsigned counter = bank_line(base, 0, 1);
    longint unsigned other = bank_line(base, 0, 2);
    longint unsigned hot = bank_line(base, 1, 3);
    longint unsigned data = bank_line(base, 0, 4);
    longint unsigned data_lines[$] = '{data};
    bit [63:0] old_value;
    longint hit;
    longint miss;
    longint after;
    rz_tb_txn t;
    rz_tb_txn relaxed;
    bit [31:0] promotions_before;
    bit [31:0] promotions_after;

    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();
    reg_read("EVT_PROMOTIONS", promotions_before);
    env.mem.set_word(flag, 0, 8);
    env.mem.set_word(counter, 0, 8);
    env.mem.set_word(other, 0, 8);
    old_value = memory_word(data);

    // Warm the L2
    access(z, 0, make_load(hot, '1));
    access(z, 0, relaxed_load(flag), 0);
    access(z, 0, relaxed_load(counter), 0);
    access(z, 0, relaxed_load(other), 0);

    // L1 hit and miss latency, so a later load shows whether the L1 was
    // invalidated
    t = make_load(hot, '1);
    access(x, 0, t);
    miss = latency_of(t);
    t = make_load(hot, '1);
    access(x, 0, t);
    hit = latency_of(t);
    $display("latency promo_own_l1_miss %0d cycles, promo_own_l1_hit %0d cycles", miss, hit);
    if (hit >= miss) tb_error($sformatf("an L1 hit (%0d cycles) cannot be told from a miss (%0d)",
                                        hit, miss));

    // Own release and acquire
    store_lines(x, 0, data_lines);
    access(x, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);
    relaxed = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, other, 1'b1, 1, 0);
    access(x, 0, relaxed, 0);
    t = acquire_load(RZ_SCOPE_WG, flag);
    access(x, 0, t, 0);
    expect_value(t, 1, "own acquire");
    $display("latency promo_own_acquire %0d cycles, relaxed atomic %0d cycles", latency_of(t),
             latency_of(relaxed));
    if (latency_of(t) > latency_of(relaxed))
      tb_error($sformatf("own acquire took %0d cycles, more than the relaxed atomic's %0d",
                         latency_of(t), latency_of(relaxed)));
    t = make_load(hot, '1);
    access(x, 0, t);
    after = latency_of(t);
    if (after > hit)
      tb_error($sformatf("load after the own acquire took %0d cycles against %0d for a hit, so the L1 was invalidated",
                         after, hit));
    expect_in_wcb(z, 1, data, old_value, "own acquire");

    // A counter that only X updates. The allocating acq_rel add invalidates,
    // the second one finds X's seen bit and does not.
    t = make_atomic(RZ_AMO_ADD, RZ_ORD_ACQ_REL, RZ_SCOPE_WG, counter, 1'b1, 1, 0);
    access(x, 0, t, 0);
    t = make_load(hot, '1);
    access(x, 0, t);
    $display("latency promo_own_counter_first %0d cycles", latency_of(t));
    if (latency_of(t) <= hit)
      tb_error($sformatf("load after the allocating acq_rel add took %0d cycles, a hit, so the L1 was not invalidated",
                         latency_of(t)));
    access(x, 0, make_load(hot, '1));
    t = make_atomic(RZ_AMO_ADD, RZ_ORD_ACQ_REL, RZ_SCOPE_WG, counter, 1'b1, 1, 0);
    access(x, 0, t, 0);
    expect_value(t, 1, "second counter add");
    t = make_load(hot, '1);
    access(x, 0, t);
    $display("latency promo_own_counter_second %0d cycles", latency_of(t));
    if (latency_of(t) > hit)
      tb_error($sformatf("load after the second acq_rel add took %0d cycles against %0d for a hit, so the seen bit did not save the invalidate",
                         latency_of(t), hit));

    // No acquire of this test waited on a drain
    env.wait_cycles(4);
    reg_read("EVT_PROMOTIONS", promotions_after);
    $display("promo_own_acquire: EVT_PROMOTIONS %0d before, %0d after", promotions_before,
             promotions_after);
    if (promotions_after != promotions_before)
      tb_error($sformatf("promo_own_acquire: EVT_PROMOTIONS went from %0d to %0d", promotions_before,
                         promotions_after));
  endtask

  // Two CUs promote against one releaser at once, one with an acquire atomic
  // and one with a relaxed read and an acquire fence, twice
  task test_promo_two_promoters();
    int y = 1;
    int acquirers[$] = '{0, 2};
    longint unsigned base = promo_region(9);
    longint unsigned flag = bank_line(base, 0, 0);
    longint unsigned lines[$];
    semaphore done = new(0);
    if (NumCu > 3) acquirers.push_back(3);
    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();
    env.mem.set_word(flag, 0, 8);
    for (int i = 0; i < 3; i++) lines.push_back(bank_line(base, i, 1 + i));
    access(y, 0, relaxed_load(flag), 0);

    for (int round = 1; round <= 2; round++) begin
      bit [63:0] old_value = memory_word(lines[0]);
      foreach (acquirers[a]) load_lines(acquirers[a], 0, lines);
      store_lines(y, 0, lines);
      access(y, 0, release_store(RZ_SCOPE_WG, flag, round), 0);
      if (round == 1) expect_in_wcb(acquirers[0], 1, lines[0], old_value, "promo_two_promoters");

      foreach (acquirers[a]) begin
        fork
          automatic int cu = acquirers[a];
          automatic int index = a;
          automatic int value = round;
          begin
            rz_tb_txn t;
            if (index == 1) begin
              t = relaxed_load(flag);
              access(cu, 0, t, 0);
              expect_value(t, value, "relaxed read before the fence");
              t = make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
              access(cu, 0, t, 0);
            end else begin
              t = acquire_load(RZ_SCOPE_WG, flag);
              access(cu, 0, t, 0);
              expect_value(t, value, "promo_two_promoters");
            end
            $display("latency promo_two_promoters_round%0d_cu%0d %0d cycles", value, cu,
                     latency_of(t));
            load_lines(cu, 0, lines);
            done.put();
          end
        join_none
      end
      done.get(acquirers.size());
    end
  endtask

  // A release evicts the pending entry of an acquire's flag. Every set of the
  // slice gets one try, each with the acquire a little later.
  task test_promo_evict_race();
    int x = 0;
    int y = 1;
    int z = (NumCu > 2) ? 2 : 1;
    int tries = (DetSets < 16) ? DetSets : 16;
    longint unsigned base = promo_region(10);
    longint unsigned data_base = promo_region(11);
    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();
    $display("promo_evict_race: %0d sets per slice, words of one set %0d bytes apart", DetSets,
             DetSetStride);

    for (int k = 0; k < tries; k++) begin
      longint unsigned flag = base + longint'(k) * 64 * NumBanks;
      longint unsigned others[4];
      longint unsigned lines[$];
      longint unsigned probe_line = bank_line(data_base, 1, 2 * k + 1);
      bit [63:0] old_value = memory_word(probe_line);
      bit use_fence = k % 2;
      string kind = use_fence ? "fence" : "atomic";
      int delay = k / 2;
      int z_wave = 2 + k % 8;
      int z_before;
      semaphore done = new(0);
      rz_tb_txn t;

      lines.push_back(bank_line(data_base, 0, 2 * k));
      lines.push_back(probe_line);
      env.mem.set_word(flag, 0, 8);
      for (int j = 0; j < 4; j++) begin
        others[j] = flag + longint'(j + 1) * DetSetStride;
        env.mem.set_word(others[j], 0, 8);
      end

      // Warm the L2 without touching the detector, and give X stale data
      access(x, 0, relaxed_load(flag), 0);
      foreach (others[j]) access(x, 0, relaxed_load(others[j]), 0);
      load_lines(x, 0, lines);
      store_lines(y, 0, lines);
      access(y, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);
      expect_in_wcb(x, 1, probe_line, old_value, "promo_evict_race");
      access(x, 0, make_load(probe_line, '1));

      // Four more wg releases fill the set, and the last one evicts the flag
      z_before = env.waves[z][z_wave].responses;
      fork
        begin
          foreach (others[j]) access(z, z_wave, release_store(RZ_SCOPE_WG, others[j], 1), 0);
          done.put();
        end
        begin
          while (env.waves[z][z_wave].responses < z_before + 3) env.wait_cycles(1);
          if (delay > 0) env.wait_cycles(delay);
          if (use_fence) begin
            t = relaxed_load(flag);
            access(x, 0, t, 0);
            expect_value(t, 1, "relaxed read of the evicted flag");
            t = make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
            access(x, 0, t, 0);
          end else begin
            t = acquire_load(RZ_SCOPE_WG, flag);
            access(x, 0, t, 0);
            expect_value(t, 1, "acquire of the evicted flag");
          end
          $display("latency promo_evict_race_set%0d_delay%0d_%s %0d cycles", k, delay, kind,
                   latency_of(t));
          load_lines(x, 0, lines);
          done.put();
        end
      join
      done.get(2);
    end
  endtask

  // Promotion while the target bank's MSHRs are full of other CUs' misses.
  // The streams stop through a class member, because a forked thread works
  // on its own copy of the task's locals.
  bit stream_stop;

  task test_promo_drain_mshr_full();
    int x = 0;
    int y = 1;
    int bank = 0;
    longint unsigned base = promo_region(12);
    longint unsigned stream_base = promo_region(13);
    int streams = 0;
    int met = 0;
    semaphore done = new(0);

    reg_write("WCB_CTRL", WcbHold);
    stream_stop = 0;

    // Every CU but X streams load misses to the bank (X too with two CUs)
    for (int c = 0; c < NumCu; c++) begin
      if (c == x && NumCu > 2) continue;
      for (int w = 4; w < 8; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            int index = (cu * 8 + wf) * 65536;
            env.waves[cu][wf].max_outstanding = 8;
            while (!stream_stop) begin
              env.wave_op(cu, wf, make_load(bank_line(stream_base, bank, index), '1));
              index++;
            end
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
        streams++;
      end
    end

    // A read can finish between the check below and the acquire's
    // handshake, and then no new one may start while the acquire waits, so
    // rounds go on until four have met the case, up to twelve.
    for (int round = 0; met < 4 && round < 12; round++) begin
      longint unsigned flag = bank_line(base, bank, 8 * round);
      longint unsigned lines[$];
      int at_issue;
      int most = 0;
      int least = 64;
      longint start;
      rz_tb_txn t;
      for (int i = 0; i < 4; i++) lines.push_back(bank_line(base, bank, 8 * round + 1 + i));
      env.mem.set_word(flag, 0, 8);
      access(x, 0, relaxed_load(flag), 0);
      load_lines(x, 0, lines);
      store_lines(y, 0, lines);
      access(y, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);

      // Issue the acquire once every MSHR of the bank has a read out
      start = env.cycle;
      while (reads_outstanding(bank) < 64) begin
        if (env.cycle - start > 5000)
          env.fail_now($sformatf("bank %0d never had 64 reads outstanding (%0d)", bank,
                                 reads_outstanding(bank)));
        env.wait_cycles(1);
      end
      t = acquire_load(RZ_SCOPE_WG, flag);
      fork
        access(x, 0, t, 0);
      join_none
      while (!t.issued) env.wait_cycles(1);
      at_issue = reads_outstanding(bank);
      while (!t.done) begin
        int now = reads_outstanding(bank);
        if (now > most) most = now;
        if (now < least) least = now;
        if (env.cycle - t.issue_cycle > env.watchdog_cycles)
          env.fail_now($sformatf("promoted acquire not answered after %0d cycles with bank %0d's MSHRs full",
                                 env.watchdog_cycles, bank));
        env.wait_cycles(1);
      end
      expect_value(t, 1, "promo_drain_mshr_full");
      $display("latency promo_drain_mshr_full_round%0d %0d cycles, reads outstanding at bank %0d: %0d at issue, %0d to %0d while waiting",
               round, latency_of(t), bank, at_issue, least, most);
      if (at_issue < 64 && most < 64)
        $display("promo_drain_mshr_full round %0d: the case did not arise, bank %0d had at most %0d reads out while the acquire waited",
                 round, bank, (at_issue > most) ? at_issue : most);
      else met++;
      load_lines(x, 0, lines);
    end
    if (met < 4)
      tb_error($sformatf("bank %0d's MSHRs were full while the acquire waited in only %0d of 12 rounds, 4 needed",
                         bank, met));

    stream_stop = 1;
    done.get(streams);
  endtask

  // DR4: a three-CU wg barrier over phases with stale L1 data, then release
  // fences followed by relaxed flag writes
  task test_promo_dr4_barrier();
    int parties = (NumCu < 3) ? NumCu : 3;
    longint unsigned base = promo_region(14);
    longint unsigned counter = bank_line(base, 0, 0);
    longint unsigned lines[$];
    semaphore done = new(0);
    reg_write("WCB_CTRL", WcbHold);
    env.mem.set_word(counter, 0, 8);
    for (int i = 0; i < 2; i++) lines.push_back(bank_line(base, 1 + i, 1 + i));

    for (int phase = 0; phase < 4; phase++) begin
      for (int c = 0; c < parties; c++) begin
        fork
          automatic int cu = c;
          automatic int target = parties * (phase + 1);
          automatic int order = (phase % 2) ? RZ_ORD_ACQ_REL : RZ_ORD_RELEASE;
          begin
            load_lines(cu, 0, lines);
            foreach (lines[i])
              env.wave_op(cu, 0, make_store(lines[i] + 8 * cu, word_mask(lines[i] + 8 * cu, 8),
                                            place_word(lines[i] + 8 * cu, rng64())));
            env.wave_op(cu, 0, make_atomic(RZ_AMO_ADD, order, RZ_SCOPE_WG, counter, 1'b1, 1, 0));
            env.wave_join(cu, 0);
            spin_until(cu, 0, counter, 1'b1, target, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
            load_lines(cu, 0, lines);
            done.put();
          end
        join_none
      end
      done.get(parties);
    end

    // Release fence, then a relaxed store or add on the flag
    for (int round = 0; round < 2; round++) begin
      longint unsigned flag = bank_line(base, round, 4 + round);
      int writer = (round == 0) ? parties - 1 : 1;
      int reader = 0;
      env.mem.set_word(flag, 0, 8);
      access(reader, 0, relaxed_load(flag), 0);
      load_lines(reader, 0, lines);
      foreach (lines[i]) env.wave_op(writer, 0, make_store(lines[i], '1, rng_line()));
      access(writer, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_WG), 0);
      access(writer, 0, make_atomic(round == 0 ? RZ_AMO_STORE : RZ_AMO_ADD, RZ_ORD_RELAXED,
                                    RZ_SCOPE_WG, flag, 1'b1, 1, 0), 0);
      spin_until(reader, 0, flag, 1'b1, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
      load_lines(reader, 0, lines);
    end
  endtask

  // DR6: Y's releases at two banks with a store between them, and the second
  // command arriving a little later on each try
  task test_promo_dr6_two_banks();
    int x = 0;
    int y = 1;
    int z = 2;
    longint unsigned base = promo_region(15);
    if (NumBanks < 2 || NumCu < 3) env.fail_now("promo_dr6_two_banks needs 3 CUs and 2 banks");
    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();

    for (int k = 0; k < 12; k++) begin
      longint unsigned flag_a = bank_line(base, 0, 8 * k);
      longint unsigned flag_b = bank_line(base, 1, 8 * k + 1);
      longint unsigned first[$] = '{bank_line(base, 0, 8 * k + 2), bank_line(base, 1, 8 * k + 3)};
      longint unsigned second[$] = '{bank_line(base, 1, 8 * k + 4), bank_line(base, 0, 8 * k + 5)};
      longint unsigned all[$] = '{first[0], first[1], second[0], second[1]};
      int y_before;
      semaphore done = new(0);

      env.mem.set_word(flag_a, 0, 8);
      env.mem.set_word(flag_b, 0, 8);
      access(x, 0, relaxed_load(flag_a), 0);
      access(z, 0, relaxed_load(flag_b), 0);
      load_lines(x, 0, all);
      load_lines(z, 0, all);

      store_lines(y, 0, first);
      access(y, 0, release_store(RZ_SCOPE_WG, flag_a, 1), 0);
      y_before = env.waves[y][0].responses;
      fork
        begin
          spin_until(x, 0, flag_a, 1'b1, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
          load_lines(x, 0, first);
          done.put();
        end
        begin
          if (k > 0) env.wait_cycles(k);
          store_lines(y, 0, second);
          access(y, 0, release_store(RZ_SCOPE_WG, flag_b, 1), 0);
          done.put();
        end
        begin
          while (env.waves[y][0].responses < y_before + 3) env.wait_cycles(1);
          spin_until(z, 0, flag_b, 1'b1, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
          load_lines(z, 0, all);
          done.put();
        end
      join
      done.get(3);
    end
  endtask

  // DR18: a relaxed read of a wg flag and then an acquire fence
  task test_promo_dr18_fence();
    int x = 0;
    int y = 1;
    longint unsigned base = promo_region(16);
    reg_write("WCB_CTRL", WcbHold);

    for (int round = 0; round < 4; round++) begin
      longint unsigned flag = bank_line(base, round, 4 * round);
      longint unsigned lines[$] = '{bank_line(base, round + 1, 4 * round + 1),
                                    bank_line(base, round, 4 * round + 2)};
      bit [63:0] old_value = memory_word(lines[0]);
      int scope = (round < 2) ? RZ_SCOPE_WG : RZ_SCOPE_AGENT;
      string scope_name = (round < 2) ? "wg" : "agent";
      rz_tb_txn t;
      env.mem.set_word(flag, 0, 8);
      access(x, 0, relaxed_load(flag), 0);
      load_lines(x, 0, lines);
      store_lines(y, 0, lines);
      access(y, 0, release_store(RZ_SCOPE_WG, flag, 1), 0);
      expect_in_wcb(x, 1, lines[0], old_value, "promo_dr18_fence");
      access(x, 0, make_load(lines[0], '1));

      t = relaxed_load(flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "relaxed read of the flag");
      t = make_fence(RZ_ORD_ACQUIRE, scope);
      access(x, 0, t, 0);
      $display("latency promo_dr18_fence_%s %0d cycles", scope_name, latency_of(t));
      load_lines(x, 0, lines);
    end
  endtask

  // Promoted acquire latency against 48 cycles plus 4 per dirty line in the
  // releaser's WCB. Every atomic sample runs first, then every fence sample.
  task test_promo_latency();
    int counts[4] = '{0, 1, 8, 16};
    int sample = 0;
    longint worst[string];
    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();

    for (int fence = 0; fence < 2; fence++) begin
      for (int layout = 0; layout < 2; layout++) begin
        foreach (counts[n]) begin
          for (int rep = 0; rep < 2; rep++) begin
            if (layout == 1 && counts[n] == 0) continue;
            promo_latency_sample(fence, counts[n], layout, (rep * 3) % NumBanks, sample, worst);
            sample++;
          end
        end
      end
    end
    foreach (worst[key]) $display("latency %s %0d cycles", key, worst[key]);
  endtask

  // One release by Y and one promoted acquire by X, either an acquire atomic
  // load of the flag or a relaxed wg read of it followed by an acquire fence
  task automatic promo_latency_sample(bit fence, int dirty, int layout, int flag_bank, int sample,
                                      ref longint worst[string]);
    int x = 0;
    int y = 1;
    int z = (NumCu > 2) ? 2 : 0;
    string form = fence ? "promoted_fence" : "promoted_acquire";
    string what = fence ? "promoted acquire fence" : "promoted acquire";
    string layout_name = (layout == 0) ? "spread" : "one_bank";
    string key = $sformatf("%s_%0d_%s", form, dirty, layout_name);
    longint unsigned base = promo_region(32 + sample);
    longint unsigned flag = bank_line(base, flag_bank, 0);
    longint unsigned lines[$];
    bit [63:0] old_value;
    bit [31:0] promotions_before;
    bit [31:0] promotions_after;
    longint latency;
    int target = 48 + 4 * dirty;
    rz_tb_txn flag_store;
    rz_tb_txn t;
    for (int i = 0; i < dirty; i++)
      lines.push_back((layout == 0) ? bank_line(base, flag_bank + 1 + i, 1 + i)
                                    : bank_line(base, flag_bank, 1 + i));
    env.mem.set_word(flag, 0, 8);
    if (dirty > 0) old_value = memory_word(lines[0]);

    // Flag and lines in the L2, Y's WCB empty
    access(x, 0, relaxed_load(flag), 0);
    load_lines(x, 0, lines);
    access(y, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_AGENT), 0);
    env.wait_quiet();
    env.wait_cycles(20);
    if (fence) reg_read("EVT_PROMOTIONS", promotions_before);

    store_lines(y, 0, lines);
    flag_store = release_store(RZ_SCOPE_WG, flag, 1);
    access(y, 0, flag_store, 0);
    if (dirty > 0) expect_in_wcb(z, 1, lines[0], old_value, key);

    if (fence) begin
      // A spin loop's last read, which leaves the flag's bank the last one
      // X sent a request to
      if (env.cycle < flag_store.rsp_cycle + 40)
        env.wait_cycles(int'(flag_store.rsp_cycle + 40 - env.cycle));
      t = make_atomic(RZ_AMO_LOAD, RZ_ORD_RELAXED, RZ_SCOPE_WG, flag, 1'b1, 0, 0);
      access(x, 0, t, 0);
      expect_value(t, 1, {key, " relaxed read"});
      env.wait_cycles(10);
      t = make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG);
      access(x, 0, t, 0);
    end else begin
      env.wait_cycles(10);
      t = acquire_load(RZ_SCOPE_WG, flag);
      access(x, 0, t, 0);
      expect_value(t, 1, "promo_latency");
    end

    latency = latency_of(t);
    $display("latency %s_bank%0d %0d cycles (target %0d)", key, flag_bank, latency, target);
    if (!worst.exists(key) || latency > worst[key]) worst[key] = latency;
    if (latency > target)
      tb_error($sformatf("%s with %0d dirty lines (%s) took %0d cycles, target %0d", what, dirty,
                         key, latency, target));

    // The fence must have waited on Y's drain, and X must now see Y's lines
    if (fence) begin
      env.wait_cycles(4);
      reg_read("EVT_PROMOTIONS", promotions_after);
      if (promotions_after != promotions_before + 1)
        tb_error($sformatf("%s_bank%0d: EVT_PROMOTIONS went from %0d to %0d for one promoted fence",
                           key, flag_bank, promotions_before, promotions_after));
    end
    load_lines(x, 0, lines);
  endtask

  // Acquires that need no promotion against a relaxed atomic to the same
  // bank, one at a time and eight at once from one CU
  task test_promo_acquire_latency();
    int x = 0;
    int y = 1;
    longint unsigned base = promo_region(24);
    longint worst_relaxed = 0;
    longint worst_acquire = 0;
    reg_write("WCB_CTRL", WcbHold);
    promo_quiet_drivers();

    for (int bank = 0; bank < NumBanks; bank++) begin
      longint unsigned plain = bank_line(base, bank, 0);
      longint unsigned fresh = bank_line(base, bank, 1);
      longint unsigned own = bank_line(base, bank, 2);
      longint unsigned drained = bank_line(base, bank, 3);
      longint unsigned words[4] = '{plain, fresh, own, drained};
      rz_tb_txn relaxed;
      rz_tb_txn acquires[$];
      foreach (words[i]) begin
        env.mem.set_word(words[i], 0, 8);
        access(x, 0, relaxed_load(words[i]), 0);
      end

      // Own wg release, and another CU's wg release that a fence drained
      access(x, 0, release_store(RZ_SCOPE_WG, own, 1), 0);
      access(y, 0, release_store(RZ_SCOPE_WG, drained, 1), 0);
      access(y, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_AGENT), 0);
      access(x, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_WG), 0);
      env.wait_cycles(20);

      relaxed = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, plain, 1'b1, 1, 0);
      access(x, 0, relaxed, 0);
      acquires.push_back(acquire_load(RZ_SCOPE_WG, fresh));
      acquires.push_back(acquire_load(RZ_SCOPE_AGENT, fresh));
      acquires.push_back(acquire_load(RZ_SCOPE_WG, own));
      acquires.push_back(acquire_load(RZ_SCOPE_WG, drained));
      foreach (acquires[i]) begin
        env.wait_cycles(4);
        access(x, 0, acquires[i], 0);
      end
      $display("latency relaxed_atomic_bank%0d %0d cycles", bank, latency_of(relaxed));
      if (latency_of(relaxed) > worst_relaxed) worst_relaxed = latency_of(relaxed);
      foreach (acquires[i]) begin
        string what = (i == 0) ? "no_entry_wg" : (i == 1) ? "no_entry_agent" :
                      (i == 2) ? "own_release" : "drained_release";
        $display("latency unpromoted_acquire_%s_bank%0d %0d cycles", what, bank,
                 latency_of(acquires[i]));
        if (latency_of(acquires[i]) > worst_acquire) worst_acquire = latency_of(acquires[i]);
        if (latency_of(acquires[i]) > latency_of(relaxed))
          tb_error($sformatf("unpromoted acquire (%s) at bank %0d took %0d cycles, the relaxed atomic %0d",
                             what, bank, latency_of(acquires[i]), latency_of(relaxed)));
      end
    end
    $display("latency unpromoted_acquire %0d cycles, relaxed_atomic %0d cycles (worst over %0d banks)",
             worst_acquire, worst_relaxed, NumBanks);

    // Eight at once from eight wavefronts of one CU, with four sync slots
    for (int kind = 0; kind < 2; kind++) begin
      semaphore done = new(0);
      string kind_name = (kind == 0) ? "acquires" : "relaxed_atomics";
      longint first = -1;
      longint last = 0;
      rz_tb_txn batch[8];
      for (int i = 0; i < 8; i++) begin
        longint unsigned word = bank_line(base, i, 8 + 8 * kind + i);
        batch[i] = (kind == 0) ? acquire_load(RZ_SCOPE_WG, word)
                               : make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, word,
                                             1'b1, 1, 0);
        env.mem.set_word(word, 0, 8);
        access(x, 0, relaxed_load(word), 0);
      end
      env.wait_cycles(20);
      for (int i = 0; i < 8; i++) begin
        fork
          automatic int wf = i;
          begin
            access(x, wf, batch[wf], 0);
            done.put();
          end
        join_none
      end
      done.get(8);
      foreach (batch[i]) begin
        if (first < 0 || batch[i].issue_cycle < first) first = batch[i].issue_cycle;
        if (batch[i].rsp_cycle > last) last = batch[i].rsp_cycle;
      end
      $display("latency loaded_8_%s %0d cycles (first issue to last response)", kind_name,
               last - first);
    end
  endtask
