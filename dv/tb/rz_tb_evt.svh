  // Event counters preset near the wrap, included in rz_tb_tests

  task automatic evt_dispatch(string test, output bit found);
    found = 1'b1;
    case (test)
      "evt_wrap": test_evt_wrap();
      default: found = 1'b0;
    endcase
  endtask

  // Every expected value is the preset plus the events that the detector
  // rules give, modulo 2^32 as the register table says
  task test_evt_wrap();
    int x = 0;
    int y = 1;
    int z = (NumCu > 2) ? 2 : 1;
    longint unsigned set_base = promo_region(62);
    longint unsigned base = promo_region(63);
    longint unsigned words[9];
    evt_t want;
    bit slverr;

    reg_write("WCB_CTRL", WcbKeep);
    promo_quiet_drivers();

    // Presets, the low byte of EVT_DRAIN_CMDS on its own
    want.promotions = 32'hFFFF_FFFE;
    want.drain_cmds = 32'hFFFF_FFFF;
    want.evictions = 32'hFFFF_FFFF;
    reg_write("EVT_PROMOTIONS", want.promotions);
    reg_write("EVT_DRAIN_CMDS", 32'hFFFF_FF00);
    reg_write("EVT_DRAIN_CMDS", 32'h1234_56FF, 4'h1);
    reg_write("EVT_DET_EVICTIONS", want.evictions);
    env.apb.write(reg_offset("EVT_DET_EVICTIONS"), 32'h0, slverr, 4'hF, 3'b000);
    if (!slverr) tb_error("unprivileged write of EVT_DET_EVICTIONS did not answer PSLVERR");
    evt_expect(want, "presets");

    // Each promoted acquire parks one response and orders one drain
    for (int i = 0; i < 3; i++) begin
      evt_promoted_message(x, y, bank_line(base, i % NumBanks, 2 * i),
                           bank_line(base, (i + 1) % NumBanks, 2 * i + 1), 1'b0);
      want.promotions = want.promotions + 32'd1;
      want.drain_cmds = want.drain_cmds + 32'd1;
      evt_expect(want, $sformatf("promoted acquire %0d", i));
    end
    if (want.promotions != 32'd1 || want.drain_cmds != 32'd2)
      tb_error("evt_wrap: expected counts did not cross the wrap");

    // Four agent releases fill one detector set, four wg releases replace
    // them, and a ninth wg release evicts an entry pending on Z, which
    // orders Z's drain
    foreach (words[j]) begin
      words[j] = set_base + longint'(j) * DetSetStride;
      env.mem.set_word(words[j], 0, 8);
    end
    for (int j = 0; j < 4; j++) access(z, 0, release_store(RZ_SCOPE_AGENT, words[j], 1), 0);
    for (int j = 4; j < 8; j++) access(z, 0, release_store(RZ_SCOPE_WG, words[j], 1), 0);
    evt_expect(want, "set filled without a pending eviction");
    access(z, 0, release_store(RZ_SCOPE_WG, words[8], 1), 0);
    want.evictions = want.evictions + 32'd1;
    want.drain_cmds = want.drain_cmds + 32'd1;
    env.wait_cycles(200);
    evt_expect(want, "eviction of a pending entry");
    if (want.evictions != 32'd0) tb_error("evt_wrap: eviction count did not cross the wrap");

    reg_write("EVT_CLEAR", 32'h7);
    want = '{0, 0, 0};
    evt_expect(want, "clear of all three");
  endtask
