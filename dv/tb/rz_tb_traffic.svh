// Random traffic. Bytes 0 to 15 of every line hold atomic words (one 8-byte
// word, then two 4-byte words) and bytes 16 to 63 hold plain data, so plain
// accesses and atomics share lines without racing on bytes.
class rz_tb_traffic;
  rz_tb_env env;

  longint unsigned shared_lines[$];
  longint unsigned private_lines[NumCu][$];

  int ops_per_wave = 200;
  int waves_per_cu = 4;
  int max_outstanding = 8;
  int pct_load = 34;
  int pct_store = 24;
  int pct_atomic = 30;
  int pct_fence = 6;
  int pct_burst = 4;
  int pct_private = 15;
  int pct_system = 6;
  int pct_wg_shared = 0;
  int gap_pct = 45;
  bit [8:0] amo_enable = '1;

  int finished;
  semaphore done_sem;

  function new(rz_tb_env env);
    this.env = env;
    done_sem = new(0);
  endfunction

  // Footprints
  function longint unsigned region_base(int index);
    return ((rng64() & 64'h3F) << 32) | (longint'(index + 1) << 28);
  endfunction

  function void make_footprint(string kind);
    longint unsigned base = region_base(0);
    longint unsigned set_stride = 64'd1 << (12 + BankBits);
    shared_lines.delete();
    case (kind)
      // Few lines, many on one L1 set and one L2 set
      "small": begin
        for (int i = 0; i < 4; i++) shared_lines.push_back((base >> 6) + i);
        for (int i = 1; i < 7; i++) shared_lines.push_back((base + i * 4096) >> 6);
        for (int i = 1; i < 5; i++) shared_lines.push_back((base + i * set_stride + 64) >> 6);
      end
      "tiny": begin
        for (int i = 0; i < 3; i++) shared_lines.push_back((base >> 6) + i);
      end
      "medium": begin
        for (int i = 0; i < 256; i++) shared_lines.push_back((base >> 6) + rng_below(16384));
      end
      // Three times the L2, so the banks evict dirty lines
      "large": begin
        for (int i = 0; i < 3 * L2Lines; i++) shared_lines.push_back((base >> 6) + i);
      end
      // More lines on one L2 set than it has ways
      "conflict": begin
        for (int i = 0; i < 40; i++) shared_lines.push_back((base + i * set_stride) >> 6);
      end
      default: tb_error($sformatf("unknown footprint %s", kind));
    endcase

    foreach (private_lines[c]) begin
      longint unsigned pbase = region_base(1) + longint'(c) * 4096 * 4;
      private_lines[c].delete();
      private_lines[c].push_back(pbase >> 6);
      private_lines[c].push_back((pbase + 64) >> 6);
      private_lines[c].push_back((pbase + 4096) >> 6);
    end

    if (shared_lines.size() <= 4096) foreach (shared_lines[i]) env.mem.touch(shared_lines[i] << 6);
  endfunction

  // Operands
  function longint unsigned pick_operand(bit size64);
    longint unsigned value;
    case (rng_below(5))
      0, 1: value = rng_below(4);
      2: value = -longint'(rng_range(1, 2));
      3: value = size64 ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      default: value = rng64();
    endcase
    if (!size64) begin
      value = value & 64'hFFFF_FFFF;
      if (!tb_clean_fields && rng_pct(50)) value |= rng64() << 32;
    end
    return value;
  endfunction

  function longint unsigned pick_compare(longint unsigned addr, bit size64);
    longint unsigned value;
    if (env.atomic_value.exists(addr) && rng_pct(60)) value = env.atomic_value[addr];
    else value = rng_below(3);
    return size64 ? value : (value & 64'hFFFF_FFFF);
  endfunction

  function bit [63:0] plain_mask();
    bit [63:0] mask = '0;
    case (rng_below(20))
      0, 1, 2, 3, 4, 5: mask = 64'hFFFF_FFFF_FFFF_0000;
      6, 7, 8, 9, 10: mask = 64'hFF << (8 * rng_range(2, 7));
      11, 12: mask = 64'hF << (4 * rng_range(4, 15));
      13: mask = '0;
      default: mask = rng64() & 64'hFFFF_FFFF_FFFF_0000;
    endcase
    return mask;
  endfunction

  function longint unsigned pick_line(int cu);
    if (rng_pct(pct_private)) return private_lines[cu][rng_below(private_lines[cu].size())];
    return shared_lines[rng_below(shared_lines.size())];
  endfunction

  function int pick_order();
    case (rng_below(10))
      0, 1, 2, 3: return RZ_ORD_RELAXED;
      4, 5: return RZ_ORD_ACQUIRE;
      6, 7: return RZ_ORD_RELEASE;
      default: return RZ_ORD_ACQ_REL;
    endcase
  endfunction

  // wg scope on shared words only with pct_wg_shared, so by default no wg
  // synchronization crosses CUs
  function rz_tb_txn random_atomic(int cu, int order);
    bit private_word = rng_pct(30);
    longint unsigned line = private_word ? private_lines[cu][rng_below(private_lines[cu].size())]
                                         : shared_lines[rng_below(shared_lines.size())];
    int slot = int'(rng_below(3));
    longint unsigned addr = (line << 6) + ((slot == 0) ? 0 : (slot == 1) ? 8 : 12);
    bit size64 = (slot == 0);
    int amo = int'(rng_below(9));
    int scope;
    while (!amo_enable[amo]) amo = int'(rng_below(9));
    // Shared words skip the wg draw at 0, so the older seeds keep their stimulus
    if (private_word) scope = rng_pct(pct_system) ? RZ_SCOPE_SYSTEM : rng_pct(55) ? RZ_SCOPE_WG : RZ_SCOPE_AGENT;
    else scope = rng_pct(pct_system) ? RZ_SCOPE_SYSTEM :
                 (pct_wg_shared > 0 && rng_pct(pct_wg_shared)) ? RZ_SCOPE_WG :
                 RZ_SCOPE_AGENT;
    return make_atomic(amo, order, scope, addr, size64, pick_operand(size64),
                       pick_compare(addr, size64));
  endfunction

  function rz_tb_txn random_fence();
    int scope = rng_pct(pct_system) ? RZ_SCOPE_SYSTEM : rng_pct(40) ? RZ_SCOPE_WG : RZ_SCOPE_AGENT;
    return make_fence(pick_order(), scope);
  endfunction

  task automatic gap();
    if (rng_pct(gap_pct)) begin
      int cycles = rng_pct(85) ? rng_range(1, 4) : rng_range(10, 60);
      #(cycles * ClkPeriod);
    end
  endtask

  // A few stores and then a release on a shared word
  task automatic burst(int cu, int wf, int my_epoch);
    int count = rng_range(1, 4);
    rz_tb_txn t;
    for (int i = 0; i < count; i++) begin
      longint unsigned line = shared_lines[rng_below(shared_lines.size())];
      t = make_store(line << 6, plain_mask(), rng_line());
      env.wave_op(cu, wf, t);
      if (env.epoch != my_epoch) return;
    end
    t = random_atomic(cu, rng_pct(50) ? RZ_ORD_RELEASE : RZ_ORD_ACQ_REL);
    if (t.req.scope == RZ_SCOPE_WG && pct_wg_shared == 0) t.req.scope = RZ_SCOPE_AGENT;
    env.wave_op(cu, wf, t);
  endtask

  task automatic wave_thread(int cu, int wf, int my_epoch);
    env.waves[cu][wf].max_outstanding = max_outstanding;
    for (int i = 0; i < ops_per_wave && env.epoch == my_epoch; i++) begin
      int pick = int'(rng_below(100));
      rz_tb_txn t;
      gap();
      if (env.epoch != my_epoch) break;
      if (pick < pct_load) begin
        bit [63:0] mask = rng_pct(4) ? '1 : plain_mask();
        t = make_load(pick_line(cu) << 6, mask);
        env.wave_op(cu, wf, t);
      end else if (pick < pct_load + pct_store) begin
        t = make_store(pick_line(cu) << 6, plain_mask(), rng_line());
        env.wave_op(cu, wf, t);
      end else if (pick < pct_load + pct_store + pct_atomic) begin
        t = random_atomic(cu, pick_order());
        env.wave_op(cu, wf, t);
      end else if (pick < pct_load + pct_store + pct_atomic + pct_fence) begin
        t = random_fence();
        env.wave_op(cu, wf, t);
      end else if (pick < pct_load + pct_store + pct_atomic + pct_fence + pct_burst) begin
        burst(cu, wf, my_epoch);
      end else begin
        env.wave_join(cu, wf);
      end
    end
    if (env.epoch == my_epoch) env.wave_join(cu, wf);
    finished++;
    done_sem.put();
  endtask

  task run();
    int my_epoch = env.epoch;
    int threads = 0;
    finished = 0;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < waves_per_cu; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          wave_thread(cu, wf, my_epoch);
        join_none
        threads++;
      end
    end
    done_sem.get(threads);
  endtask

  // Stop early when a reset ends the epoch
  task run_until_reset();
    int my_epoch = env.epoch;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < waves_per_cu; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          wave_thread(cu, wf, my_epoch);
        join_none
      end
    end
  endtask
endclass
