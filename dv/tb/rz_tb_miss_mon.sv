// Passive monitors of the L2 miss path, bound into every bank by port name

// MSHR lifetimes. An entry must be allocated free, read from memory once for
// its own line, filled, and only then freed.
module rz_tb_mshr_mon
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;
  import rz_tb_miss_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 alloc_i,
    input logic [LineAddrW-1:0] alloc_line_i,
    input logic [  MshrIdW-1:0] alloc_index_o,
    input logic                 replay_done_i,
    input logic [  MshrIdW-1:0] replay_done_index_i,
    input logic                 replay_free_o,
    input logic                 rd_valid_o,
    input logic                 rd_ready_i,
    input logic [LineAddrW-1:0] rd_line_o,
    input logic [  MshrIdW-1:0] rd_mshr_o,
    input logic                 fill_i,
    input logic [  MshrIdW-1:0] fill_index_i,
    input logic                 fill_last_i
);
  // The module has no bank index, so we take it from the first line it
  // allocates
  int bank = -1;

  function automatic int bank_of_line(longint unsigned line);
    return (NumBanks > 1) ? int'(line % NumBanks) : 0;
  endfunction

  function automatic void clear_table();
    if (bank < 0) return;
    foreach (mshr_busy[bank][i]) mshr_busy[bank][i] = 1'b0;
    mshr_count[bank] = 0;
  endfunction

  function automatic void on_fill(int index);
    if (bank < 0 || !mshr_busy[bank][index] || !mshr_read_sent[bank][index]) begin
      monitor_error($sformatf("bank %0d: last fill beat for MSHR %0d, which has no read out", bank,
                              index));
      return;
    end
    if (mshr_filled[bank][index])
      monitor_error($sformatf("bank %0d: second fill of MSHR %0d", bank, index));
    mshr_filled[bank][index] = 1'b1;
    mshr_fill_cycle[bank][index] = now();
  endfunction

  function automatic void on_read(int index, longint unsigned line);
    if (bank < 0 || !mshr_busy[bank][index]) begin
      monitor_error($sformatf("bank %0d: memory read of line %09h for free MSHR %0d", bank, line,
                              index));
      return;
    end
    if (mshr_read_sent[bank][index])
      monitor_error($sformatf("bank %0d: second memory read for MSHR %0d", bank, index));
    if (line != mshr_line[bank][index])
      monitor_error($sformatf("bank %0d: MSHR %0d holds line %09h and reads line %09h", bank,
                              index, mshr_line[bank][index], line));
    mshr_read_sent[bank][index] = 1'b1;
    mshr_read_cycle[bank][index] = now();
  endfunction

  function automatic void on_free(int index);
    longint t = now();
    if (bank < 0 || !mshr_busy[bank][index]) begin
      monitor_error($sformatf("bank %0d: free of idle MSHR %0d", bank, index));
      return;
    end
    if (!mshr_filled[bank][index])
      monitor_error($sformatf("bank %0d: MSHR %0d (line %09h) freed before its fill", bank, index,
                              mshr_line[bank][index]));
    mshr_busy[bank][index] = 1'b0;
    mshr_count[bank]--;
    total_frees[bank]++;
    if (window_open) begin
      frees[bank]++;
      lifetime_sum[bank] += t - mshr_alloc_cycle[bank][index];
      to_read_sum[bank] += mshr_read_cycle[bank][index] - mshr_alloc_cycle[bank][index];
      memory_sum[bank] += mshr_fill_cycle[bank][index] - mshr_read_cycle[bank][index];
      replay_sum[bank] += t - mshr_fill_cycle[bank][index];
    end
  endfunction

  function automatic void on_alloc(int index, longint unsigned line);
    int line_bank = bank_of_line(line);
    if (bank < 0) bank = line_bank;
    if (line_bank != bank) begin
      monitor_error($sformatf("bank %0d: allocation for line %09h of bank %0d", bank, line,
                              line_bank));
      return;
    end
    if (mshr_busy[bank][index]) begin
      monitor_error($sformatf("bank %0d: MSHR %0d allocated for line %09h while it holds %09h",
                              bank, index, line, mshr_line[bank][index]));
      return;
    end
    mshr_busy[bank][index] = 1'b1;
    mshr_read_sent[bank][index] = 1'b0;
    mshr_filled[bank][index] = 1'b0;
    mshr_line[bank][index] = line;
    mshr_alloc_cycle[bank][index] = now();
    mshr_count[bank]++;
    total_allocations[bank]++;
    if (window_open) allocations[bank]++;
  endfunction

  bit trace;

  initial trace = $test$plusargs("bank_trace");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_table();
    end else begin
      if (trace && fill_i)
        $display("@%0d bank %0d fill MSHR %0d beat %0d", now(), bank, fill_index_i, fill_last_i);
      if (trace && replay_done_i)
        $display("@%0d bank %0d replay done MSHR %0d free %0d", now(), bank, replay_done_index_i,
                 replay_free_o);

      if (fill_i && fill_last_i) on_fill(int'(fill_index_i));
      if (rd_valid_o && rd_ready_i) on_read(int'(rd_mshr_o), longint'(rd_line_o));
      if (replay_done_i && replay_free_o) on_free(int'(replay_done_index_i));
      if (alloc_i) on_alloc(int'(alloc_index_o), longint'(alloc_line_i));

      if (window_open && bank >= 0) begin
        inflight_sum[bank] += mshr_count[bank];
        if (mshr_count[bank] > inflight_peak[bank]) inflight_peak[bank] = mshr_count[bank];
        if (mshr_count[bank] == NumMshr) full_cycles[bank]++;
      end
    end
  end
endmodule

// Crossbar heads taken by a bank and their fate, and the drain commands it
// sends. A (CU, lane) has at most one flit in the bank at a time, so each
// done belongs to the last flit taken for its CU and lane.
module rz_tb_bank_mon
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;
  import rz_tb_miss_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [  BankIdW-1:0] bank_index_i,
    input logic                 xreq_valid_i,
    input logic                 xreq_ready_o,
    input rz_xreq_t             xreq_i,
    input rz_lane_e             xreq_lane_i,
    input logic                 xreq_done_valid_o,
    input logic     [CuIdW-1:0] xreq_done_cu_o,
    input rz_lane_e             xreq_done_lane_o,
    input logic                 xreq_done_retry_o,
    input logic                 xrsp_valid_o,
    input rz_xrsp_t             xrsp_o,
    input logic     [CuIdW-1:0] xrsp_cu_o
);
  bit held[NumCu][NumLanes];
  rz_xreq_t held_req[NumCu][NumLanes];
  bit offered[NumCu][NumLanes];
  bit trace;

  initial trace = $test$plusargs("bank_trace");

  function automatic int cu_of(logic [CuIdW-1:0] value);
    return int'(value);
  endfunction

  function automatic longint unsigned line_of(rz_xreq_t req);
    return longint'(req.addr >> OffsetW);
  endfunction

  function automatic bit watched(rz_xreq_t req);
    if (cu_of(req.cu) != watch_cu) return 1'b0;
    if (watch_reads && req.kind == RZ_XREQ_READ) return 1'b1;
    return req.kind == RZ_XREQ_DRAIN_DONE || watch_lines.exists(line_of(req));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (held[c, l]) begin
        held[c][l] = 1'b0;
        offered[c][l] = 1'b0;
      end
    end else begin
      automatic int bank = int'(bank_index_i);

      if (trace && xreq_done_valid_o)
        $display("@%0d bank %0d done cu %0d lane %0d retry %0d", now(), bank, xreq_done_cu_o,
                 xreq_done_lane_o, xreq_done_retry_o);
      if (trace && xreq_valid_i)
        $display("@%0d bank %0d %s cu %0d lane %0d %s 0x%010h", now(), bank,
                 xreq_ready_o ? "take" : "wait", xreq_i.cu, xreq_lane_i, xreq_i.kind.name(),
                 xreq_i.addr);

      // Fate of a flit taken earlier
      if (xreq_done_valid_o) begin
        automatic int cu = cu_of(xreq_done_cu_o);
        automatic int lane = int'(xreq_done_lane_o);
        if (cu >= NumCu || !held[cu][lane]) begin
          monitor_error($sformatf("bank %0d: done for CU %0d lane %0d with no flit taken", bank, cu,
                                  lane));
        end else begin
          automatic rz_xreq_t req = held_req[cu][lane];
          held[cu][lane] = 1'b0;
          if (window_open) begin
            if (xreq_done_retry_o) retries[bank]++;
            else commits[bank]++;
          end
          if (watched(req))
            note_event(bank, line_of(req), xreq_done_retry_o ? EventRetry : EventCommit, req.kind,
                       rz_lane_e'(lane), req.drain);
        end
      end

      if (xreq_valid_i && !xreq_ready_o) head_wait_run[bank]++;
      else head_wait_run[bank] = 0;
      if (window_open && xreq_valid_i && !xreq_ready_o) begin
        head_waits[bank]++;
        if (head_wait_run[bank] > head_wait_longest[bank])
          head_wait_longest[bank] = head_wait_run[bank];
      end

      // First cycle a watched head is offered, taken or not
      if (xreq_valid_i) begin
        automatic int cu = cu_of(xreq_i.cu);
        automatic int lane = int'(xreq_lane_i);
        if (cu < NumCu && !offered[cu][lane] && watched(xreq_i)) begin
          offered[cu][lane] = 1'b1;
          note_event(bank, line_of(xreq_i), EventOffer, xreq_i.kind, xreq_lane_i, xreq_i.drain);
        end
      end

      // Head taken into the pipeline
      if (xreq_valid_i && xreq_ready_o) begin
        automatic int cu = cu_of(xreq_i.cu);
        automatic int lane = int'(xreq_lane_i);
        if (cu >= NumCu || held[cu][lane]) begin
          monitor_error($sformatf("bank %0d: CU %0d lane %0d taken again before its done", bank, cu,
                                  lane));
        end else begin
          held[cu][lane] = 1'b1;
          held_req[cu][lane] = xreq_i;
          offered[cu][lane] = 1'b0;
          if (watched(xreq_i))
            note_event(bank, line_of(xreq_i), EventAccept, xreq_i.kind, xreq_lane_i, xreq_i.drain);
        end
      end

      if (xrsp_valid_o && xrsp_o.kind == RZ_XRSP_DRAIN_CMD && cu_of(xrsp_cu_o) == watch_cu)
        note_event(bank, 0, EventDrainCmd, RZ_XREQ_DRAIN_DONE, RZ_LANE_RESERVED, 1'b1);
    end
  end
endmodule

bind rz_l2_mshr rz_tb_mshr_mon u_tb_mshr_mon (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .alloc_i            (alloc_i),
    .alloc_line_i       (alloc_line_i),
    .alloc_index_o      (alloc_index_o),
    .replay_done_i      (replay_done_i),
    .replay_done_index_i(replay_done_index_i),
    .replay_free_o      (replay_free_o),
    .rd_valid_o         (rd_valid_o),
    .rd_ready_i         (rd_ready_i),
    .rd_line_o          (rd_line_o),
    .rd_mshr_o          (rd_mshr_o),
    .fill_i             (fill_i),
    .fill_index_i       (fill_index_i),
    .fill_last_i        (fill_last_i)
);

bind rz_l2_bank rz_tb_bank_mon u_tb_bank_mon (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .bank_index_i     (bank_index_i),
    .xreq_valid_i     (xreq_valid_i),
    .xreq_ready_o     (xreq_ready_o),
    .xreq_i           (xreq_i),
    .xreq_lane_i      (xreq_lane_i),
    .xreq_done_valid_o(xreq_done_valid_o),
    .xreq_done_cu_o   (xreq_done_cu_o),
    .xreq_done_lane_o (xreq_done_lane_o),
    .xreq_done_retry_o(xreq_done_retry_o),
    .xrsp_valid_o     (xrsp_valid_o),
    .xrsp_o           (xrsp_o),
    .xrsp_cu_o        (xrsp_cu_o)
);
