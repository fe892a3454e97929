  // Miss path under load, included in rz_tb_tests

  task automatic miss_dispatch(string test, output bit found);
    found = 1'b1;
    case (test)
      "miss_stream": test_miss_stream();
      "promo_drain_normal_lane": test_promo_drain_normal_lane();
      default: found = 1'b0;
    endcase
  endtask

  // AXI side of the window, counted by sample_ports
  bit port_window;
  longint port_cycles;
  longint r_beats[NumPorts];
  longint w_beats[NumPorts];
  longint ar_count[NumPorts];

  // Every read ID on AXI must name a busy MSHR of its bank holding that line
  function void check_read_id(int port, rz_axi_ax_t ar);
    int bank = (NumBanks > 1) ? 2 * port + int'(ar.id[6]) : 0;
    int index = int'(ar.id[5:0]);
    longint unsigned line = line_of(ar.addr);
    if (!rz_tb_miss_pkg::mshr_busy[bank][index])
      tb_error($sformatf("port %0d: read of 0x%010h with ARID %0d, but MSHR %0d of bank %0d is free",
                         port, ar.addr, ar.id, index, bank));
    else if (rz_tb_miss_pkg::mshr_line[bank][index] != line)
      tb_error($sformatf("port %0d: read of 0x%010h with ARID %0d, but MSHR %0d of bank %0d holds line 0x%010h",
                         port, ar.addr, ar.id, index, bank, rz_tb_miss_pkg::mshr_line[bank][index] << 6));
  endfunction

  task automatic sample_ports();
    forever begin
      @(negedge vif.clk);
      #1;
      if (env.in_reset) continue;
      if (port_window) port_cycles++;
      foreach (r_beats[p]) begin
        rz_axi_req_t req = vif.axi_req[p];
        rz_axi_rsp_t rsp = vif.axi_rsp[p];
        if (req.ar_valid && rsp.ar_ready) begin
          check_read_id(p, req.ar);
          if (port_window) ar_count[p]++;
        end
        if (port_window && rsp.r_valid && req.r_ready) r_beats[p]++;
        if (port_window && req.w_valid && rsp.w_ready) w_beats[p]++;
      end
    end
  endtask

  function void open_window();
    rz_tb_miss_pkg::clear_window();
    rz_tb_miss_pkg::window_open = 1'b1;
    foreach (r_beats[p]) begin
      r_beats[p] = 0;
      w_beats[p] = 0;
      ar_count[p] = 0;
    end
    port_cycles = 0;
    port_window = 1'b1;
  endfunction

  function void close_window();
    rz_tb_miss_pkg::window_open = 1'b0;
    port_window = 1'b0;
  endfunction

  // MSHR bookkeeping must end clean: every entry free, as many frees as
  // allocations, and no rule broken on the way
  task automatic check_mshrs_idle(string what);
    for (int b = 0; b < NumBanks; b++) begin
      if (rz_tb_miss_pkg::mshr_count[b] != 0)
        tb_error($sformatf("%s: bank %0d still has %0d MSHRs busy with the block quiet", what, b,
                           rz_tb_miss_pkg::mshr_count[b]));
      if (rz_tb_miss_pkg::total_allocations[b] != rz_tb_miss_pkg::total_frees[b])
        tb_error($sformatf("%s: bank %0d allocated %0d MSHRs and freed %0d", what, b,
                           rz_tb_miss_pkg::total_allocations[b], rz_tb_miss_pkg::total_frees[b]));
    end
    if (rz_tb_miss_pkg::errors != 0)
      tb_error($sformatf("%s: %0d MSHR or crossbar monitor errors", what, rz_tb_miss_pkg::errors));
  endtask

  function void report_window(string what);
    longint cycles = port_cycles;
    real total_lines = 0.0;
    real total_inflight = 0.0;
    for (int p = 0; p < NumPorts; p++)
      $display("miss_stream %s port %0d: R beat in %0.1f%% of cycles, %0.3f lines/cycle read (%0d beats, %0d cycles), W beat in %0.1f%% of cycles",
               what, p, 100.0 * real'(r_beats[p]) / real'(cycles),
               real'(ar_count[p]) / real'(cycles), r_beats[p], cycles,
               100.0 * real'(w_beats[p]) / real'(cycles));
    for (int b = 0; b < NumBanks; b++) begin
      longint frees = rz_tb_miss_pkg::frees[b];
      real inflight = real'(rz_tb_miss_pkg::inflight_sum[b]) / real'(cycles);
      real rate = real'(frees) / real'(cycles);
      real lifetime = (frees > 0) ? real'(rz_tb_miss_pkg::lifetime_sum[b]) / real'(frees) : 0.0;
      real to_read = (frees > 0) ? real'(rz_tb_miss_pkg::to_read_sum[b]) / real'(frees) : 0.0;
      real memory = (frees > 0) ? real'(rz_tb_miss_pkg::memory_sum[b]) / real'(frees) : 0.0;
      real replay = (frees > 0) ? real'(rz_tb_miss_pkg::replay_sum[b]) / real'(frees) : 0.0;
      longint offers = rz_tb_miss_pkg::commits[b] + rz_tb_miss_pkg::retries[b];
      total_lines += rate;
      total_inflight += inflight;
      $display("miss_stream %s bank %0d: %0.1f MSHRs in flight (peak %0d, all 64 in %0.1f%% of cycles), lifetime %0.1f cycles (%0.1f to the read, %0.1f in memory, %0.1f replay), %0.3f lines/cycle, %0.1f%% of heads retried, a head kept waiting in %0.1f%% of cycles and at most %0d cycles in a row",
               what, b, inflight, rz_tb_miss_pkg::inflight_peak[b],
               100.0 * real'(rz_tb_miss_pkg::full_cycles[b]) / real'(cycles), lifetime, to_read,
               memory, replay, rate,
               (offers > 0) ? 100.0 * real'(rz_tb_miss_pkg::retries[b]) / real'(offers) : 0.0,
               100.0 * real'(rz_tb_miss_pkg::head_waits[b]) / real'(cycles),
               rz_tb_miss_pkg::head_wait_longest[b]);
    end
    $display("miss_stream %s total: %0.3f lines/cycle, %0.1f MSHRs in flight over %0d banks (%0d cycles)",
             what, total_lines, total_inflight, NumBanks, cycles);
  endfunction

  // Loads, and stores when asked, to lines drawn uniformly from a footprint
  // far larger than the L2, from every CU at once. The window opens once the
  // MSHRs have filled and closes when the first CU has sent its last access,
  // so every CU is still pushing while we count.
  bit miss_first_done;
  int miss_waves_left[NumCu];

  task test_miss_stream();
    int store_pct = arg_int("store_pct", 0);
    int one_bank = arg_int("one_bank", -1);
    int accesses = arg_int("accesses", 1024);
    int waves = arg_int("waves", 8);
    int warmup = arg_int("warmup", 600);
    longint footprint_lines = longint'(arg_int("footprint_mib", 16)) * 1024 * 1024 / 64;
    longint unsigned base = 64'h70 << 32;
    string what = (one_bank >= 0) ? "one_bank" : (store_pct > 0) ? "stores" : "reads";
    semaphore done = new(0);

    if (one_bank >= NumBanks) env.fail_now($sformatf("+one_bank=%0d but the build has %0d banks",
                                                     one_bank, NumBanks));
    $display("miss_stream %s: %0d accesses per CU, %0d%% stores, footprint %0d lines, latency %0d, ready %0d%%, stall %0d%%",
             what, accesses, store_pct, footprint_lines, env.mem.latency, env.mem.ar_ready_pct,
             env.mem.r_stall_pct);
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = arg_int("idle_pct", 0);
      env.cus[c].gap = 0;
    end
    fork
      sample_ports();
    join_none

    miss_first_done = 0;
    for (int c = 0; c < NumCu; c++) begin
      miss_waves_left[c] = waves;
      for (int w = 0; w < waves; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            env.waves[cu][wf].max_outstanding = arg_int("outstanding", 8);
            for (int k = wf; k < accesses; k += waves) begin
              longint line = longint'(rng64() % longint'(footprint_lines));
              longint unsigned addr;
              rz_tb_txn t;
              if (one_bank >= 0) line = (line / NumBanks) * NumBanks + one_bank;
              addr = base + longint'(line) * 64;
              if (rng_pct(store_pct))
                t = make_store(addr, rng_pct(50) ? '1 : 64'hFF << (8 * rng_below(8)), rng_line());
              else t = make_load(addr, '1);
              env.wave_op(cu, wf, t);
            end
            miss_waves_left[cu]--;
            if (miss_waves_left[cu] == 0) miss_first_done = 1;
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end

    env.wait_cycles(warmup);
    if (miss_first_done) env.fail_now($sformatf("a CU finished within the %0d warm-up cycles", warmup));
    open_window();
    while (!miss_first_done) env.wait_cycles(1);
    close_window();
    report_window(what);

    done.get(NumCu * waves);
    env.wait_quiet();
    env.wait_cycles(20);
    check_mshrs_idle(what);
    foreach (env.cus[c]) env.cus[c].idle_pct = arg_int("idle_pct", 15);
  endtask

  // A promotion whose drain must wait for a WCB line on the normal lane. Y's
  // own load of line L is out at a bank whose MSHRs are full, so L cannot
  // take the reserved lane and leaves behind that load. Rounds take turns
  // between L held in the WCB until the drain snapshots it, L leaving at
  // once (high-water mark 0), and a store to another line D of the bank
  // instead, which the drain sends on the reserved lane. The flag sits in
  // another bank where it can, so the acquire itself does not queue behind
  // the streams.
  //
  // With few streaming CUs only a handful of heads compete for each freed
  // MSHR, and Y's load wins one within a few frees, before the drain command
  // arrives. So every round holds ARREADY low once the MSHRs are full, waits
  // for the reads already out to come back, and keeps it low until the drain
  // command reaches Y. No MSHR frees in that time.
  localparam bit [31:0] WcbGiveUp = 32'h0400_0000;

  int drain_busy_least;
  int drain_busy_most;
  int owed_at_drain;

  task test_promo_drain_normal_lane();
    int x = 0;
    int y = 1;
    int bank = 0;
    int flag_bank = (NumBanks > 1) ? 1 : 0;
    int rounds = arg_int("rounds", 24);
    longint unsigned base = promo_region(40);
    longint unsigned stream_base = promo_region(41);
    bit x_streams = (NumCu - 2) < 4 && flag_bank != bank;
    string kinds[3] = '{"snapshot", "given_up", "other_line"};
    int exercised[3] = '{0, 0, 0};
    longint worst[3] = '{0, 0, 0};
    int streams = 0;
    int ready_pct = env.mem.ar_ready_pct;
    bit holding = 1'b0;
    longint frees;
    longint quiet_since;
    semaphore done = new(0);

    if (NumCu < 3) env.fail_now("promo_drain_normal_lane needs 3 CUs");
    owed_at_drain = 0;
    fork
      sample_ports();
    join_none
    promo_quiet_drivers();
    stream_stop = 0;

    // Every CU but Y streams load misses to the bank. X joins in when too
    // few CUs are left to fill the 64 MSHRs with their 32 miss entries each.
    // X streams on three wavefronts only, so its acquire finds a free miss
    // entry while the reads are held and does not wait behind its own loads.
    for (int c = 0; c < NumCu; c++) begin
      if (c == y || (c == x && !x_streams)) continue;
      for (int w = (c == x) ? 5 : 4; w < 8; w++) begin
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

    for (int round = 0; round < rounds; round++) begin
      int kind = round % 3;
      longint unsigned flag = bank_line(base, flag_bank, 16 * round);
      longint unsigned line = bank_line(base, bank, 16 * round + 1);
      longint unsigned stored = (kind == 2) ? bank_line(base, bank, 16 * round + 2) : line;
      longint unsigned word = stored + 8 * rng_below(8);
      rz_tb_txn load = make_load(line, '1);
      rz_tb_txn acquire;
      longint start;

      reg_write("WCB_CTRL", (kind == 1) ? WcbGiveUp : WcbHold);
      env.mem.set_word(flag, 0, 8);
      access(x, 0, relaxed_load(flag), 0);

      start = env.cycle;
      while (rz_tb_miss_pkg::mshr_count[bank] < 64) begin
        if (env.cycle - start > 5000)
          env.fail_now($sformatf("bank %0d never had 64 MSHRs busy (%0d)", bank,
                                 rz_tb_miss_pkg::mshr_count[bank]));
        env.wait_cycles(1);
      end

      // Reads stop here. The bank is stuck once all 64 MSHRs are busy and
      // none has freed for 100 cycles.
      env.mem.ar_ready_pct = 0;
      holding = 1'b1;
      frees = rz_tb_miss_pkg::total_frees[bank];
      quiet_since = env.cycle;
      while (rz_tb_miss_pkg::mshr_count[bank] < 64 || env.cycle - quiet_since < 100) begin
        if (rz_tb_miss_pkg::total_frees[bank] != frees) begin
          frees = rz_tb_miss_pkg::total_frees[bank];
          quiet_since = env.cycle;
        end
        if (env.cycle - start > 5000)
          env.fail_now($sformatf("bank %0d did not settle with 64 MSHRs busy and reads held (%0d)",
                                 bank, rz_tb_miss_pkg::mshr_count[bank]));
        env.wait_cycles(1);
      end
      rz_tb_miss_pkg::watch_events.delete();
      rz_tb_miss_pkg::watch_lines.delete();
      rz_tb_miss_pkg::watch_lines[line_of(line)] = 1'b1;
      rz_tb_miss_pkg::watch_lines[line_of(stored)] = 1'b1;
      rz_tb_miss_pkg::watch_cu = y;

      // Y's load goes out first and must be refused once, then the store,
      // the release and the acquire follow as fast as the contract allows
      fork
        access(y, 1, load);
      join_none
      start = env.cycle;
      while (!load_refused(line_of(line)) && !load.done) begin
        if (env.cycle - start > env.watchdog_cycles)
          env.fail_now($sformatf("round %0d: Y's load of 0x%010h never reached bank %0d", round,
                                 line, bank));
        env.wait_cycles(1);
      end
      access(y, 0, make_store(word, word_mask(word, 8), place_word(word, rng64())));
      access(y, 0, release_store(RZ_SCOPE_WG, flag, round + 1), 0);

      acquire = acquire_load(RZ_SCOPE_WG, flag);
      fork
        access(x, 0, acquire, 0);
      join_none
      while (!acquire.issued) env.wait_cycles(1);
      drain_busy_least = 64;
      drain_busy_most = 0;
      while (!acquire.done) begin
        int busy = rz_tb_miss_pkg::mshr_count[bank];
        if (busy < drain_busy_least) drain_busy_least = busy;
        if (busy > drain_busy_most) drain_busy_most = busy;
        // Reads resume at the drain command, or after 2,000 cycles without one
        if (holding && (drain_cmd_seen() || env.cycle - acquire.issue_cycle > 2000)) begin
          env.mem.ar_ready_pct = ready_pct;
          holding = 1'b0;
        end
        if (env.cycle - acquire.issue_cycle > env.watchdog_cycles)
          env.fail_now($sformatf("round %0d: promoted acquire not answered after %0d cycles",
                                 round, env.watchdog_cycles));
        env.wait_cycles(1);
      end
      env.mem.ar_ready_pct = ready_pct;
      holding = 1'b0;
      expect_value(acquire, round + 1, "promo_drain_normal_lane");
      while (!load.done) env.wait_cycles(1);
      access(x, 0, make_load(stored, '1));
      rz_tb_miss_pkg::watch_cu = -1;

      if (judge_round(round, kinds[kind], line_of(line), line_of(stored), acquire, load)) begin
        exercised[kind]++;
        if (latency_of(acquire) > worst[kind]) worst[kind] = latency_of(acquire);
      end
    end

    stream_stop = 1;
    done.get(streams);
    env.wait_quiet();
    env.wait_cycles(20);
    check_mshrs_idle("promo_drain_normal_lane");
    foreach (kinds[k])
      $display("latency promo_drain_normal_lane_%s %0d cycles (worst of %0d rounds that met the case)",
               kinds[k], worst[k], exercised[k]);
    $display("promo_drain_normal_lane: %0d of %0d rounds met the case, %0d of them with Y's load still refused at the drain",
             exercised[0] + exercised[1] + exercised[2], rounds, owed_at_drain);
    if (exercised[0] == 0 || exercised[1] == 0 || exercised[2] == 0)
      tb_error($sformatf("the case arose in %0d snapshot, %0d given-up and %0d other-line rounds, one of each needed",
                         exercised[0], exercised[1], exercised[2]));
  endtask

  function bit drain_cmd_seen();
    foreach (rz_tb_miss_pkg::watch_events[i])
      if (rz_tb_miss_pkg::watch_events[i].what == rz_tb_miss_pkg::EventDrainCmd) return 1;
    return 0;
  endfunction

  function bit load_refused(longint unsigned load_line);
    foreach (rz_tb_miss_pkg::watch_events[i]) begin
      rz_tb_miss_pkg::bank_event_t e = rz_tb_miss_pkg::watch_events[i];
      if (e.what == rz_tb_miss_pkg::EventRetry && e.kind == RZ_XREQ_READ && e.line == load_line)
        return 1;
    end
    return 0;
  endfunction

  // Checks a round against the lane rule and the promotion order, prints
  // what happened, and tells whether the round met the case
  function bit judge_round(int round, string kind, longint unsigned load_line,
                           longint unsigned stored_line, rz_tb_txn acquire, rz_tb_txn load);
    bit same_line = load_line == stored_line;
    longint drain_cmd = -1;
    longint load_commit = -1;
    longint write_offer = -1;
    longint write_commit = -1;
    longint drain_done = -1;
    int refusals = 0;
    int writes = 0;
    rz_lane_e write_lane = RZ_LANE_NORMAL;
    bit write_drain = 0;
    bit met;
    foreach (rz_tb_miss_pkg::watch_events[i]) begin
      rz_tb_miss_pkg::bank_event_t e = rz_tb_miss_pkg::watch_events[i];
      bit is_load = e.kind == RZ_XREQ_READ && e.line == load_line;
      bit is_write = e.kind == RZ_XREQ_WRITE && e.line == stored_line;
      case (e.what)
        rz_tb_miss_pkg::EventDrainCmd: if (drain_cmd < 0) drain_cmd = e.cycle;
        rz_tb_miss_pkg::EventRetry: if (is_load) refusals++;
        rz_tb_miss_pkg::EventOffer: if (is_write && write_offer < 0) write_offer = e.cycle;
        rz_tb_miss_pkg::EventCommit: begin
          if (is_load) load_commit = e.cycle;
          if (is_write) begin
            writes++;
            write_commit = e.cycle;
            write_lane = e.lane;
            write_drain = e.drain;
          end
        end
        rz_tb_miss_pkg::EventAccept:
        if (e.kind == RZ_XREQ_DRAIN_DONE && drain_done < 0 && drain_cmd >= 0) drain_done = e.cycle;
        default: ;
      endcase
    end

    $display("promo_drain_normal_lane round %0d (%s): acquire %0d cycles from %0d to %0d with %0d to %0d of 64 MSHRs busy, Y's load refused %0d times and committed at %0d, drain command at %0d, Y's write offered at %0d and committed at %0d on the %s lane with drain %0d, drain-done at %0d",
             round, kind, latency_of(acquire), acquire.issue_cycle, acquire.rsp_cycle,
             drain_busy_least, drain_busy_most, refusals, load_commit, drain_cmd, write_offer,
             write_commit, (write_lane == RZ_LANE_NORMAL) ? "normal" : "reserved", write_drain,
             drain_done);

    if (writes != 1)
      tb_error($sformatf("round %0d: %0d writes of Y's line committed at the bank, expected one", round,
                         writes));
    if (drain_cmd < 0) tb_error($sformatf("round %0d: no drain command reached Y", round));
    if (write_commit >= 0 && write_commit >= acquire.rsp_cycle)
      tb_error($sformatf("round %0d: acquire answered at %0d before Y's write committed at %0d",
                         round, acquire.rsp_cycle, write_commit));
    // Y's load was issued before the line left the WCB and had no response
    // yet, so the line must not take the reserved lane
    if (same_line && writes > 0 && write_lane != RZ_LANE_NORMAL && write_commit < load.rsp_cycle)
      tb_error($sformatf("round %0d: Y's line went on the reserved lane while its load was out", round));

    // The case needs Y's load refused at a full bank and still without its
    // response when the drain command reaches Y, with the line not yet
    // written. Rounds where the load is still refused at that point are
    // counted apart, because then the drain waits for Y's owed MSHR too.
    met = refusals > 0 && drain_busy_most == 64 && drain_cmd >= 0 && drain_cmd < load.rsp_cycle &&
        write_commit > drain_cmd;
    if (!met) begin
      $display("promo_drain_normal_lane round %0d (%s): the case did not arise", round, kind);
    end else begin
      string note = "";
      if (same_line && load_commit > drain_cmd) begin
        owed_at_drain++;
        note = ", load still refused at the drain";
      end
      $display("latency promo_drain_normal_lane_%s_round%0d %0d cycles, the write waited %0d cycles at the bank%s",
               kind, round, latency_of(acquire), write_commit - write_offer, note);
    end
    return met;
  endfunction
