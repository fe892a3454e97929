// APB4 register block of Rizhao-SCC. An access is decoded in its setup
// phase, so every access phase answers from flops with no wait state. It holds
// the build identification, the WCB configuration that goes to every L1, and
// a sticky error status that captures the first AXI or atomic error with its
// address and source and raises irq_o when enabled. It also sequences the
// maintenance command (every L1 drains its WCB, then every bank runs a full
// walk that ends on its memory-port drain) and sums the detector events of all
// banks into three wrapping counters that software can preset. The top gives
// it a reset of its own that asserts and releases just after clock edges, so
// PREADY, PRDATA and PSLVERR never change between edges.
module rz_ctrl
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type apb_req_t = rz_apb_req_t,
    parameter type apb_rsp_t = rz_apb_rsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Configuration
    output logic [ 4:0] cfg_wcb_high_water_o,
    output logic [15:0] cfg_wcb_age_limit_o,

    // Error sources
    input  logic [NumPorts-1:0] port_rd_err_valid_i,
    input  logic [AddrW-1:0]    port_rd_err_addr_i [NumPorts],
    input  logic [NumPorts-1:0] port_wr_err_valid_i,
    input  logic [AddrW-1:0]    port_wr_err_addr_i [NumPorts],
    input  logic [NumBanks-1:0] bank_err_valid_i,
    input  logic [AddrW-1:0]    bank_err_addr_i [NumBanks],
    input  logic [CuIdW-1:0]    bank_err_cu_i   [NumBanks],

    // Maintenance
    output logic                l1_flush_req_o,
    input  logic [   NumCu-1:0] l1_flush_done_i,
    output logic                l1_inval_req_o,
    output logic                bank_maint_req_o,
    output logic                bank_maint_invalidate_o,
    input  logic [NumBanks-1:0] bank_maint_done_i,

    // Detector events
    input logic [NumBanks-1:0] event_promotion_i,
    input logic [NumBanks-1:0] event_drain_cmd_i,
    input logic [NumBanks-1:0] event_evict_pending_i
);

  // Register offsets
  localparam logic [ApbAddrW-1:0] IdOffset = 12'h000;
  localparam logic [ApbAddrW-1:0] VersionOffset = 12'h004;
  localparam logic [ApbAddrW-1:0] Build0Offset = 12'h008;
  localparam logic [ApbAddrW-1:0] Build1Offset = 12'h00C;
  localparam logic [ApbAddrW-1:0] WcbCtrlOffset = 12'h010;
  localparam logic [ApbAddrW-1:0] MaintCmdOffset = 12'h014;
  localparam logic [ApbAddrW-1:0] ErrPortOffset = 12'h018;
  localparam logic [ApbAddrW-1:0] ErrCuOffset = 12'h01C;
  localparam logic [ApbAddrW-1:0] ErrStatusOffset = 12'h020;
  localparam logic [ApbAddrW-1:0] ErrAddrLoOffset = 12'h024;
  localparam logic [ApbAddrW-1:0] ErrAddrHiOffset = 12'h028;
  localparam logic [ApbAddrW-1:0] IrqEnableOffset = 12'h02C;
  localparam logic [ApbAddrW-1:0] EventPromotionOffset = 12'h030;
  localparam logic [ApbAddrW-1:0] EventDrainOffset = 12'h034;
  localparam logic [ApbAddrW-1:0] EventEvictOffset = 12'h038;
  localparam logic [ApbAddrW-1:0] EventClearOffset = 12'h03C;

  // Constant registers
  localparam logic [31:0] IdValue = 32'h525A_5343;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] Build0Value = {
    8'(Cfg.xbar_depth), 8'(Cfg.sync_slots), 8'(Cfg.num_banks), 8'(Cfg.num_cu)
  };
  localparam logic [31:0] Build1Value = {8'(Cfg.addr_w), 8'(Cfg.wbq_depth), 16'(Cfg.det_entries)};

  // Reset values and limits
  localparam logic [4:0] HighWaterReset = 5'd12;
  localparam logic [4:0] HighWaterMax = 5'd16;
  localparam logic [15:0] AgeLimitReset = 16'd1024;

  // Error sources, in capture priority order
  localparam int unsigned NumSources = 2 * NumPorts + NumBanks;
  localparam int unsigned SourceW = $clog2(NumSources);
  localparam int unsigned ErrRead = 0;
  localparam int unsigned ErrWrite = 1;
  localparam int unsigned ErrAtomic = 2;
  localparam int unsigned ErrMulti = 3;

  // MAINT_CMD bits
  localparam int unsigned MaintFlushBit = 0;
  localparam int unsigned MaintInvalidateBit = 1;
  localparam int unsigned MaintBusyBit = 8;

  // Event counters
  localparam int unsigned NumEvents = 3;
  localparam int unsigned EventCountW = $clog2(NumBanks + 1);
  localparam int unsigned EventPromotion = 0;
  localparam int unsigned EventDrain = 1;
  localparam int unsigned EventEvict = 2;
  localparam logic [ApbAddrW-1:0] EventOffset[NumEvents] = '{
      EventPromotionOffset,
      EventDrainOffset,
      EventEvictOffset
  };

  typedef enum logic [1:0] {
    MaintIdle,
    MaintL1,
    MaintBanks,
    MaintFinish
  } maint_state_e;

  // APB decode
  logic                          setup;
  logic                          write_allowed;
  logic                          mapped;
  logic         [          31:0] read_data;
  logic                          access_q;
  logic         [          31:0] prdata_q;
  logic                          pslverr_q;
  logic                          write_wcb_q;
  logic                          write_maint_q;
  logic                          write_err_port_q;
  logic                          write_err_cu_q;
  logic                          write_status_q;
  logic                          write_irq_q;
  logic         [ NumEvents-1:0] write_event_q;
  logic                          write_event_clear_q;

  // Configuration
  logic         [           4:0] high_water_q;
  logic         [           4:0] high_water_out_q;
  logic         [          15:0] age_limit_q;
  logic         [           2:0] irq_enable_q;

  // Error inputs, registered
  logic         [  NumPorts-1:0] port_rd_err_valid_q;
  logic         [     AddrW-1:0] port_rd_err_addr_q  [  NumPorts];
  logic         [  NumPorts-1:0] port_wr_err_valid_q;
  logic         [     AddrW-1:0] port_wr_err_addr_q  [  NumPorts];
  logic         [  NumBanks-1:0] bank_err_valid_q;
  logic         [     AddrW-1:0] bank_err_addr_q     [  NumBanks];
  logic         [     CuIdW-1:0] bank_err_cu_q       [  NumBanks];

  // Error status and capture
  logic         [           3:0] status_q;
  logic         [           2:0] capture_port_q;
  logic         [           2:0] capture_bank_q;
  logic         [     CuIdW-1:0] capture_cu_q;
  logic         [     AddrW-1:0] capture_addr_q;
  logic                          capture_valid;

  logic         [NumSources-1:0] source_valid;
  logic         [     AddrW-1:0] source_addr         [NumSources];
  logic         [   SourceW-1:0] first_source;
  logic                          any_error;
  logic                          several_errors;
  logic         [           3:0] clear;
  logic         [           3:0] status_kept;
  logic                          capture;

  logic         [  NumPorts-1:0] port_rd_seen_q;
  logic         [  NumPorts-1:0] port_wr_seen_q;
  logic         [     NumCu-1:0] cu_atomic_seen_q;
  logic         [     NumCu-1:0] cu_atomic_now;
  logic         [  NumPorts-1:0] port_rd_clear;
  logic         [  NumPorts-1:0] port_wr_clear;
  logic         [     NumCu-1:0] cu_clear;

  // Maintenance
  maint_state_e                  maint_state_q;
  logic                          maint_invalidate_q;
  logic                          maint_start;
  logic         [     NumCu-1:0] l1_done_q;
  logic         [  NumBanks-1:0] bank_done_q;
  logic                          l1_all_done;
  logic                          bank_all_done;
  logic                          l1_inval_req_q;

  // Events
  logic         [  NumBanks-1:0] event_q             [ NumEvents];
  logic         [          31:0] event_count_q       [ NumEvents];
  logic         [ NumEvents-1:0] event_clear;
  logic         [          31:0] event_base          [ NumEvents];

  function automatic logic [EventCountW-1:0] ones(logic [NumBanks-1:0] pulses);
    logic [EventCountW-1:0] count;
    count = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) count += EventCountW'(pulses[bank]);
    return count;
  endfunction

  // Setup phase. A cycle with PSEL high that does not complete an access is
  // taken as a setup phase, so an access phase whose setup fell into reset is
  // decoded as well and answered one cycle later.
  assign setup = apb_req_i.psel && !(apb_req_i.penable && access_q);
  assign write_allowed = setup && apb_req_i.pwrite && apb_req_i.pprot[0];

  // Read decode
  assign capture_valid = (status_q[ErrAtomic:ErrRead] != '0);

  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    unique case (apb_req_i.paddr)
      IdOffset: read_data = IdValue;
      VersionOffset: read_data = VersionValue;
      Build0Offset: read_data = Build0Value;
      Build1Offset: read_data = Build1Value;
      WcbCtrlOffset: begin
        read_data[4:0]   = high_water_q;
        read_data[31:16] = age_limit_q;
      end
      MaintCmdOffset: read_data[MaintBusyBit] = (maint_state_q != MaintIdle);
      ErrPortOffset: begin
        read_data[NumPorts-1:0] = port_rd_seen_q;
        read_data[8+:NumPorts]  = port_wr_seen_q;
      end
      ErrCuOffset: read_data[NumCu-1:0] = cu_atomic_seen_q;
      ErrStatusOffset: begin
        read_data[3:0] = status_q;
        if (capture_valid) begin
          read_data[10:8]  = capture_port_q;
          read_data[18:16] = capture_bank_q;
          read_data[27:24] = capture_cu_q;
        end
      end
      ErrAddrLoOffset: if (capture_valid) read_data = capture_addr_q[31:0];
      ErrAddrHiOffset: if (capture_valid) read_data[7:0] = capture_addr_q[AddrW-1:32];
      IrqEnableOffset: read_data[2:0] = irq_enable_q;
      EventPromotionOffset: read_data = event_count_q[EventPromotion];
      EventDrainOffset: read_data = event_count_q[EventDrain];
      EventEvictOffset: read_data = event_count_q[EventEvict];
      EventClearOffset: read_data = '0;
      default: mapped = 1'b0;
    endcase
  end

  // Unprivileged writes are refused and change nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q            <= 1'b0;
      prdata_q            <= '0;
      pslverr_q           <= 1'b0;
      write_wcb_q         <= 1'b0;
      write_maint_q       <= 1'b0;
      write_err_port_q    <= 1'b0;
      write_err_cu_q      <= 1'b0;
      write_status_q      <= 1'b0;
      write_irq_q         <= 1'b0;
      write_event_q       <= '0;
      write_event_clear_q <= 1'b0;
    end else begin
      access_q <= setup;
      prdata_q <= (setup && !apb_req_i.pwrite) ? read_data : '0;
      pslverr_q <= setup && (!mapped || (apb_req_i.pwrite && !apb_req_i.pprot[0]));
      write_wcb_q <= write_allowed && (apb_req_i.paddr == WcbCtrlOffset);
      write_maint_q <= write_allowed && (apb_req_i.paddr == MaintCmdOffset);
      write_err_port_q <= write_allowed && (apb_req_i.paddr == ErrPortOffset);
      write_err_cu_q <= write_allowed && (apb_req_i.paddr == ErrCuOffset);
      write_status_q <= write_allowed && (apb_req_i.paddr == ErrStatusOffset);
      write_irq_q <= write_allowed && (apb_req_i.paddr == IrqEnableOffset);
      for (int unsigned e = 0; e < NumEvents; e++) begin
        write_event_q[e] <= write_allowed && (apb_req_i.paddr == EventOffset[e]);
      end
      write_event_clear_q <= write_allowed && (apb_req_i.paddr == EventClearOffset);
    end
  end

  // Access phase
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = access_q;
    apb_rsp_o.prdata = prdata_q;
    apb_rsp_o.pslverr = pslverr_q;
  end

  // Configuration registers. The high-water output is clamped on its way
  // into its own flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_water_q     <= HighWaterReset;
      high_water_out_q <= HighWaterReset;
      age_limit_q      <= AgeLimitReset;
      irq_enable_q     <= '0;
    end else begin
      if (write_wcb_q) begin
        if (apb_req_i.pstrb[0]) begin
          high_water_q <= apb_req_i.pwdata[4:0];
          high_water_out_q <= (apb_req_i.pwdata[4:0] > HighWaterMax) ? HighWaterMax :
              apb_req_i.pwdata[4:0];
        end
        if (apb_req_i.pstrb[2]) age_limit_q[7:0] <= apb_req_i.pwdata[23:16];
        if (apb_req_i.pstrb[3]) age_limit_q[15:8] <= apb_req_i.pwdata[31:24];
      end
      if (write_irq_q && apb_req_i.pstrb[0]) irq_enable_q <= apb_req_i.pwdata[2:0];
    end
  end

  assign cfg_wcb_high_water_o = high_water_out_q;
  assign cfg_wcb_age_limit_o  = age_limit_q;

  // Error inputs. The addresses and CUs are read only with their valids.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rd_err_valid_q <= '0;
      port_wr_err_valid_q <= '0;
      bank_err_valid_q    <= '0;
    end else begin
      port_rd_err_valid_q <= port_rd_err_valid_i;
      port_wr_err_valid_q <= port_wr_err_valid_i;
      bank_err_valid_q    <= bank_err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    port_rd_err_addr_q <= port_rd_err_addr_i;
    port_wr_err_addr_q <= port_wr_err_addr_i;
    bank_err_addr_q    <= bank_err_addr_i;
    bank_err_cu_q      <= bank_err_cu_i;
  end

  // Error sources
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      source_valid[port] = port_rd_err_valid_q[port];
      source_addr[port] = port_rd_err_addr_q[port];
      source_valid[NumPorts+port] = port_wr_err_valid_q[port];
      source_addr[NumPorts+port] = port_wr_err_addr_q[port];
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      source_valid[2*NumPorts+bank] = bank_err_valid_q[bank];
      source_addr[2*NumPorts+bank]  = bank_err_addr_q[bank];
    end
  end

  always_comb begin
    first_source = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (source_valid[source]) first_source = SourceW'(source);
    end
  end

  assign any_error = (source_valid != '0);
  assign several_errors = (source_valid & (source_valid - 1'b1)) != '0;

  // Status, W1C with new errors winning over the clear
  assign clear = (write_status_q && apb_req_i.pstrb[0]) ? apb_req_i.pwdata[3:0] : 4'b0000;
  assign status_kept = status_q & ~clear;
  assign capture = any_error && (status_kept[ErrAtomic:ErrRead] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q[ErrRead] <= status_kept[ErrRead] || (port_rd_err_valid_q != '0);
      status_q[ErrWrite] <= status_kept[ErrWrite] || (port_wr_err_valid_q != '0);
      status_q[ErrAtomic] <= status_kept[ErrAtomic] || (bank_err_valid_q != '0);
      status_q[ErrMulti] <= status_kept[ErrMulti] || (any_error && !capture)
          || (capture && several_errors);
    end
  end

  // First error capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_port_q <= '0;
      capture_bank_q <= '0;
      capture_cu_q   <= '0;
      capture_addr_q <= '0;
    end else if (capture) begin
      capture_addr_q <= source_addr[first_source];
      capture_port_q <= '0;
      capture_bank_q <= '0;
      capture_cu_q   <= '0;
      if (32'(first_source) < NumPorts) begin
        capture_port_q <= 3'(first_source);
      end else if (32'(first_source) < 2 * NumPorts) begin
        capture_port_q <= 3'(32'(first_source) - NumPorts);
      end else begin
        capture_bank_q <= 3'(32'(first_source) - 2 * NumPorts);
        capture_cu_q   <= bank_err_cu_q[32'(first_source)-2*NumPorts];
      end
    end
  end

  assign irq_o = (status_q[ErrAtomic:ErrRead] & irq_enable_q) != '0;

  // Per-port and per-CU error bits, W1C with new errors winning
  always_comb begin
    cu_atomic_now = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if (bank_err_valid_q[bank] && (32'(bank_err_cu_q[bank]) == cu)) cu_atomic_now[cu] = 1'b1;
      end
    end
  end

  always_comb begin
    port_rd_clear = '0;
    port_wr_clear = '0;
    cu_clear = '0;
    if (write_err_port_q) begin
      if (apb_req_i.pstrb[0]) port_rd_clear = apb_req_i.pwdata[NumPorts-1:0];
      if (apb_req_i.pstrb[1]) port_wr_clear = apb_req_i.pwdata[8+:NumPorts];
    end
    if (write_err_cu_q) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        if (apb_req_i.pstrb[cu/8]) cu_clear[cu] = apb_req_i.pwdata[cu];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rd_seen_q   <= '0;
      port_wr_seen_q   <= '0;
      cu_atomic_seen_q <= '0;
    end else begin
      port_rd_seen_q   <= (port_rd_seen_q & ~port_rd_clear) | port_rd_err_valid_q;
      port_wr_seen_q   <= (port_wr_seen_q & ~port_wr_clear) | port_wr_err_valid_q;
      cu_atomic_seen_q <= (cu_atomic_seen_q & ~cu_clear) | cu_atomic_now;
    end
  end

  // Maintenance command
  assign maint_start = write_maint_q && apb_req_i.pstrb[0] &&
      (apb_req_i.pwdata[MaintInvalidateBit:MaintFlushBit] != '0) && (maint_state_q == MaintIdle);
  assign l1_all_done = (l1_done_q | l1_flush_done_i) == '1;
  assign bank_all_done = (bank_done_q | bank_maint_done_i) == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_state_q      <= MaintIdle;
      maint_invalidate_q <= 1'b0;
      l1_done_q          <= '0;
      bank_done_q        <= '0;
      l1_flush_req_o     <= 1'b0;
      bank_maint_req_o   <= 1'b0;
      l1_inval_req_q     <= 1'b0;
    end else begin
      l1_flush_req_o   <= 1'b0;
      bank_maint_req_o <= 1'b0;
      l1_inval_req_q   <= 1'b0;
      unique case (maint_state_q)
        MaintIdle: begin
          if (maint_start) begin
            maint_state_q      <= MaintL1;
            maint_invalidate_q <= apb_req_i.pwdata[MaintInvalidateBit];
            l1_done_q          <= '0;
            l1_flush_req_o     <= 1'b1;
          end
        end
        MaintL1: begin
          l1_done_q <= l1_done_q | l1_flush_done_i;
          if (l1_all_done) begin
            maint_state_q    <= MaintBanks;
            bank_done_q      <= '0;
            bank_maint_req_o <= 1'b1;
          end
        end
        MaintBanks: begin
          bank_done_q <= bank_done_q | bank_maint_done_i;
          if (bank_all_done) begin
            maint_state_q  <= MaintFinish;
            l1_inval_req_q <= maint_invalidate_q;
          end
        end
        MaintFinish: maint_state_q <= MaintIdle;
        default: maint_state_q <= MaintIdle;
      endcase
    end
  end

  assign bank_maint_invalidate_o = maint_invalidate_q;
  assign l1_inval_req_o = l1_inval_req_q;

  // Event counters. The bank pulses are registered first, so an event
  // reaches its counter two cycles after the pulse.
  always_comb begin
    event_clear = '0;
    if (write_event_clear_q && apb_req_i.pstrb[0]) event_clear = apb_req_i.pwdata[NumEvents-1:0];
  end

  // A write presets the bytes under PSTRB, and the events that reach the
  // counter in the same cycle are added on top, so none is lost.
  always_comb begin
    for (int unsigned e = 0; e < NumEvents; e++) begin
      event_base[e] = event_clear[e] ? 32'd0 : event_count_q[e];
      if (write_event_q[e]) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (apb_req_i.pstrb[b]) event_base[e][8*b+:8] = apb_req_i.pwdata[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumEvents; e++) begin
        event_q[e]       <= '0;
        event_count_q[e] <= '0;
      end
    end else begin
      event_q[EventPromotion] <= event_promotion_i;
      event_q[EventDrain]     <= event_drain_cmd_i;
      event_q[EventEvict]     <= event_evict_pending_i;
      for (int unsigned e = 0; e < NumEvents; e++) begin
        event_count_q[e] <= event_base[e] + 32'(ones(event_q[e]));
      end
    end
  end

`ifndef SYNTHESIS
  logic [4:0] high_water_clamped;
  logic       checked;

  assign high_water_clamped = (high_water_q > HighWaterMax) ? HighWaterMax : high_water_q;

  // Checks start after the first reset, because the flops start at random
  // values and our reset comes from flops that can start low, with no falling
  // edge to clear them. No reset can give the flag its initial value, hence
  // the waiver.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign checked = rst_ni && reset_seen_q;

  access_after_setup_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      access_q |-> apb_req_i.psel && apb_req_i.penable);
  zero_wait_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      apb_req_i.psel && !apb_req_i.penable |=> apb_rsp_o.pready);
  setup_before_access_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable
      && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));
  one_write_select_a :
  assert property (@(posedge clk_i) disable iff (!checked) $onehot0(
      {
        write_wcb_q,
        write_maint_q,
        write_err_port_q,
        write_err_cu_q,
        write_status_q,
        write_irq_q,
        write_event_q,
        write_event_clear_q
      }
  ));
  capture_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      capture |-> (status_kept[ErrAtomic:ErrRead] == '0));
  multi_needs_error_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      any_error |=> (status_q[ErrAtomic:ErrRead] != '0));
  maint_start_idle_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      l1_flush_req_o |-> (maint_state_q == MaintL1) && (l1_done_q == '0));
  flush_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      (l1_flush_done_i != '0) |-> (maint_state_q == MaintL1) && !l1_flush_req_o
      && ((l1_flush_done_i & l1_done_q) == '0));
  bank_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      (bank_maint_done_i != '0) |-> (maint_state_q == MaintBanks) && !bank_maint_req_o
      && ((bank_maint_done_i & bank_done_q) == '0));
  inval_in_finish_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      l1_inval_req_o |-> (maint_state_q == MaintFinish) && maint_invalidate_q);
  high_water_out_a :
  assert property (@(posedge clk_i) disable iff (!checked)
      cfg_wcb_high_water_o == high_water_clamped);
`endif

  if (NumPorts > 8 || NumBanks > 8 || NumCu > 16) begin : g_bad_build
    $error("rz_ctrl reports at most eight ports, eight banks and 16 CUs");
  end

endmodule
