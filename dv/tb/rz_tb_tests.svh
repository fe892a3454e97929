// Top-level tests, chosen with +test=<name>
class rz_tb_tests;
  virtual rz_tb_if vif;
  rz_tb_env env;
  string name;
  int seed;

  // Field masks of the register map
  localparam bit [31:0] WcbCtrlMask = 32'hFFFF_001F;
  localparam bit [31:0] IrqEnableMask = 32'h0000_0007;
  localparam bit [31:0] ErrStatusMask = 32'h0F07_070F;
  localparam bit [31:0] ErrAddrHiMask = 32'h0000_00FF;
  localparam bit [31:0] MaintCmdMask = 32'h0000_0100;

  function new(virtual rz_tb_if vif);
    this.vif = vif;
  endfunction

  // Plusargs
  function int arg_int(string key, int fallback);
    int value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function string arg_str(string key, string fallback);
    string value;
    if ($value$plusargs({key, "=%s"}, value)) return value;
    return fallback;
  endfunction

  // Reset values from the register table
  function bit [31:0] spec_reset(string reg_name);
    case (reg_name)
      "ID": return 32'h525A_5343;
      "VERSION": return 32'h0001_0000;
      "BUILD0": return {8'(TbCfg.xbar_depth), 8'(TbCfg.sync_slots), 8'(TbCfg.num_banks),
                        8'(TbCfg.num_cu)};
      "BUILD1": return {8'(TbCfg.addr_w), 8'(TbCfg.wbq_depth), 16'(TbCfg.det_entries)};
      "WCB_CTRL": return 32'h0400_000C;
      "MAINT_CMD", "ERR_PORT", "ERR_CU", "EVT_PROMOTIONS", "EVT_DRAIN_CMDS", "EVT_DET_EVICTIONS",
      "EVT_CLEAR":
      return 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  function bit [31:0] field_mask(string reg_name);
    case (reg_name)
      "WCB_CTRL": return WcbCtrlMask;
      "ERR_STATUS": return ErrStatusMask;
      "ERR_ADDR_HI": return ErrAddrHiMask;
      "IRQ_ENABLE": return IrqEnableMask;
      "MAINT_CMD": return MaintCmdMask;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function bit [31:0] err_status(bit [3:0] kinds, int port, int bank, int cu);
    bit [31:0] value = '0;
    value[3:0] = kinds;
    value[10:8] = 3'(port);
    value[18:16] = 3'(bank);
    value[27:24] = 4'(cu);
    return value;
  endfunction

  // Register access
  task automatic reg_read(string reg_name, output bit [31:0] data, input bit [2:0] prot = 3'b001);
    bit slverr;
    env.apb.read(reg_offset(reg_name), data, slverr, prot);
    if (slverr) tb_error($sformatf("read of %s got PSLVERR", reg_name));
  endtask

  task automatic reg_write(string reg_name, bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit slverr;
    env.apb.write(reg_offset(reg_name), data, slverr, strb);
    if (slverr) tb_error($sformatf("write of %s got PSLVERR", reg_name));
  endtask

  task automatic reg_expect(string reg_name, bit [31:0] value, string what,
                            input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    reg_read(reg_name, data);
    mask &= field_mask(reg_name);
    if (((data ^ value) & mask) != 0)
      tb_error($sformatf("%s: %s reads %08h, expected %08h under mask %08h", what, reg_name, data,
                         value, mask));
  endtask

  task automatic irq_expect(bit level, string what);
    env.wait_cycles(2);
    if (vif.irq !== level) tb_error($sformatf("%s: irq_o is %0b, expected %0b", what, vif.irq, level));
  endtask

  // Single accesses that wait for their response
  task automatic access(int cu, int wf, rz_tb_txn t, int expect_err = -1);
    t.expect_err = expect_err;
    env.wave_op(cu, wf, t, 1'b1);
  endtask

  task automatic spin_until(int cu, int wf, longint unsigned addr, bit size64,
                            longint unsigned value, int order, int scope);
    longint start = env.cycle;
    forever begin
      rz_tb_txn t = make_atomic(RZ_AMO_LOAD, order, scope, addr, size64, 0, 0);
      env.wave_op(cu, wf, t, 1'b1);
      if (!t.rsp_err && t.word() == value) break;
      if (env.cycle - start > env.watchdog_cycles)
        env.fail_now($sformatf("spin on 0x%010h did not see %0h", addr, value));
    end
  endtask

  function longint unsigned fresh_line(int index);
    return ((64'h40 + (rng64() & 64'h3F)) << 32) + longint'(index) * 64 * 131;
  endfunction

  // Main
  task run();
    name = arg_str("test", "random");
    seed = arg_int("seed", 1);
    tb_clean_fields = $test$plusargs("clean_fields");
    rng_seed(longint'(seed) * 1000003 + 17);

    env = new(vif, name);
    env.watchdog_cycles = arg_int("watchdog", 20000);
    env.mem.trace = $test$plusargs("axi_trace");
    env.check_memory = arg_int("check_memory", 0) != 0;
    env.trace = $test$plusargs("cu_trace");
    env.mem.latency = arg_int("latency", 200);
    env.mem.set_backpressure(arg_int("ready_pct", 70), arg_int("stall_pct", 25));
    env.apb.idle();
    foreach (env.cus[c]) env.cus[c].idle_pct = arg_int("idle_pct", 15);

    fork
      env.run_clock();
    join_none
    env.reset_block(5);

    // The first APB transfer can complete at release edge 6, so tests start
    // in time to sample a setup phase at edge 5
    while (env.cycle < env.release_cycle + 3) env.wait_cycles(1);
    $display("test %s seed %0d: %0d CUs, %0d banks, %0d ports", name, seed, NumCu, NumBanks,
             NumPorts);

    case (name)
      "random": test_random();
      "case": test_case();
      "latency": test_latency();
      "apb_regs": test_apb_regs();
      "err_atomic": test_err_atomic();
      "err_axi_rd": test_err_axi_rd();
      "err_axi_wr": test_err_axi_wr();
      "reset_mid": test_reset_mid();
      "dr11_throughput": test_dr11();
      "dr13_readthrough": test_dr13();
      "maint_traffic": test_maint_traffic();
      "sys_mixed_words": test_sys_mixed_words();
      "l2_hit_random": test_l2_hit_random();
      "partial_line_read": test_partial_line_read();
      "sys_axi_errors": test_sys_axi_errors();
      "sys_mp_memory": test_sys_mp_memory();
      "reset_sys": test_reset_sys();
      "wcb_age": test_wcb_age();
      default: begin
        bit found;
        promo_dispatch(name, found);
        if (!found) wg_dispatch(name, found);
        if (!found) evt_dispatch(name, found);
        if (!found) miss_dispatch(name, found);
        if (!found) boundary_dispatch(name, found);
        if (!found) env.fail_now($sformatf("unknown test %s", name));
      end
    endcase
    env.finish();
  endtask

  function rz_tb_traffic make_traffic(string footprint_default);
    rz_tb_traffic traffic = new(env);
    traffic.ops_per_wave = arg_int("ops", 200);
    traffic.waves_per_cu = arg_int("waves", 4);
    traffic.max_outstanding = arg_int("outstanding", 8);
    traffic.pct_system = arg_int("system_pct", 6);
    traffic.pct_wg_shared = arg_int("wg_shared_pct", 0);
    traffic.amo_enable = 9'(arg_int("amo_enable", 'h1FF));
    traffic.make_footprint(arg_str("footprint", footprint_default));
    return traffic;
  endfunction

  task test_random();
    rz_tb_traffic traffic = make_traffic("small");
    traffic.run();
  endtask

  task test_case();
    rz_tb_case runner = new(env);
    string path = arg_str("case", "");
    if (!runner.load(path)) env.fail_now($sformatf("case file %s could not be read", path));
    runner.run();
  endtask

  // L1 miss that hits in the L2, one access at a time
  task test_latency();
    longint worst = 0;
    longint best = 1 << 30;
    longint unsigned base = fresh_line(1) & ~64'hFFF;
    for (int i = 0; i < 8; i++) begin
      longint unsigned addr = base + longint'(i) * 64 * 3;
      rz_tb_txn fill = make_load(addr, '1);
      rz_tb_txn probe = make_load(addr, '1);
      longint latency;
      access(0, 0, fill);
      env.wait_cycles(60);
      access(1, 0, probe);
      latency = probe.rsp_cycle - probe.issue_cycle;
      $display("latency sample bank %0d: %0d cycles", bank_of(addr), latency);
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      env.wait_cycles(60);
    end
    $display("latency l1_miss_l2_hit %0d cycles", worst);
    $display("latency l1_miss_l2_hit_best %0d cycles", best);
    if (worst > 20) tb_error($sformatf("L1 miss with L2 hit took %0d cycles, target 20", worst));
  endtask

  // Register map
  task test_apb_regs();
    string names[$] = '{"ID", "VERSION", "BUILD0", "BUILD1", "WCB_CTRL", "MAINT_CMD", "ERR_PORT",
                        "ERR_CU", "ERR_STATUS", "ERR_ADDR_LO", "ERR_ADDR_HI", "IRQ_ENABLE",
                        "EVT_PROMOTIONS", "EVT_DRAIN_CMDS", "EVT_DET_EVICTIONS", "EVT_CLEAR"};
    string header_names[$];
    bit mapped[int];
    bit [31:0] data;
    bit [31:0] expect_value;
    bit slverr;
    rz_tb_txn t;

    // Header against the register table
    foreach (names[i]) begin
      int offset = rz_tb_reg_offset(names[i]);
      if (offset < 0) tb_error($sformatf("register header lacks %s", names[i]));
      else mapped[offset] = 1'b1;
      if (rz_tb_reg_has_reset(names[i]) && rz_tb_reg_reset(names[i]) != spec_reset(names[i]))
        tb_error($sformatf("register header gives %s reset %08h, the register table %08h",
                           names[i], rz_tb_reg_reset(names[i]), spec_reset(names[i])));
    end
    if (rz_tb_reg_offset("ID") != 12'h000 || rz_tb_reg_offset("WCB_CTRL") != 12'h010 ||
        rz_tb_reg_offset("ERR_STATUS") != 12'h020 || rz_tb_reg_offset("IRQ_ENABLE") != 12'h02C)
      tb_error("register header offsets differ from the register table");

    // Every register of the header, at its header reset value
    for (int i = 0; i < rz_tb_reg_count(); i++) header_names.push_back(rz_tb_reg_name(i));
    if (header_names.size() != names.size())
      tb_error($sformatf("register header has %0d registers, the register table %0d",
                         header_names.size(), names.size()));
    foreach (header_names[i]) begin
      if (!(header_names[i] inside {names}))
        tb_error($sformatf("register header has %s, which the register table lacks",
                           header_names[i]));
      if (rz_tb_reg_has_reset(header_names[i]))
        reg_expect(header_names[i], rz_tb_reg_reset(header_names[i]), "header reset value");
    end

    // Reset values, at any PPROT for reads
    foreach (names[i]) reg_expect(names[i], spec_reset(names[i]), "reset value");
    env.apb.read(reg_offset("ID"), data, slverr, 3'b000);
    if (slverr || data != spec_reset("ID")) tb_error("unprivileged read of ID failed");
    env.apb.read(reg_offset("VERSION"), data, slverr, 3'b110);
    if (slverr || data != spec_reset("VERSION")) tb_error("read of VERSION with PPROT 110 failed");
    if (vif.irq !== 1'b0) tb_error("irq_o high after reset");

    // WCB_CTRL: RW with byte strobes
    expect_value = 32'hABCD_0015;
    reg_write("WCB_CTRL", expect_value);
    reg_expect("WCB_CTRL", expect_value, "full write");
    for (int strb = 0; strb < 16; strb++) begin
      bit [31:0] value = 32'(rng64());
      reg_write("WCB_CTRL", value, 4'(strb));
      for (int b = 0; b < 4; b++) if (strb[b]) expect_value[8*b+:8] = value[8*b+:8];
      reg_expect("WCB_CTRL", expect_value, $sformatf("write with PSTRB %04b", 4'(strb)));
    end
    env.apb.write(reg_offset("WCB_CTRL"), 32'h1111_0003, slverr, 4'hF, 3'b000);
    if (!slverr) tb_error("unprivileged write of WCB_CTRL did not answer PSLVERR");
    env.apb.write(reg_offset("WCB_CTRL"), 32'h1111_0003, slverr, 4'hF, 3'b010);
    if (!slverr) tb_error("write of WCB_CTRL with PPROT 010 did not answer PSLVERR");
    reg_expect("WCB_CTRL", expect_value, "after refused writes");
    reg_write("WCB_CTRL", spec_reset("WCB_CTRL"));

    // IRQ_ENABLE
    reg_write("IRQ_ENABLE", 32'hFFFF_FFFF);
    reg_expect("IRQ_ENABLE", 32'h7, "all ones");
    reg_write("IRQ_ENABLE", 32'h0000_0002, 4'h2);
    reg_expect("IRQ_ENABLE", 32'h7, "strobe on byte 1 only");
    reg_write("IRQ_ENABLE", 32'h0000_0005, 4'h1);
    reg_expect("IRQ_ENABLE", 32'h5, "strobe on byte 0");
    env.apb.write(reg_offset("IRQ_ENABLE"), 32'h0, slverr, 4'hF, 3'b000);
    if (!slverr) tb_error("unprivileged write of IRQ_ENABLE did not answer PSLVERR");
    reg_expect("IRQ_ENABLE", 32'h5, "after refused write");
    if (vif.irq !== 1'b0) tb_error("irq_o high without an error");

    // Writes to read-only registers are ignored without an error
    foreach (names[i]) begin
      if (names[i] inside {"WCB_CTRL", "IRQ_ENABLE", "ERR_STATUS", "MAINT_CMD", "ERR_PORT",
                           "ERR_CU", "EVT_CLEAR", "EVT_PROMOTIONS", "EVT_DRAIN_CMDS", "EVT_DET_EVICTIONS"})
        continue;
      env.apb.write(reg_offset(names[i]), 32'hFFFF_FFFF, slverr);
      if (slverr) tb_error($sformatf("write to read-only %s answered PSLVERR", names[i]));
      reg_expect(names[i], spec_reset(names[i]), "after a write to a read-only register");
    end
    env.apb.write(reg_offset("ERR_STATUS"), 32'hFFFF_FFFF, slverr);
    if (slverr) tb_error("write of ones to ERR_STATUS answered PSLVERR");
    reg_expect("ERR_STATUS", 32'h0, "write of ones with no error pending");
    foreach (names[i]) begin
      if (!(names[i] inside {"ERR_PORT", "ERR_CU", "EVT_CLEAR"})) continue;
      env.apb.write(reg_offset(names[i]), 32'hFFFF_FFFF, slverr);
      if (slverr) tb_error($sformatf("write of ones to %s answered PSLVERR", names[i]));
      reg_expect(names[i], 32'h0, "write of ones with nothing to clear");
    end

    // Unmapped and misaligned offsets
    for (int offset = 0; offset < 4096; offset++) begin
      if (mapped.exists(offset)) continue;
      env.apb.read(offset, data, slverr, 3'b001);
      if (!slverr || data != 0)
        tb_error($sformatf("read of unmapped 0x%03h: PSLVERR %0d data %08h", offset, slverr, data));
      env.apb.write(offset, 32'hFFFF_FFFF, slverr);
      if (!slverr) tb_error($sformatf("write of unmapped 0x%03h did not answer PSLVERR", offset));
    end
    reg_expect("WCB_CTRL", spec_reset("WCB_CTRL"), "after unmapped writes");
    reg_expect("IRQ_ENABLE", 32'h5, "after unmapped writes");
    reg_expect("ERR_STATUS", 32'h0, "after unmapped writes");

    // ERR_STATUS: write one to clear, with strobes and PPROT
    reg_write("IRQ_ENABLE", 32'h4);
    t = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, fresh_line(3) + 4, 1'b1, 1, 0);
    access(0, 0, t, 1);
    env.wait_cycles(10);
    reg_expect("ERR_STATUS", 32'h4, "atomic error", 32'h0000_000F);
    irq_expect(1'b1, "atomic error enabled");
    reg_write("ERR_STATUS", 32'h0);
    reg_expect("ERR_STATUS", 32'h4, "write of zero", 32'h0000_000F);
    reg_write("ERR_STATUS", 32'h0000_0404, 4'h2);
    reg_expect("ERR_STATUS", 32'h4, "write of one on byte 1 only", 32'h0000_000F);
    env.apb.write(reg_offset("ERR_STATUS"), 32'h4, slverr, 4'hF, 3'b000);
    if (!slverr) tb_error("unprivileged write of ERR_STATUS did not answer PSLVERR");
    reg_expect("ERR_STATUS", 32'h4, "after refused clear", 32'h0000_000F);
    reg_write("ERR_STATUS", 32'h0000_000B);
    reg_expect("ERR_STATUS", 32'h4, "clear of other bits", 32'h0000_000F);
    reg_write("ERR_STATUS", 32'h0000_0004, 4'h1);
    reg_expect("ERR_STATUS", 32'h0, "clear");
    reg_expect("ERR_CU", 32'h1, "atomic error of CU 0");
    reg_write("ERR_CU", 32'h1, 4'h2);
    reg_expect("ERR_CU", 32'h1, "clear on byte 1 only");
    reg_write("ERR_CU", 32'h1);
    reg_expect("ERR_CU", 32'h0, "clear of CU 0");
    reg_expect("ERR_ADDR_LO", 32'h0, "capture reads zero after clear");
    reg_expect("ERR_ADDR_HI", 32'h0, "capture reads zero after clear");
    irq_expect(1'b0, "after clear");
  endtask

  // Misaligned atomics and unknown opcodes
  task test_err_atomic();
    longint unsigned base = fresh_line(5) & ~64'h3F;
    longint unsigned other = base + 64 * 5;
    rz_tb_txn t;

    // A good atomic first, so the line is in use
    access(0, 0, make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base, 1'b1, 5, 0));
    access(0, 0, make_store(base, 64'hFFFF_FFFF_FFFF_0000, rng_line()));

    // First error: an 8-byte atomic on a 4-byte boundary
    t = make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base + 4, 1'b1, 1, 0);
    access(0, 1, t, 1);
    env.wait_cycles(10);
    reg_expect("ERR_STATUS", err_status(4'b0100, 0, bank_of(base + 4), 0), "first atomic error",
               32'h0F07_000F);
    reg_expect("ERR_ADDR_LO", 32'(base + 4), "first atomic error");
    reg_expect("ERR_ADDR_HI", 32'((base + 4) >> 32), "first atomic error");
    irq_expect(1'b0, "IRQ_ENABLE clear");

    // Further errors set MULTI and leave the capture alone
    t = make_atomic(9, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base + 8, 1'b1, 3, 0);
    access(1, 0, t, 1);
    env.wait_cycles(10);
    reg_expect("ERR_STATUS", err_status(4'b1100, 0, bank_of(base + 4), 0), "second atomic error",
               32'h0F07_000F);
    reg_expect("ERR_ADDR_LO", 32'(base + 4), "second atomic error");

    for (int amo = 10; amo < 16; amo++) begin
      t = make_atomic(amo, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base + 16 * (amo % 4), amo % 2, 7, 7);
      access(amo % NumCu, 2, t, 1);
    end
    for (int sizes = 0; sizes < 2; sizes++) begin
      for (int offset = 1; offset < 8; offset++) begin
        bit size64 = (sizes == 1);
        if (!size64 && offset % 4 == 0) continue;
        t = make_atomic(int'(rng_below(9)), (offset % 2) ? RZ_ORD_RELAXED : RZ_ORD_ACQ_REL,
                        RZ_SCOPE_AGENT, base + 8 + offset, size64, 1, 0);
        access(offset % NumCu, 3, t, 1);
      end
    end
    t = make_atomic(RZ_AMO_CAS, RZ_ORD_ACQUIRE, RZ_SCOPE_SYSTEM, base + 2, 1'b0, 1, 0);
    access(0, 4, t, 1);
    t = make_atomic(RZ_AMO_XCHG, RZ_ORD_RELEASE, RZ_SCOPE_WG, base + 6, 1'b1, 1, 0);
    access(0, 4, t, 1);

    // Interrupt follows ERR_STATUS and IRQ_ENABLE
    reg_write("IRQ_ENABLE", 32'h4);
    irq_expect(1'b1, "ATOMIC enabled");
    reg_write("IRQ_ENABLE", 32'h3);
    irq_expect(1'b0, "ATOMIC disabled");
    reg_write("IRQ_ENABLE", 32'h7);
    irq_expect(1'b1, "all enabled");
    reg_write("ERR_STATUS", 32'hF);
    reg_expect("ERR_STATUS", 32'h0, "cleared");
    reg_expect("ERR_ADDR_LO", 32'h0, "cleared");
    reg_expect("ERR_ADDR_HI", 32'h0, "cleared");
    irq_expect(1'b0, "cleared");

    // A new first error is captured after the clear
    t = make_atomic(RZ_AMO_UMAX, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, other + 1, 1'b0, 1, 0);
    access(NumCu - 1, 0, t, 1);
    env.wait_cycles(10);
    reg_expect("ERR_STATUS", err_status(4'b0100, 0, bank_of(other + 1), NumCu - 1),
               "capture after clear", 32'h0F07_000F);
    reg_expect("ERR_ADDR_LO", 32'(other + 1), "capture after clear");
    reg_expect("ERR_ADDR_HI", 32'((other + 1) >> 32), "capture after clear");
    irq_expect(1'b1, "capture after clear");

    // Memory is unchanged: the model checks these
    for (int cu = 0; cu < NumCu && cu < 4; cu++) begin
      access(cu, 5, make_atomic(RZ_AMO_LOAD, RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT, base, 1'b1, 0, 0));
      access(cu, 5, make_atomic(RZ_AMO_LOAD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base + 8, 1'b0, 0, 0));
      access(cu, 5, make_atomic(RZ_AMO_LOAD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, base + 12, 1'b0, 0, 0));
      access(cu, 5, make_load(base, '1));
      access(cu, 5, make_load(other, '1));
    end
    reg_write("ERR_STATUS", 32'hF);
  endtask

  // Capture of a single AXI error
  task automatic axi_capture_expect(bit is_write, longint unsigned addr, bit multi, string what);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [3:0] kinds = is_write ? 4'b0010 : 4'b0001;
    reg_read("ERR_STATUS", status);
    reg_read("ERR_ADDR_LO", low);
    reg_read("ERR_ADDR_HI", high);
    if (status[3:0] != {multi, 3'b000} + kinds)
      tb_error($sformatf("%s: ERR_STATUS %08h, expected kind bits %04b", what, status,
                         {multi, 3'b000} + kinds));
    if (int'(status[10:8]) != port_of(addr))
      tb_error($sformatf("%s: ERR_STATUS port %0d, expected %0d", what, status[10:8], port_of(addr)));
    if ({high[7:0], low} != 40'(addr))
      tb_error($sformatf("%s: ERR_ADDR %02h%08h, expected %010h", what, high[7:0], low, addr));
    reg_expect("ERR_PORT", 32'(1) << (port_of(addr) + (is_write ? 8 : 0)), what,
               is_write ? reg_field_mask_wr() : reg_field_mask_rd());
    reg_write("ERR_PORT", 32'hFFFF);
  endtask

  function bit [31:0] reg_field_mask_rd();
    return (32'(1) << NumPorts) - 1;
  endfunction

  function bit [31:0] reg_field_mask_wr();
    return ((32'(1) << NumPorts) - 1) << 8;
  endfunction

  // Capture from traffic: the first error the memory sent, unless another
  // came close behind it on another port
  task automatic axi_capture_traffic(int first_event, bit is_write, string what,
                                     bit either_kind = 1'b0);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    longint unsigned captured;
    bit found = 0;
    int count = 0;
    reg_read("ERR_STATUS", status);
    reg_read("ERR_ADDR_LO", low);
    reg_read("ERR_ADDR_HI", high);
    captured = {high[7:0], low};
    // With both kinds under way, the first error may be of either kind
    for (int i = first_event; i < env.mem.errors.size(); i++) begin
      bit kind_match = env.mem.errors[i].is_write == is_write;
      if (kind_match) count++;
      if ((kind_match || either_kind) && env.mem.errors[i].addr == captured &&
          env.mem.errors[i].port == int'(status[10:8]))
        found = 1;
    end
    $display("%s: %0d error responses, ERR_STATUS %08h, ERR_ADDR %010h", what, count, status,
             captured);
    if (count == 0) begin
      tb_error($sformatf("%s: the memory sent no error response", what));
      return;
    end
    if (!found) tb_error($sformatf("%s: captured address %010h was never answered with an error",
                                   what, captured));
    if (!status[is_write ? 1 : 0]) tb_error($sformatf("%s: kind bit clear", what));
    if (count > 1 && !status[3]) tb_error($sformatf("%s: MULTI clear after %0d errors", what, count));
  endtask

  task test_err_axi_rd();
    longint unsigned poisoned = fresh_line(7) & ~64'h3F;
    longint unsigned slow = poisoned + 64 * 9;
    longint unsigned flag = poisoned + 64 * 21;
    rz_tb_traffic traffic;
    int first_event;

    // A load and an atomic on a poisoned line both fail
    env.mem.poison_read(poisoned);
    access(0, 0, make_load(poisoned, '1), 1);
    env.wait_cycles(10);
    axi_capture_expect(1'b0, poisoned, 1'b0, "poisoned load");
    reg_write("IRQ_ENABLE", 32'h1);
    irq_expect(1'b1, "AXI_RD enabled");
    access(NumCu - 1, 0, make_atomic(RZ_AMO_ADD, RZ_ORD_RELAXED, RZ_SCOPE_AGENT, poisoned, 1'b1, 1,
                                     0), 1);
    env.wait_cycles(10);
    axi_capture_expect(1'b0, poisoned, 1'b1, "poisoned atomic");
    reg_write("ERR_STATUS", 32'hF);
    irq_expect(1'b0, "cleared");

    // Writes queued behind a failing fill are still performed
    env.mem.set_word(flag, 0, 8);
    env.mem.poison_read(slow);
    env.mem.latency = 600;
    fork
      access(0, 1, make_load(slow, '1));
      begin
        env.wait_cycles(40);
        access(1, 0, make_store(slow + 16, word_mask(slow + 16, 8),
                                place_word(slow + 16, 64'h1122_3344_5566_7788)));
        access(1, 0, make_store(slow + 40, word_mask(slow + 40, 4),
                                place_word(slow + 40, 64'h99AA_BBCC)));
        access(1, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_AGENT));
      end
    join
    env.mem.latency = 200;
    env.mem.rd_poison.delete(line_of(slow));
    rz_ref_unpoison_line(ref_line_addr(line_of(slow)));
    access(1, 0, make_atomic(RZ_AMO_STORE, RZ_ORD_RELEASE, RZ_SCOPE_AGENT, flag, 1'b1, 1, 0));
    spin_until(0, 2, flag, 1'b1, 1, RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT);
    access(0, 2, make_load(slow, '1), 0);
    reg_write("ERR_STATUS", 32'hF);

    // Traffic over a footprint with poisoned lines
    traffic = make_traffic("medium");
    for (int i = 0; i < 8; i++) env.mem.poison_read(traffic.shared_lines[i * 7] << 6);
    first_event = env.mem.errors.size();
    traffic.run();
    env.wait_cycles(20);
    axi_capture_traffic(first_event, 1'b0, "read errors under traffic");

    // The memory heals and the same footprint must read correctly, with
    // no error allowed
    env.wait_quiet();
    foreach (env.mem.rd_poison[line]) rz_ref_unpoison_line(ref_line_addr(line));
    env.mem.rd_poison.delete();
    traffic.ops_per_wave = traffic.ops_per_wave / 2;
    traffic.run();
    reg_write("ERR_STATUS", 32'hF);
  endtask

  task test_err_axi_wr();
    longint unsigned target = fresh_line(9) & ~64'h3F;
    rz_tb_traffic traffic;
    int first_event;

    // A write-back with SLVERR or DECERR, forced out by a system release
    env.mem.poison_write(target);
    access(0, 0, make_store(target, '1, rng_line()));
    access(0, 0, make_fence(RZ_ORD_RELEASE, RZ_SCOPE_SYSTEM));
    env.wait_cycles(20);
    axi_capture_expect(1'b1, target, 1'b0, "write-back error");
    reg_write("IRQ_ENABLE", 32'h2);
    irq_expect(1'b1, "AXI_WR enabled");
    reg_write("IRQ_ENABLE", 32'h5);
    irq_expect(1'b0, "AXI_WR disabled");
    access(1, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_SYSTEM));
    access(1, 0, make_load(target, '1));
    reg_write("ERR_STATUS", 32'hF);

    // Traffic with failing write-backs and system releases
    traffic = make_traffic("large");
    traffic.pct_system = 10;
    for (int i = 0; i < 64; i++) env.mem.poison_write(traffic.shared_lines[i * 5] << 6);
    first_event = env.mem.errors.size();
    traffic.run();
    env.wait_cycles(50);
    axi_capture_traffic(first_event, 1'b1, "write errors under traffic");
    reg_write("ERR_STATUS", 32'hF);
  endtask

  // Reset in mid-traffic, then an access on every port as early as it can
  // complete
  task test_reset_mid();
    rz_tb_traffic traffic = make_traffic("small");
    longint unsigned probe = fresh_line(11) & ~64'h3F;
    int hold = rng_range(1, 20);
    int run_cycles = rng_range(300, 3000);
    bit [31:0] id_value;
    bit slverr;
    longint apb_edge;
    semaphore done = new(0);

    reg_write("WCB_CTRL", 32'h0200_0008);
    reg_write("IRQ_ENABLE", 32'h5);
    traffic.run_until_reset();
    env.wait_cycles(run_cycles);
    $display("reset asserted at cycle %0d for %0d cycles, %0d requests outstanding", env.cycle + 1,
             hold, env.busy());
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
    env.reset_block(hold);

    // Edge 1 is the coming rising edge. Requests are offered from edge 2.
    for (int c = 0; c < NumCu; c++) begin
      fork
        automatic int cu = c;
        begin
          access(cu, MaxWaves - 1, make_load(probe + longint'(cu) * 64, '1));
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

    // Registers are back at their reset values
    reg_expect("WCB_CTRL", spec_reset("WCB_CTRL"), "after reset");
    reg_expect("IRQ_ENABLE", 32'h0, "after reset");
    reg_expect("ERR_STATUS", 32'h0, "after reset");

    traffic = make_traffic("small");
    traffic.run();
  endtask

  // Throughput on L2 hits. Every CU touches each line once after its L1 was
  // emptied, so every access goes to a bank.
  task automatic stream(int accesses, int store_pct, longint unsigned base, int lines,
                        string what);
    semaphore done = new(0);
    longint start;
    longint cycles;
    longint total = 0;
    // An acquire fence empties every L1, so each access below misses it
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

    foreach (env.bank_issued[b]) env.bank_issued[b] = 0;
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
    start = env.cycle;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < 8; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            int offset = cu * lines / NumCu;
            env.waves[cu][wf].max_outstanding = 8;
            for (int k = wf; k < accesses; k += 8) begin
              longint unsigned addr = base + longint'((offset + k) % lines) * 64;
              rz_tb_txn t;
              if (rng_pct(store_pct)) t = make_store(addr, 64'hFF << (8 * rng_below(8)), rng_line());
              else t = make_load(addr, '1);
              env.wave_op(cu, wf, t);
            end
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * 8);
    cycles = env.cycle - start;
    foreach (env.bank_issued[b]) begin
      total += env.bank_issued[b];
      $display("throughput %s bank %0d: %0.3f accesses/cycle", what, b,
               real'(env.bank_issued[b]) / real'(cycles));
    end
    $display("throughput %s total: %0.3f accesses/cycle over %0d banks, %0.1f%% of one per bank (%0d accesses, %0d cycles)",
             what, real'(total) / real'(cycles), NumBanks,
             100.0 * real'(total) / real'(cycles) / real'(NumBanks), total, cycles);
    foreach (env.cus[c]) env.cus[c].idle_pct = arg_int("idle_pct", 15);
  endtask

  task test_dr11();
    int lines = (L2Lines / 2 < 2048) ? L2Lines / 2 : 2048;
    longint unsigned base = fresh_line(13) & ~64'hFFFF;
    int accesses = (arg_int("accesses", 512) < lines) ? arg_int("accesses", 512) : lines;
    for (int i = 0; i < lines; i++) env.mem.touch(base + longint'(i) * 64);
    stream(lines / NumCu, 0, base, lines, "warmup");
    stream(accesses, 0, base, lines, "read");
    stream(accesses, 30, base, lines, "mix");
  endtask

  // Write twice the L2, then read it back through dirty lines
  task test_dr13();
    int lines = 2 * L2Lines;
    longint unsigned base = fresh_line(15) & ~64'hFFFF;
    longint unsigned counter = base - 64 * 7;
    semaphore done = new(0);
    longint start;
    longint writes_before;
    longint cycles;

    env.mem.set_word(counter, 0, 8);
    for (int i = 0; i < lines; i++) env.mem.touch(base + longint'(i) * 64);
    foreach (env.cus[c]) env.cus[c].idle_pct = 0;

    start = env.cycle;
    writes_before = env.mem.writes_accepted;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < 4; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            for (int i = cu + NumCu * wf; i < lines; i += NumCu * 4)
              env.wave_op(cu, wf, make_store(base + longint'(i) * 64, '1, rng_line()));
            env.wave_op(cu, wf, make_atomic(RZ_AMO_ADD, RZ_ORD_RELEASE, RZ_SCOPE_AGENT, counter,
                                            1'b1, 1, 0), 1'b1);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * 4);
    cycles = env.cycle - start;
    $display("dr13 write phase: %0d write-backs in %0d cycles, %0.3f lines/cycle",
             env.mem.writes_accepted - writes_before, cycles,
             real'(env.mem.writes_accepted - writes_before) / real'(cycles));

    start = env.cycle;
    writes_before = env.mem.writes_accepted;
    for (int c = 0; c < NumCu; c++) begin
      for (int w = 0; w < 4; w++) begin
        fork
          automatic int cu = c;
          automatic int wf = w;
          begin
            int source = (cu + 1) % NumCu;
            spin_until(cu, wf, counter, 1'b1, NumCu * 4, RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT);
            for (int i = source + NumCu * wf; i < lines; i += NumCu * 4)
              env.wave_op(cu, wf, make_load(base + longint'(i) * 64, '1));
            env.wave_join(cu, wf);
            done.put();
          end
        join_none
      end
    end
    done.get(NumCu * 4);
    cycles = env.cycle - start;
    $display("dr13 read-through: %0d write-backs in %0d cycles, %0.3f write-back lines/cycle",
             env.mem.writes_accepted - writes_before, cycles,
             real'(env.mem.writes_accepted - writes_before) / real'(cycles));
    foreach (env.cus[c]) env.cus[c].idle_pct = arg_int("idle_pct", 15);
  endtask

  // Maintenance command: start it, check that it is busy, and wait for the
  // busy bit to clear under the watchdog
  task automatic maint_command(bit invalidate, output longint cycles);
    bit [31:0] data;
    longint start = env.cycle;
    string kind = invalidate ? "invalidate-all" : "flush";
    reg_write("MAINT_CMD", reg_field(invalidate ? "MAINT_CMD.INVALIDATE" : "MAINT_CMD.FLUSH"));
    reg_read("MAINT_CMD", data);
    if ((data & reg_field("MAINT_CMD.BUSY")) == 0)
      tb_error($sformatf("%s: MAINT_CMD not busy right after the command", kind));
    while ((data & reg_field("MAINT_CMD.BUSY")) != 0) begin
      if (env.cycle - start > env.watchdog_cycles)
        env.fail_now($sformatf("watchdog: %s still busy after %0d cycles", kind, env.watchdog_cycles));
      env.wait_cycles(rng_range(1, 20));
      reg_read("MAINT_CMD", data);
    end
    cycles = env.cycle - start;
  endtask

  // Flush and invalidate-all under random traffic. Witness lines written and
  // answered before each command must be in memory once it is done.
  task test_maint_traffic();
    rz_tb_traffic traffic = make_traffic("small");
    int rounds = arg_int("maint_rounds", 4);
    int witnesses = arg_int("maint_lines", 6);
    bit traffic_done = 0;
    longint worst[2] = '{0, 0};

    fork
      begin
        traffic.run();
        traffic_done = 1;
      end
    join_none

    for (int round = 0; round < rounds; round++) begin
      bit invalidate = (round % 2) == 1;
      longint unsigned lines[$];
      bit [511:0] values[$];
      longint cycles;
      string kind;
      string note;

      env.wait_cycles(rng_range(20, 600));
      for (int i = 0; i < witnesses; i++) begin
        longint unsigned addr = fresh_line(200 + round * 64 + i) & ~64'h3F;
        bit [511:0] data = rng_line();
        access(i % NumCu, MaxWaves - 2, make_store(addr, '1, data));
        lines.push_back(addr);
        values.push_back(data);
      end

      maint_command(invalidate, cycles);
      kind = invalidate ? "invalidate-all" : "flush";
      note = traffic_done ? ", traffic finished" : "";
      $display("maint round %0d: %s took %0d cycles%s", round, kind, cycles, note);
      if (cycles > worst[invalidate]) worst[invalidate] = cycles;

      foreach (lines[i]) begin
        longint unsigned line = lines[i] >> 6;
        if (!env.mem.lines.exists(line))
          tb_error($sformatf("round %0d: witness line 0x%010h never reached memory", round, lines[i]));
        else if (env.mem.lines[line] != values[i])
          tb_error($sformatf("round %0d: witness line 0x%010h differs in memory after the command",
                             round, lines[i]));
      end
    end

    wait (traffic_done);
    $display("maint flush_cycles %0d invalidate_cycles %0d", worst[0], worst[1]);
  endtask

  // WCB age drain. Y's plain store to a line that X holds is the only store,
  // so only the age limit can bring it to the L2, and X must see it by the
  // end of the window that opens once the line is older than the limit.
  task test_wcb_age();
    int limit = arg_int("wcb_age", 65535);
    int window = 600;
    int x = 0;
    int y = 1;
    longint unsigned line = fresh_line(1);
    int offset = 8 * int'(rng_below(8));
    longint unsigned addr = line + longint'(offset);
    bit [63:0] old_value;
    bit [63:0] new_value;
    bit [63:0] seen;
    longint stored;
    longint first_seen = -1;
    int loads = 0;
    rz_tb_txn store;

    reg_write("WCB_CTRL", {16'(limit), 16'h0010});
    foreach (env.cus[c]) begin
      env.cus[c].idle_pct = 0;
      env.cus[c].gap = 0;
    end
    old_value = memory_word(addr);
    new_value = ~old_value;

    access(x, 0, make_load(line, '1));
    store = make_store(addr, word_mask(addr, 8), place_word(addr, new_value));
    access(y, 0, store);
    stored = store.rsp_cycle;

    // A look at the L2 well before the limit. Seeing the bytes there would
    // mean that something other than the age drain moved the line.
    if (limit > 2 * window) begin
      rz_tb_txn probe = make_load(addr, word_mask(addr, 8));
      env.wait_cycles(int'(stored + limit - window - env.cycle));
      access(x, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT), 0);
      access(x, 0, probe);
      if (probe.rsp_data[8*offset+:64] != old_value)
        tb_error($sformatf("wcb_age: 0x%010h reads %016h %0d cycles after the store, before the age limit, so the case was not run",
                           addr, probe.rsp_data[8*offset+:64], probe.rsp_cycle - stored));
    end
    if (env.cycle < stored + limit) env.wait_cycles(int'(stored + limit - env.cycle));

    // Acquire fence and load until the window closes
    while (env.cycle <= stored + limit + window) begin
      rz_tb_txn load = make_load(addr, word_mask(addr, 8));
      access(x, 0, make_fence(RZ_ORD_ACQUIRE, RZ_SCOPE_AGENT), 0);
      access(x, 0, load);
      loads++;
      seen = load.rsp_data[8*offset+:64];
      if (seen == new_value && first_seen < 0) first_seen = load.rsp_cycle - stored;
    end

    if (first_seen >= 0)
      $display("wcb_age: limit %0d cycles, store seen %0d cycles after its response (%0d loads)",
               limit, first_seen, loads);
    else
      $display("wcb_age: limit %0d cycles, store not seen in %0d loads up to %0d cycles after its response",
               limit, loads, env.cycle - stored);
    if (seen != new_value)
      tb_error($sformatf("wcb_age: 0x%010h reads %016h %0d cycles after the store's response, expected %016h with an age limit of %0d",
                         addr, seen, env.cycle - stored, new_value, limit));
  endtask

`include "rz_tb_sys.svh"
`include "rz_tb_promo.svh"
`include "rz_tb_wg.svh"
`include "rz_tb_evt.svh"
`include "rz_tb_miss.svh"
`include "rz_tb_boundary.svh"
endclass
