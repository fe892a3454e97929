// rz_l2_retire testbench for Icarus Verilog, checked against its own model
module tb_rz_l2_retire;
  import rz_pkg::*;
  import rz_l2_pkg::*;

  localparam int unsigned RetireDepth = 8;
  localparam int unsigned CountW = $clog2(RetireDepth + 1);
  localparam int unsigned WatchdogCycles = 20000;

  logic                 clk;
  logic                 rst_n;
  logic                 access;
  logic                 install;
  logic [   L2SetW-1:0] set;
  logic [   L2WayW-1:0] way;
  logic [    LineW-1:0] install_line;
  logic                 forward;
  logic                 held;
  logic [    LineW-1:0] held_line;
  logic                 push;
  logic [   L2SetW-1:0] push_set;
  logic [   L2WayW-1:0] push_way;
  logic [    LineW-1:0] push_line;
  logic                 pop;
  logic [   L2SetW-1:0] pop_set;
  logic [   L2WayW-1:0] pop_way;
  logic [    LineW-1:0] pop_line;
  logic [   CountW-1:0] count;

  rz_l2_retire #(
      .RetireDepth(RetireDepth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .access_i      (access),
      .install_i     (install),
      .set_i         (set),
      .way_i         (way),
      .install_way_i (way),
      .install_line_i(install_line),
      .forward_o     (forward),
      .held_o        (held),
      .held_line_o   (held_line),
      .push_i        (push),
      .push_set_i    (push_set),
      .push_way_i    (push_way),
      .push_line_i   (push_line),
      .pop_o         (pop),
      .pop_set_o     (pop_set),
      .pop_way_o     (pop_way),
      .pop_line_o    (pop_line),
      .count_o       (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model of the buffer
  logic             model_valid[RetireDepth];
  logic [L2SetW-1:0] model_set  [RetireDepth];
  logic [L2WayW-1:0] model_way  [RetireDepth];
  logic [ LineW-1:0] model_line [RetireDepth];

  int errors;
  int cycle;
  int seed;
  int first_seed;
  string test_name;

  // Events seen, so that a directed test can show it reached its case
  int seen_max_count;
  int seen_merges;
  int seen_pops;
  int seen_blocked_pops;
  int seen_forward_buffered;
  int seen_forward_pushed;
  int seen_forward_miss;
  int seen_installs;

  function automatic int model_count();
    int total;
    total = 0;
    for (int k = 0; k < RetireDepth; k++) if (model_valid[k]) total++;
    return total;
  endfunction

  function automatic int model_find(logic [L2SetW-1:0] line_set, logic [L2WayW-1:0] line_way);
    for (int k = 0; k < RetireDepth; k++) begin
      if (model_valid[k] && model_set[k] == line_set && model_way[k] == line_way) return k;
    end
    return -1;
  endfunction

  function automatic logic model_pop_candidate(int k);
    if (!model_valid[k]) return 1'b0;
    if (push && model_set[k] == push_set && model_way[k] == push_way) return 1'b0;
    if (access && model_set[k][L2SubW-1:0] == set[L2SubW-1:0]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR retire/%s cycle %0d: %s", test_name, cycle, what);
  endtask

  function automatic logic [LineW-1:0] random_line();
    logic [LineW-1:0] line;
    for (int k = 0; k < LineW / 32; k++) line[k*32+:32] = $random(seed);
    return line;
  endfunction

  // Outputs against the model, just before the clock edge. The held line of
  // an access is checked in the next cycle against the model's line as it
  // was at the access.
  int pop_slot;
  logic checked_access = 1'b0;
  logic expect_held = 1'b0;
  logic [LineW-1:0] expect_held_line;

  task automatic check_outputs();
    int slot;
    logic expect_pop;
    logic expect_forward;
    logic [LineW-1:0] expect_line;

    if ($isunknown(count)) fail($sformatf("count_o is %b", count));
    if ($isunknown(pop)) fail($sformatf("pop_o is %b", pop));
    if ($isunknown(forward)) fail($sformatf("forward_o is %b", forward));
    if (checked_access) begin
      if (held !== expect_held) fail($sformatf("held_o %b after the access, model %b", held, expect_held));
      if (expect_held && held_line !== expect_held_line)
        fail("held_line_o differs from the model's line at the access");
    end

    if (count !== CountW'(model_count()))
      fail($sformatf("count_o %0d, model %0d", count, model_count()));

    // Forward
    expect_forward = 1'b0;
    expect_line = 'x;
    slot = model_find(set, way);
    if (push && push_set == set && push_way == way) begin
      expect_forward = 1'b1;
      expect_line = push_line;
    end else if (slot >= 0) begin
      expect_forward = 1'b1;
      expect_line = model_line[slot];
    end
    if (forward !== expect_forward)
      fail($sformatf("forward_o %b for set %0d way %0d, model %b", forward, set, way, expect_forward));
    checked_access = access;
    expect_held = access && !install && expect_forward && !(push && push_set == set && push_way == way);
    expect_held_line = expect_line;
    if (access && expect_forward) begin
      if (push && push_set == set && push_way == way) seen_forward_pushed++;
      else seen_forward_buffered++;
    end
    if (access && !expect_forward) seen_forward_miss++;

    // Pop
    expect_pop = 1'b0;
    for (int k = 0; k < RetireDepth; k++) if (model_pop_candidate(k)) expect_pop = 1'b1;
    if (pop !== expect_pop) fail($sformatf("pop_o %b, model %b", pop, expect_pop));
    if (model_count() > 0 && !expect_pop) seen_blocked_pops++;
    // Entry payloads have no reset, so the pop payload is only checked with pop_o
    pop_slot = -1;
    if (pop === 1'b1) begin
      // Each on its own, Icarus reports a concatenation of these as unknown
      if ($isunknown(pop_set) || $isunknown(pop_way) || $isunknown(pop_line))
        fail("pop payload has X or Z bits");
      pop_slot = model_find(pop_set, pop_way);
      if (pop_slot < 0) begin
        fail($sformatf("pop of set %0d way %0d, which the model does not hold", pop_set, pop_way));
      end else if (!model_pop_candidate(pop_slot)) begin
        fail($sformatf("pop of set %0d way %0d, which is pushed or accessed this cycle", pop_set,
                       pop_way));
        pop_slot = -1;
      end else if (pop_line !== model_line[pop_slot]) begin
        fail($sformatf("pop_line_o for set %0d way %0d differs from the model", pop_set, pop_way));
      end
    end
  endtask

  // Model update at the clock edge, from the inputs and the pop checked above
  task automatic update_model();
    int slot;
    if (pop_slot >= 0) begin
      model_valid[pop_slot] = 1'b0;
      seen_pops++;
    end

    if (install) begin
      slot = model_find(set, way);
      if (slot >= 0) begin
        seen_installs++;
        model_line[slot] = install_line;
      end
    end

    if (push) begin
      slot = model_find(push_set, push_way);
      if (slot >= 0) begin
        model_line[slot] = push_line;
        seen_merges++;
      end else begin
        slot = 0;
        while (slot < RetireDepth && model_valid[slot]) slot++;
        if (slot == RetireDepth) begin
          fail("testbench pushed a new line into a full buffer");
        end else begin
          model_valid[slot] = 1'b1;
          model_set[slot] = push_set;
          model_way[slot] = push_way;
          model_line[slot] = push_line;
        end
      end
    end
    if (model_count() > seen_max_count) seen_max_count = model_count();
  endtask

  // Inputs idle, with defined payloads
  task automatic idle();
    access = 1'b0;
    install = 1'b0;
    set = '0;
    way = '0;
    install_line = '0;
    push = 1'b0;
    push_set = '0;
    push_way = '0;
    push_line = '0;
  endtask

  // One cycle: inputs are set after the falling edge, outputs checked just
  // before the rising edge
  task automatic step();
    #4;
    check_outputs();
    @(posedge clk);
    update_model();
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("cycle watchdog");
      finish_test();
    end
    @(negedge clk);
    idle();
  endtask

  task automatic do_push(input logic [L2SetW-1:0] line_set, input logic [L2WayW-1:0] line_way,
                         input logic [LineW-1:0] line);
    push = 1'b1;
    push_set = line_set;
    push_way = line_way;
    push_line = line;
  endtask

  // D keeps sub-bank sub busy, so nothing in it can retire
  task automatic do_access(input logic [L2SetW-1:0] line_set, input logic [L2WayW-1:0] line_way);
    access = 1'b1;
    set = line_set;
    way = line_way;
  endtask

  function automatic logic [L2SetW-1:0] set_in_sub(int row, int sub);
    return L2SetW'((row << L2SubW) | sub);
  endfunction

  task automatic require(input logic condition, input string what);
    if (!condition) fail({"not reached: ", what});
  endtask

  task automatic finish_test();
    $display("retire/%s: %0d cycles, largest count %0d, %0d merges, %0d pops, %0d installs,", test_name,
             cycle, seen_max_count, seen_merges, seen_pops, seen_installs);
    $display("  forwards of %0d pushed and %0d buffered lines, %0d accesses that missed", seen_forward_pushed,
             seen_forward_buffered, seen_forward_miss);
    if (errors == 0) $display("PASS retire/%s seed %0d", test_name, first_seed);
    else $display("FAIL retire/%s seed %0d: %0d errors", test_name, first_seed, errors);
    $finish;
  endtask

  // Fill the buffer in one sub-bank while D holds it, then let it drain
  task automatic test_count();
    for (int k = 0; k < RetireDepth; k++) begin
      do_access(set_in_sub(15, 1), 4'(15));
      do_push(set_in_sub(k, 1), L2WayW'(k), random_line());
      step();
    end
    for (int k = 0; k < 3; k++) begin
      do_access(set_in_sub(0, 1), 4'(9));
      step();
    end
    while (model_count() > 0) step();
    step();
    require(seen_max_count == RetireDepth, "a full buffer");
    require(seen_pops == RetireDepth, "every entry retired");
  endtask

  // Second pushes of a buffered line overwrite its entry
  task automatic test_merge();
    logic [L2SetW-1:0] line_set;
    line_set = set_in_sub(3, 2);
    for (int k = 0; k < 4; k++) begin
      do_access(set_in_sub(0, 2), 4'(0));
      do_push(line_set, 4'(7), random_line());
      step();
    end
    for (int k = 0; k < RetireDepth - 1; k++) begin
      do_access(set_in_sub(0, 2), 4'(0));
      do_push(set_in_sub(k + 4, 2), 4'(k), random_line());
      step();
    end
    // Buffer full, merges still take no entry
    for (int k = 0; k < 3; k++) begin
      do_access(set_in_sub(0, 2), 4'(0));
      do_push(line_set, 4'(7), random_line());
      step();
    end
    // A merge holds its own entry back while the rest retire
    for (int k = 0; k < RetireDepth + 2; k++) begin
      do_push(line_set, 4'(7), random_line());
      step();
    end
    while (model_count() > 0) step();
    step();
    require(seen_max_count == RetireDepth, "a full buffer");
    require(seen_merges >= 3 + 3 + RetireDepth, "merges");
  endtask

  // Retirement avoids the accessed sub-bank and the line being pushed
  task automatic test_pop();
    for (int sub = 0; sub < L2SubBanks; sub++) begin
      for (int k = 0; k < 2; k++) begin
        do_access(set_in_sub(9, 0), 4'(0));
        if (sub != 0) access = 1'b0;
        do_push(set_in_sub(k, sub), 4'(sub), random_line());
        step();
      end
    end
    for (int sub = 0; sub < L2SubBanks; sub++) begin
      for (int k = 0; k < 3; k++) begin
        do_access(set_in_sub(12, sub), 4'(2));
        step();
      end
    end
    while (model_count() > 0) step();
    step();
    require(seen_pops >= 2 * L2SubBanks, "retirement of every line");
    require(seen_blocked_pops > 0, "an entry held by its sub-bank");
  endtask

  // Reads of a buffered line, of a line pushed in the same cycle, and of a
  // line whose entry an install replaced
  task automatic test_forward();
    do_access(set_in_sub(5, 3), 4'(1));
    do_push(set_in_sub(5, 3), 4'(1), random_line());
    step();
    for (int k = 0; k < 3; k++) begin
      do_access(set_in_sub(5, 3), 4'(1));
      step();
    end
    // Same cycle push onto a buffered line: the pushed line wins
    do_access(set_in_sub(5, 3), 4'(1));
    do_push(set_in_sub(5, 3), 4'(1), random_line());
    step();
    // Other way of the same set and another set are not forwarded
    do_access(set_in_sub(5, 3), 4'(2));
    step();
    do_access(set_in_sub(6, 3), 4'(1));
    step();
    // Installs over the buffered line, back to back and then alone
    for (int k = 0; k < 2; k++) begin
      do_access(set_in_sub(5, 3), 4'(1));
      install = 1'b1;
      install_line = random_line();
      step();
      if (k == 1) begin
        do_access(set_in_sub(5, 3), 4'(1));
        step();
      end
    end
    // Push of another line while D reads the first, then a read of it
    do_access(set_in_sub(5, 3), 4'(1));
    do_push(set_in_sub(2, 3), 4'(4), random_line());
    step();
    do_access(set_in_sub(2, 3), 4'(4));
    step();
    while (model_count() > 0) step();
    do_access(set_in_sub(5, 3), 4'(1));
    step();
    require(seen_forward_pushed >= 2, "forwards of a pushed line");
    require(seen_forward_buffered >= 6, "forwards of a buffered line");
    require(seen_forward_miss >= 3, "accesses that miss the buffer");
    require(seen_installs == 2, "installs into an entry");
  endtask

  // Random traffic in a few lines, with the bank's rules: no new line into a
  // full buffer, and no install into a line pushed in the same cycle. Each phase
  // has a busy sub-bank that takes most accesses and pushes, so the buffer
  // fills up behind it.
  function automatic int pick_sub(int busy_sub);
    if ($random(seed) % 4 != 0) return busy_sub;
    return $random(seed) & 3;
  endfunction

  task automatic test_random();
    int busy_sub;
    for (int n = 0; n < 4000; n++) begin
      if (n % 200 == 0) busy_sub = $random(seed) & 3;
      if ($random(seed) % 8 != 0) begin
        do_access(set_in_sub($random(seed) & 3, pick_sub(busy_sub)), L2WayW'($random(seed) & 1));
        if ($random(seed) % 4 == 0) begin
          install = 1'b1;
          install_line = random_line();
        end
      end
      if ($random(seed) % 2 == 0) begin
        do_push(set_in_sub($random(seed) & 3, pick_sub(busy_sub)), L2WayW'($random(seed) & 1),
                random_line());
        if (model_find(push_set, push_way) < 0 && model_count() == RetireDepth) push = 1'b0;
        if (install && push && push_set == set && push_way == way) install = 1'b0;
      end
      step();
    end
    while (model_count() > 0) step();
    step();
    require(seen_max_count == RetireDepth, "a full buffer");
    require(seen_merges > 100 && seen_pops > 100 && seen_installs > 10, "merges, pops and installs");
    require(seen_forward_pushed > 10 && seen_forward_buffered > 100, "forwards");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    seen_max_count = 0;
    seen_merges = 0;
    seen_pops = 0;
    seen_blocked_pops = 0;
    seen_forward_buffered = 0;
    seen_forward_pushed = 0;
    seen_forward_miss = 0;
    seen_installs = 0;
    pop_slot = -1;
    for (int k = 0; k < RetireDepth; k++) begin
      model_valid[k] = 1'b0;
      model_set[k] = '0;
      model_way[k] = '0;
      model_line[k] = '0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "count";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    first_seed = seed;

    // Reset with every input driven
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step();

    if (test_name == "count") test_count();
    else if (test_name == "merge") test_merge();
    else if (test_name == "pop") test_pop();
    else if (test_name == "forward") test_forward();
    else if (test_name == "random") test_random();
    else fail({"unknown test ", test_name});
    finish_test();
  end

endmodule
