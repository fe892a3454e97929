// Port trace of the bank (+trace=FILE)

  int              trace_fd = 0;
  longint unsigned trace_cycle = 0;
  string           trace_last[string];

  // A line is written only when a value changes. A payload names the valid
  // that qualifies it, so that the compare can set apart a difference in a
  // value that no neighbour reads.
  function automatic void trace_port(string name, string value, string valid = "-");
    bit first;
    first = !trace_last.exists(name);
    if (first) $fdisplay(trace_fd, "# port %s %s", name, valid);
    if (first || trace_last[name] != value) begin
      $fdisplay(trace_fd, "%0d %s %s", trace_cycle, name, value);
      trace_last[name] = value;
    end
  endfunction

  initial begin
    string path;
    if ($value$plusargs("trace=%s", path)) begin
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0) $fatal(1, "cannot write the port trace %s", path);
      $fdisplay(trace_fd, "# trace rz_l2_bank depth %0d", XbarDepth);
    end
  end

  // Sampled at the rising edge, as the bank sees its inputs
  always @(posedge clk) begin
    if (trace_fd != 0) begin
      // Outputs
      trace_port("xreq_ready_o", $sformatf("%h", xreq_ready));
      trace_port("xreq_done_valid_o", $sformatf("%h", done_valid));
      trace_port("xreq_done_cu_o", $sformatf("%h", done_cu), "xreq_done_valid_o");
      trace_port("xreq_done_lane_o", $sformatf("%h", done_lane), "xreq_done_valid_o");
      trace_port("xreq_done_retry_o", $sformatf("%h", done_retry), "xreq_done_valid_o");
      trace_port("xrsp_valid_o", $sformatf("%h", xrsp_valid));
      trace_port("xrsp_o", $sformatf("%h", xrsp), "xrsp_valid_o");
      trace_port("xrsp_cu_o", $sformatf("%h", xrsp_cu), "xrsp_valid_o");
      trace_port("xrsp_lane_o", $sformatf("%h", xrsp_lane), "xrsp_valid_o");
      trace_port("mem_rd_valid_o", $sformatf("%h", rd_valid));
      trace_port("mem_rd_o", $sformatf("%h", rd), "mem_rd_valid_o");
      trace_port("mem_wb_valid_o", $sformatf("%h", wb_valid));
      trace_port("mem_wb_o", $sformatf("%h", wb), "mem_wb_valid_o");
      trace_port("mem_drain_req_o", $sformatf("%h", drain_req));
      trace_port("err_valid_o", $sformatf("%h", err_valid));
      trace_port("err_addr_o", $sformatf("%h", err_addr), "err_valid_o");
      trace_port("err_cu_o", $sformatf("%h", err_cu), "err_valid_o");
      trace_port("maint_done_o", $sformatf("%h", maint_done));
      trace_port("event_promotion_o", $sformatf("%h", event_promotion));
      trace_port("event_drain_cmd_o", $sformatf("%h", event_drain_cmd));
      trace_port("event_evict_pending_o", $sformatf("%h", event_evict_pending));

      // Inputs
      trace_port("rst_ni", $sformatf("%h", rst_n));
      trace_port("bank_index_i", $sformatf("%h", BankIdW'(BankIndex)));
      trace_port("xreq_valid_i", $sformatf("%h", xreq_valid));
      trace_port("xreq_i", $sformatf("%h", xreq), "xreq_valid_i");
      trace_port("xreq_lane_i", $sformatf("%h", xreq_lane), "xreq_valid_i");
      trace_port("xrsp_credit_normal_i", $sformatf("%h", credit_normal));
      trace_port("xrsp_credit_reserved_i", $sformatf("%h", credit_reserved));
      trace_port("mem_rd_ready_i", $sformatf("%h", rd_ready));
      trace_port("mem_fill_valid_i", $sformatf("%h", fill_valid));
      trace_port("mem_fill_i", $sformatf("%h", fill), "mem_fill_valid_i");
      trace_port("mem_wb_ready_i", $sformatf("%h", wb_ready));
      trace_port("mem_drain_done_i", $sformatf("%h", mem_drain_done));
      trace_port("maint_req_i", $sformatf("%h", maint_req));
      trace_port("maint_invalidate_i", $sformatf("%h", maint_invalidate));

      trace_cycle++;
    end
  end

  final begin
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "# end %0d", trace_cycle);
      $fclose(trace_fd);
    end
  end
