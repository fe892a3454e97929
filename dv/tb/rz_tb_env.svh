// Clock loop, wavefront bookkeeping, reference model calls and the verdict
class rz_tb_env;
  virtual rz_tb_if vif;
  rz_tb_cu cus[NumCu];
  rz_tb_wave waves[NumCu][MaxWaves];
  rz_tb_mem mem;
  rz_tb_apb apb;
  string test_name;

  longint cycle;
  int epoch;
  longint last_progress;
  int watchdog_cycles = 20000;
  longint max_cycles = 4_000_000;

  // Reset sequencing in the clock loop
  int reset_hold;
  bit in_reset;
  longint assert_cycle = -1;
  longint release_cycle = -1;

  // Nonzero moves the fall of rst_ni from the falling edge to this many
  // picoseconds before the next rising edge (1 to 4999). The CUs and the
  // memory go quiet at the falling edge as before, so a test that sets it
  // keeps them idle.
  int reset_lead_ps;

  bit check_memory;
  bit trace;
  int model_errors_earlier;
  longint issued;
  longint completed;
  longint bank_issued[NumBanks];
  longint atomic_value[longint unsigned];

  function new(virtual rz_tb_if vif, string test_name);
    this.vif = vif;
    this.test_name = test_name;
    mem = new(vif);
    apb = new(vif);
    foreach (cus[c]) cus[c] = new(vif, this, c);
    foreach (waves[c, w]) waves[c][w] = new(c, w);
  endfunction

  function void model_init();
    rz_ref_init(NumCu, NumBanks);
  endfunction

  // Clock loop: drive after the falling edge, sample 1 ns later for the
  // coming rising edge
  task run_clock();
    forever begin
      @(negedge vif.clk);
      cycle++;
      tb_cycle = cycle;
      step_reset();
      if (in_reset && cycle == assert_cycle && reset_lead_ps != 0) fall_before_edge();

      foreach (cus[c]) cus[c].drive(!in_reset);
      mem.drive(cycle, in_reset);

      #1;
      if (!in_reset) begin
        foreach (cus[c]) cus[c].sample_issue(cycle);
        foreach (cus[c]) cus[c].sample_rsp(cycle);
      end
      mem.sample(cycle, in_reset);
      check_progress();
    end
  endtask

  function void step_reset();
    if (reset_hold == 0) return;
    // The release comes at a later falling edge than the assertion, so a
    // hold of one cycle still resets the block
    if (!in_reset) begin
      if (reset_lead_ps == 0) vif.rst_n = 1'b0;
      in_reset = 1'b1;
      assert_cycle = cycle;
      abandon_all();
      return;
    end
    reset_hold--;
    if (reset_hold == 0) begin
      model_errors_earlier += rz_ref_errors();
      model_init();
      mem.reinit();
      vif.rst_n = 1'b1;
      in_reset = 1'b0;
      release_cycle = cycle;
      last_progress = cycle;
    end
  endfunction

  task fall_before_edge();
    realtime delay = real'(ClkPeriod) / 2.0 - real'(reset_lead_ps) / 1000.0;
    fork
      begin
        #(delay);
        vif.rst_n = 1'b0;
      end
    join_none
  endtask

  function void abandon_all();
    epoch++;
    foreach (cus[c]) cus[c].abort_all();
    foreach (waves[c, w]) waves[c][w].clear();
    atomic_value.delete();
  endfunction

  // Assert rst_ni for the given number of cycles and wait for edge 1
  task reset_block(int hold);
    reset_hold = hold;
    while (reset_hold != 0) @(negedge vif.clk);
    #2;
  endtask

  function int busy();
    int total = 0;
    foreach (cus[c]) total += cus[c].busy();
    return total;
  endfunction

  function void check_progress();
    if (busy() == 0 || in_reset) last_progress = cycle;
    else if (cycle - last_progress > watchdog_cycles)
      fail_now($sformatf("watchdog: no response for %0d cycles", watchdog_cycles));
    if (cycle > max_cycles) fail_now($sformatf("cycle limit %0d reached", max_cycles));
  endfunction

  // Handshakes
  function void on_issue(rz_tb_txn t);
    int status;
    status = rz_ref_issue(t.cu, t.wf, t.tag, int'(t.req.op), longint'(t.req.addr), t.req.mask,
                          t.req.data, int'(t.req.amo), int'(t.req.size64), longint'(t.req.operand),
                          longint'(t.req.compare), int'(t.req.order), int'(t.req.scope), cycle);
    if (status != 0) tb_note($sformatf("model flagged issue (%0d): %s", status, t.describe()));
    issued++;
    if (trace) tb_note($sformatf("issue %s", t.describe()));
    if (t.has_address()) bank_issued[bank_of(t.req.addr)]++;
  endfunction

  function void on_complete(rz_tb_txn t);
    int status;
    longint latency = t.rsp_cycle - t.issue_cycle;
    status = rz_ref_complete(t.cu, t.tag, t.rsp_data, int'(t.rsp_err), cycle);
    if (status != 0)
      tb_note($sformatf("model flagged response (%0d): %s data %016h err %0d", status,
                        t.describe(), t.rsp_data[63:0], t.rsp_err));
    completed++;
    last_progress = cycle;
    if (trace)
      tb_note($sformatf("done  %s data %016h err %0d", t.describe(), t.rsp_data[63:0], t.rsp_err));

    if ((t.req.op == RZ_OP_STORE || t.req.op == RZ_OP_FENCE) && (t.rsp_err || t.rsp_data != '0))
      tb_error($sformatf("%s: store or fence response with err %0d or nonzero data", t.describe(),
                         t.rsp_err));
    if (t.req.op == RZ_OP_ATOMIC && t.rsp_err && t.rsp_data[63:0] != '0)
      tb_error($sformatf("%s: atomic error response with data %016h", t.describe(),
                         t.rsp_data[63:0]));
    if (t.expect_err >= 0 && int'(t.rsp_err) != t.expect_err)
      tb_error($sformatf("%s: err %0d, expected %0d", t.describe(), t.rsp_err, t.expect_err));
    if (t.req.op == RZ_OP_ATOMIC && !t.rsp_err) atomic_value[t.req.addr] = t.word();

    if (t.label.len() != 0) begin
      $display("latency %s %0d cycles", t.label, latency);
      if (t.max_latency >= 0 && latency > t.max_latency)
        tb_error($sformatf("%s took %0d cycles, limit %0d", t.label, latency, t.max_latency));
    end

    waves[t.cu][t.wf].retire();
  endfunction

  // Wavefront side. Keeps the CU contract: a release waits for every earlier
  // response of its wavefront and nothing follows an acquire until its
  // response.
  task automatic wave_join(int cu, int wf);
    rz_tb_wave w = waves[cu][wf];
    int my_epoch = epoch;
    while (w.outstanding != 0 && epoch == my_epoch) begin
      w.join_wait = 1'b1;
      w.join_sem.get();
    end
  endtask

  task automatic wave_op(int cu, int wf, rz_tb_txn t, bit wait_rsp = 1'b0);
    rz_tb_wave w = waves[cu][wf];
    int my_epoch = epoch;
    t.cu = cu;
    t.wf = wf;
    if (t.is_release()) wave_join(cu, wf);
    while (w.outstanding >= w.max_outstanding && epoch == my_epoch) begin
      w.slot_wait = 1'b1;
      w.slot_sem.get();
    end
    if (epoch != my_epoch) begin
      t.aborted = 1'b1;
      return;
    end
    if (t.has_address()) mem.touch(t.req.addr);
    w.outstanding++;
    t.submit_cycle = cycle;
    cus[cu].pending.push_back(t);
    t.issued_sem.get();
    if (t.aborted) return;
    if (t.is_acquire() || wait_rsp) t.done_sem.get();
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
    #2;
  endtask

  task wait_quiet();
    while (busy() != 0) @(negedge vif.clk);
    #2;
  endtask

  // Verdict
  function void fail_now(string reason);
    tb_error(reason);
    foreach (cus[c]) begin
      foreach (cus[c].inflight[tag]) begin
        rz_tb_txn t = cus[c].inflight[tag];
        $display("  outstanding since %0d: %s", t.issue_cycle, t.describe());
      end
      if (cus[c].driving != null)
        $display("  not accepted since %0d: %s", cus[c].driving.submit_cycle,
                 cus[c].driving.describe());
    end
    rz_ref_report();
    $display("TEST FAILED %s: %s", test_name, reason);
    $finish;
  endfunction

  // Every CU drains its WCB, then a system release writes every dirty L2
  // line back, so the memory holds the final contents
  task flush_and_check_memory(output int findings);
    rz_tb_txn t;
    findings = 0;
    for (int c = 0; c < NumCu; c++) begin
      t = make_fence(RZ_ORD_RELEASE, RZ_SCOPE_AGENT);
      wave_op(c, MaxWaves - 1, t, 1'b1);
    end
    t = make_fence(RZ_ORD_RELEASE, RZ_SCOPE_SYSTEM);
    wave_op(0, MaxWaves - 1, t, 1'b1);
    wait_quiet();
    wait_cycles(10);
    foreach (mem.lines[line]) findings += rz_ref_check_line(ref_line_addr(line), mem.lines[line], cycle);
  endtask

  task finish();
    int final_findings;
    int memory_findings = 0;
    int model_errors;
    wait_quiet();
    wait_cycles(20);
    model_errors = model_errors_earlier + rz_ref_errors();
    if (check_memory) flush_and_check_memory(memory_findings);
    final_findings = rz_ref_final(cycle) + memory_findings;
    rz_ref_report();
    $display("summary %s: %0d requests, %0d responses, %0d cycles, %0d AXI reads, %0d AXI writes",
             test_name, issued, completed, cycle, mem.reads_done, mem.writes_accepted);
    if (final_findings == 0 && model_errors == 0 && tb_error_count == 0)
      $display("TEST PASSED %s", test_name);
    else
      $display("TEST FAILED %s: model errors %0d, final and memory findings %0d, testbench errors %0d",
               test_name, model_errors, final_findings, tb_error_count);
    $finish;
  endtask
endclass
