// System atomic on a dirty hit while the bank's write-back queue is full

  int unsigned wb_room_atomic_retries = 0;

  always @(posedge clk) begin
    if (rst_n && dut.d_valid && (dut.d_src == rz_l2_pkg::L2_SRC_XREQ) && !dut.d_retry &&
        (dut.d_req.kind == RZ_XREQ_ATOMIC) && rz_l2_pkg::l2_scope_system(dut.d_req.scope) &&
        !dut.walk_busy && dut.walk_turn && !dut.d_cam_hit && (dut.way_match != '0) &&
        dut.dec_retry && !dut.dec_refuse && !dut.wb_room) begin
      wb_room_atomic_retries++;
    end
  end

  // We hold the write-back channel, fill one set with partial lines and
  // write five more lines into it, whose dirty victims fill the queue and its
  // output register. A system atomic on the newest line then hits a dirty
  // copy that has no room to be written back, and is retried until the
  // channel opens.
  task automatic test_sys_atomic_wb_room();
    line_t line;
    int unsigned key;
    logic [63:0] old;
    wb_ready_pct = 0;
    for (int unsigned i = 0; i < L2Ways + 5; i++) begin
      line = make_line(1100 + i, 9);
      write(0, line, 64'h0000_0000_0000_00ff, {448'h0, 64'(32'h5a00 + i)});
    end
    run_until_idle("sys_atomic_wb_room fill");
    if (mem_wbs != 0) fail("write-back left while the channel was held");
    if (32'(dut.wb_count) != 5) begin
      fail($sformatf("write-back queue holds %0d lines, expected 5", dut.wb_count));
    end

    line = make_line(1100 + L2Ways + 4, 9);
    old  = 64'(32'h5a00 + L2Ways + 4);
    atomic_sys(1, line, 0, RZ_AMO_ADD, 1'b1, 64'h100);
    key = last_key(1);
    repeat (200) @(posedge clk);
    if (wb_room_atomic_retries == 0) fail("system atomic never retried for write-back room");
    if (seen_data.exists(key)) fail("system atomic answered while the queue was full");

    wb_ready_pct = 100;
    run_until_idle("sys_atomic_wb_room");
    expect_old(key, old, "system atomic after write-back room");
    read_back("sys_atomic_wb_room");
    $display("INFO sys_atomic_wb_room: %0d retries for write-back room", wb_room_atomic_retries);
  endtask
