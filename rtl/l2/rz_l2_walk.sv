// Walk engine of the L2 bank. A system-scope fence starts a walk over every
// set, which writes back each dirty way (flush) or also drops every line
// (invalidate), and a system-scope atomic gets a walk of the one way it wrote
// once its replay has run. Visits enter the tag stage below replays and above
// the crossbar, a way with an MSHR is visited again once its targets are
// done, and after the last visit we hand over the write-backs, drain the
// memory port and send the parked response through the pipeline. Ways not yet
// visited in the walked set are held, so no miss takes them as a victim and
// the walk waits for at most the one MSHR a way had when the walk got there.
// A maintenance walk from the control block is a full walk with no response:
// it waits behind a running walk and signals maint_done_o after its drain.
module rz_l2_walk
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned BankBits  = 3,
    parameter int unsigned WbCountW  = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,

    // Starts and events from the D stage
    input logic                 fence_i,
    input logic                 atomic_i,
    input logic                 maint_i,
    input logic                 maint_invalidate_i,
    input l2_req_t              req_i,
    input logic                 replay_i,
    input logic                 replay_err_i,
    input logic    [L2SetW-1:0] replay_set_i,
    input logic    [L2WayW-1:0] replay_way_i,
    input l2_det_t              replay_det_i,
    input logic                 visit_done_i,
    input logic                 visit_retry_i,
    input logic    [L2WayW-1:0] visit_way_i,

    // Old value from the A stage
    input logic             park_valid_i,
    input logic [WordW-1:0] park_old_i,

    // Line state of the set being walked
    output logic     [L2SetW-1:0] set_o,
    input  l2_line_t [L2Ways-1:0] lines_i,

    // Accesses into the tag stage
    output logic                 valid_o,
    output l2_src_e              src_o,
    output l2_req_t              req_o,
    output logic    [L2WayW-1:0] way_o,
    input  logic                 ready_i,

    // Bank write-back queue
    input logic [WbCountW-1:0] wb_count_i,
    input logic                wb_push_i,
    input logic                wb_pop_i,

    // Memory port drain
    output logic drain_req_o,
    input  logic drain_done_i,

    // Ways of the walked set that no new MSHR may take
    output logic [L2SetW-1:0] hold_set_o,
    output logic [L2Ways-1:0] hold_ways_o,

    output logic    busy_o,
    output logic    invalidate_o,
    output logic    maint_done_o,
    // Detector outcome of the atomic being answered
    output l2_det_t det_o
);

  localparam int unsigned SettleCycles = 3;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkAtomic,
    WalkPark,
    WalkVisit,
    WalkSettle,
    WalkHandover,
    WalkDrain,
    WalkFinish
  } walk_state_e;

  walk_state_e                state_q;
  logic                       invalidate_q;
  logic                       single_q;
  l2_req_t                    parked_q;
  l2_det_t                    det_q;
  logic        [  L2SetW-1:0] set_q;
  logic        [  L2Ways-1:0] left_q;
  logic        [  L2Ways-1:0] flight_q;
  logic                       visit_valid_q;
  logic        [  L2WayW-1:0] visit_way_q;
  logic        [         1:0] inflight_q;
  logic        [         1:0] settle_q;
  logic        [WbCountW-1:0] ahead_q;
  logic                       maint_q;
  logic                       maint_pending_q;
  logic                       maint_pending_invalidate_q;
  logic                       maint_done_q;
  logic                       maint_start;

  // Ways still to visit in this set
  logic        [  L2Ways-1:0] need;
  logic        [  L2Ways-1:0] ready_ways;
  logic        [  L2Ways-1:0] remaining;
  logic                       pick_found;
  logic        [  L2WayW-1:0] pick_way;
  logic                       visit_take;
  logic                       finish_take;
  logic                       load_visit;
  logic                       set_done;
  logic        [  L2Ways-1:0] left_next;

  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      need[w] = lines_i[w].pending || (invalidate_q ? (lines_i[w].state != L2_INVALID) :
          l2_state_dirty(lines_i[w].state));
    end
    remaining  = left_q & need;
    ready_ways = remaining;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      if (lines_i[w].pending) ready_ways[w] = 1'b0;
    end
    pick_found = 1'b0;
    pick_way   = '0;
    for (int w = L2Ways - 1; w >= 0; w--) begin
      if (ready_ways[w]) begin
        pick_found = 1'b1;
        pick_way   = L2WayW'(w);
      end
    end
  end

  assign visit_take = visit_valid_q && ready_i;
  assign finish_take = (state_q == WalkFinish) && ready_i;
  assign load_visit = (state_q == WalkVisit) && (!visit_valid_q || visit_take) && pick_found;

  // A queued maintenance walk starts once the engine is idle. The pending
  // request keeps busy_o high, so D cannot start a fence in that cycle.
  assign maint_start = (state_q == WalkIdle) && maint_pending_q && !fence_i && !atomic_i;

  // A set is done once nothing is left and every visit has been decided
  assign set_done = (state_q == WalkVisit) && (remaining == '0) && !visit_valid_q &&
      (inflight_q == '0);

  // Ways left, a refused visit goes back on the list. A way that needs no
  // visit is dropped from the list, so it is no longer held.
  always_comb begin
    left_next = left_q;
    if (state_q == WalkVisit) left_next = left_q & need;
    if (load_visit) left_next[pick_way] = 1'b0;
    if (visit_done_i && visit_retry_i) left_next[visit_way_i] = 1'b1;
  end

  // Visits picked and not yet decided in D
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int unsigned w = 0; w < L2Ways; w++) begin
        if (load_visit && (pick_way == L2WayW'(w))) flight_q[w] <= 1'b1;
        else if (visit_done_i && (visit_way_i == L2WayW'(w))) flight_q[w] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= WalkIdle;
      invalidate_q  <= 1'b0;
      single_q      <= 1'b0;
      parked_q      <= '0;
      det_q         <= '0;
      set_q         <= '0;
      left_q        <= '0;
      visit_valid_q <= 1'b0;
      visit_way_q   <= '0;
      inflight_q    <= '0;
      settle_q      <= '0;
      ahead_q       <= '0;
      maint_q       <= 1'b0;
      maint_done_q  <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      inflight_q <= inflight_q + 2'(visit_take) - 2'(visit_done_i);

      // Visit register
      if (load_visit) begin
        visit_valid_q <= 1'b1;
        visit_way_q   <= pick_way;
      end else if (visit_take) begin
        visit_valid_q <= 1'b0;
      end

      left_q <= left_next;

      unique case (state_q)
        WalkIdle: begin
          if (fence_i) begin
            state_q      <= WalkVisit;
            parked_q     <= req_i;
            invalidate_q <= l2_order_acquire(req_i.order);
            single_q     <= 1'b0;
            set_q        <= '0;
            left_q       <= '1;
          end else if (atomic_i) begin
            state_q      <= WalkAtomic;
            parked_q     <= req_i;
            invalidate_q <= 1'b0;
            single_q     <= 1'b1;
          end else if (maint_start) begin
            state_q      <= WalkVisit;
            invalidate_q <= maint_pending_invalidate_q;
            single_q     <= 1'b0;
            maint_q      <= 1'b1;
            set_q        <= '0;
            left_q       <= '1;
          end
        end
        WalkAtomic: begin
          // A failed fill answers the atomic with an error at once
          if (replay_i && replay_err_i) begin
            state_q <= WalkIdle;
          end else if (replay_i) begin
            state_q <= WalkPark;
            det_q   <= replay_det_i;
            set_q   <= replay_set_i;
            left_q  <= L2Ways'(1) << replay_way_i;
          end
        end
        WalkPark: begin
          if (park_valid_i) begin
            state_q <= WalkVisit;
            parked_q.data[WordW-1:0] <= park_old_i;
          end
        end
        WalkVisit: begin
          if (set_done) begin
            if (single_q || (set_q == L2SetW'(L2Sets - 1))) begin
              state_q  <= WalkSettle;
              settle_q <= 2'(SettleCycles);
            end else begin
              set_q  <= set_q + 1'b1;
              left_q <= '1;
            end
          end
        end
        WalkSettle: begin
          // The last visit reaches the A stage, where its write-back is pushed
          if (settle_q == '0) begin
            state_q <= WalkHandover;
            ahead_q <= wb_count_i + WbCountW'(wb_push_i) - WbCountW'(wb_pop_i);
          end else begin
            settle_q <= settle_q - 1'b1;
          end
        end
        WalkHandover: begin
          if (ahead_q == '0) state_q <= WalkDrain;
          else if (wb_pop_i) ahead_q <= ahead_q - 1'b1;
        end
        WalkDrain: begin
          if (drain_done_i && maint_q) begin
            state_q      <= WalkIdle;
            maint_q      <= 1'b0;
            maint_done_q <= 1'b1;
          end else if (drain_done_i) begin
            state_q <= WalkFinish;
          end
        end
        WalkFinish: begin
          if (finish_take) state_q <= WalkIdle;
        end
        default: state_q <= WalkIdle;
      endcase
    end
  end

  // Maintenance request queue, one deep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_pending_q            <= 1'b0;
      maint_pending_invalidate_q <= 1'b0;
    end else if (maint_i) begin
      maint_pending_q            <= 1'b1;
      maint_pending_invalidate_q <= maint_invalidate_i;
    end else if (maint_start) begin
      maint_pending_q <= 1'b0;
    end
  end

  // One drain request, from a flop, in the first cycle of the drain. The
  // handover count takes in the bank's write-back output register, so every
  // write-back the walk made has reached the memory port by then.
  logic drain_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_req_q <= 1'b0;
    else drain_req_q <= (state_q == WalkHandover) && (ahead_q == '0);
  end

  assign drain_req_o = drain_req_q;

  // Access into the tag stage
  l2_req_t visit_req;

  always_comb begin
    logic [LineAddrW-1:0] line;
    line = LineAddrW'(bank_index_i);
    line[BankBits+:L2SetW] = set_q;
    visit_req = '0;
    visit_req.kind = RZ_XREQ_READ;
    visit_req.addr = {line, OffsetW'(0)};
  end

  assign valid_o = visit_valid_q || (state_q == WalkFinish);
  assign src_o = visit_valid_q ? L2_SRC_WALK : L2_SRC_FINISH;
  assign req_o = visit_valid_q ? visit_req : parked_q;
  assign way_o = visit_way_q;
  assign set_o = set_q;
  assign hold_set_o = set_q;
  assign hold_ways_o = ((state_q == WalkVisit) || (state_q == WalkPark)) ? (left_q | flight_q) : '0;
  assign busy_o = (state_q != WalkIdle) || maint_pending_q;
  assign maint_done_o = maint_done_q;
  assign invalidate_o = invalidate_q;
  assign det_o = det_q;

`ifndef SYNTHESIS
  // Cycles waited on each held way that has an MSHR. A way that got a new
  // MSHR while held would keep counting.
  int unsigned way_wait_q[L2Ways];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < L2Ways; w++) way_wait_q[w] <= 0;
    end else begin
      for (int unsigned w = 0; w < L2Ways; w++) begin
        if (set_done || !hold_ways_o[w]) way_wait_q[w] <= 0;
        else if (lines_i[w].pending) way_wait_q[w] <= way_wait_q[w] + 1;
      end
    end
  end

  for (genvar w = 0; w < L2Ways; w++) begin : g_way_wait
    way_wait_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) way_wait_q[w] < L2WayWaitCycles);
  end

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_i || atomic_i |-> state_q == WalkIdle);
  one_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fence_i && atomic_i));
  visit_decided_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visit_done_i |-> inflight_q != '0);
  visits_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 2'd2);
  visit_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      src_o
  ) && $stable(
      way_o
  ));
  finish_after_visits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WalkFinish |-> !visit_valid_q && (inflight_q == '0));
  drain_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_req_o |=> !drain_req_o);
  drain_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_done_i |-> (state_q == WalkDrain) && !drain_req_q);
  park_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_valid_i |-> state_q == WalkPark);
  maint_waits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_i || atomic_i |-> !maint_pending_q);
  maint_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_i |-> !maint_pending_q && !maint_q);
  maint_no_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_q |-> state_q != WalkFinish);
  maint_full_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_q |-> !single_q);
  replay_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_i |-> state_q == WalkAtomic);
`endif

endmodule
