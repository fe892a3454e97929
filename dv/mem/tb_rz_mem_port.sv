// Unit testbench for rz_mem_port
module tb_rz_mem_port
  import rz_pkg::*;
#(
    parameter int unsigned NumPortBanks = 2,
    parameter int unsigned WbqDepth = 16
);

  localparam rz_cfg_t Cfg = '{
      num_cu: RzDefaultCfg.num_cu,
      num_banks: RzDefaultCfg.num_banks,
      det_entries: RzDefaultCfg.det_entries,
      sync_slots: RzDefaultCfg.sync_slots,
      xbar_depth: RzDefaultCfg.xbar_depth,
      wbq_depth: WbqDepth,
      addr_w: RzDefaultCfg.addr_w
  };
  localparam int unsigned NumMshrs = 64;
  localparam int unsigned NumIds = 128;
  localparam int unsigned Latency = 200;
  localparam int unsigned MaxDrainLag = 2;
  localparam int unsigned MaxReported = 20;
  localparam int unsigned BankBits = (NumPortBanks > 1) ? 1 : 0;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineW-1:0] data_t;
  typedef logic [LineBytes-1:0] strb_t;

  // OP_WB_READ offers a write-back and a read of one line in the same cycle,
  // and OP_WB_DRAIN a write-back and a drain request
  typedef enum int {
    OP_READ,
    OP_WB,
    OP_DRAIN,
    OP_IDLE,
    OP_WB_READ,
    OP_WB_DRAIN
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    line_t       line;
    data_t       data;
    strb_t       strb;
    int unsigned cycles;
  } op_t;

  // Clock and reset
  logic clk = 1'b0;
  // Reset starts high so the flops see a falling edge
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic         [NumPortBanks-1:0] rd_valid;
  logic         [NumPortBanks-1:0] rd_ready;
  rz_mem_rd_t                      rd           [NumPortBanks];
  logic         [NumPortBanks-1:0] fill_valid;
  rz_mem_fill_t                    fill         [NumPortBanks];
  logic         [NumPortBanks-1:0] wb_valid;
  logic         [NumPortBanks-1:0] wb_ready;
  rz_mem_wb_t                      wb           [NumPortBanks];
  logic         [NumPortBanks-1:0] drain_req;
  logic         [NumPortBanks-1:0] drain_done;
  rz_axi_req_t                     axi_req;
  rz_axi_rsp_t                     axi_rsp;
  logic                            rd_err_valid;
  logic         [       AddrW-1:0] rd_err_addr;
  logic                            wr_err_valid;
  logic         [       AddrW-1:0] wr_err_addr;

  rz_mem_port #(
      .Cfg         (Cfg),
      .NumPortBanks(NumPortBanks)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready),
      .rd_i          (rd),
      .fill_valid_o  (fill_valid),
      .fill_o        (fill),
      .wb_valid_i    (wb_valid),
      .wb_ready_o    (wb_ready),
      .wb_i          (wb),
      .drain_req_i   (drain_req),
      .drain_done_o  (drain_done),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .rd_err_valid_o(rd_err_valid),
      .rd_err_addr_o (rd_err_addr),
      .wr_err_valid_o(wr_err_valid),
      .wr_err_addr_o (wr_err_addr)
  );

  // Knobs, in percent unless noted
  int unsigned     ar_ready_pct = 100;
  int unsigned     aw_ready_pct = 100;
  int unsigned     w_ready_pct = 100;
  int unsigned     r_valid_pct = 100;
  int unsigned     b_valid_pct = 100;
  int unsigned     rd_err_permille = 0;
  int unsigned     wr_err_permille = 0;
  int unsigned     jitter = 32;
  int unsigned     rd_pct = 0;
  int unsigned     wb_pct = 0;
  int unsigned     wb_with_b_pct = 0;
  int unsigned     drain_permille = 0;
  int unsigned     pool_lines = 16;
  bit              wide_pool = 1'b0;

  longint unsigned cycle = 0;
  int unsigned     failures = 0;
  string           test_name;
  string           result_note = "";

  function automatic void fail(string msg);
    failures++;
    if (failures <= MaxReported) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic int unsigned chance(int unsigned pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  function automatic data_t random_line_data();
    data_t value;
    for (int word = 0; word < LineW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Contents of a line nobody has written
  function automatic data_t initial_data(line_t line);
    data_t value;
    for (int word = 0; word < LineW / 32; word++) begin
      value[word*32+:32] = (line[31:0] * 32'h9E3779B1) ^ (32'(word) * 32'h85EBCA77)
          ^ {30'd0, line[33:32]};
    end
    return value;
  endfunction

  function automatic data_t merge(data_t old_data, data_t new_data, strb_t strb);
    data_t value = old_data;
    for (int byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      if (strb[byte_idx]) value[byte_idx*8+:8] = new_data[byte_idx*8+:8];
    end
    return value;
  endfunction

  function automatic int unsigned bank_of_id(logic [AxiIdW-1:0] id);
    return (NumPortBanks > 1) ? 32'(id[AxiIdW-1]) : 0;
  endfunction

  // AXI slave model

  data_t                        model_mem       [      line_t];

  // Reads by ID
  bit                           rd_active       [      NumIds];
  line_t                        rd_line         [      NumIds];
  data_t                        rd_data         [      NumIds];
  longint unsigned              rd_due          [      NumIds];
  int unsigned                  rd_next_beat    [      NumIds];
  bit                           rd_beat_err     [      NumIds] [2];
  bit                           rd_err_seen     [      NumIds];
  longint unsigned              ar_cycle_of_line[      line_t];

  // Writes
  logic            [AxiIdW-1:0] aw_id_q         [           $];
  line_t                        aw_line_q       [           $];
  int unsigned                  w_beat = 0;
  logic            [ BeatW-1:0] w_low_data;
  logic            [      31:0] w_low_strb;
  line_t                        b_line_q        [NumPortBanks] [$];
  data_t                        b_data_q        [NumPortBanks] [$];
  strb_t                        b_strb_q        [NumPortBanks] [$];
  longint unsigned              b_due_q         [NumPortBanks] [$];
  longint unsigned              b_last_due      [NumPortBanks];
  int unsigned                  b_bank_sel = 0;
  bit                           r_taken;
  bit                           b_taken;
  bit                           b_next_valid;
  int unsigned                  b_next_bank;

  // Expected error reports
  logic            [ AddrW-1:0] exp_rd_err      [           $];
  logic            [ AddrW-1:0] exp_wr_err      [           $];

  function automatic data_t model_read(line_t line);
    return model_mem.exists(line) ? model_mem[line] : initial_data(line);
  endfunction

  // Bank drivers and expectations

  op_t             ops                    [NumPortBanks] [       $];
  int unsigned     idle_left              [NumPortBanks];
  data_t           shadow_mem             [      line_t];
  bit              mshr_busy              [NumPortBanks] [NumMshrs];
  bit              mshr_sent              [NumPortBanks] [NumMshrs];
  line_t           mshr_line              [NumPortBanks] [NumMshrs];
  data_t           mshr_expect            [NumPortBanks] [NumMshrs];
  int unsigned     mshr_beat              [NumPortBanks] [NumMshrs];
  longint unsigned mshr_req_cycle         [NumPortBanks] [NumMshrs];
  int unsigned     reading                [NumPortBanks] [  line_t];
  int unsigned     mshrs_busy             [NumPortBanks];

  // Write-backs handed over, in order, until their W data is checked
  line_t           exp_wb_line            [NumPortBanks] [       $];
  data_t           exp_wb_data            [NumPortBanks] [       $];
  strb_t           exp_wb_strb            [NumPortBanks] [       $];

  // Write-backs handed over and not yet acknowledged by B
  line_t           pend_line              [NumPortBanks] [       $];
  longint unsigned pend_cycle             [NumPortBanks] [       $];

  // Drains
  longint unsigned handed                 [NumPortBanks];
  longint unsigned b_count                [NumPortBanks];
  bit              drain_out              [NumPortBanks];
  longint unsigned drain_target           [NumPortBanks];
  longint unsigned drain_reach            [NumPortBanks];
  bit              drain_reached          [NumPortBanks];
  int unsigned     drains_done = 0;
  longint unsigned activity_cycle = 0;

  // Statistics
  longint unsigned lines_read = 0;
  longint unsigned lines_written = 0;
  longint unsigned b_cycle_of_line        [      line_t];
  longint unsigned window_read_start = 0;
  longint unsigned window_read_end = 0;
  longint unsigned window_write_start = 0;
  longint unsigned window_write_end = 0;
  longint unsigned window_lines = 0;
  int unsigned     rd_err_reports = 0;
  int unsigned     wr_err_reports = 0;

  // Handover cycles by line, whether the other bank was held off at a
  // write-back's handover, and drains requested with a handover
  longint unsigned wb_hand_cycle          [      line_t];
  longint unsigned rd_hand_cycle          [      line_t];
  bit              other_held_at_wb       [      line_t];
  int unsigned     drains_with_handover   [NumPortBanks];

  // Reset handling
  longint unsigned release_cycle = 0;
  longint unsigned first_rd_accept = 0;
  longint unsigned first_wb_accept = 0;

  function automatic line_t pick_line(int unsigned bank);
    line_t line;
    if (wide_pool) begin
      line = line_t'({$urandom(), $urandom()});
    end else begin
      line = line_t'($urandom_range(pool_lines - 1));
      // Every fourth line has a twin that differs only above the hazard tag
      if (line[1:0] == 2'd3 && chance(50)) line[24] = 1'b1;
    end
    if (NumPortBanks > 1) line[0] = 1'(bank);
    return line;
  endfunction

  function automatic void reset_bench();
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      ops[bank].delete();
      idle_left[bank] = 0;
      for (int mshr = 0; mshr < NumMshrs; mshr++) begin
        mshr_busy[bank][mshr] = 1'b0;
        mshr_sent[bank][mshr] = 1'b0;
      end
      reading[bank].delete();
      mshrs_busy[bank] = 0;
      exp_wb_line[bank].delete();
      exp_wb_data[bank].delete();
      exp_wb_strb[bank].delete();
      pend_line[bank].delete();
      pend_cycle[bank].delete();
      handed[bank] = 0;
      b_count[bank] = 0;
      drain_out[bank] = 1'b0;
      drain_reached[bank] = 1'b0;
      b_line_q[bank].delete();
      b_data_q[bank].delete();
      b_strb_q[bank].delete();
      b_due_q[bank].delete();
      b_last_due[bank] = 0;
    end
    for (int id = 0; id < NumIds; id++) begin
      rd_active[id]   = 1'b0;
      rd_err_seen[id] = 1'b0;
    end
    aw_id_q.delete();
    aw_line_q.delete();
    w_beat = 0;
    first_rd_accept = 0;
    first_wb_accept = 0;
    exp_rd_err.delete();
    exp_wr_err.delete();
    // Writes still queued are lost with the reset, so memory as the model
    // holds it becomes the new expectation.
    shadow_mem = model_mem;
  endfunction

  // One clock edge

  // Requests queued in reset_ops are presented while the port is still in
  // reset and must be taken on the second edge after release.
  bit in_reset_q = 1'b0;
  bit reset_ops = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check_quiet();
      axi_rsp <= '0;
      if (!in_reset_q) begin
        reset_bench();
        rd_valid <= '0;
        wb_valid <= '0;
        if (reset_ops) begin
          for (int bank = 0; bank < NumPortBanks; bank++) begin
            line_t line;
            line = pick_line(bank);
            ops[bank].push_back(make_op(OP_READ, line));
            ops[bank].push_back(make_op(OP_WB, line + line_t'(NumPortBanks)));
          end
        end
      end else begin
        drive_banks();
      end
      in_reset_q = 1'b1;
      drain_req <= '0;
    end else begin
      in_reset_q = 1'b0;
      observe_bank_side();
      observe_axi();
      drive_axi();
      drive_banks();
    end
  end

  task automatic check_quiet();
    if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready
        || axi_req.b_ready) begin
      fail("AXI valid or ready high in reset");
    end
    if (rd_ready != '0 || wb_ready != '0 || fill_valid != '0 || drain_done != '0) begin
      fail("bank-side ready or valid high in reset");
    end
  endtask

  // Bank-side handshakes and checks, in the order the port sees them
  task automatic observe_bank_side();
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      // Drain done, checked drains_before this edge's B responses count
      if (drain_done[bank]) begin
        if (!drain_out[bank]) fail($sformatf("bank %0d drain done without request", bank));
        else if (b_count[bank] < drain_target[bank]) begin
          fail($sformatf(
               "bank %0d drain done early: %0d of %0d acknowledged",
               bank,
               b_count[bank],
               drain_target[bank]
               ));
        end
        drain_out[bank] = 1'b0;
        drain_reached[bank] = 1'b0;
        drains_done++;
      end

      // Write-back handover
      if (wb_valid[bank] && wb_ready[bank]) begin
        if (first_wb_accept == 0) first_wb_accept = cycle;
        shadow_mem[wb[bank].line] = merge(
            shadow_mem.exists(
                wb[bank].line
            ) ? shadow_mem[wb[bank].line] : initial_data(
                wb[bank].line
            ),
            wb[bank].data,
            wb[bank].strb
        );
        exp_wb_line[bank].push_back(wb[bank].line);
        exp_wb_data[bank].push_back(wb[bank].data);
        exp_wb_strb[bank].push_back(wb[bank].strb);
        pend_line[bank].push_back(wb[bank].line);
        pend_cycle[bank].push_back(cycle);
        handed[bank]++;
        wb_hand_cycle[wb[bank].line] = cycle;
        other_held_at_wb[wb[bank].line] = (NumPortBanks > 1) && wb_valid[1-bank]
            && !wb_ready[1-bank];
        if (drain_req[bank]) drains_with_handover[bank]++;
      end

      // Drain request, covering this edge's handover
      if (drain_req[bank]) begin
        drain_out[bank] = 1'b1;
        drain_target[bank] = handed[bank];
        drain_reached[bank] = 1'b0;
      end

      // Read request
      if (rd_valid[bank] && rd_ready[bank]) begin
        int unsigned mshr = rd[bank].mshr;
        if (first_rd_accept == 0) first_rd_accept = cycle;
        mshr_sent[bank][mshr] = 1'b1;
        mshr_expect[bank][mshr] = shadow_mem.exists(rd[bank].line) ? shadow_mem[rd[bank].line] :
            initial_data(rd[bank].line);
        mshr_req_cycle[bank][mshr] = cycle;
        rd_hand_cycle[rd[bank].line] = cycle;
      end

      // Fill beats
      if (fill_valid[bank]) check_fill(bank);
    end

    // Error reports
    if (rd_err_valid) begin
      rd_err_reports++;
      if (exp_rd_err.size() == 0) fail($sformatf("unexpected read error at %h", rd_err_addr));
      else begin
        logic [AddrW-1:0] expected = exp_rd_err.pop_front();
        if (rd_err_addr != expected) begin
          fail($sformatf("read error address %h, expected %h", rd_err_addr, expected));
        end
      end
    end
    if (wr_err_valid) begin
      wr_err_reports++;
      if (exp_wr_err.size() == 0) fail($sformatf("unexpected write error at %h", wr_err_addr));
      else begin
        logic [AddrW-1:0] expected = exp_wr_err.pop_front();
        if (wr_err_addr != expected) begin
          fail($sformatf("write error address %h, expected %h", wr_err_addr, expected));
        end
      end
    end
  endtask

  task automatic check_fill(int bank);
    int unsigned mshr = fill[bank].mshr;
    int unsigned id = (bank << MshrIdW) | mshr;
    int unsigned beat;
    if (!mshr_sent[bank][mshr]) begin
      fail($sformatf("fill for idle MSHR %0d of bank %0d", mshr, bank));
      return;
    end
    beat = mshr_beat[bank][mshr];
    if (fill[bank].last != (beat == 1)) begin
      fail($sformatf("bank %0d MSHR %0d beat %0d has last=%0b", bank, mshr, beat, fill[bank].last));
    end
    if (fill[bank].err != rd_beat_err[id][beat]) begin
      fail($sformatf(
           "bank %0d MSHR %0d beat %0d err=%0b, slave sent %0b",
           bank,
           mshr,
           beat,
           fill[bank].err,
           rd_beat_err[id][beat]
           ));
    end else if (!fill[bank].err
                 && fill[bank].data != mshr_expect[bank][mshr][beat*BeatW+:BeatW]) begin
      fail($sformatf(
           "bank %0d MSHR %0d line %h beat %0d data %h, expected %h",
           bank,
           mshr,
           mshr_line[bank][mshr],
           beat,
           fill[bank].data[31:0],
           mshr_expect[bank][mshr][beat*BeatW+:32]
           ));
    end
    if (beat == 1) begin
      mshr_busy[bank][mshr] = 1'b0;
      mshr_sent[bank][mshr] = 1'b0;
      lines_read++;
      if (lines_read == window_lines) window_read_start = cycle;
      if (lines_read == 2 * window_lines) window_read_end = cycle;
      if (reading[bank].exists(mshr_line[bank][mshr])) begin
        reading[bank].delete(mshr_line[bank][mshr]);
      end
      mshrs_busy[bank]--;
    end else begin
      mshr_beat[bank][mshr] = 1;
    end
  endtask

  // AXI handshakes seen by the slave
  task automatic observe_axi();
    // AR drains_before B, so a read sent in the same cycle as its write's B is caught
    if (axi_req.ar_valid && axi_rsp.ar_ready) accept_ar();
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      if (axi_req.aw.len != 8'd1 || axi_req.aw.size != 3'd5 || axi_req.aw.burst != AxiBurstIncr
          || axi_req.aw.addr[OffsetW-1:0] != '0 || axi_req.aw.id[MshrIdW-1:0] != '0) begin
        fail($sformatf("bad AW %p", axi_req.aw));
      end
      aw_id_q.push_back(axi_req.aw.id);
      aw_line_q.push_back(axi_req.aw.addr[AddrW-1:OffsetW]);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) accept_w();
    r_taken = axi_rsp.r_valid && axi_req.r_ready;
    b_taken = axi_rsp.b_valid && axi_req.b_ready;
    if (b_taken) accept_b();
  endtask

  task automatic accept_ar();
    logic [AxiIdW-1:0] id = axi_req.ar.id;
    line_t line = axi_req.ar.addr[AddrW-1:OffsetW];
    int unsigned bank = bank_of_id(id);
    int unsigned mshr = id[MshrIdW-1:0];
    if (axi_req.ar.len != 8'd1 || axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstIncr
        || axi_req.ar.addr[OffsetW-1:0] != '0) begin
      fail($sformatf("bad AR %p", axi_req.ar));
    end
    if (rd_active[id]) fail($sformatf("AR reuses outstanding ID %0d", id));
    if (!mshr_sent[bank][mshr] || mshr_line[bank][mshr] != line) begin
      fail($sformatf("AR ID %0d line %h matches no request", id, line));
    end else begin
      // Read after write-back order
      for (int idx = 0; idx < pend_line[bank].size(); idx++) begin
        if (pend_line[bank][idx] == line
            && pend_cycle[bank][idx] <= mshr_req_cycle[bank][mshr]) begin
          fail($sformatf("AR for line %h overtook its write-back", line));
          break;
        end
      end
    end
    rd_active[id] = 1'b1;
    rd_line[id] = line;
    rd_data[id] = model_read(line);
    rd_due[id] = cycle + Latency + $urandom_range(jitter);
    rd_next_beat[id] = 0;
    rd_err_seen[id] = 1'b0;
    ar_cycle_of_line[line] = cycle;
  endtask

  task automatic accept_w();
    if (aw_id_q.size() == 0) begin
      fail("W beat drains_before its AW");
      return;
    end
    if (axi_req.w.last != (w_beat == 1))
      fail($sformatf("W beat %0d has last=%0b", w_beat, axi_req.w.last));
    if (w_beat == 0) begin
      w_low_data = axi_req.w.data;
      w_low_strb = axi_req.w.strb;
      w_beat = 1;
    end else begin
      logic [AxiIdW-1:0] id = aw_id_q.pop_front();
      line_t line = aw_line_q.pop_front();
      int unsigned bank = bank_of_id(id);
      data_t data = {axi_req.w.data, w_low_data};
      strb_t strb = {axi_req.w.strb, w_low_strb};
      w_beat = 0;
      if (exp_wb_line[bank].size() == 0) fail($sformatf("write to %h never handed over", line));
      else begin
        line_t exp_line = exp_wb_line[bank].pop_front();
        data_t exp_data = exp_wb_data[bank].pop_front();
        strb_t exp_strb = exp_wb_strb[bank].pop_front();
        if (line != exp_line || strb != exp_strb || data != exp_data) begin
          fail($sformatf(
               "bank %0d write %h/%h differs from handover %h/%h",
               bank,
               line,
               strb,
               exp_line,
               exp_strb
               ));
        end
      end
      b_line_q[bank].push_back(line);
      b_data_q[bank].push_back(data);
      b_strb_q[bank].push_back(strb);
      b_last_due[bank] = (cycle + Latency + $urandom_range(jitter) > b_last_due[bank]) ?
          cycle + Latency + $urandom_range(jitter) : b_last_due[bank] + 1;
      b_due_q[bank].push_back(b_last_due[bank]);
    end
  endtask

  // The write lands in memory when its B is accepted
  task automatic accept_b();
    int unsigned bank = bank_of_id(axi_rsp.b.id);
    line_t line = b_line_q[bank].pop_front();
    model_mem[line] =
        merge(model_read(line), b_data_q[bank].pop_front(), b_strb_q[bank].pop_front());
    void'(b_due_q[bank].pop_front());
    if (axi_rsp.b.resp != AxiRespOkay) exp_wr_err.push_back({line, OffsetW'(0)});
    if (pend_line[bank].size() == 0 || pend_line[bank][0] != line) begin
      fail($sformatf("B for line %h out of handover order", line));
    end else begin
      void'(pend_line[bank].pop_front());
      void'(pend_cycle[bank].pop_front());
    end
    b_count[bank]++;
    lines_written++;
    b_cycle_of_line[line] = cycle;
    if (lines_written == window_lines) window_write_start = cycle;
    if (lines_written == 2 * window_lines) window_write_end = cycle;
  endtask

  // Next slave outputs
  task automatic drive_axi();
    rz_axi_rsp_t rsp_next = axi_rsp;
    bit r_busy = axi_rsp.r_valid && !r_taken;
    bit b_busy = axi_rsp.b_valid && !b_taken;

    rsp_next.ar_ready = chance(ar_ready_pct) != 0;
    rsp_next.aw_ready = chance(aw_ready_pct) != 0;
    rsp_next.w_ready  = chance(w_ready_pct) != 0;

    // R: any due read, any beat order across IDs
    if (!r_busy && chance(r_valid_pct) != 0) begin
      int unsigned candidates[$];
      for (int id = 0; id < NumIds; id++) begin
        if (rd_active[id] && rd_due[id] <= cycle) candidates.push_back(id);
      end
      if (candidates.size() != 0) begin
        int unsigned id = candidates[$urandom_range(candidates.size()-1)];
        int unsigned beat = rd_next_beat[id];
        bit err = ($urandom_range(999) < rd_err_permille);
        rsp_next.r_valid = 1'b1;
        rsp_next.r.id = AxiIdW'(id);
        rsp_next.r.last = (beat == 1);
        rsp_next.r.resp = err ? (chance(50) != 0 ? AxiRespSlverr : AxiRespDecerr) : AxiRespOkay;
        rsp_next.r.data = err ? ~rd_data[id][beat*BeatW+:BeatW] : rd_data[id][beat*BeatW+:BeatW];
        rd_beat_err[id][beat] = err;
        if (err && !rd_err_seen[id]) begin
          exp_rd_err.push_back({rd_line[id], OffsetW'(0)});
          rd_err_seen[id] = 1'b1;
        end
        if (beat == 1) rd_active[id] = 1'b0;
        else rd_next_beat[id] = 1;
      end else begin
        rsp_next.r_valid = 1'b0;
      end
    end else if (!r_busy) begin
      rsp_next.r_valid = 1'b0;
    end

    // B: banks in turn, each in order
    if (!b_busy && chance(b_valid_pct) != 0) begin
      rsp_next.b_valid = 1'b0;
      for (int step = 0; step < NumPortBanks; step++) begin
        int unsigned bank = (b_bank_sel + step) % NumPortBanks;
        if (!rsp_next.b_valid && b_due_q[bank].size() != 0 && b_due_q[bank][0] <= cycle) begin
          bit err = ($urandom_range(999) < wr_err_permille);
          rsp_next.b_valid = 1'b1;
          rsp_next.b.id = AxiIdW'(bank << MshrIdW);
          rsp_next.b.resp = err ? (chance(50) != 0 ? AxiRespSlverr : AxiRespDecerr) : AxiRespOkay;
          b_bank_sel = (bank + 1) % NumPortBanks;
          b_next_bank = bank;
        end
      end
    end else if (!b_busy) begin
      rsp_next.b_valid = 1'b0;
    end

    b_next_valid = rsp_next.b_valid && !b_busy;
    axi_rsp <= rsp_next;
  endtask

  // Next bank-side requests
  task automatic drive_banks();
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      bit rd_held = rd_valid[bank] && !rd_ready[bank];
      bit wb_held = wb_valid[bank] && !wb_ready[bank];
      bit issue_rd = 1'b0;
      bit issue_wb = 1'b0;
      bit issue_drain = 1'b0;
      line_t rd_line_next = '0;
      op_t wb_op;

      if (drain_out[bank] && !drain_reached[bank] && b_count[bank] >= drain_target[bank]) begin
        drain_reached[bank] = 1'b1;
        drain_reach[bank]   = cycle;
      end
      if (drain_out[bank] && drain_reached[bank] && cycle > drain_reach[bank] + MaxDrainLag) begin
        fail($sformatf("bank %0d drain done late", bank));
        drain_out[bank] = 1'b0;
      end

      if (idle_left[bank] != 0) begin
        idle_left[bank]--;
      end else if (ops[bank].size() != 0) begin
        op_t op = ops[bank][0];
        case (op.kind)
          OP_READ: begin
            if (!rd_held && mshrs_busy[bank] < NumMshrs && !reading[bank].exists(
                    op.line
                ) && !(wb_held && wb[bank].line == op.line)) begin
              issue_rd = 1'b1;
              rd_line_next = op.line;
              void'(ops[bank].pop_front());
            end
          end
          OP_WB: begin
            if (!wb_held && !reading[bank].exists(op.line)) begin
              issue_wb = 1'b1;
              wb_op = op;
              void'(ops[bank].pop_front());
            end
          end
          OP_DRAIN: begin
            if (!drain_out[bank]) begin
              issue_drain = 1'b1;
              void'(ops[bank].pop_front());
            end
          end
          OP_WB_READ: begin
            if (!rd_held && !wb_held && mshrs_busy[bank] < NumMshrs && !reading[bank].exists(
                    op.line
                )) begin
              issue_rd = 1'b1;
              rd_line_next = op.line;
              issue_wb = 1'b1;
              wb_op = op;
              void'(ops[bank].pop_front());
            end
          end
          OP_WB_DRAIN: begin
            if (!wb_held && !drain_out[bank] && !reading[bank].exists(op.line)) begin
              issue_wb = 1'b1;
              wb_op = op;
              issue_drain = 1'b1;
              void'(ops[bank].pop_front());
            end
          end
          default: begin
            idle_left[bank] = op.cycles;
            void'(ops[bank].pop_front());
          end
        endcase
      end else begin
        if (!rd_held && chance(rd_pct) != 0 && mshrs_busy[bank] < NumMshrs) begin
          rd_line_next = pick_line(bank);
          // A read waits until a write-back of its line has been handed over
          issue_rd = !reading[bank].exists(rd_line_next) &&
              !(wb_held && wb[bank].line == rd_line_next);
        end
        // wb_with_b_pct hands a write-back over in the cycle its bank's B is taken
        if (!wb_held && (chance(
                wb_pct
            ) != 0 || (b_next_valid && b_next_bank == 32'(bank) && chance(
                wb_with_b_pct
            ) != 0))) begin
          wb_op.line = pick_line(bank);
          wb_op.data = random_line_data();
          case ($urandom_range(
              9
          ))
            0: wb_op.strb = '0;
            1, 2, 3: wb_op.strb = '1;
            default: wb_op.strb = {$urandom(), $urandom()};
          endcase
          // A bank never writes back a line it is fetching
          issue_wb = !reading[bank].exists(wb_op.line) && !(issue_rd && rd_line_next == wb_op.line);
        end
        issue_drain = !drain_out[bank] && ($urandom_range(999) < drain_permille);
      end

      if (issue_rd || issue_wb || issue_drain) activity_cycle = cycle;

      if (issue_rd) begin
        int unsigned mshr;
        do mshr = $urandom_range(NumMshrs - 1); while (mshr_busy[bank][mshr]);
        rd[bank] <= '{line: rd_line_next, mshr: MshrIdW'(mshr)};
        rd_valid[bank] <= 1'b1;
        reading[bank][rd_line_next] = 1;
        mshrs_busy[bank]++;
        mshr_busy[bank][mshr] = 1'b1;
        mshr_line[bank][mshr] = rd_line_next;
        mshr_beat[bank][mshr] = 0;
      end else if (!rd_held) begin
        rd_valid[bank] <= 1'b0;
      end

      if (issue_wb) begin
        wb[bank] <= '{line: wb_op.line, data: wb_op.data, strb: wb_op.strb};
        wb_valid[bank] <= 1'b1;
      end else if (!wb_held) begin
        wb_valid[bank] <= 1'b0;
      end

      drain_req[bank] <= issue_drain;
    end
  endtask

  // Test sequences

  function automatic op_t make_op(op_kind_e kind, line_t line = '0, int unsigned cycles = 0);
    op_t op;
    op.kind   = kind;
    op.line   = line;
    op.data   = random_line_data();
    op.strb   = {$urandom(), $urandom()};
    op.cycles = cycles;
    return op;
  endfunction

  function automatic bit bench_idle();
    if (cycle < activity_cycle + 3) return 1'b0;
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      if (ops[bank].size() != 0 || mshrs_busy[bank] != 0 || rd_valid[bank] || wb_valid[bank]
          || pend_line[bank].size() != 0 || drain_out[bank]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic stop_traffic();
    rd_pct = 0;
    wb_pct = 0;
    drain_permille = 0;
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    while (!bench_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!bench_idle()) fail($sformatf("traffic still outstanding after %0d cycles", limit));
  endtask

  task automatic reset_dut(int unsigned cycles);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  // Drain every bank and compare memory with what was handed over
  task automatic final_checks();
    stop_traffic();
    wait_idle(20000);
    for (int bank = 0; bank < NumPortBanks; bank++) ops[bank].push_back(make_op(OP_DRAIN));
    wait_idle(2000);
    repeat (5) @(posedge clk);
    foreach (shadow_mem[line]) begin
      if (model_read(line) != shadow_mem[line]) begin
        fail($sformatf("memory line %h differs from the written data", line));
      end
    end
    if (exp_rd_err.size() != 0)
      fail($sformatf("%0d read errors never reported", exp_rd_err.size()));
    if (exp_wr_err.size() != 0)
      fail($sformatf("%0d write errors never reported", exp_wr_err.size()));
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      if (exp_wb_line[bank].size() != 0)
        fail($sformatf("bank %0d write-backs never written", bank));
    end
  endtask

  task automatic set_backpressure();
    ar_ready_pct = 60;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    r_valid_pct = 70;
    b_valid_pct = 70;
    jitter = 64;
  endtask

  task automatic test_random(int unsigned cycles);
    set_backpressure();
    rd_err_permille = 10;
    wr_err_permille = 10;
    rd_pct = 40;
    wb_pct = 20;
    drain_permille = 5;
    pool_lines = 256;
    repeat (cycles) @(posedge clk);
    final_checks();
    if (lines_read < cycles / 20 || lines_written < cycles / 20) begin
      fail($sformatf("too little traffic: %0d reads, %0d writes", lines_read, lines_written));
    end
    if (drains_done == 0) fail("no drain completed");
    $display("  %0d lines read, %0d written, %0d drains, %0d read and %0d write errors",
             lines_read, lines_written, drains_done, rd_err_reports, wr_err_reports);
  endtask

  // A read of a line with a write-back in flight waits for its B, and reads of
  // other lines from the same bank pass it.
  task automatic test_raw();
    line_t target = line_t'(34'h0_0000_1000);
    line_t twin;
    line_t others[4];
    longint unsigned b_target;
    data_t written;
    strb_t strobe;
    op_t wb_op;

    set_backpressure();
    jitter = 0;
    if (NumPortBanks > 1) target[0] = 1'b0;
    twin = target;
    twin[24] = 1'b1;
    for (int idx = 0; idx < 4; idx++) others[idx] = target + line_t'((idx + 1) * 2);

    for (int round = 0; round < 3; round++) begin
      wb_op   = make_op(OP_WB, target);
      written = wb_op.data;
      strobe  = wb_op.strb;
      ops[0].push_back(wb_op);
      // Round 1 writes the line twice, round 2 stalls W so the write is still queued
      if (round == 1) ops[0].push_back(make_op(OP_WB, target));
      if (round == 2) w_ready_pct = 0;
      ops[0].push_back(make_op(OP_READ, target));
      for (int idx = 0; idx < 4; idx++) ops[0].push_back(make_op(OP_READ, others[idx]));
      if (round == 2) begin
        repeat (40) @(posedge clk);
        w_ready_pct = 70;
      end
      wait_idle(3000);
      b_target = b_count[0];
      if (!ar_cycle_of_line.exists(target)) fail("read of the written line never sent");
      else if (ar_cycle_of_line[target] <= b_cycle_of_line[target]) begin
        fail($sformatf("round %0d: read sent drains_before the B of its write-back", round));
      end else begin
        for (int idx = 0; idx < 4; idx++) begin
          if (!ar_cycle_of_line.exists(others[idx])) fail("read of another line never sent");
          else if (ar_cycle_of_line[others[idx]] > ar_cycle_of_line[target]) begin
            fail($sformatf(
                 "round %0d: read of line %h waited behind the held read", round, others[idx]));
          end
        end
      end
      ar_cycle_of_line.delete();
      b_cycle_of_line.delete();
    end

    // Aliased line: held conservatively, data still right
    ops[0].push_back(make_op(OP_WB, target));
    ops[0].push_back(make_op(OP_READ, twin));
    ops[0].push_back(make_op(OP_READ, target));
    wait_idle(3000);

    // More held reads than park slots
    for (int idx = 0; idx < 6; idx++) ops[0].push_back(make_op(OP_WB, target + line_t'(idx * 2)));
    for (int idx = 0; idx < 6; idx++) ops[0].push_back(make_op(OP_READ, target + line_t'(idx * 2)));
    for (int idx = 0; idx < 6; idx++)
      ops[0].push_back(make_op(OP_READ, target + line_t'(idx * 2 + 64)));
    wait_idle(4000);
    final_checks();
    if (b_target == 0) fail("no write-back completed");
  endtask

  // Drain done timing with no, one and many write-backs outstanding
  task automatic test_drain();
    int unsigned drains_before;
    set_backpressure();
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      drains_before = drains_done;
      ops[bank].push_back(make_op(OP_DRAIN));
      wait_idle(100);
      if (drains_done != drains_before + 1) fail("drain with nothing outstanding did not finish");

      ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
      ops[bank].push_back(make_op(OP_DRAIN));
      wait_idle(2000);

      for (int idx = 0; idx < 40; idx++) ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
      ops[bank].push_back(make_op(OP_DRAIN));
      for (int idx = 0; idx < 20; idx++) ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
      ops[bank].push_back(make_op(OP_DRAIN));
      wait_idle(5000);
    end

    // Both banks drain at once while writing
    if (NumPortBanks > 1) begin
      for (int bank = 0; bank < NumPortBanks; bank++) begin
        for (int idx = 0; idx < 30; idx++) ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
        ops[bank].push_back(make_op(OP_DRAIN));
      end
      wait_idle(5000);
    end

    // Random drains under random traffic
    rd_pct = 20;
    wb_pct = 40;
    drain_permille = 20;
    repeat (6000) @(posedge clk);
    final_checks();
    $display("  %0d drains", drains_done);
  endtask

  // Few write-backs in flight, many of them handed over as a B is taken
  task automatic test_sparse();
    set_backpressure();
    b_valid_pct = 100;
    wr_err_permille = 200;
    rd_pct = 10;
    wb_pct = 1;
    wb_with_b_pct = 60;
    drain_permille = 10;
    pool_lines = 64;
    repeat (60000) @(posedge clk);
    final_checks();
    $display("  %0d lines read, %0d written, %0d drains, %0d write errors", lines_read,
             lines_written, drains_done, wr_err_reports);
  endtask

  task automatic test_errors();
    set_backpressure();
    rd_err_permille = 150;
    wr_err_permille = 150;
    rd_pct = 40;
    wb_pct = 30;
    pool_lines = 64;
    repeat (8000) @(posedge clk);
    final_checks();
    if (rd_err_reports == 0 || wr_err_reports == 0) fail("no error was injected");
    $display("  %0d read and %0d write error reports", rd_err_reports, wr_err_reports);
  endtask

  // Reset in mid-traffic, with a read and a write-back waiting from the
  // first cycle after release
  task automatic test_reset();
    set_backpressure();
    rd_err_permille = 10;
    wr_err_permille = 10;
    pool_lines = 48;
    reset_ops = 1'b1;
    for (int round = 0; round < 4; round++) begin
      rd_pct = 40;
      wb_pct = 30;
      drain_permille = 5;
      repeat (1500 + $urandom_range(500)) @(posedge clk);
      stop_traffic();
      reset_dut(3 + round);
      wait_idle(3000);
      if (first_rd_accept != release_cycle + 1 || first_wb_accept != release_cycle + 1) begin
        fail($sformatf(
             "first read taken at +%0d and write-back at +%0d after release",
             first_rd_accept - release_cycle,
             first_wb_accept - release_cycle
             ));
      end
    end
    final_checks();
  endtask

  // Wait until a bank offers a write-back that the port does not take
  task automatic wait_wb_held(int unsigned bank, int unsigned limit);
    int unsigned waited = 0;
    while (!(wb_valid[bank] && !wb_ready[bank]) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!(wb_valid[bank] && !wb_ready[bank])) fail($sformatf("bank %0d never held off", bank));
  endtask

  // A bank offers a write-back and a read of one line in the same cycle. In
  // the first rounds W is stalled, so the queue is full and the other bank's
  // write-back buffer is full too, and the write-back waits in its own input
  // buffer. The read must not leave before the write-back's B.
  task automatic test_raw_same_cycle();
    line_t target;
    line_t filler;

    set_backpressure();
    jitter = 0;
    for (int round = 0; round < 4; round++) begin
      bit stalled = (round < 2);
      int unsigned bank = round % 2;
      int unsigned other = 1 - bank;

      target = line_t'(34'h0_0000_2000 + round * 64);
      target[0] = 1'(bank);
      if (stalled) begin
        w_ready_pct = 0;
        for (int idx = 0; idx < int'(WbqDepth) + 3; idx++) begin
          filler = line_t'(34'h0_0001_0000 + round * 256 + idx * 2);
          filler[0] = 1'(other);
          ops[other].push_back(make_op(OP_WB, filler));
        end
        wait_wb_held(other, 2000);
        repeat (4) @(posedge clk);
      end
      ops[bank].push_back(make_op(OP_WB_READ, target));

      if (stalled) begin
        repeat (60) @(posedge clk);
        if (!wb_hand_cycle.exists(target) || !rd_hand_cycle.exists(target)) begin
          fail($sformatf("round %0d: write-back or read of %h not taken", round, target));
        end else if (!other_held_at_wb[target]) begin
          fail($sformatf("round %0d: bank %0d was not held off at the handover", round, other));
        end
        if (ar_cycle_of_line.exists(target)) begin
          fail($sformatf("round %0d: read of %h sent while its write-back waits", round, target));
        end
        w_ready_pct = 70;
      end

      wait_idle(5000);
      if (!wb_hand_cycle.exists(target) || !rd_hand_cycle.exists(target)) begin
        fail($sformatf("round %0d: write-back or read of %h not taken", round, target));
      end else if (wb_hand_cycle[target] != rd_hand_cycle[target]) begin
        fail($sformatf("round %0d: write-back and read of %h taken in different cycles", round,
                       target));
      end else if (!ar_cycle_of_line.exists(target) || !b_cycle_of_line.exists(target)) begin
        fail($sformatf("round %0d: read or write of %h never reached AXI", round, target));
      end else if (ar_cycle_of_line[target] <= b_cycle_of_line[target]) begin
        fail($sformatf("round %0d: read of %h sent before the B of its write-back", round, target));
      end
      ar_cycle_of_line.delete();
      b_cycle_of_line.delete();
    end
    final_checks();
  endtask

  // A drain request comes in the cycle a write-back is taken into the input
  // buffer: with the queue full, so the write-back stays in the buffer, with
  // the port idle, and right behind a write-back that leaves the buffer in
  // that cycle. The drain must wait for the write-back's B.
  task automatic test_drain_same_cycle();
    int unsigned drains_before;
    int unsigned with_before;
    line_t line;

    set_backpressure();
    for (int round = 0; round < 3 * NumPortBanks; round++) begin
      int unsigned bank = round % NumPortBanks;
      int unsigned kind = round / NumPortBanks;

      drains_before = drains_done;
      with_before = drains_with_handover[bank];
      line = pick_line(bank);
      if (kind == 0) begin
        w_ready_pct = 0;
        for (int idx = 0; idx < int'(WbqDepth); idx++) begin
          ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
        end
        ops[bank].push_back(make_op(OP_WB_DRAIN, line));
        repeat (int'(WbqDepth) + 40) @(posedge clk);
        if (drains_done != drains_before) fail($sformatf("bank %0d drain done with W stalled", bank));
        w_ready_pct = 70;
      end else if (kind == 1) begin
        ops[bank].push_back(make_op(OP_WB_DRAIN, line));
      end else begin
        ops[bank].push_back(make_op(OP_WB, pick_line(bank)));
        ops[bank].push_back(make_op(OP_WB_DRAIN, line));
      end
      wait_idle(5000);
      if (drains_with_handover[bank] != with_before + 1) begin
        fail($sformatf("round %0d: drain and write-back not taken in one cycle", round));
      end
      if (drains_done != drains_before + 1) fail($sformatf("round %0d: drain did not finish", round));
    end

    // Both banks at once, and at random
    if (NumPortBanks > 1) begin
      for (int bank = 0; bank < NumPortBanks; bank++) begin
        ops[bank].push_back(make_op(OP_WB_DRAIN, pick_line(bank)));
      end
      wait_idle(5000);
    end
    wb_pct = 30;
    rd_pct = 20;
    drain_permille = 30;
    repeat (4000) @(posedge clk);
    final_checks();
    $display("  %0d drains, %0d with a write-back in the same cycle", drains_done,
             drains_with_handover.sum());
  endtask

  task automatic test_bandwidth(bit writes);
    real rate;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    jitter = 16;
    wide_pool = 1'b1;
    window_lines = 1000;
    if (writes) wb_pct = 100;
    else rd_pct = 100;
    while ((writes ? window_write_end : window_read_end) == 0 && cycle < 20000) @(posedge clk);
    if (writes) rate = real'(window_lines) / real'(window_write_end - window_write_start);
    else rate = real'(window_lines) / real'(window_read_end - window_read_start);
    $display("  %s bandwidth %0.3f lines per cycle with %0d-cycle latency",
             writes ? "write" : "read", rate, Latency);
    result_note = $sformatf(" %0.3f lines/cycle", rate);
    if (rate < 0.48) fail($sformatf("bandwidth %0.3f below 0.48 lines per cycle", rate));
    final_checks();
  endtask

  initial begin
    rd_valid  = '0;
    wb_valid  = '0;
    drain_req = '0;
    axi_rsp   = '0;
    for (int bank = 0; bank < NumPortBanks; bank++) begin
      rd[bank] = '0;
      wb[bank] = '0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (4) @(posedge clk);
    #3;
    rst_n = 1'b1;
    release_cycle = cycle;

    case (test_name)
      "random": test_random(20000);
      "raw": test_raw();
      "drain": test_drain();
      "raw_same_cycle": test_raw_same_cycle();
      "drain_same_cycle": test_drain_same_cycle();
      "errors": test_errors();
      "sparse": test_sparse();
      "reset": test_reset();
      "bw_read": test_bandwidth(1'b0);
      "bw_write": test_bandwidth(1'b1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (failures == 0)
      $display("PASS mem/%s banks=%0d wbq=%0d%s", test_name, NumPortBanks, WbqDepth, result_note);
    else
      $display(
          "FAIL mem/%s banks=%0d wbq=%0d: %0d errors", test_name, NumPortBanks, WbqDepth, failures
      );
    $finish;
  end

  // Watchdog
  initial begin
    #2000000;
    $display("FAIL mem/%s banks=%0d wbq=%0d: watchdog", test_name, NumPortBanks, WbqDepth);
    $finish;
  end

endmodule
