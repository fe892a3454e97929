  // Handshakes and credit loops across the registered unit boundaries,
  // included in rz_tb_tests

  task automatic boundary_dispatch(string test, output bit found);
    found = 1'b1;
    case (test)
      "reset_one_bank": test_reset_one_bank();
      "promo_drain_own_loads": test_promo_drain_own_loads();
      "cu_valid_held": test_cu_valid_held();
      "wb_refetch_aw_stall": test_wb_refetch_aw_stall();
      "reset_apb_edge": test_reset_apb_edge();
      "reset_short_pulse": test_reset_short_pulse();
      default: found = 1'b0;
    endcase
  endtask

  // WCB lines leave only on a drain or a full WCB, so a slow round cannot
  // lose its promotion to the age limit
  localparam bit [31:0] WcbNoAge = 32'h0000_0010;

  // One-bank traffic
  bit bank_stream_stop;
  int bank_streams_running;

  // Loads of new lines, loads and stores of a few shared lines and relaxed
  // adds, every access to one bank, until stopped or a reset ends the epoch
  task automatic bank_stream(int cu, int wf, int bank, longint unsigned base);
    int my_epoch = env.epoch;
    int index = 65536 * (1 + cu * MaxWaves + wf);
    longint unsigned counter = bank_line(base, bank, 64 + cu);
    bank_streams_running++;
    env.waves[cu][wf].max_outstanding = 8;
    while (!bank_stream_stop && env.epoch == my_epoch) begin
      int pick = int'(rng_below(100));
      longint unsigned hot = bank_line(base, bank, int'(rng_below(16)));
      rz_tb_txn t;
      if (pick < 50) begin
        t = make_load(bank_line(base, bank, index), '1);
        index++;
      end else if (pick < 70) begin
        t = make_load(hot, '1);
      end else if (pick < 90) begin
        t = make_store(hot, 64'hFF << (8 * rng_range(2, 7)), rng_line());
      end else begin
        t = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, counter, 1'b1, 1, 0);
      end
      env.wave_op(cu, wf, t);
    end
    if (env.epoch == my_epoch) env.wave_join(cu, wf);
    bank_streams_running--;
  endtask

  function void start_bank_streams(int bank, longint unsigned base);
    bank_stream_stop = 0;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 4; w < 8; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          bank_stream(cu, wf, bank, base);
        join_none
      end
    end
  endfunction

  task automatic stop_bank_streams();
    bank_stream_stop = 1;
    while (bank_streams_running != 0) env.wait_cycles(1);
  endtask

  // Promotion rounds between X and Y in one bank. The acquire of the round
  // under way is kept in round_acquire so the test can reset while it waits.
  rz_tb_txn round_acquire[2];
  int promotion_rounds;

  task automatic promotion_round(int x, int y, int pair, int bank, longint unsigned base,
                                 int round);
    int my_epoch = env.epoch;
    longint unsigned flag = bank_line(base, bank, 16 * round);
    longint unsigned lines[$];
    rz_tb_txn t;
    for (int i = 0; i < 4; i++) lines.push_back(bank_line(base, bank, 16 * round + 1 + i));
    env.mem.set_word(flag, 0, 8);

    access(x, 0, relaxed_load(flag), 0);
    if (env.epoch != my_epoch) return;
    load_lines(x, 0, lines);
    store_lines(y, 0, lines);
    access(y, 0, release_store(RZ_SCOPE_WG, flag, round + 1), 0);
    if (env.epoch != my_epoch) return;

    t = acquire_load(RZ_SCOPE_WG, flag);
    round_acquire[pair] = t;
    access(x, 0, t, 0);
    if (env.epoch != my_epoch) return;
    expect_value(t, round + 1, "promotion round");
    $display("latency one_bank_promotion_round%0d_cu%0d_from_cu%0d %0d cycles", round, x, y,
             latency_of(t));
    load_lines(x, 0, lines);
    promotion_rounds++;
  endtask

  task automatic promotion_pair(int pair, int bank, longint unsigned base, int first_round,
                                int rounds);
    int my_epoch = env.epoch;
    int x = 2 * pair;
    int y = 2 * pair + 1;
    for (int round = first_round; round < first_round + rounds; round += 2) begin
      if (env.epoch != my_epoch) break;
      promotion_round(x, y, pair, bank, base, round + pair);
    end
  endtask

  function bit drain_command_since(longint cycle);
    foreach (rz_tb_miss_pkg::watch_events[i])
      if (rz_tb_miss_pkg::watch_events[i].what == rz_tb_miss_pkg::EventDrainCmd &&
          rz_tb_miss_pkg::watch_events[i].cycle >= cycle)
        return 1;
    return 0;
  endfunction

  // Forked threads see copies of a task's locals, so the accesses after the
  // release and the APB result live here
  rz_tb_txn first[NumCu];
  bit [31:0] wcb_value;
  bit apb_slverr;

  // Wait for the given cycle after the release of a reset asserted after
  // mark, 2 ns past its falling edge so the clock loop has driven it
  task automatic wait_after_release(longint mark, int cycles);
    while (env.in_reset || env.release_cycle <= mark || env.cycle < env.release_cycle + cycles)
      env.wait_cycles(1);
  endtask

  // Every CU streams into one bank while one or two CU pairs promote there.
  // rst_ni is asserted once a drain command has reached the releaser and the
  // promoted acquire is still waiting. After the release every CU port gets
  // one request, first driven for edge 4, and the APB port a read of
  // WCB_CTRL, whose reset value differs from the value written before. With
  // +apb_start=edge3 or edge2 the read's setup phase is sampled at that edge,
  // while the control block is still in reset, so it must end at edge 6
  // after two or three wait states with the reset value. With reset the read
  // is in its access phase when rst_ni is asserted, so it ends at E1 with no
  // wait state and returns the value written before. Then the same traffic
  // runs again.
  task test_reset_one_bank();
    int bank = NumBanks - 1;
    int pairs = (NumCu >= 4) ? 2 : 1;
    string apb_start = arg_str("apb_start", "edge3");
    longint unsigned promo_base = promo_region(70);
    longint unsigned stream_base = promo_region(71);
    longint unsigned probe_base = promo_region(72);
    int hold = rng_range(2, 8);
    int settle = rng_range(0, 600);
    rz_tb_txn trigger;
    longint unsigned atomic_old[NumCu];
    longint start;
    longint mark;
    longint apb_edge;
    semaphore done = new(0);
    semaphore apb_done = new(0);

    if (!(apb_start inside {"edge3", "edge2", "reset"}))
      env.fail_now($sformatf("+apb_start=%s is not edge3, edge2 or reset", apb_start));
    reg_write("WCB_CTRL", WcbNoAge);
    reg_write("IRQ_ENABLE", 32'h5);
    promo_quiet_drivers();
    rz_tb_miss_pkg::watch_cu = 1;
    rz_tb_miss_pkg::watch_lines.delete();
    rz_tb_miss_pkg::watch_events.delete();

    // Traffic before the reset
    start_bank_streams(bank, stream_base);
    for (int p = 0; p < pairs; p++) begin
      fork
        automatic int pair = p;
        promotion_pair(pair, bank, promo_base, 0, 1000);
      join_none
    end
    env.wait_cycles(settle);

    // Find pair 0 waiting on its drain
    start = env.cycle;
    forever begin
      trigger = round_acquire[0];
      if (trigger != null && trigger.issued && !trigger.done &&
          drain_command_since(trigger.issue_cycle))
        break;
      if (env.cycle - start > env.watchdog_cycles)
        env.fail_now($sformatf("no promotion of CU 0 was seen in flight within %0d cycles",
                               env.watchdog_cycles));
      env.wait_cycles(1);
    end
    mark = env.cycle;

    // The APB read, and the CU requests queued after the drive for edge 3 so
    // that the drivers offer them for edge 4
    env.apb.check_wait_states = (apb_start == "reset");
    fork
      begin
        if (apb_start == "edge3") wait_after_release(mark, 1);
        else if (apb_start == "edge2") wait_after_release(mark, 0);
        env.apb.xfer(1'b0, reg_offset("WCB_CTRL"), '0, 4'h0, 3'b001, wcb_value, apb_slverr);
        apb_done.put();
      end
      begin
        wait_after_release(mark, 2);
        for (int c = 0; c < NumCu; c++) begin
          fork
            automatic int cu = c;
            begin
              access(cu, MaxWaves - 1, first[cu], 0);
              done.put();
            end
          join_none
        end
      end
    join_none

    // With reset, the setup phase goes out at the next falling edge and
    // rst_ni is asserted one edge later, in the access phase
    if (apb_start == "reset") env.wait_cycles(1);
    $display("reset asserted at cycle %0d for %0d cycles, %0d promotion rounds done, acquire %s waiting since %0d and %s, %0d requests outstanding",
             env.cycle + 1, hold, promotion_rounds, trigger.describe(), trigger.issue_cycle,
             trigger.done ? "answered" : "not answered", env.busy());
    env.reset_block(hold);
    rz_tb_miss_pkg::watch_cu = -1;

    // The model and the memory have new contents after the reset, so the
    // first accesses are made now
    for (int c = 0; c < NumCu; c++) begin
      longint unsigned addr = bank_line(probe_base, bank, c);
      case (c % 3)
        0: first[c] = make_load(addr, '1);
        1: begin
          atomic_old[c] = rng64();
          env.mem.set_word(addr, atomic_old[c], 8);
          first[c] = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, addr, 1'b1, 1, 0);
        end
        default: first[c] = make_store(addr, '1, rng_line());
      endcase
      env.mem.touch(addr);
    end
    apb_done.get(1);
    done.get(NumCu);
    env.apb.check_wait_states = 1'b1;

    if (apb_start == "reset") begin
      apb_edge = env.apb.done_cycle - env.assert_cycle + 1;
      $display("APB read of WCB_CTRL (%s): %08h, PSLVERR %0d, ended at E%0d after %0d wait states",
               apb_start, wcb_value, apb_slverr, apb_edge, env.apb.last_waits);
      if (apb_slverr || wcb_value != WcbNoAge)
        tb_error($sformatf("APB read of WCB_CTRL ending at E1 gave %08h, PSLVERR %0d", wcb_value,
                           apb_slverr));
      if (apb_edge != 1)
        tb_error($sformatf("APB read in its access phase at the reset ended at E%0d, not E1",
                           apb_edge));
    end else begin
      apb_edge = env.apb.done_cycle - env.release_cycle + 1;
      $display("APB read of WCB_CTRL (%s): %08h, PSLVERR %0d, ended at edge %0d after %0d wait states",
               apb_start, wcb_value, apb_slverr, apb_edge, env.apb.last_waits);
      if (apb_slverr || wcb_value != spec_reset("WCB_CTRL"))
        tb_error($sformatf("APB read of WCB_CTRL after reset gave %08h, PSLVERR %0d", wcb_value,
                           apb_slverr));
      if (apb_edge != 6)
        tb_error($sformatf("APB read started %s ended at edge %0d, not edge 6", apb_start,
                           apb_edge));
    end
    foreach (first[c]) begin
      longint offered = first[c].offer_cycle - env.release_cycle + 1;
      longint accepted = first[c].issue_cycle - env.release_cycle + 1;
      $display("cu %0d: first request offered for edge %0d, accepted at edge %0d, answered after %0d cycles",
               c, offered, accepted, latency_of(first[c]));
      if (offered != 4)
        tb_error($sformatf("cu %0d: first request was offered for edge %0d, not edge 4", c, offered));
      if (accepted < 4) tb_error($sformatf("cu %0d accepted a request at edge %0d", c, accepted));
      if (c % 3 == 1) expect_value(first[c], atomic_old[c], "first atomic after reset");
    end
    reg_expect("IRQ_ENABLE", 32'h0, "after reset");
    reg_expect("EVT_PROMOTIONS", 32'h0, "after reset");

    // The same traffic again, with every promotion answered
    promotion_rounds = 0;
    foreach (round_acquire[p]) round_acquire[p] = null;
    reg_write("WCB_CTRL", WcbNoAge);
    start_bank_streams(bank, stream_base + 64'h1000_0000);
    for (int p = 0; p < pairs; p++) begin
      fork
        automatic int pair = p;
        begin
          promotion_pair(pair, bank, promo_base + 64'h1000_0000, 0, 8);
          done.put();
        end
      join_none
    end
    done.get(pairs);
    stop_bank_streams();
    $display("reset_one_bank: %0d promotion rounds after the reset", promotion_rounds);
  endtask

  // A promoted acquire whose releaser Y keeps its normal lane to the flag's
  // bank full of its own load misses, which the bank refuses while its MSHRs
  // are busy with the other CUs' streams. Rounds take turns between Y's
  // dirty lines all in the flag's bank, the same with one of them a line
  // that Y loads right behind its release (so its drain line must follow the
  // refused load on the normal lane), and the lines spread over the banks.
  task test_promo_drain_own_loads();
    int x = 0;
    int y = 1;
    int bank = 0;
    int rounds = arg_int("rounds", 12);
    int max_rounds = arg_int("max_rounds", 48);
    longint unsigned base = promo_region(73);
    longint unsigned stream_base = promo_region(74);
    string kinds[3] = '{"one_bank", "behind_load", "spread"};
    int exercised[3] = '{0, 0, 0};
    longint worst[3] = '{0, 0, 0};
    int streams = 0;
    semaphore done = new(0);

    fork
      sample_ports();
    join_none
    reg_write("WCB_CTRL", WcbNoAge);
    promo_quiet_drivers();
    stream_stop = 0;

    // Y streams loads, and every CU but X and Y streams loads and relaxed
    // adds to new lines, so the bank's 64 MSHRs stay full and Y's loads are
    // refused. With two CUs Y streams alone and keeps its lines on one set
    // of the bank, where its 32 misses find only 16 ways. X never streams,
    // because its acquire would wait behind its own loads.
    for (int c = 0; c < NumCu; c++) begin
      if (c == x) continue;
      for (int w = 4; w < ((c == y) ? 8 : 12); w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            int index = (cu * 16 + wf) * 65536;
            env.waves[cu][wf].max_outstanding = 8;
            while (!stream_stop) begin
              longint unsigned addr = bank_line(stream_base, bank,
                                                (NumCu > 2) ? index : 64 * index + 5);
              if (wf < 8) env.wave_op(cu, wf, make_load(addr, '1));
              else env.wave_op(cu, wf, make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT,
                                                   addr, 1'b1, 1, 0));
              index++;
            end
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
        streams++;
      end
    end

    // Whether a round meets the case depends on where the refused load falls
    // against the drain, so rounds go on past the first ones until both kinds
    // that must meet it have done so.
    for (int round = 0;
         round < rounds || ((exercised[0] == 0 || exercised[1] == 0) && round < max_rounds);
         round++) begin
      int kind = round % 3;
      longint unsigned flag = bank_line(base, bank, 16 * round);
      longint unsigned lines[$];
      longint unsigned load_line = 0;
      rz_tb_txn load;
      rz_tb_txn flag_release;
      rz_tb_txn acquire;
      bit [31:0] promotions_before;
      bit [31:0] promotions_after;
      longint start;

      for (int i = 0; i < 4; i++)
        lines.push_back(bank_line(base, (kind == 2) ? bank + i : bank, 16 * round + 1 + i));
      env.mem.set_word(flag, 0, 8);
      access(x, 0, relaxed_load(flag), 0);
      load_lines(x, 0, lines);

      // X has not touched L, so Y's load of it misses the L2
      if (kind == 1) begin
        load_line = bank_line(base, bank, 16 * round + 8);
        lines[0] = load_line;
      end

      // Start once the bank refuses Y's loads
      rz_tb_miss_pkg::watch_events.delete();
      rz_tb_miss_pkg::watch_lines.delete();
      foreach (lines[i]) rz_tb_miss_pkg::watch_lines[line_of(lines[i])] = 1'b1;
      rz_tb_miss_pkg::watch_cu = y;
      rz_tb_miss_pkg::watch_reads = 1;
      start = env.cycle;
      while (!own_load_refused(bank, env.cycle - 4)) begin
        if (env.cycle - start > 5000)
          env.fail_now($sformatf("round %0d: bank %0d refused none of Y's loads in 5000 cycles (%0d MSHRs busy)",
                                 round, bank, rz_tb_miss_pkg::mshr_count[bank]));
        env.wait_cycles(1);
      end
      rz_tb_miss_pkg::watch_events.delete();

      // Y stores the lines, 8 bytes of a new line L in the second kind.
      // There Y loads L once the release has its handshake, so the load
      // waits behind the release in the lane and is still out when the drain
      // snapshots L, which must then follow it on the normal lane.
      if (kind == 1) begin
        longint unsigned word = load_line + 8 * rng_below(8);
        env.wave_op(y, 0, make_store(word, word_mask(word, 8), place_word(word, rng64())));
        for (int i = 1; i < lines.size(); i++) env.wave_op(y, 0, make_store(lines[i], '1, rng_line()));
        flag_release = release_store(RZ_SCOPE_WG, flag, round + 1);
        load = make_load(load_line, '1);
        fork
          access(y, 0, flag_release, 0);
        join_none
        while (!flag_release.issued) env.wait_cycles(1);
        fork
          access(y, 1, load);
        join_none
        while (!flag_release.done) env.wait_cycles(1);
      end else begin
        store_lines(y, 0, lines);
        access(y, 0, release_store(RZ_SCOPE_WG, flag, round + 1), 0);
      end

      reg_read("EVT_PROMOTIONS", promotions_before);
      acquire = acquire_load(RZ_SCOPE_WG, flag);
      fork
        access(x, 0, acquire, 0);
      join_none
      while (!acquire.issued) env.wait_cycles(1);
      while (!acquire.done) begin
        if (env.cycle - acquire.issue_cycle > env.watchdog_cycles)
          env.fail_now($sformatf("round %0d: promoted acquire not answered after %0d cycles", round,
                                 env.watchdog_cycles));
        env.wait_cycles(1);
      end
      expect_value(acquire, round + 1, "promo_drain_own_loads");
      if (kind == 1) while (!load.done) env.wait_cycles(1);
      env.wait_cycles(4);
      reg_read("EVT_PROMOTIONS", promotions_after);
      if (promotions_after != promotions_before + 1)
        tb_error($sformatf("round %0d: EVT_PROMOTIONS went from %0d to %0d for one promoted acquire",
                           round, promotions_before, promotions_after));
      rz_tb_miss_pkg::watch_cu = -1;
      rz_tb_miss_pkg::watch_reads = 0;
      load_lines(x, 0, lines);

      if (judge_own_loads(round, kinds[kind], bank, lines, load_line, acquire, load)) begin
        exercised[kind]++;
        if (latency_of(acquire) > worst[kind]) worst[kind] = latency_of(acquire);
      end
    end

    stream_stop = 1;
    done.get(streams);
    env.wait_quiet();
    env.wait_cycles(20);
    check_mshrs_idle("promo_drain_own_loads");
    foreach (kinds[k])
      $display("latency promo_drain_own_loads_%s %0d cycles (worst of %0d rounds that met the case)",
               kinds[k], worst[k], exercised[k]);
    if (exercised[0] == 0 || exercised[1] == 0)
      tb_error($sformatf("the case arose in %0d one-bank and %0d behind-load rounds, one of each needed",
                         exercised[0], exercised[1]));
  endtask

  function bit own_load_refused(int bank, longint since);
    foreach (rz_tb_miss_pkg::watch_events[i]) begin
      rz_tb_miss_pkg::bank_event_t e = rz_tb_miss_pkg::watch_events[i];
      if (e.what == rz_tb_miss_pkg::EventRetry && e.kind == RZ_XREQ_READ && e.bank == bank &&
          e.lane == RZ_LANE_NORMAL && e.cycle >= since)
        return 1;
    end
    return 0;
  endfunction

  // Checks a round against the drain order and the lane rule, and tells
  // whether Y's normal lane to the bank was held by its own refused loads
  // after the drain command reached Y
  function bit judge_own_loads(int round, string kind, int bank, longint unsigned lines[$],
                               longint unsigned load_line, rz_tb_txn acquire, rz_tb_txn load);
    longint drain_cmd = -1;
    int refusals = 0;
    int reserved_writes = 0;
    int normal_writes = 0;
    longint written[longint unsigned];
    bit met;

    foreach (rz_tb_miss_pkg::watch_events[i])
      if (rz_tb_miss_pkg::watch_events[i].what == rz_tb_miss_pkg::EventDrainCmd && drain_cmd < 0)
        drain_cmd = rz_tb_miss_pkg::watch_events[i].cycle;

    foreach (rz_tb_miss_pkg::watch_events[i]) begin
      rz_tb_miss_pkg::bank_event_t e = rz_tb_miss_pkg::watch_events[i];
      bit after_drain = drain_cmd >= 0 && e.cycle >= drain_cmd && e.cycle <= acquire.rsp_cycle;
      if (e.kind == RZ_XREQ_READ && e.what == rz_tb_miss_pkg::EventRetry && e.bank == bank &&
          e.lane == RZ_LANE_NORMAL && after_drain)
        refusals++;
      if (e.kind == RZ_XREQ_WRITE && e.what == rz_tb_miss_pkg::EventCommit) begin
        if (!written.exists(e.line)) written[e.line] = e.cycle;
        if (e.lane == RZ_LANE_RESERVED) reserved_writes++;
        else normal_writes++;
        if (e.line == line_of(load_line) && load_line != 0 && e.lane == RZ_LANE_RESERVED &&
            e.cycle < load.rsp_cycle)
          tb_error($sformatf("round %0d: Y's line 0x%010h went on the reserved lane while its load was out",
                             round, load_line));
      end
    end

    $display("promo_drain_own_loads round %0d (%s): acquire %0d cycles from %0d to %0d, drain command at %0d, %0d of Y's loads refused at bank %0d after it, %0d writes on the reserved lane and %0d on the normal lane",
             round, kind, latency_of(acquire), acquire.issue_cycle, acquire.rsp_cycle, drain_cmd,
             refusals, bank, reserved_writes, normal_writes);

    if (drain_cmd < 0) tb_error($sformatf("round %0d: no drain command reached Y", round));
    foreach (lines[i]) begin
      longint unsigned line = line_of(lines[i]);
      if (!written.exists(line))
        tb_error($sformatf("round %0d: Y's dirty line 0x%010h was not written before the acquire's response",
                           round, lines[i]));
      else if (written[line] >= acquire.rsp_cycle)
        tb_error($sformatf("round %0d: acquire answered at %0d before Y's line 0x%010h was written at %0d",
                           round, acquire.rsp_cycle, lines[i], written[line]));
    end

    met = drain_cmd >= 0 && refusals > 0;
    if (load_line != 0) begin
      longint unsigned line = line_of(load_line);
      $display("promo_drain_own_loads round %0d (%s): Y's load of L issued at %0d and answered at %0d, L written at %0d",
               round, kind, load.issue_cycle, load.rsp_cycle,
               written.exists(line) ? written[line] : -1);
      met = met && drain_cmd < load.rsp_cycle;
    end
    if (!met) $display("promo_drain_own_loads round %0d (%s): the case did not arise", round, kind);
    return met;
  endfunction

  // Operands are random 64-bit values, so a word never takes a value twice
  // and the model can order every word's atomics from 16 CUs
  function longint unsigned compare_for(longint unsigned word);
    if (env.atomic_value.exists(word) && rng_pct(60)) return env.atomic_value[word];
    return rng64();
  endfunction

  // Every CU keeps cu_req_valid_i high with requests of many wavefronts
  // queued behind the one it drives, while the block drops and raises
  // cu_req_ready_o. Tags are given in turn, so a request answered twice or
  // answered without its handshake shows up as a response with a free tag.
  task test_cu_valid_held();
    int waves = arg_int("waves", 12);
    int ops = arg_int("ops", 150);
    longint unsigned base = promo_region(75);
    longint unsigned shared[$];
    semaphore done = new(0);

    for (int i = 0; i < 8; i++) shared.push_back(bank_line(base, i, i));
    foreach (shared[i]) begin
      env.mem.set_word(shared[i], 0, 8);
      env.mem.set_word(shared[i] + 8, 0, 8);
    end
    reg_write("WCB_CTRL", 32'h0400_0004);
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
      env.cus[c].rotate_tags = 1;
    end

    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < waves; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            int fresh = 65536 * (1 + cu * MaxWaves + wf);
            env.waves[cu][wf].max_outstanding = 4;
            for (int i = 0; i < ops; i++) begin
              int pick = int'(rng_below(100));
              longint unsigned word = shared[rng_below(shared.size())] + 8 * rng_below(2);
              longint unsigned hot = bank_line(base, cu + wf, 64 + cu * 4 + int'(rng_below(4)));
              rz_tb_txn t;
              if (pick < 25) begin
                t = make_load(hot, '1);
              end else if (pick < 40) begin
                t = make_load(bank_line(base, wf, fresh), '1);
                fresh++;
              end else if (pick < 60) begin
                t = make_store(hot, 64'hFF << (8 * rng_range(0, 7)), rng_line());
              end else if (pick < 80) begin
                t = make_atomic(int'(rng_below(9)), RZ_ORD_RELAXED, RZ_SCOPE_AGENT, word, 1'b1,
                                rng64(), compare_for(word));
              end else if (pick < 92) begin
                t = make_atomic(RZ_AMO_ADD, rng_pct(50) ? RZ_ORD_ACQUIRE : RZ_ORD_ACQ_REL,
                                rng_pct(50) ? RZ_SCOPE_AGENT : RZ_SCOPE_WG, word, 1'b1, rng64(),
                                0);
              end else begin
                t = make_fence(rng_pct(50) ? RZ_ORD_RELEASE : RZ_ORD_ACQUIRE,
                               rng_pct(50) ? RZ_SCOPE_AGENT : RZ_SCOPE_WG);
              end
              env.wave_op(cu, wf, t);
            end
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * waves);

    foreach (env.cus[c]) begin
      rz_tb_cu cu = env.cus[c];
      $display("cu_valid_held cu %0d: %0d requests accepted, %0d cycles with valid high and ready low, %0d accepted after ready was low, %0d accepted right behind one of another wavefront",
               c, cu.accepts, cu.stalls, cu.accepts_after_stall, cu.held_switches);
      if (cu.accepts_after_stall < 20 || cu.held_switches < 20)
        tb_error($sformatf("cu %0d: ready dropped under a held valid only %0d times and the wavefront changed under it %0d times, at least 20 of each needed",
                           c, cu.accepts_after_stall, cu.held_switches));
      cu.rotate_tags = 0;
      cu.idle_pct = arg_int("idle_pct", 15);
    end
  endtask

  // A CU stores more lines of one L2 set than it has ways and releases, so
  // the bank evicts dirty lines while AWREADY is held low and their
  // write-backs wait inside the block. The CU then empties its L1 with an
  // acquire fence and loads every line again, so a load of an evicted line
  // misses in the bank while its own write-back has not reached memory.
  // AWREADY comes back after a random time. Each load must see the CU's own
  // store, which the model checks.
  task test_wb_refetch_aw_stall();
    int rounds = arg_int("rounds", 8);
    int cu = 0;
    int ready_pct = arg_int("ready_pct", 70);
    longint unsigned base = promo_region(76) & ~64'hF_FFFF;
    longint unsigned set_stride = 64'd1 << (12 + BankBits);
    int refetched = 0;

    for (int round = 0; round < rounds; round++) begin
      int count = rng_range(20, 40);
      int stall = rng_range(100, 1500);
      longint unsigned lines[$];
      rz_tb_txn loads[$];
      longint stall_start;
      longint stall_end = -1;
      int early = 0;
      semaphore done = new(0);

      for (int i = 0; i < count; i++) lines.push_back(base + longint'(round) * 64 * NumBanks +
                                                      longint'(i) * set_stride);
      foreach (lines[i]) env.mem.touch(lines[i]);
      env.mem.aw_ready_pct = 0;
      stall_start = env.cycle;
      fork
        begin
          env.wait_cycles(stall);
          env.mem.aw_ready_pct = ready_pct;
          stall_end = env.cycle;
          done.put();
        end
        begin
          foreach (lines[i]) env.wave_op(cu, 0, make_store(lines[i], '1, rng_line()));
          access(cu, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_AGENT), 0);
          access(cu, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT), 0);
          foreach (lines[i]) begin
            rz_tb_txn t = make_load(lines[i], '1);
            loads.push_back(t);
            env.wave_op(cu, 0, t);
          end
          env.wave_join(cu, 0);
          done.put();
        end
      join
      done.get(2);

      // Loads issued in the stall that waited past it for a line that was
      // written back and read again
      foreach (loads[i]) begin
        if (loads[i].issue_cycle < stall_end && loads[i].rsp_cycle > stall_end &&
            env.mem.writes_of(lines[i]) > 0 && env.mem.reads_of(lines[i]) > 0)
          early++;
      end
      $display("wb_refetch_aw_stall round %0d: %0d lines of one set, AWREADY low for %0d cycles, %0d write-backs, %0d loads issued in the stall for lines written back",
               round, count, stall_end - stall_start, count_writes(lines), early);
      refetched += early;
      env.wait_quiet();
    end
    $display("wb_refetch_aw_stall: %0d loads met a write-back of their line held by AWREADY",
             refetched);
    if (refetched == 0)
      tb_error("no load of an evicted line was issued while its write-back was held back");
  endtask

  function int count_writes(longint unsigned lines[$]);
    int total = 0;
    foreach (lines[i]) total += env.mem.writes_of(lines[i]);
    return total;
  endfunction

  // APB transfers around a reset asserted just before a rising edge. Index 0
  // is the transfer in its access phase at the assertion, 1 the one left
  // waiting. Kept here because forked threads see copies of a task's locals.
  bit [31:0] edge_data[2];
  bit edge_slverr[2];
  int edge_waits[2];
  longint edge_setup[2];
  longint edge_done[2];

  typedef enum int {
    EdgeReadWcbCtrl,
    EdgeWriteWcbCtrl,
    EdgeReadErrAddrLo,
    EdgeWriteIrqEnable,
    EdgeReadId,
    EdgeReadUnmapped,
    EdgeWriteUnprivileged
  } edge_kind_e;

  function string edge_kind_name(edge_kind_e kind);
    case (kind)
      EdgeReadWcbCtrl: return "read of WCB_CTRL";
      EdgeWriteWcbCtrl: return "write of WCB_CTRL";
      EdgeReadErrAddrLo: return "read of ERR_ADDR_LO";
      EdgeWriteIrqEnable: return "write of IRQ_ENABLE";
      EdgeReadId: return "read of ID";
      EdgeReadUnmapped: return "read of 0x040";
      default: return "unprivileged write of WCB_CTRL";
    endcase
  endfunction

  task automatic edge_transfer(int index, edge_kind_e kind, bit [31:0] wdata);
    bit write = kind inside {EdgeWriteWcbCtrl, EdgeWriteIrqEnable, EdgeWriteUnprivileged};
    bit [2:0] prot = (kind == EdgeWriteUnprivileged) ? 3'b000 : 3'b001;
    int unsigned addr;
    case (kind)
      EdgeReadWcbCtrl, EdgeWriteWcbCtrl, EdgeWriteUnprivileged: addr = reg_offset("WCB_CTRL");
      EdgeReadErrAddrLo: addr = reg_offset("ERR_ADDR_LO");
      EdgeWriteIrqEnable: addr = reg_offset("IRQ_ENABLE");
      EdgeReadId: addr = reg_offset("ID");
      default: addr = 12'h040;
    endcase
    edge_setup[index] = env.cycle + 1;
    env.apb.xfer(write, addr, wdata, 4'hF, prot, edge_data[index], edge_slverr[index]);
    edge_waits[index] = env.apb.last_waits;
    edge_done[index] = env.apb.done_cycle;
  endtask

  // Expected PRDATA (reads only) and PSLVERR
  function bit edge_expect(edge_kind_e kind, bit [31:0] data, bit slverr, bit [31:0] wcb_ctrl,
                           bit [31:0] err_addr_lo);
    case (kind)
      EdgeReadWcbCtrl: return !slverr && data == wcb_ctrl;
      EdgeReadErrAddrLo: return !slverr && data == err_addr_lo;
      EdgeReadId: return !slverr && data == rz_tb_reg_reset("ID");
      EdgeReadUnmapped: return slverr && data == 32'h0;
      EdgeWriteUnprivileged: return slverr;
      default: return !slverr;
    endcase
  endfunction

  // Every register with a reset value in the header reads that value, except
  // one register named in written, which reads written_value
  task automatic expect_header_resets(string what, string written = "",
                                      bit [31:0] written_value = '0, string written_what = "");
    for (int i = 0; i < rz_tb_reg_count(); i++) begin
      string name = rz_tb_reg_name(i);
      if (!rz_tb_reg_has_reset(name)) continue;
      if (name == written) reg_expect(name, written_value, written_what);
      else reg_expect(name, rz_tb_reg_reset(name), what);
    end
  endtask

  // One round: registers set away from their reset values and irq_o high,
  // then transfer 0 ends at E1 or E2 while rst_ni falls lead_ps before E1,
  // and transfer 1 has its setup phase sampled at release edge second_start
  // or as soon after transfer 0 as the master can.
  task automatic edge_round(int round, edge_kind_e first, int lead_ps, int access_edge,
                            edge_kind_e second, int second_start, int hold);
    bit [31:0] wcb_reset = rz_tb_reg_reset("WCB_CTRL");
    bit [31:0] wcb_before = 32'(rng64()) & WcbCtrlMask;
    bit [31:0] wcb_after = 32'(rng64()) & WcbCtrlMask;
    bit [31:0] first_wdata = 32'(rng64());
    longint unsigned err_addr = (fresh_line(round) & ~64'h3F) + 4;
    longint first_edge;
    longint second_setup;
    longint second_edge;
    rz_tb_txn t;
    semaphore apb_done = new(0);

    if (wcb_before == wcb_reset) wcb_before ^= 32'h1;
    if (wcb_after == wcb_reset) wcb_after ^= 32'h2;

    // Values to lose
    reg_write("WCB_CTRL", wcb_before);
    reg_expect("WCB_CTRL", wcb_before, $sformatf("round %0d, before the reset", round));
    reg_write("IRQ_ENABLE", 32'h4);
    t = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, err_addr, 1'b1, 1, 0);
    access(0, 0, t, 1);
    env.wait_cycles(10);
    reg_expect("ERR_ADDR_LO", 32'(err_addr), $sformatf("round %0d, before the reset", round));
    irq_expect(1'b1, $sformatf("round %0d, before the reset", round));

    // Transfer 0, the reset, and transfer 1
    env.wait_cycles(1);
    env.apb.check_wait_states = 1'b0;
    fork
      begin
        longint start;
        edge_transfer(0, first, first_wdata);
        #2;
        start = env.assert_cycle + hold + second_start - 2;
        while (env.cycle < start) env.wait_cycles(1);
        edge_transfer(1, second, wcb_after);
        apb_done.put();
      end
    join_none
    if (access_edge == 1) env.wait_cycles(1);
    env.reset_lead_ps = lead_ps;
    env.reset_block(hold);
    env.reset_lead_ps = 0;
    apb_done.get();
    env.apb.check_wait_states = 1'b1;

    first_edge = edge_done[0] - env.assert_cycle + 1;
    second_setup = edge_setup[1] - env.release_cycle + 1;
    second_edge = edge_done[1] - env.release_cycle + 1;
    $display("round %0d: rst_ni %0d ps before E1 for %0d cycles. %s ended at E%0d after %0d wait states (%08h, PSLVERR %0d). %s with its setup phase at edge %0d (E%0d) ended at edge %0d after %0d wait states (%08h, PSLVERR %0d)",
             round, lead_ps, hold, edge_kind_name(first), first_edge, edge_waits[0],
             edge_data[0], edge_slverr[0], edge_kind_name(second), second_setup,
             edge_setup[1] - env.assert_cycle + 1, second_edge, edge_waits[1], edge_data[1],
             edge_slverr[1]);

    // Transfer 0 completes against the registers as they were
    if (first_edge != access_edge || edge_waits[0] != 0)
      tb_error($sformatf("round %0d: %s with its access phase ending at E%0d ended at E%0d after %0d wait states",
                         round, edge_kind_name(first), access_edge, first_edge, edge_waits[0]));
    if (!edge_expect(first, edge_data[0], edge_slverr[0], wcb_before, 32'(err_addr)))
      tb_error($sformatf("round %0d: %s ending at E%0d gave %08h, PSLVERR %0d, against the registers before the reset",
                         round, edge_kind_name(first), access_edge, edge_data[0],
                         edge_slverr[0]));

    // Transfer 1 waits for release edge 6 and sees the reset values
    if (second_edge != 6)
      tb_error($sformatf("round %0d: %s with its setup phase at edge %0d ended at edge %0d, not edge 6",
                         round, edge_kind_name(second), second_setup, second_edge));
    if (!edge_expect(second, edge_data[1], edge_slverr[1], wcb_reset,
                     rz_tb_reg_reset("ERR_ADDR_LO")))
      tb_error($sformatf("round %0d: %s after the reset gave %08h, PSLVERR %0d", round,
                         edge_kind_name(second), edge_data[1], edge_slverr[1]));

    // Reset values from the header
    expect_header_resets($sformatf("round %0d, after the reset", round),
                         (second == EdgeWriteWcbCtrl) ? "WCB_CTRL" : "", wcb_after,
                         $sformatf("round %0d, written at edge 6", round));
    if (vif.irq !== 1'b0) tb_error($sformatf("round %0d: irq_o high after the reset", round));
  endtask

  // rst_ni falls 20 ps to 4 ns before the rising edge that ends an APB
  // access phase, with a read or a write in that phase and another transfer
  // behind it. rz_tb_top checks that the APB response changes only at rising
  // edges and that irq_o, high before each reset, stays low after it.
  task test_reset_apb_edge();
    edge_kind_e seconds[4] = '{EdgeReadWcbCtrl, EdgeWriteWcbCtrl, EdgeReadErrAddrLo,
                               EdgeReadUnmapped};
    int holds[5] = '{1, 2, 3, 5, 8};
    int round = 0;

    promo_quiet_drivers();
    env.apb.sample_at_edge = 1'b1;

    // Every kind at 20 and 200 ps before E1
    for (int kind = 0; kind <= int'(EdgeWriteUnprivileged); kind++) begin
      for (int wide = 0; wide < 2; wide++) begin
        edge_round(round, edge_kind_e'(kind), wide ? 200 : 20, 1, seconds[round % 4], round % 6,
                   holds[round % 5]);
        round++;
      end
    end

    // A read and a write ending at E2, and two wider leads
    for (int i = 0; i < 4; i++) begin
      edge_round(round, (i < 2) ? EdgeReadWcbCtrl : EdgeWriteWcbCtrl, (i % 2) ? 200 : 20, 2,
                 seconds[round % 4], round % 6, holds[round % 5]);
      round++;
    end
    edge_round(round, EdgeReadErrAddrLo, 1000, 1, seconds[round % 4], round % 6, holds[round % 5]);
    round++;
    edge_round(round, EdgeWriteIrqEnable, 4000, 1, seconds[round % 4], round % 6,
               holds[round % 5]);
    env.apb.sample_at_edge = 1'b0;
  endtask

  // An rst_ni pulse that falls and rises between two rising edges, while a
  // maintenance command runs. It resets the units, so it must also reset the
  // control block, or BUSY would wait for ever on banks that forgot the
  // command.
  task test_reset_short_pulse();
    int pulses_ns[4] = '{1, 3, 6, 7};
    bit [31:0] value;

    promo_quiet_drivers();

    foreach (pulses_ns[round]) begin
      bit [31:0] wcb = 32'(rng64()) & WcbCtrlMask;
      if (wcb == rz_tb_reg_reset("WCB_CTRL")) wcb ^= 32'h1;
      reg_write("WCB_CTRL", wcb);
      reg_write("IRQ_ENABLE", 32'h7);
      reg_write("MAINT_CMD", 32'h1);
      env.wait_cycles(20);
      reg_read("MAINT_CMD", value);
      if (value[8] !== 1'b1)
        env.fail_now($sformatf("round %0d: case not run, MAINT_CMD reads %08h before the pulse",
                               round, value));

      // Low for pulses_ns between the rising edges, which are 10 ns apart
      @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b0;
      #(pulses_ns[round]);
      vif.rst_n = 1'b1;
      env.wait_cycles(12);

      expect_header_resets($sformatf("round %0d, after a %0d ns pulse", round, pulses_ns[round]));
      if (vif.irq !== 1'b0) tb_error($sformatf("round %0d: irq_o high after the pulse", round));
      $display("reset_short_pulse round %0d: registers read after a %0d ns pulse", round,
               pulses_ns[round]);
    end
  endtask
