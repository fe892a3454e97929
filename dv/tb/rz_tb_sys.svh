// System tests: mixed atomic words, random L2-hit throughput, partial-line reads

  // Mixed words
  //
  // Bytes 0 to 15 of a few lines take 4- and 8-byte atomics on overlapping
  // words and plain stores and loads on the same bytes. The model orders every
  // atomic on an 8-byte block together with the plain stores to it.
  task automatic mixed_wave(int cu, int wf, longint unsigned lines[$], int ops, int my_epoch);
    env.waves[cu][wf].max_outstanding = 6;
    for (int i = 0; i < ops && env.epoch == my_epoch; i++) begin
      longint unsigned base = lines[rng_below(lines.size())] << 6;
      int pick = int'(rng_below(100));
      rz_tb_txn t;

      if (rng_pct(40)) #(rng_range(1, 6) * ClkPeriod);
      if (pick < 45) begin
        bit size64 = rng_pct(50);
        longint unsigned addr = base + (size64 ? 8 * rng_below(2) : 4 * rng_below(4));
        int amo = int'(rng_below(9));
        int order = rng_pct(75) ? int'(RZ_ORD_RELAXED) : rng_range(1, 3);
        int scope = rng_pct(5) ? int'(RZ_SCOPE_SYSTEM) : int'(RZ_SCOPE_AGENT);
        longint unsigned operand = rng_pct(50) ? rng_below(4) : rng64();
        longint unsigned compare = rng_below(3);
        if (env.atomic_value.exists(addr) && rng_pct(60)) compare = env.atomic_value[addr];
        if (!size64) begin
          operand &= 64'hFFFF_FFFF;
          compare &= 64'hFFFF_FFFF;
        end
        t = make_atomic(amo, order, scope, addr, size64, operand, compare);
      end else if (pick < 70) begin
        bit [63:0] mask;
        case (rng_below(4))
          0: mask = word_mask(base + 4 * rng_below(4), 4);
          1: mask = word_mask(base + 8 * rng_below(2), 8);
          2: mask = 64'hFFFF;
          default: mask = rng64() & 64'hFFFF;
        endcase
        t = make_store(base, mask, rng_pct(10) ? rng_line() & {64{8'h03}} : rng_line());
      end else if (pick < 88) begin
        t = make_load(base, rng_pct(70) ? 64'hFFFF : '1);
      end else if (pick < 95) begin
        t = make_fence(rng_range(1, 3), RZ_SCOPE_AGENT);
      end else begin
        env.wave_join(cu, wf);
        continue;
      end
      env.wave_op(cu, wf, t);
    end
    if (env.epoch == my_epoch) env.wave_join(cu, wf);
  endtask

  task test_sys_mixed_words();
    longint unsigned lines[$];
    longint unsigned base = fresh_line(19) & ~64'hFFF;
    int ops = arg_int("ops", 150);
    int waves = arg_int("waves", 4);
    semaphore done = new(0);

    for (int i = 0; i < arg_int("lines", 3); i++) lines.push_back((base >> 6) + longint'(i) * 5);
    foreach (lines[i]) env.mem.touch(lines[i] << 6);
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < waves; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            mixed_wave(cu, wf, lines, ops, env.epoch);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * waves);
  endtask

  // Random L2 hits
  //
  // The lines and the count of accesses sent per CU are class members, and
  // the wavefronts are forked from one level, because a forked wavefront
  // updated a copy of a local variable and nested forks never started.
  // Every CU draws distinct lines at random from a footprint that is half the
  // L2, after an acquire fence has emptied its L1, so every access misses the
  // L1 and hits the L2. Distinct lines per CU keep the L1 from ever hitting.
  int hits_sent[NumCu];
  int hits_picks[NumCu][$];

  task automatic random_hits(longint unsigned base, int lines, int accesses, int store_pct,
                             string what, output real fraction);
    semaphore done = new(0);
    longint window_start;
    longint window_end;
    longint count_start;
    longint count_end;
    longint cycles;
    int warm = 200;
    bit ended;

    for (int c = 0; c < NumCu; c++) begin
      fork
        automatic int cu = c;
        begin
          access(cu, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT));
          done.put();
        end
      join_none
    end
    done.get(NumCu);

    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
    foreach (env.bank_issued[b]) env.bank_issued[b] = 0;
    foreach (hits_sent[c]) hits_sent[c] = 0;
    window_start = env.cycle + warm;

    for (int c = 0; c < NumCu; c++) begin
      int order[] = new[lines];
      foreach (order[i]) order[i] = i;
      hits_picks[c].delete();
      for (int i = 0; i < accesses; i++) begin
        int j = i + int'(rng_below(lines - i));
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
        hits_picks[c].push_back(order[i]);
      end
    end

    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < 8; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            env.waves[cu][wf].max_outstanding = 8;
            for (int k = wf; k < accesses; k += 8) begin
              longint unsigned addr = base + longint'(hits_picks[cu][k]) * 64;
              rz_tb_txn t;
              if (rng_pct(store_pct))
                t = make_store(addr, 64'hFF << (8 * rng_below(8)), rng_line());
              else
                t = make_load(addr, '1);
              env.wave_op(cu, wf, t);
              hits_sent[cu]++;
            end
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end

    // Window from the end of the ramp to the first CU that has sent all its
    // accesses, so the tail with fewer CUs active is left out
    ended = 0;
    while (!ended) begin
      @(negedge vif.clk);
      #2;
      if (env.cycle == window_start) begin
        count_start = 0;
        foreach (env.bank_issued[b]) count_start += env.bank_issued[b];
      end
      if (env.cycle > window_start) begin
        foreach (hits_sent[c]) if (hits_sent[c] >= accesses) ended = 1;
      end
    end
    window_end = env.cycle;
    count_end = 0;
    foreach (env.bank_issued[b]) count_end += env.bank_issued[b];
    done.get(NumCu * 8);

    cycles = window_end - window_start;
    fraction = real'(count_end - count_start) / real'(cycles) / real'(NumBanks);
    $display("throughput %s: %0.3f accesses/cycle at %0d banks, %0.1f%% of one per bank per cycle (%0d accesses in cycles %0d to %0d)",
             what, real'(count_end - count_start) / real'(cycles), NumBanks, 100.0 * fraction,
             count_end - count_start, window_start, window_end);
    foreach (env.cus[c]) env.cus[c].idle_pct = arg_int("idle_pct", 15);
  endtask

  task test_l2_hit_random();
    int lines = L2Lines / 2;
    int accesses = arg_int("accesses", 768);
    longint unsigned base = fresh_line(17) & ~64'hFFFF;
    semaphore done = new(0);
    real read_fraction;
    real mix_fraction;

    if (accesses > lines) accesses = lines;
    for (int i = 0; i < lines; i++) env.mem.touch(base + longint'(i) * 64);

    // Warm the L2 with one load of every line
    foreach (env.cus[c]) env.cus[c].idle_pct = 0;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < 4; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            for (int i = cu + NumCu * wf; i < lines; i += NumCu * 4)
              env.wave_op(cu, wf, make_load(base + longint'(i) * 64, '1));
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * 4);

    random_hits(base, lines, accesses, 0, "random read", read_fraction);
    random_hits(base, lines, accesses, 30, "random mix", mix_fraction);
    if (read_fraction < 0.85)
      tb_error($sformatf("random L2 read hits reach %0.1f%% of the banks, target 85%%",
                         100.0 * read_fraction));
    if (mix_fraction < 0.85)
      tb_error($sformatf("random L2 read and store hits reach %0.1f%% of the banks, target 85%%",
                         100.0 * mix_fraction));
  endtask

  // Partial-line reads
  //
  // CU A writes part of a line that the L2 does not hold, so the bank keeps a
  // partial line, and releases at agent scope. CU B acquires and loads the
  // whole line. The model checks the data. The latency and the memory traffic
  // of the line are printed for each mask, not checked.
  task test_partial_line_read();
    bit [63:0] masks[$] = '{64'h0000_0000_FFFF_0000, 64'h0000_0000_0000_00FF,
                            64'hFF00_0000_0000_0000, 64'h00FF_00FF_00FF_00FF,
                            64'h7FFF_FFFF_FFFF_FFFE};
    longint unsigned base = fresh_line(21) & ~64'hFFF;
    longint unsigned flag = base + 64 * 97;
    int writer = 0;
    int reader = NumCu - 1;
    longint worst = 0;

    env.mem.set_word(flag, 0, 8);
    foreach (masks[i]) begin
      longint unsigned addr = base + longint'(i) * 64 * 7;
      rz_tb_txn load;
      longint latency;

      env.mem.touch(addr);
      access(writer, 0, make_store(addr, masks[i], rng_line()));
      access(writer, 0, make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, RZ_SCOPE_AGENT, flag, 1'b1,
                                    i + 1, 0));
      spin_until(reader, 0, flag, 1'b1, i + 1, RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT);
      load = make_load(addr, '1);
      access(reader, 0, load);
      latency = load.rsp_cycle - load.issue_cycle;
      if (latency > worst) worst = latency;
      env.wait_cycles(400);
      $display("partial line mask %016h: load %0d cycles, memory reads %0d, writes %0d", masks[i],
               latency, env.mem.reads_of(addr), env.mem.writes_of(addr));
    end
    $display("latency partial_line_read %0d cycles", worst);
  endtask

  // AXI read and write errors together under traffic
  //
  // Read-poisoned and write-poisoned lines share one footprint with system
  // fences and atomics. The model allows err only for loads and atomics on
  // poisoned lines. After the reads heal, the same footprint runs again and
  // every load must see the stores that went in while the fills failed.
  task test_sys_axi_errors();
    rz_tb_traffic traffic = make_traffic("medium");
    int first_event;

    traffic.pct_system = arg_int("system_pct", 12);
    for (int i = 0; i < 12; i++) env.mem.poison_read(traffic.shared_lines[i * 11] << 6);
    for (int i = 0; i < 24; i++) env.mem.poison_write(traffic.shared_lines[i * 7 + 3] << 6);
    first_event = env.mem.errors.size();
    traffic.run();
    env.wait_quiet();
    env.wait_cycles(20);
    axi_capture_traffic(first_event, 1'b0, "read errors with write errors", 1'b1);
    reg_write("ERR_STATUS", 32'hF);

    foreach (env.mem.rd_poison[line]) rz_ref_unpoison_line(ref_line_addr(line));
    env.mem.rd_poison.delete();
    traffic.ops_per_wave = traffic.ops_per_wave / 2;
    traffic.run();
    reg_write("ERR_STATUS", 32'hF);
  endtask

  // System-scope message passing against memory
  //
  // The writer stores to a few lines and does a system release on a flag.
  // Once the release has its response, memory must hold every one of those
  // stores and the flag, which the model checks line by line. The reader
  // then acquires at system scope and loads the lines. Random traffic runs
  // on other lines meanwhile.
  task test_sys_mp_memory();
    rz_tb_traffic traffic = make_traffic("small");
    longint unsigned base = fresh_line(23) & ~64'hFFF;
    longint unsigned flag = base + 64 * 40;
    int rounds = arg_int("rounds", 12);
    int writer = 0;
    int reader = NumCu - 1;
    int wf = MaxWaves - 2;
    semaphore done = new(0);

    env.mem.set_word(flag, 0, 8);
    traffic.ops_per_wave = arg_int("ops", 120);
    fork
      begin
        traffic.run();
        done.put();
      end
    join_none

    for (int round = 1; round <= rounds; round++) begin
      int lines = rng_range(1, 4);
      for (int i = 0; i < lines; i++) begin
        longint unsigned addr = base + longint'(rng_below(8)) * 64 * 3;
        bit [63:0] mask = rng_pct(50) ? '1 : rng64();
        env.wave_op(writer, wf, make_store(addr, mask, rng_line()));
      end
      access(writer, wf, make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, RZ_SCOPE_SYSTEM, flag, 1'b1,
                                     round, 0));

      // Memory after the release
      for (int i = 0; i < 8; i++) begin
        longint unsigned line = line_of(base + longint'(i) * 64 * 3);
        if (env.mem.lines.exists(line) &&
            rz_ref_check_line(ref_line_addr(line), env.mem.lines[line], env.cycle) != 0)
          tb_error($sformatf("round %0d: memory line 0x%010h misses a store released at system scope",
                             round, line << 6));
      end
      if (env.mem.lines[line_of(flag)][8*(flag&63)+:64] != 64'(round))
        tb_error($sformatf("round %0d: memory holds flag %0h after the system release", round,
                           env.mem.lines[line_of(flag)][8*(flag&63)+:64]));

      spin_until(reader, wf, flag, 1'b1, round, RZ_ORD_ACQUIRE, RZ_SCOPE_SYSTEM);
      for (int i = 0; i < 8; i++) env.wave_op(reader, wf, make_load(base + longint'(i) * 64 * 3, '1));
      env.wave_join(reader, wf);
    end
    done.get(1);
  endtask

  // Reset while a system fence walks the banks or while a promotion is in
  // progress, then an access on every CU port and the APB port in the first
  // cycle each may accept one
  task test_reset_sys();
    string kind = arg_str("reset_during", "walk");
    rz_tb_traffic traffic = make_traffic("large");
    longint unsigned probe = fresh_line(25) & ~64'hFFF;
    longint unsigned flag = probe + 64 * 33;
    int delay = rng_range(2, 40);
    // A hold of one cycle would release rst_ni in the same step that asserts
    // it, which the block never sees, so the hold starts at two
    int hold = rng_range(2, 8);
    bit [31:0] id_value;
    bit slverr;
    longint apb_edge;
    semaphore done = new(0);
    rz_tb_txn trigger;

    // Enough dirty lines that the walk takes a while
    traffic.pct_system = 0;
    traffic.run_until_reset();
    env.wait_cycles(rng_range(800, 1500));

    if (kind == "walk") begin
      trigger = make_fence(RZ_ORD_RELEASE, RZ_SCOPE_SYSTEM);
      fork
        access(0, MaxWaves - 1, trigger);
      join_none
    end else begin
      env.mem.set_word(flag, 0, 8);
      access(0, MaxWaves - 1, make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, RZ_SCOPE_WG, flag, 1'b1, 1,
                                          0));
      trigger = make_atomic(RZ_AMO_LOAD, RZ_ORD_ACQUIRE, RZ_SCOPE_WG, flag, 1'b1, 0, 0);
      fork
        access(NumCu - 1, MaxWaves - 1, trigger);
      join_none
    end
    while (!trigger.issued) env.wait_cycles(1);
    env.wait_cycles(delay);
    $display("reset during %s: trigger issued at cycle %0d, reset at cycle %0d for %0d cycles, response given %0d, %0d requests outstanding",
             kind, trigger.issue_cycle, env.cycle + 1, hold, trigger.done, env.busy());
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
    env.reset_block(hold);

    for (int c = 0; c < NumCu; c++) begin
      fork
        automatic int cu = c;
        begin
          access(cu, MaxWaves - 2, make_load(probe + longint'(cu) * 64, '1));
          done.put();
        end
      join_none
    end
    @(negedge vif.clk);
    env.apb.check_wait_states = 1'b0;
    env.apb.xfer(1'b0, reg_offset("ID"), '0, 4'h0, 3'b001, id_value, slverr);
    env.apb.check_wait_states = 1'b1;
    apb_edge = env.apb.done_cycle - env.release_cycle + 1;
    if (slverr || id_value != spec_reset("ID") || apb_edge != 6)
      tb_error($sformatf("ID read after the release ended at edge %0d with %08h, PSLVERR %0d",
                         apb_edge, id_value, slverr));
    done.get(NumCu);
    foreach (env.cus[c]) begin
      longint edge_index = env.cus[c].first_handshake - env.release_cycle + 1;
      $display("cu %0d: first request accepted at edge %0d", c, edge_index);
      if (edge_index < 4) tb_error($sformatf("cu %0d accepted a request at edge %0d", c, edge_index));
      env.cus[c].idle_pct = arg_int("idle_pct", 15);
    end

    traffic = make_traffic("small");
    traffic.run();
  endtask
