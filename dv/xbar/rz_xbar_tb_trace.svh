// Port trace of the crossbar (+trace=FILE)

  int    trace_fd = 0;
  int    trace_cycle = 0;
  string trace_last[string];

  // A line is written only when a value changes. A payload names the valid
  // that qualifies it (NAME:BIT for one bit of a vector), so that the compare
  // can set apart a difference in a value that no neighbour reads.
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
      $fdisplay(trace_fd, "# trace rz_xbar %0dx%0d depth %0d", NumCu, NumBanks, XbarDepth);
    end
  end

  // Sampled at the rising edge, as the crossbar sees its inputs. Outputs are
  // written first, because the testbench drives each cycle's inputs from the
  // outputs it saw at the falling edge before.
  always @(posedge clk) begin
    if (trace_fd != 0) begin
      // Outputs
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        trace_port($sformatf("cu_req_credit_normal_o[%0d]", cu),
                   $sformatf("%h", cu_credit_normal[cu]));
        trace_port($sformatf("cu_req_credit_reserved_o[%0d]", cu),
                   $sformatf("%h", cu_credit_reserved[cu]));
      end
      trace_port("bank_req_valid_o", $sformatf("%h", bank_req_valid));
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        string valid;
        valid = $sformatf("bank_req_valid_o:%0d", bank);
        trace_port($sformatf("bank_req_o[%0d]", bank), $sformatf("%h", bank_req[bank]), valid);
        trace_port($sformatf("bank_req_lane_o[%0d]", bank), $sformatf("%h", bank_req_lane[bank]),
                   valid);
        trace_port($sformatf("bank_rsp_credit_normal_o[%0d]", bank),
                   $sformatf("%h", bank_credit_normal[bank]));
        trace_port($sformatf("bank_rsp_credit_reserved_o[%0d]", bank),
                   $sformatf("%h", bank_credit_reserved[bank]));
      end
      trace_port("cu_rsp_valid_o", $sformatf("%h", cu_rsp_valid));
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        trace_port($sformatf("cu_rsp_o[%0d]", cu), $sformatf("%h", cu_rsp[cu]),
                   $sformatf("cu_rsp_valid_o:%0d", cu));
      end

      // Inputs
      trace_port("rst_ni", $sformatf("%h", rst_n));
      trace_port("cu_req_valid_i", $sformatf("%h", cu_req_valid));
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        string valid;
        valid = $sformatf("cu_req_valid_i:%0d", cu);
        trace_port($sformatf("cu_req_i[%0d]", cu), $sformatf("%h", cu_req[cu]), valid);
        trace_port($sformatf("cu_req_banks_i[%0d]", cu), $sformatf("%h", cu_req_banks[cu]), valid);
        trace_port($sformatf("cu_req_lane_i[%0d]", cu), $sformatf("%h", cu_req_lane[cu]), valid);
      end
      trace_port("bank_req_ready_i", $sformatf("%h", bank_req_ready));
      trace_port("bank_done_valid_i", $sformatf("%h", bank_done_valid));
      trace_port("bank_done_retry_i", $sformatf("%h", bank_done_retry));
      trace_port("bank_rsp_valid_i", $sformatf("%h", bank_rsp_valid));
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        string done;
        string valid;
        done  = $sformatf("bank_done_valid_i:%0d", bank);
        valid = $sformatf("bank_rsp_valid_i:%0d", bank);
        trace_port($sformatf("bank_done_cu_i[%0d]", bank), $sformatf("%h", bank_done_cu[bank]),
                   done);
        trace_port($sformatf("bank_done_lane_i[%0d]", bank), $sformatf("%h", bank_done_lane[bank]),
                   done);
        trace_port($sformatf("bank_rsp_i[%0d]", bank), $sformatf("%h", bank_rsp[bank]), valid);
        trace_port($sformatf("bank_rsp_cu_i[%0d]", bank), $sformatf("%h", bank_rsp_cu[bank]),
                   valid);
        trace_port($sformatf("bank_rsp_lane_i[%0d]", bank), $sformatf("%h", bank_rsp_lane[bank]),
                   valid);
      end

      trace_cycle++;
    end
  end

  final begin
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "# end %0d", trace_cycle);
      $fclose(trace_fd);
    end
  end
