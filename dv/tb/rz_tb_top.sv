// Top-level testbench of rz_scc
module rz_tb_top;
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;
  import rz_tb_pkg::*;

  logic clk = 1'b0;
  always #(ClkPeriod / 2) clk = !clk;

  rz_tb_if tb_if (.clk(clk));

  rz_scc #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (tb_if.rst_n),
      .cu_req_valid_i(tb_if.cu_req_valid),
      .cu_req_ready_o(tb_if.cu_req_ready),
      .cu_req_i      (tb_if.cu_req),
      .cu_rsp_valid_o(tb_if.cu_rsp_valid),
      .cu_rsp_o      (tb_if.cu_rsp),
      .axi_req_o     (tb_if.axi_req),
      .axi_rsp_i     (tb_if.axi_rsp),
      .apb_req_i     (tb_if.apb_req),
      .apb_rsp_o     (tb_if.apb_rsp),
      .irq_o         (tb_if.irq)
  );

  for (genvar port = 0; port < NumPorts; port++) begin : g_axi_check
    rz_tb_axi_check #(
        .Port    (port),
        .NumBanks(NumBanks)
    ) u_axi_check (
        .clk_i (clk),
        .rst_ni(tb_if.rst_n),
        .req_i (tb_if.axi_req[port]),
        .rsp_i (tb_if.axi_rsp[port])
    );
  end

  // Edges since rst_ni rose, saturating at 4
  logic [2:0] reset_edges_q;

  always_ff @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) reset_edges_q <= '0;
    else if (reset_edges_q != 3'd4) reset_edges_q <= reset_edges_q + 3'd1;
  end

  logic [NumPorts-1:0] axi_active;
  for (genvar port = 0; port < NumPorts; port++) begin : g_axi_active
    assign axi_active[port] = tb_if.axi_req[port].aw_valid || tb_if.axi_req[port].w_valid ||
                              tb_if.axi_req[port].ar_valid || tb_if.axi_req[port].r_ready ||
                              tb_if.axi_req[port].b_ready;
  end

  // In reset and up to edge 3 no CU or AXI valid or ready is high
  reset_quiet_a :
  assert property (@(posedge clk) reset_edges_q < 3'd3 |->
                   tb_if.cu_req_ready == '0 && tb_if.cu_rsp_valid == '0 && axi_active == '0)
  else
    $error("output active at reset edge %0d: cu_req_ready %b cu_rsp_valid %b axi %b%s",
           reset_edges_q + 3'd1, tb_if.cu_req_ready, tb_if.cu_rsp_valid, axi_active,
           axi_detail());

  // Rising edges since rst_ni fell and since it rose again, both saturating
  // at 9. E1 is the first rising edge after the fall, and it is told apart
  // by a count of falls because rst_ni may fall only picoseconds before it.
  int unsigned rst_falls = 0;
  int unsigned rst_falls_q = 0;
  int fall_edges_q = 9;
  int release_edges_q = 9;

  always @(negedge tb_if.rst_n) rst_falls++;

  always_ff @(posedge clk) begin
    rst_falls_q <= rst_falls;
    if (rst_falls != rst_falls_q) begin
      fall_edges_q <= 1;
      release_edges_q <= 0;
    end else begin
      if (fall_edges_q < 9) fall_edges_q <= fall_edges_q + 1;
      if (tb_if.rst_n && release_edges_q < 9) release_edges_q <= release_edges_q + 1;
    end
  end

  // An access phase may still complete at E1 to E3. From E4 to release edge
  // 5 PREADY is low, so a waiting transfer completes at release edge 6.
  reset_apb_wait_a :
  assert property (@(posedge clk) rst_falls == rst_falls_q && fall_edges_q >= 3 &&
                   release_edges_q < 5 |-> !tb_if.apb_rsp.pready)
  else
    $error("PREADY high at E%0d after rst_ni fell, release edge %0d", fall_edges_q + 1,
           tb_if.rst_n ? release_edges_q + 1 : 0);

  // PREADY, PRDATA and PSLVERR change only at rising edges of clk_i. irq_o
  // is low from the fall of rst_ni until an APB write completes at release
  // edge 6 or later, because IRQ_ENABLE resets to zero. Both checks start
  // after three rising edges of the power-up reset, before which the APB
  // response is undefined.
  realtime last_rise = -1.0;
  int powerup_edges = 0;
  bit irq_held_low;

  always @(posedge clk) begin
    last_rise = $realtime;
    if (!tb_if.rst_n && powerup_edges < 3) powerup_edges++;
    if (tb_if.rst_n && release_edges_q >= 5 && tb_if.apb_req.psel && tb_if.apb_req.penable &&
        tb_if.apb_req.pwrite && tb_if.apb_rsp.pready)
      irq_held_low = 1'b0;
  end

  always @(tb_if.apb_rsp) begin
    if (powerup_edges >= 3 && $realtime != last_rise)
      tb_error($sformatf("APB response changed at %0.3f ns, %0.3f ns after the last rising edge, rst_ni %b: PREADY %b PRDATA %08h PSLVERR %b",
                         $realtime, $realtime - last_rise, tb_if.rst_n, tb_if.apb_rsp.pready,
                         tb_if.apb_rsp.prdata, tb_if.apb_rsp.pslverr));
  end

  always @(negedge tb_if.rst_n) begin
    irq_held_low = 1'b1;
    #0.001;
    if (powerup_edges >= 3 && tb_if.irq !== 1'b0)
      tb_error($sformatf("irq_o high 1 ps after rst_ni fell at %0.3f ns", $realtime - 0.001));
  end

  always @(posedge tb_if.irq) begin
    if (powerup_edges >= 3 && irq_held_low)
      tb_error($sformatf("irq_o rose at %0.3f ns, before an APB write after the reset",
                         $realtime));
  end

  function automatic string axi_detail();
    string text = "";
    foreach (tb_if.axi_req[port])
      text = {text, $sformatf(" port %0d aw %b w %b ar %b r_ready %b b_ready %b", port,
                              tb_if.axi_req[port].aw_valid, tb_if.axi_req[port].w_valid,
                              tb_if.axi_req[port].ar_valid, tb_if.axi_req[port].r_ready,
                              tb_if.axi_req[port].b_ready)};
    return text;
  endfunction

  // The driver holds a request until it is taken
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu_check
    rz_cu_req_t req;
    rz_cu_req_t req_q;
    logic wait_q;

    assign req = tb_if.cu_req[cu];

    always_ff @(posedge clk or negedge tb_if.rst_n) begin
      if (!tb_if.rst_n) wait_q <= 1'b0;
      else wait_q <= tb_if.cu_req_valid[cu] && !tb_if.cu_req_ready[cu];
    end

    always_ff @(posedge clk) req_q <= req;

    cu_req_stable_a :
    assert property (@(posedge clk) disable iff (!tb_if.rst_n)
                     wait_q |-> tb_if.cu_req_valid[cu] && req == req_q);
  end

  // Flops behind the internal reset that start at 0 see no falling edge at
  // time 0, so they keep their random value until the first rising edge in
  // reset. Assertions start after that edge.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  initial begin
    rz_tb_tests tests;
    tb_if.rst_n = 1'b1;
    tb_if.cu_req_valid = '0;
    foreach (tb_if.axi_rsp[p]) tb_if.axi_rsp[p] = '0;
    tb_if.apb_req = '0;
    #1;
    tb_if.rst_n = 1'b0;
    tests = new(tb_if);
    tests.run();
  end

endmodule
