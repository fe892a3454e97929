// Crossbar unit testbench with a scoreboard per (CU, bank, lane)
module rz_xbar_tb;
  import rz_pkg::*;

  parameter int unsigned NumCu = 4;
  parameter int unsigned NumBanks = 2;
  parameter int unsigned XbarDepth = 2;

  localparam rz_cfg_t Cfg = '{
      num_cu: NumCu,
      num_banks: NumBanks,
      det_entries: RzDefaultCfg.det_entries,
      sync_slots: RzDefaultCfg.sync_slots,
      xbar_depth: XbarDepth,
      wbq_depth: RzDefaultCfg.wbq_depth,
      addr_w: AddrW
  };
  localparam int unsigned ReqW = $bits(rz_xreq_t);
  localparam int unsigned RspW = $bits(rz_xrsp_t);
  localparam int unsigned Normal = 0;
  localparam int unsigned Reserved = 1;
  localparam int WatchdogCycles = 200000;

  // Cycles from a credit pulse to the first flit that may spend it, for the
  // L1 and the bank alike: the pulse register, then the output register. The
  // bank's outcome register puts its done three cycles after it takes a flit
  // into an empty input buffer, one more than the bank without it.
  localparam int unsigned SenderDelay = 2;
  localparam int unsigned BankDoneLatency = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The reset needs a falling edge to reach the asynchronous resets
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  logic     [   NumCu-1:0] cu_req_valid;
  rz_xreq_t                cu_req              [   NumCu];
  logic     [NumBanks-1:0] cu_req_banks        [   NumCu];
  rz_lane_e                cu_req_lane         [   NumCu];
  logic     [NumBanks-1:0] cu_credit_normal    [   NumCu];
  logic     [NumBanks-1:0] cu_credit_reserved  [   NumCu];
  logic     [NumBanks-1:0] bank_req_valid;
  logic     [NumBanks-1:0] bank_req_ready;
  rz_xreq_t                bank_req            [NumBanks];
  rz_lane_e                bank_req_lane       [NumBanks];
  logic     [NumBanks-1:0] bank_done_valid;
  logic     [   CuIdW-1:0] bank_done_cu        [NumBanks];
  rz_lane_e                bank_done_lane      [NumBanks];
  logic     [NumBanks-1:0] bank_done_retry;
  logic     [NumBanks-1:0] bank_rsp_valid;
  rz_xrsp_t                bank_rsp            [NumBanks];
  logic     [   CuIdW-1:0] bank_rsp_cu         [NumBanks];
  rz_lane_e                bank_rsp_lane       [NumBanks];
  logic     [   NumCu-1:0] bank_credit_normal  [NumBanks];
  logic     [   NumCu-1:0] bank_credit_reserved[NumBanks];
  logic     [   NumCu-1:0] cu_rsp_valid;
  rz_xrsp_t                cu_rsp              [   NumCu];

  rz_xbar #(
      .Cfg   (Cfg),
      .xreq_t(rz_xreq_t),
      .xrsp_t(rz_xrsp_t)
  ) u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .cu_req_valid_i            (cu_req_valid),
      .cu_req_i                  (cu_req),
      .cu_req_banks_i            (cu_req_banks),
      .cu_req_lane_i             (cu_req_lane),
      .cu_req_credit_normal_o    (cu_credit_normal),
      .cu_req_credit_reserved_o  (cu_credit_reserved),
      .bank_req_valid_o          (bank_req_valid),
      .bank_req_ready_i          (bank_req_ready),
      .bank_req_o                (bank_req),
      .bank_req_lane_o           (bank_req_lane),
      .bank_done_valid_i         (bank_done_valid),
      .bank_done_cu_i            (bank_done_cu),
      .bank_done_lane_i          (bank_done_lane),
      .bank_done_retry_i         (bank_done_retry),
      .bank_rsp_valid_i          (bank_rsp_valid),
      .bank_rsp_i                (bank_rsp),
      .bank_rsp_cu_i             (bank_rsp_cu),
      .bank_rsp_lane_i           (bank_rsp_lane),
      .bank_rsp_credit_normal_o  (bank_credit_normal),
      .bank_rsp_credit_reserved_o(bank_credit_reserved),
      .cu_rsp_valid_o            (cu_rsp_valid),
      .cu_rsp_o                  (cu_rsp)
  );

  // Traffic knobs, in percent where not stated
  int unsigned send_pct;
  int unsigned req_reserved_pct;
  int unsigned ready_pct;
  int unsigned retry_pct;
  int unsigned done_min;
  int unsigned done_max;
  int unsigned rsp_pct;
  int unsigned rsp_reserved_pct;
  int          rsp_target;
  int unsigned req_return_delay;
  int unsigned rsp_return_delay;
  bit          pair_mode;
  int unsigned pair_lane;
  bit          sending;
  bit          spread_banks;
  bit          first_cycle_burst;
  int unsigned fence_pct;
  bit          fence_waiting     [NumCu];

  // Stuck normal lane of CU 0 at bank 0, and the probes that pass it
  bit          stuck_active;
  bit          probe_request;
  bit          probe_active;
  int          probe_latency;
  bit          rsp_probe_request;
  bit          rsp_probe_active;
  int          rsp_probe_latency;

  // Single flits for the latency test
  bit          single_req;
  bit          single_rsp;
  int unsigned single_cu;
  int unsigned single_bank;
  int unsigned single_lane;
  bit          single_fence;

  // Scoreboard
  typedef struct {
    int unsigned cu;
    int unsigned lane;
    int          due;
  } inflight_t;

  rz_xreq_t  req_queue              [   NumCu] [NumBanks] [2] [$];
  int        req_time               [   NumCu] [NumBanks] [2] [$];
  int        req_group              [   NumCu] [NumBanks] [2] [$];
  bit        req_busy               [NumBanks] [   NumCu] [2];
  inflight_t inflight               [NumBanks] [       $];
  rz_xrsp_t  rsp_queue              [NumBanks] [   NumCu] [2] [$];
  int        rsp_time               [NumBanks] [   NumCu] [2] [$];
  bit        offer_held             [NumBanks];
  rz_xreq_t  offer_last             [NumBanks];

  // Credit counters of the L1 and bank models, the cycles from which the
  // credits on their way back may be spent, and the pulses due this cycle
  int        req_credits            [   NumCu] [NumBanks] [2];
  int        rsp_credits            [NumBanks] [   NumCu] [2];
  int        req_usable             [   NumCu] [NumBanks] [2] [$];
  int        rsp_usable             [NumBanks] [   NumCu] [2] [$];
  bit        req_pulse_due          [   NumCu] [NumBanks] [2];
  bit        rsp_pulse_due          [NumBanks] [   NumCu] [2];
  bit        req_pulse_now          [   NumCu] [NumBanks] [2];
  bit        rsp_pulse_now          [NumBanks] [   NumCu] [2];

  // Statistics
  int        cycle;
  int        errors;
  int        req_sent;
  int        req_committed;
  int        req_reserved_committed;
  int        req_retries;
  int        rsp_sent;
  int        rsp_delivered;
  int        rsp_reserved_delivered;
  int        bank_accepts           [NumBanks];
  int        cu_delivered           [   NumCu];
  int        req_latency_max;
  int        rsp_latency_max;
  int        req_pulse_sends        [       2];
  int        rsp_pulse_sends        [       2];
  string     test_name;
  string     config_name;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit pick(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Random flits, legal for their lane. A normal flit may have any field
  // set. A drain line has only its id, line address, mask and data, and a
  // drain-done or a drain command has nothing but its kind.
  function automatic rz_xreq_t random_req(int unsigned lane);
    logic [ReqW+31:0] raw;
    rz_xreq_t flit;
    for (int unsigned i = 0; i < ReqW; i += 32) raw[i+:32] = $urandom();
    flit = rz_xreq_t'(raw[ReqW-1:0]);
    if (lane == Reserved) begin
      rz_xreq_t drain;
      drain = '0;
      if (pick(50)) begin
        drain.kind  = RZ_XREQ_WRITE;
        drain.id    = flit.id;
        drain.addr  = {flit.addr[AddrW-1:OffsetW], OffsetW'(0)};
        drain.mask  = flit.mask;
        drain.data  = flit.data;
        drain.drain = 1'b1;
      end else begin
        drain.kind = RZ_XREQ_DRAIN_DONE;
      end
      flit = drain;
    end else begin
      flit.kind = rz_xreq_kind_e'($urandom_range(3));
    end
    return flit;
  endfunction

  function automatic rz_xrsp_t random_rsp(int unsigned lane);
    logic [RspW+31:0] raw;
    rz_xrsp_t flit;
    for (int unsigned i = 0; i < RspW; i += 32) raw[i+:32] = $urandom();
    flit = rz_xrsp_t'(raw[RspW-1:0]);
    if (lane == Reserved) begin
      flit = '0;
      flit.kind = RZ_XRSP_DRAIN_CMD;
      flit.bank = BankIdW'($urandom());
    end else begin
      flit.kind = rz_xrsp_kind_e'($urandom_range(3));
    end
    return flit;
  endfunction

  function automatic int unsigned req_capacity(int unsigned lane);
    return (lane == Reserved) ? XreqReservedDepth : XbarDepth;
  endfunction

  function automatic int unsigned rsp_capacity(int unsigned lane);
    return (lane == Reserved) ? 1 : XbarDepth;
  endfunction

  function automatic bit req_credit(int unsigned cu, int unsigned bank, int unsigned lane);
    return req_credits[cu][bank][lane] > 0;
  endfunction

  function automatic bit rsp_credit(int unsigned bank, int unsigned cu, int unsigned lane);
    return rsp_credits[bank][cu][lane] > 0;
  endfunction

  function automatic bit req_pulse(int unsigned cu, int unsigned bank, int unsigned lane);
    return (lane == Reserved) ? cu_credit_reserved[cu][bank] : cu_credit_normal[cu][bank];
  endfunction

  function automatic bit rsp_pulse(int unsigned bank, int unsigned cu, int unsigned lane);
    return (lane == Reserved) ? bank_credit_reserved[bank][cu] : bank_credit_normal[bank][cu];
  endfunction

  function automatic void idle_inputs();
    cu_req_valid    = '0;
    bank_req_ready  = '0;
    bank_done_valid = '0;
    bank_done_retry = '0;
    bank_rsp_valid  = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      cu_req[cu]       = random_req(Normal);
      cu_req_banks[cu] = '0;
      cu_req_lane[cu]  = RZ_LANE_NORMAL;
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_req_ready[bank] = pick(50);
      bank_done_cu[bank]   = '0;
      bank_done_lane[bank] = RZ_LANE_NORMAL;
      bank_rsp[bank]       = random_rsp(Normal);
      bank_rsp_cu[bank]    = '0;
      bank_rsp_lane[bank]  = RZ_LANE_NORMAL;
    end
  endfunction

  function automatic void clear_scoreboard();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          req_queue[cu][bank][lane].delete();
          req_time[cu][bank][lane].delete();
          req_group[cu][bank][lane].delete();
          req_busy[bank][cu][lane] = 1'b0;
          rsp_queue[bank][cu][lane].delete();
          rsp_time[bank][cu][lane].delete();
          req_credits[cu][bank][lane] = req_capacity(lane);
          rsp_credits[bank][cu][lane] = rsp_capacity(lane);
          req_usable[cu][bank][lane].delete();
          rsp_usable[bank][cu][lane].delete();
          req_pulse_due[cu][bank][lane] = 1'b0;
          rsp_pulse_due[bank][cu][lane] = 1'b0;
          req_pulse_now[cu][bank][lane] = 1'b0;
          rsp_pulse_now[bank][cu][lane] = 1'b0;
        end
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      inflight[bank].delete();
      offer_held[bank] = 1'b0;
    end
    fence_groups.delete();
    probe_active     = 1'b0;
    rsp_probe_active = 1'b0;
  endfunction

  function automatic bit all_empty();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (req_queue[cu][bank][lane].size() != 0) return 1'b0;
          if (rsp_queue[bank][cu][lane].size() != 0) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void check_reset_outputs();
    if (bank_req_valid != '0) fail("bank request valid during reset");
    if (cu_rsp_valid != '0) fail("CU response valid during reset");
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      if (cu_credit_normal[cu] != '0 || cu_credit_reserved[cu] != '0) begin
        fail($sformatf("CU %0d request credit pulse during reset", cu));
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (bank_credit_normal[bank] != '0 || bank_credit_reserved[bank] != '0) begin
        fail($sformatf("bank %0d response credit pulse during reset", bank));
      end
    end
  endfunction

  // L1 side: the response delivered this cycle
  function automatic void check_deliveries();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      if (cu_rsp_valid[cu]) begin
        rz_xrsp_t    got;
        rz_xrsp_t    expected;
        int unsigned bank;
        int unsigned lane;
        int          latency;
        got  = cu_rsp[cu];
        bank = int'(got.bank);
        lane = (got.kind == RZ_XRSP_DRAIN_CMD) ? Reserved : Normal;
        if (bank >= NumBanks) begin
          fail($sformatf("CU %0d response from bank %0d out of range", cu, bank));
        end else if (rsp_queue[bank][cu][lane].size() == 0) begin
          fail($sformatf("CU %0d response from bank %0d lane %0d not sent", cu, bank, lane));
        end else begin
          expected = rsp_queue[bank][cu][lane].pop_front();
          latency  = cycle - rsp_time[bank][cu][lane].pop_front();
          if (got !== expected) begin
            fail($sformatf(
                 "CU %0d response from bank %0d lane %0d out of order or corrupt", cu, bank, lane));
          end
          if (latency > rsp_latency_max) rsp_latency_max = latency;
          rsp_pulse_due[bank][cu][lane] = 1'b1;
          if (rsp_probe_active && cu == 0 && bank == 0 && lane == Reserved) begin
            rsp_probe_active  = 1'b0;
            rsp_probe_latency = latency;
          end
          rsp_delivered++;
          cu_delivered[cu]++;
          if (lane == Reserved) rsp_reserved_delivered++;
        end
      end
    end
  endfunction

  function automatic string pair_name(int unsigned cu, int unsigned bank, int unsigned lane);
    return $sformatf("CU %0d bank %0d lane %0d", cu, bank, lane);
  endfunction

  // A request credit must come back exactly in the cycle after its commit,
  // and a response credit exactly in the cycle its flit reaches the L1. Each
  // pulse goes to the sender's counter once its delay has passed.
  function automatic void check_returns();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          bit got;
          got = req_pulse(cu, bank, lane);
          if (got != req_pulse_due[cu][bank][lane]) begin
            fail({
                 got ? "request credit without a commit, " : "request credit missing, ",
                 pair_name(cu, bank, lane)
                 });
          end
          if (got) req_usable[cu][bank][lane].push_back(cycle + int'(req_return_delay));
          req_pulse_now[cu][bank][lane] = got;
          req_pulse_due[cu][bank][lane] = 1'b0;

          got = rsp_pulse(bank, cu, lane);
          if (got != rsp_pulse_due[bank][cu][lane]) begin
            fail({
                 got ? "response credit without a delivery, " : "response credit missing, ",
                 pair_name(cu, bank, lane)
                 });
          end
          if (got) rsp_usable[bank][cu][lane].push_back(cycle + int'(rsp_return_delay));
          rsp_pulse_now[bank][cu][lane] = got;
          rsp_pulse_due[bank][cu][lane] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void count_returned_credits();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          while (req_usable[cu][bank][lane].size() != 0
                 && req_usable[cu][bank][lane][0] <= cycle) begin
            void'(req_usable[cu][bank][lane].pop_front());
            req_credits[cu][bank][lane]++;
          end
          while (rsp_usable[bank][cu][lane].size() != 0
                 && rsp_usable[bank][cu][lane][0] <= cycle) begin
            void'(rsp_usable[bank][cu][lane].pop_front());
            rsp_credits[bank][cu][lane]++;
          end
        end
      end
    end
  endfunction

  // Bank models: accept, report done or retry, send responses
  function automatic void bank_side();
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bit ready;

      // Done for one request whose time has come
      bank_done_valid[bank] = 1'b0;
      bank_done_retry[bank] = 1'b0;
      begin
        int due_list[$];
        for (int i = 0; i < inflight[bank].size(); i++) begin
          if (inflight[bank][i].due <= cycle) due_list.push_back(i);
        end
        if (due_list.size() != 0) begin
          int        index;
          inflight_t entry;
          bit        retry;
          index = due_list[$urandom_range(due_list.size()-1)];
          entry = inflight[bank][index];
          inflight[bank].delete(index);
          retry = pick(retry_pct);
          if (stuck_active && bank == 0 && entry.cu == 0 && entry.lane == Normal) retry = 1'b1;
          bank_done_valid[bank] = 1'b1;
          bank_done_cu[bank] = CuIdW'(entry.cu);
          bank_done_lane[bank] = (entry.lane == Reserved) ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;
          bank_done_retry[bank] = retry;
          req_busy[bank][entry.cu][entry.lane] = 1'b0;
          if (retry) begin
            req_retries++;
          end else begin
            int group;
            void'(req_queue[entry.cu][bank][entry.lane].pop_front());
            void'(req_time[entry.cu][bank][entry.lane].pop_front());
            group = req_group[entry.cu][bank][entry.lane].pop_front();
            if (group >= 0) fence_commit(group, bank);
            req_pulse_due[entry.cu][bank][entry.lane] = 1'b1;
            req_committed++;
            if (entry.lane == Reserved) req_reserved_committed++;
          end
        end
      end

      // Offer held from the last cycle must not change
      if (offer_held[bank] && (!bank_req_valid[bank] || bank_req[bank] !== offer_last[bank])) begin
        fail($sformatf("bank %0d offer withdrawn or changed while not taken", bank));
      end

      // Accept the offered head
      ready = pick(ready_pct);
      bank_req_ready[bank] = ready;
      offer_held[bank] = bank_req_valid[bank] && !ready;
      offer_last[bank] = bank_req[bank];
      if (bank_req_valid[bank] && ready) begin
        rz_xreq_t    got;
        int unsigned cu;
        int unsigned lane;
        got  = bank_req[bank];
        cu   = int'(got.cu);
        lane = (bank_req_lane[bank] == RZ_LANE_RESERVED) ? Reserved : Normal;
        bank_accepts[bank]++;
        if (cu >= NumCu) begin
          fail($sformatf("bank %0d request from CU %0d out of range", bank, cu));
        end else if (req_busy[bank][cu][lane]) begin
          fail($sformatf(
               "bank %0d offered CU %0d lane %0d while its head is in the bank", bank, cu, lane));
        end else if (req_queue[cu][bank][lane].size() == 0) begin
          fail($sformatf("bank %0d offered CU %0d lane %0d, nothing sent", bank, cu, lane));
        end else begin
          int latency;
          if (got !== req_queue[cu][bank][lane][0]) begin
            fail($sformatf(
                 "bank %0d request from CU %0d lane %0d out of order or corrupt", bank, cu, lane));
          end
          latency = cycle - req_time[cu][bank][lane][0];
          if (req_group[cu][bank][lane][0] >= 0) fence_take(req_group[cu][bank][lane][0], bank);
          if (latency > req_latency_max) req_latency_max = latency;
          if (probe_active && bank == 0 && cu == 0 && lane == Reserved) begin
            probe_active  = 1'b0;
            probe_latency = latency;
          end
          req_busy[bank][cu][lane] = 1'b1;
          inflight[bank].push_back('{cu: cu, lane: lane,
                                   due: cycle + int'($urandom_range(done_max, done_min))});
        end
      end

      // Responses
      bank_rsp_valid[bank] = 1'b0;
      if (single_rsp && bank == single_bank) begin
        if (rsp_credit(bank, single_cu, single_lane)) begin
          single_rsp = 1'b0;
          send_rsp(bank, single_cu, single_lane);
        end
      end else if (rsp_probe_request && bank == 0 && rsp_credit(0, 0, Reserved)) begin
        rsp_probe_request = 1'b0;
        rsp_probe_active  = 1'b1;
        send_rsp(0, 0, Reserved);
      end else if (pair_mode) begin
        int unsigned cu;
        cu = bank % NumCu;
        if (pick(rsp_pct) && rsp_credit(bank, cu, pair_lane)) send_rsp(bank, cu, pair_lane);
      end else if (pick(rsp_pct) || first_cycle_burst) begin
        int unsigned cu;
        int unsigned lane;
        cu   = (rsp_target >= 0) ? rsp_target : $urandom_range(NumCu - 1);
        lane = pick(rsp_reserved_pct) ? Reserved : Normal;
        if (rsp_credit(bank, cu, lane)) send_rsp(bank, cu, lane);
      end
    end
  endfunction

  function automatic void send_rsp(int unsigned bank, int unsigned cu, int unsigned lane);
    rz_xrsp_t flit;
    rsp_credits[bank][cu][lane]--;
    if (rsp_pulse_now[bank][cu][lane]) rsp_pulse_sends[lane]++;
    flit                 = random_rsp(lane);
    bank_rsp_valid[bank] = 1'b1;
    bank_rsp[bank]       = flit;
    bank_rsp_cu[bank]    = CuIdW'(cu);
    bank_rsp_lane[bank]  = (lane == Reserved) ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;
    flit.bank            = BankIdW'(bank);
    rsp_queue[bank][cu][lane].push_back(flit);
    rsp_time[bank][cu][lane].push_back(cycle);
    rsp_sent++;
  endfunction

  function automatic void send_req(int unsigned cu, int unsigned bank, int unsigned lane);
    rz_xreq_t flit;
    req_credits[cu][bank][lane]--;
    if (req_pulse_now[cu][bank][lane]) req_pulse_sends[lane]++;
    flit             = random_req(lane);
    cu_req_valid[cu] = 1'b1;
    cu_req[cu]       = flit;
    cu_req_banks[cu] = NumBanks'(1) << bank;
    cu_req_lane[cu]  = (lane == Reserved) ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;
    flit.cu          = CuIdW'(cu);
    req_queue[cu][bank][lane].push_back(flit);
    req_time[cu][bank][lane].push_back(cycle);
    req_group[cu][bank][lane].push_back(-1);
    req_sent++;
  endfunction

  // Fences sent in one flit, numbered in req_group (-1 for any other flit)
  typedef struct {
    int unsigned       cu;
    bit [NumBanks-1:0] banks;
    bit [NumBanks-1:0] taken;
    bit [NumBanks-1:0] committed;
    int                first_take;
    int                last_take;
  } fence_group_t;

  fence_group_t fence_groups           [$];
  int           fence_copies_committed;

  // One normal-lane fence flit to every bank in the mask. Each of those banks
  // must take its own copy, in order with the CU's other flits to it, and
  // return one credit for it.
  function automatic void send_fence(int unsigned cu, bit [NumBanks-1:0] banks);
    rz_xreq_t     flit;
    fence_group_t group;
    flit             = random_req(Normal);
    flit.kind        = RZ_XREQ_FENCE;
    cu_req_valid[cu] = 1'b1;
    cu_req[cu]       = flit;
    cu_req_banks[cu] = banks;
    cu_req_lane[cu]  = RZ_LANE_NORMAL;
    flit.cu          = CuIdW'(cu);
    group.cu         = cu;
    group.banks      = banks;
    group.taken      = '0;
    group.committed  = '0;
    group.first_take = -1;
    group.last_take  = -1;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (banks[bank]) begin
        req_credits[cu][bank][Normal]--;
        if (req_pulse_now[cu][bank][Normal]) req_pulse_sends[Normal]++;
        req_queue[cu][bank][Normal].push_back(flit);
        req_time[cu][bank][Normal].push_back(cycle);
        req_group[cu][bank][Normal].push_back(fence_groups.size());
        req_sent++;
      end
    end
    fence_groups.push_back(group);
  endfunction

  // Banks with a normal credit, each joining the fence at random, and all of
  // them in about a third of the fences
  function automatic bit [NumBanks-1:0] fence_banks(int unsigned cu);
    bit [NumBanks-1:0] open;
    bit [NumBanks-1:0] banks;
    for (int unsigned bank = 0; bank < NumBanks; bank++) open[bank] = req_credit(cu, bank, Normal);
    if (pick(30)) return open;
    banks = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) banks[bank] = open[bank] && pick(60);
    if (banks == '0 && open != '0) begin
      int unsigned bank;
      do bank = $urandom_range(NumBanks - 1); while (!open[bank]);
      banks[bank] = 1'b1;
    end
    return banks;
  endfunction

  function automatic void fence_take(int group, int unsigned bank);
    int latency;
    if (fence_groups[group].taken[bank]) return;
    fence_groups[group].taken[bank] = 1'b1;
    latency = cycle - req_time[fence_groups[group].cu][bank][Normal][0];
    if (fence_groups[group].first_take < 0 || latency < fence_groups[group].first_take) begin
      fence_groups[group].first_take = latency;
    end
    if (latency > fence_groups[group].last_take) fence_groups[group].last_take = latency;
  endfunction

  function automatic void fence_commit(int group, int unsigned bank);
    if (!fence_groups[group].banks[bank]) begin
      fail($sformatf("fence %0d committed at bank %0d outside its mask", group, bank));
    end else if (fence_groups[group].committed[bank]) begin
      fail($sformatf("fence %0d committed twice at bank %0d", group, bank));
    end
    fence_groups[group].committed[bank] = 1'b1;
    fence_copies_committed++;
  endfunction

  function automatic bit fence_banks_open(int unsigned cu);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (!req_credit(cu, bank, Normal)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // L1 models: at most one flit per cycle, only with a credit
  function automatic void cu_side();
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      cu_req_valid[cu] = 1'b0;
      cu_req[cu]       = random_req(Normal);
      cu_req_banks[cu] = NumBanks'($urandom());
      cu_req_lane[cu]  = pick(50) ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;

      if (single_req && cu == single_cu) begin
        if (req_credit(cu, single_bank, single_lane)) begin
          single_req = 1'b0;
          send_req(cu, single_bank, single_lane);
        end
      end else if (single_fence && cu == single_cu) begin
        if (fence_banks_open(cu)) begin
          single_fence = 1'b0;
          send_fence(cu, '1);
        end
      end else if (cu == 0 && probe_request && req_credit(0, 0, Reserved)) begin
        probe_request = 1'b0;
        probe_active  = 1'b1;
        send_req(0, 0, Reserved);
      end else if (cu == 0 && stuck_active) begin
        // Keep the normal lane to bank 0 full and use the other banks
        if (req_credit(0, 0, Normal)) begin
          send_req(0, 0, Normal);
        end else if (NumBanks > 1 && pick(send_pct)) begin
          int unsigned bank;
          bank = 1 + $urandom_range(NumBanks - 2);
          if (req_credit(0, bank, Normal)) send_req(0, bank, Normal);
        end
      end else if (pair_mode) begin
        int unsigned bank;
        bank = cu % NumBanks;
        if (pick(send_pct) && req_credit(cu, bank, pair_lane)) send_req(cu, bank, pair_lane);
      end else if (fence_waiting[cu]) begin
        if (fence_banks_open(cu)) begin
          fence_waiting[cu] = 1'b0;
          send_fence(cu, '1);
        end
      end else if ((sending && pick(send_pct)) || first_cycle_burst) begin
        if (fence_pct != 0 && pick(fence_pct)) begin
          bit [NumBanks-1:0] banks;
          // Some fences wait for a credit at every bank and go to all of them
          if (pick(20)) begin
            fence_waiting[cu] = 1'b1;
          end else begin
            banks = fence_banks(cu);
            if (banks != '0) send_fence(cu, banks);
          end
        end else begin
          int unsigned lane;
          int unsigned bank;
          lane = pick(req_reserved_pct) ? Reserved : Normal;
          bank = $urandom_range(NumBanks - 1);
          if (spread_banks) begin
            int unsigned open_banks[$];
            for (int unsigned b = 0; b < NumBanks; b++) begin
              if (req_credit(cu, b, lane)) open_banks.push_back(b);
            end
            if (open_banks.size() != 0) bank = open_banks[$urandom_range(open_banks.size()-1)];
          end
          if (req_credit(cu, bank, lane)) send_req(cu, bank, lane);
        end
      end
    end
    first_cycle_burst = 1'b0;
  endfunction

  // Every cycle is decided at the falling edge. The test sequences wait for
  // cycle_done, so their knob changes take effect from the next cycle.
  event cycle_done;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL xbar %s %s: watchdog at cycle %0d", config_name, test_name, cycle);
      $fatal(1);
    end
    if (!rst_n) begin
      check_reset_outputs();
      idle_inputs();
    end else begin
      check_deliveries();
      check_returns();
      count_returned_credits();
      bank_side();
      cu_side();
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  task automatic apply_reset(int unsigned cycles);
    step();
    #1;
    rst_n = 1'b0;
    #1;
    check_reset_outputs();
    idle_inputs();
    clear_scoreboard();
    req_sent               = 0;
    req_committed          = 0;
    req_reserved_committed = 0;
    req_retries            = 0;
    rsp_sent               = 0;
    rsp_delivered          = 0;
    rsp_reserved_delivered = 0;
    run(cycles);
    rst_n = 1'b1;
  endtask

  function automatic void quiet_knobs();
    sending           = 1'b0;
    spread_banks      = 1'b0;
    first_cycle_burst = 1'b0;
    stuck_active      = 1'b0;
    probe_request     = 1'b0;
    rsp_probe_request = 1'b0;
    single_req        = 1'b0;
    single_rsp        = 1'b0;
    single_fence      = 1'b0;
    fence_pct         = 0;
    fence_waiting     = '{default: 1'b0};
    send_pct          = 0;
    req_reserved_pct  = 0;
    ready_pct         = 100;
    retry_pct         = 0;
    done_min          = 1;
    done_max          = 1;
    rsp_pct           = 0;
    rsp_reserved_pct  = 0;
    rsp_target        = -1;
    req_return_delay  = SenderDelay;
    rsp_return_delay  = SenderDelay;
    pair_mode         = 1'b0;
    pair_lane         = Normal;
  endfunction

  function automatic void random_knobs();
    sending          = 1'b1;
    spread_banks     = pick(30);
    send_pct         = $urandom_range(100, 10);
    req_reserved_pct = $urandom_range(30);
    ready_pct        = $urandom_range(100, 30);
    retry_pct        = $urandom_range(40);
    done_min         = $urandom_range(3, 1);
    done_max         = done_min + $urandom_range(6);
    rsp_pct          = $urandom_range(100, 10);
    rsp_reserved_pct = $urandom_range(30);
    rsp_target       = pick(20) ? $urandom_range(NumCu - 1) : -1;
    req_return_delay = $urandom_range(SenderDelay + 1);
    rsp_return_delay = $urandom_range(SenderDelay + 1);
  endfunction

  // Stop new traffic and wait until every flit has arrived exactly once
  task automatic drain(int limit);
    int start;
    sending       = 1'b0;
    stuck_active  = 1'b0;
    pair_mode     = 1'b0;
    retry_pct     = 0;
    rsp_pct       = 0;
    fence_waiting = '{default: 1'b0};
    start         = cycle;
    while (!all_empty() || inflight_count() != 0) begin
      if (cycle - start > limit) begin
        fail("traffic did not drain");
        return;
      end
      step();
    end
    run(20);
  endtask

  function automatic int inflight_count();
    int count = 0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) count += inflight[bank].size();
    return count;
  endfunction

  // Tests
  task automatic test_random();
    for (int phase = 0; phase < 8; phase++) begin
      random_knobs();
      run(1500);
    end
    drain(5000);
    if (req_reserved_committed == 0 || rsp_reserved_delivered == 0) fail("reserved lanes unused");
    if (req_retries == 0) fail("no retries exercised");
    if (req_committed < 1000 || rsp_delivered < 1000) fail("too little traffic");
    if (req_committed != req_sent || rsp_delivered != rsp_sent) fail("sent and delivered differ");
  endtask

  // The normal lane of CU 0 to bank 0 is full and retried forever while
  // reserved flits pass it, first with no other reserved traffic, then with
  // reserved traffic from every CU and bank.
  task automatic test_reserved();
    int others_before;
    int accepts_before;
    quiet_knobs();
    sending      = 1'b1;
    send_pct     = 60;
    done_min     = 1;
    done_max     = 4;
    rsp_pct      = 100;
    rsp_target   = 0;
    stuck_active = 1'b1;
    run(50);
    if (req_credit(0, 0, Normal)) fail("normal lane of CU 0 to bank 0 not full");

    for (int round = 0; round < 8; round++) begin
      if (round == 4) begin
        req_reserved_pct = 30;
        rsp_reserved_pct = 30;
      end
      accepts_before = req_committed;
      probe_request = 1'b1;
      rsp_probe_request = 1'b1;
      others_before = req_retries;
      run(40 + 4 * NumCu);
      if (probe_request || probe_active) begin
        fail($sformatf("round %0d: reserved request stuck behind the normal lane", round));
      end else if (round < 4 && probe_latency > 2) begin
        fail($sformatf(
             "round %0d: reserved request took %0d cycles, alone in its class", round, probe_latency
             ));
      end else if (probe_latency > 2 + NumCu - 1) begin
        fail($sformatf("round %0d: reserved request took %0d cycles", round, probe_latency));
      end
      if (rsp_probe_request || rsp_probe_active) begin
        fail($sformatf("round %0d: drain command not delivered", round));
      end else if (round < 4 && rsp_probe_latency > 2) begin
        fail(
            $sformatf(
            "round %0d: drain command took %0d cycles, alone in its class", round, rsp_probe_latency
            ));
      end else if (rsp_probe_latency > 2 + NumBanks - 1) begin
        fail($sformatf("round %0d: drain command took %0d cycles", round, rsp_probe_latency));
      end
      if (req_retries == others_before) fail("stuck head of CU 0 not retried");
      if (req_committed == accepts_before) fail("other traffic stopped while one lane is stuck");
      if (req_credit(0, 0, Normal)) fail("normal lane of CU 0 to bank 0 drained while stuck");
    end
    drain(5000);
    if (req_committed != req_sent || rsp_delivered != rsp_sent) fail("sent and delivered differ");
  endtask

  // A (CU, lane) head can be offered once per done latency plus two cycles.
  // With one flit per lane, its credit then comes back one cycle after the
  // done, and the next flit is offered SenderDelay plus two cycles after
  // that. A response credit comes back two cycles after its send. Small
  // builds have too few pairs to fill a bank or an L1, so their floors are
  // scaled by these loops.
  task automatic test_throughput(output string figure);
    localparam int Window = 4000;
    int unsigned done_latency;
    int unsigned sender_delay;
    int accepts_before[NumBanks];
    int delivered_before;
    real bank_min;
    real bank_sum;
    real request_floor;
    real response_floor;
    real response_rate;
    real pair_rate;

    if (!$value$plusargs("done_latency=%d", done_latency)) done_latency = BankDoneLatency;
    if (!$value$plusargs("sender_delay=%d", sender_delay)) sender_delay = SenderDelay;
    quiet_knobs();
    sending          = 1'b1;
    spread_banks     = 1'b1;
    send_pct         = 100;
    done_min         = done_latency;
    done_max         = done_latency;
    rsp_pct          = 100;
    rsp_target       = 0;
    req_return_delay = sender_delay;
    rsp_return_delay = sender_delay;
    run(200);
    for (int unsigned bank = 0; bank < NumBanks; bank++) accepts_before[bank] = bank_accepts[bank];
    delivered_before = cu_delivered[0];
    run(Window);

    bank_min = 1.0;
    bank_sum = 0.0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      real rate;
      rate = real'(bank_accepts[bank] - accepts_before[bank]) / real'(Window);
      bank_sum += rate;
      if (rate < bank_min) bank_min = rate;
    end
    response_rate = real'(cu_delivered[0] - delivered_before) / real'(Window);
    pair_rate = 1.0 / real'(done_latency + 2);
    if (real'(XbarDepth) / real'(done_latency + sender_delay + 3) < pair_rate) begin
      pair_rate = real'(XbarDepth) / real'(done_latency + sender_delay + 3);
    end
    request_floor = 0.95 * ((real'(NumCu) * pair_rate >= 1.0) ? 1.0 : real'(NumCu) * pair_rate);
    response_floor = real'(NumBanks * XbarDepth) / real'(sender_delay + 2);
    response_floor = 0.95 * ((response_floor >= 1.0) ? 1.0 : response_floor);
    figure = $sformatf(
        {
          "done after %0d, sender delay %0d: accepted per bank per cycle min %0.3f",
          " mean %0.3f (floor %0.3f), responses into one L1 per cycle %0.3f (floor %0.3f)"
        },
        done_latency,
        sender_delay,
        bank_min,
        bank_sum / real'(NumBanks),
        request_floor,
        response_rate,
        response_floor
    );
    if (bank_min < request_floor) fail($sformatf("bank throughput %0.3f", bank_min));
    if (response_rate < response_floor) fail($sformatf("L1 throughput %0.3f", response_rate));
    drain(5000);
  endtask

  // Idle latency of one flit each way, against the two cycles planned
  task automatic test_latency(output string figure);
    quiet_knobs();
    for (int trial = 0; trial < 4 * NumCu; trial++) begin
      single_cu   = $urandom_range(NumCu - 1);
      single_bank = $urandom_range(NumBanks - 1);
      single_lane = pick(50) ? Reserved : Normal;
      single_req  = 1'b1;
      single_rsp  = 1'b1;
      while (single_req || single_rsp) step();
      run(8);
    end
    drain(100);
    figure = $sformatf("request %0d cycles, response %0d cycles", req_latency_max, rsp_latency_max);
    if (req_latency_max > 2) fail($sformatf("request latency %0d", req_latency_max));
    if (rsp_latency_max > 2) fail($sformatf("response latency %0d", rsp_latency_max));
    if (req_committed != 4 * NumCu || rsp_delivered != 4 * NumCu) fail("flits lost");
  endtask

  // Every CU sends to one bank and every bank to one CU on one lane, so that
  // credit pulses meet sends on the same pair. First the senders spend a
  // pulse only SenderDelay cycles after it arrives, so a pulse meets a send
  // only on a lane with a spare slot: the reserved request lane, and the
  // normal lanes when xbar_depth is above one. Then they spend it in the
  // cycle it arrives, on every lane, which no L1 or bank does but which the
  // crossbar must take all the same.
  task automatic test_credit_send(output string figure);
    localparam int MinMeets = 20;
    int req_meets[2][2];
    int rsp_meets[2][2];

    quiet_knobs();
    pair_mode = 1'b1;
    retry_pct = 10;
    ready_pct = 80;
    done_min  = 1;
    done_max  = 4;
    for (int unsigned at_once = 0; at_once < 2; at_once++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        req_pulse_sends  = '{0, 0};
        rsp_pulse_sends  = '{0, 0};
        pair_lane        = lane;
        pair_mode        = 1'b1;
        req_return_delay = (at_once != 0) ? 0 : SenderDelay;
        rsp_return_delay = req_return_delay;
        for (int round = 0; round < 10; round++) begin
          send_pct = $urandom_range(100, 40);
          rsp_pct  = $urandom_range(100, 40);
          run(200);
        end
        drain(5000);
        req_meets[at_once][lane] = req_pulse_sends[lane];
        rsp_meets[at_once][lane] = rsp_pulse_sends[lane];
      end
    end

    figure = $sformatf(
        {
          "pulse and send on one pair: requests %0d normal and %0d reserved with the",
          " sender delay, %0d and %0d at once; responses %0d and %0d, %0d and %0d"
        },
        req_meets[0][Normal],
        req_meets[0][Reserved],
        req_meets[1][Normal],
        req_meets[1][Reserved],
        rsp_meets[0][Normal],
        rsp_meets[0][Reserved],
        rsp_meets[1][Normal],
        rsp_meets[1][Reserved]
    );
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (req_meets[1][lane] < MinMeets || rsp_meets[1][lane] < MinMeets) begin
        fail($sformatf("too few pulses met a send at once on lane %0d", lane));
      end
      if (req_capacity(lane) > 1 && req_meets[0][lane] < MinMeets) begin
        fail($sformatf("too few request pulses met a send with the delay on lane %0d", lane));
      end
      if (rsp_capacity(lane) > 1 && rsp_meets[0][lane] < MinMeets) begin
        fail($sformatf("too few response pulses met a send with the delay on lane %0d", lane));
      end
    end
    if (req_committed != req_sent || rsp_delivered != rsp_sent) fail("sent and delivered differ");
  endtask

  // Fences sent to several banks in one flit. First a single CU sends a
  // fence to every bank into an idle crossbar, and every bank must take its
  // copy two cycles later. Then every CU mixes fences with single flits on
  // both lanes, retries and slow banks. A fence goes to a random set of the
  // banks it has credits for, or waits for a credit at every bank and goes
  // to all of them. The pair queues check each copy's order against the CU's
  // other flits to its bank, and the credit checks want one pulse per copy,
  // the cycle after its commit.
  task automatic test_fence(output string figure);
    int mixed_start;
    int several;
    int every;
    int copies;

    quiet_knobs();
    for (int trial = 0; trial < 2 * NumCu; trial++) begin
      int group;
      group        = fence_groups.size();
      single_cu    = $urandom_range(NumCu - 1);
      single_fence = 1'b1;
      while (single_fence) step();
      run(8);
      if (fence_groups[group].taken != '1) begin
        fail($sformatf("fence %0d to every bank not taken by every bank", group));
      end else if (fence_groups[group].last_take > 2
                   || fence_groups[group].first_take != fence_groups[group].last_take) begin
        fail($sformatf(
             "fence %0d to every bank taken %0d to %0d cycles after its send",
             group,
             fence_groups[group].first_take,
             fence_groups[group].last_take
             ));
      end
    end
    drain(100);

    mixed_start = fence_groups.size();
    for (int phase = 0; phase < 6; phase++) begin
      random_knobs();
      fence_pct = $urandom_range(60, 20);
      run(1500);
    end
    drain(5000);

    several = 0;
    every   = 0;
    copies  = 0;
    foreach (fence_groups[group]) begin
      if (fence_groups[group].committed != fence_groups[group].banks) begin
        fail($sformatf(
             "fence %0d of CU %0d committed at banks %b, sent to %b",
             group,
             fence_groups[group].cu,
             fence_groups[group].committed,
             fence_groups[group].banks
             ));
      end
      copies += $countones(fence_groups[group].banks);
      if (group >= mixed_start && $countones(fence_groups[group].banks) > 1) several++;
      if (group >= mixed_start && fence_groups[group].banks == '1) every++;
    end
    figure = $sformatf(
        "%0d fences in traffic (%0d to several banks, %0d to all) among %0d requests, %0d retries",
        fence_groups.size() - mixed_start,
        several,
        every,
        req_committed,
        req_retries
    );
    if (fence_copies_committed != copies) fail("fence copies committed and sent differ");
    if (NumBanks > 1 && several < 200) fail("too few fences to several banks");
    if (NumBanks > 1 && every < 50) fail("too few fences to every bank");
    if (req_reserved_committed == 0) fail("reserved request lane unused");
    if (req_retries == 0) fail("no retries exercised");
    if (req_committed != req_sent || rsp_delivered != rsp_sent) fail("sent and delivered differ");
  endtask

  // Resets in mid-traffic, each followed by traffic in the first cycle out
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      random_knobs();
      run($urandom_range(400, 20));
      apply_reset($urandom_range(4, 1));
      first_cycle_burst = 1'b1;
      step();
      if (req_sent != NumCu) fail("a CU could not send in the first cycle after reset");
      if (rsp_sent != NumBanks) fail("a bank could not send in the first cycle after reset");
    end
    random_knobs();
    run(500);
    drain(5000);
    if (req_committed != req_sent || rsp_delivered != rsp_sent) fail("sent and delivered differ");
  endtask

  initial begin
    string figure;
    figure = "";
    errors = 0;
    cycle = 0;
    config_name = $sformatf("%0dx%0d depth %0d", NumCu, NumBanks, XbarDepth);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    quiet_knobs();
    idle_inputs();
    clear_scoreboard();
    run(3);
    rst_n = 1'b1;

    case (test_name)
      "random": test_random();
      "reserved": test_reserved();
      "throughput": test_throughput(figure);
      "latency": test_latency(figure);
      "credit_send": test_credit_send(figure);
      "reset": test_reset();
      "fence": test_fence(figure);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (figure == "") begin
      figure = $sformatf(
          "%0d requests (%0d reserved, %0d retries), %0d responses (%0d reserved)",
          req_committed,
          req_reserved_committed,
          req_retries,
          rsp_delivered,
          rsp_reserved_delivered
      );
    end

    if (errors == 0) begin
      $display("PASS xbar %s %s %s", config_name, test_name, figure);
      $finish;
    end else begin
      $display("FAIL xbar %s %s: %0d errors %s", config_name, test_name, errors, figure);
      $fatal(1);
    end
  end

  `include "dv/xbar/rz_xbar_tb_trace.svh"

endmodule
