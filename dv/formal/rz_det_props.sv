// Detector drain command and parked response properties, bound into
// rz_scope_detector
module rz_det_props
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned SlotCount = Cfg.num_cu * Cfg.sync_slots,
    localparam int unsigned SlotW = rz_clog2(SlotCount)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      t_advance_i,
    input rz_xreq_kind_e             t_kind_i,
    input logic          [CuIdW-1:0] t_cu_i,
    input logic          [AddrW-1:0] t_addr_i,
    input logic                      t_size64_i,
    input rz_order_e                 t_order_i,
    input rz_scope_e                 t_scope_i,

    input logic             d_perform_i,
    input logic             d_park_o,
    input logic [SlotW-1:0] d_slot_o,

    input logic             park_valid_i,
    input logic [SlotW-1:0] park_slot_i,

    input logic             rsp_valid_o,
    input logic             rsp_ready_i,
    input logic [SlotW-1:0] out_index_q,

    input logic [NumCu-1:0] cmd_valid_o,
    input logic [NumCu-1:0] cmd_ready_i,

    input logic event_evict_pending_o
);

  // Longest wait of a parked response once nothing holds it, in cycles with
  // the response lane ready: every other entry may leave first
  localparam int unsigned LeaveBound = SlotCount + 1;
  localparam int unsigned WaitW = $clog2(LeaveBound + 2);

  typedef logic [NumCu-1:0] cu_mask_t;

  // D stage as seen from T
  logic                d_valid_q;
  rz_xreq_kind_e       d_kind_q;
  logic    [CuIdW-1:0] d_cu_q;
  logic    [AddrW-1:0] d_addr_q;
  logic                d_size64_q;
  rz_order_e           d_order_q;
  rz_scope_e           d_scope_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q  <= 1'b0;
      d_kind_q   <= RZ_XREQ_READ;
      d_cu_q     <= '0;
      d_addr_q   <= '0;
      d_size64_q <= 1'b0;
      d_order_q  <= RZ_ORD_RELAXED;
      d_scope_q  <= RZ_SCOPE_WG;
    end else begin
      d_valid_q  <= t_advance_i;
      d_kind_q   <= t_kind_i;
      d_cu_q     <= t_cu_i;
      d_addr_q   <= t_addr_i;
      d_size64_q <= t_size64_i;
      d_order_q  <= t_order_i;
      d_scope_q  <= t_scope_i;
    end
  end

  logic     d_commit;
  logic     d_done;
  cu_mask_t done_mask;
  cu_mask_t sent_mask;
  cu_mask_t d_cu_mask;

  assign d_commit  = d_valid_q && d_perform_i;
  assign d_done    = d_commit && (d_kind_q == RZ_XREQ_DRAIN_DONE);
  assign d_cu_mask = cu_mask_t'(1) << d_cu_q;
  assign done_mask = d_done ? d_cu_mask : '0;
  assign sent_mask = cmd_valid_o & cmd_ready_i;

  // Commands sent and not yet answered by a committed drain-done
  cu_mask_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_q <= '0;
    else out_q <= (out_q & ~done_mask) | sent_mask;
  end

  // The tracked 4-byte half. The solver picks it in a proof, and a
  // simulation tracks the first half that a wg release commits to.
  logic [AddrW-1:2] tracked_q;
  logic             tracked_known_q;
  logic             d_touches;
  logic             d_wg_release;
  logic             d_acquire;

  assign d_wg_release = d_commit && (d_kind_q == RZ_XREQ_ATOMIC) && (d_scope_q == RZ_SCOPE_WG) &&
      ((d_order_q == RZ_ORD_RELEASE) || (d_order_q == RZ_ORD_ACQ_REL));
  assign d_acquire = d_commit && (d_kind_q == RZ_XREQ_ATOMIC) &&
      ((d_order_q == RZ_ORD_ACQUIRE) || (d_order_q == RZ_ORD_ACQ_REL));
  assign d_touches = tracked_known_q && (d_addr_q[AddrW-1:3] == tracked_q[AddrW-1:3]) &&
      (d_size64_q || (d_addr_q[2] == tracked_q[2]));

`ifdef FORMAL
  // A register that only holds its unknown first value stands in for
  // anyconst, which read_slang ignores
  logic [AddrW-1:2] tracked_pick;

  always_ff @(posedge clk_i) tracked_pick <= tracked_pick;

  assign tracked_q = tracked_pick;
  assign tracked_known_q = 1'b1;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_known_q <= 1'b0;
      tracked_q       <= '0;
    end else if (!tracked_known_q && t_advance_i && (t_kind_i == RZ_XREQ_ATOMIC) &&
                 (t_scope_i == RZ_SCOPE_WG) &&
                 ((t_order_i == RZ_ORD_RELEASE) || (t_order_i == RZ_ORD_ACQ_REL))) begin
      tracked_known_q <= 1'b1;
      tracked_q       <= t_addr_i[AddrW-1:2];
    end
  end
`endif

  // CUs with a wg release to the tracked half that no drain covers yet,
  // split by whether a command has been sent since
  cu_mask_t unsent_q;
  cu_mask_t sent_q;
  cu_mask_t release_now;

  assign release_now = (d_wg_release && d_touches) ? d_cu_mask : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
      sent_q   <= '0;
    end else begin
      unsent_q <= (unsent_q | release_now) & ~sent_mask;
      sent_q   <= (sent_q & ~done_mask) | ((unsent_q | release_now) & sent_mask);
    end
  end

  // The detector's own drain rules as the detector document gives them, for
  // the bound: a pending bit is cleared by a drain-done only while no wg
  // release of that CU came after its command was sent (fresh), and a waiter
  // on a CU with a sent command and fresh set waits for the next drain
  cu_mask_t pending_q;
  cu_mask_t fresh_q;
  cu_mask_t fresh_set;
  cu_mask_t ordered;
  cu_mask_t waits_next;

  assign fresh_set = (d_wg_release ? d_cu_mask : '0) & out_q;
  assign ordered = cmd_valid_o | out_q;
  assign waits_next = ordered & fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      fresh_q   <= '0;
    end else begin
      pending_q <= (pending_q & ~(done_mask & ~fresh_q)) | release_now;
      fresh_q   <= (fresh_q | fresh_set) & ~done_mask;
    end
  end

  // Parked acquires of the tracked half, the drains each still needs, and
  // the waits the rules give it
  logic     [SlotCount-1:0] parked_q;
  logic     [SlotCount-1:0] data_q;
  logic     [SlotCount-1:0] bounded_q;
  cu_mask_t                 need_unsent_q[SlotCount];
  cu_mask_t                 need_sent_q  [SlotCount];
  cu_mask_t                 wait_current_q[SlotCount];
  cu_mask_t                 wait_next_q  [SlotCount];
  logic     [    WaitW-1:0] wait_q       [SlotCount];
  logic                     quiet_q;
  logic                     park_tracked;
  logic                     leave;

  assign park_tracked = d_acquire && d_touches && d_park_o;
  assign leave = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q  <= 1'b1;
      parked_q <= '0;
      data_q   <= '0;
      bounded_q <= '0;
      for (int unsigned s = 0; s < SlotCount; s++) begin
        need_unsent_q[s] <= '0;
        need_sent_q[s]   <= '0;
        wait_current_q[s] <= '0;
        wait_next_q[s]   <= '0;
        wait_q[s]        <= '0;
      end
    end else begin
      if (event_evict_pending_o) quiet_q <= 1'b0;
      for (int unsigned s = 0; s < SlotCount; s++) begin
        need_unsent_q[s] <= need_unsent_q[s] & ~sent_mask;
        need_sent_q[s]   <= (need_sent_q[s] & ~done_mask) | (need_unsent_q[s] & sent_mask);
        wait_current_q[s] <= (wait_current_q[s] & ~done_mask) | (wait_next_q[s] & done_mask);
        wait_next_q[s] <= wait_next_q[s] & ~done_mask;
        if (parked_q[s] && data_q[s] && (wait_current_q[s] == '0) && (wait_next_q[s] == '0) &&
            rsp_ready_i && (wait_q[s] != '1)) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
        if (park_valid_i && (park_slot_i == SlotW'(s))) data_q[s] <= 1'b1;
        if (leave && (out_index_q == SlotW'(s))) parked_q[s] <= 1'b0;
      end
      if (park_tracked) begin
        parked_q[d_slot_o]      <= 1'b1;
        data_q[d_slot_o]        <= 1'b0;
        bounded_q[d_slot_o]     <= !d_size64_q;
        wait_q[d_slot_o]        <= '0;
        need_unsent_q[d_slot_o] <= (unsent_q & ~d_cu_mask) & ~sent_mask;
        need_sent_q[d_slot_o]   <= (sent_q & ~d_cu_mask & ~done_mask) | (unsent_q & ~d_cu_mask & sent_mask);
        wait_current_q[d_slot_o] <= pending_q & ~d_cu_mask & ~waits_next;
        wait_next_q[d_slot_o]   <= pending_q & ~d_cu_mask & waits_next;
      end
    end
  end

  // A tracked response leaves only once every drain it needs is done. An
  // acquire of the tracked half alone leaves within the bound once the rules
  // let it go, while nothing was evicted with a pending CU. A wider acquire
  // may also wait for releases to the other half, which we do not track.
  logic leave_ok;
  logic wait_ok;
  logic command_ok;

  assign leave_ok = !leave || !parked_q[out_index_q] ||
      ((need_unsent_q[out_index_q] == '0) && (need_sent_q[out_index_q] == '0));

  always_comb begin
    wait_ok = 1'b1;
    for (int unsigned s = 0; s < SlotCount; s++) begin
      if (quiet_q && parked_q[s] && bounded_q[s] && (32'(wait_q[s]) > LeaveBound)) wait_ok = 1'b0;
    end
  end

  // At most one drain command out per CU
  assign command_ok = (cmd_valid_o & out_q) == '0;

  // An acquire that finds another CU's release undrained waits
  logic park_ok;

  assign park_ok = !(d_acquire && d_touches) || d_park_o ||
      (((unsent_q | sent_q) & ~d_cu_mask) == '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (command_ok);
      assert (leave_ok);
      assert (wait_ok);
      assert (park_ok);
    end
  end
`else
  one_command_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_valid_o & out_q) == '0);
  leave_after_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave && parked_q[out_index_q] |->
      (need_unsent_q[out_index_q] == '0) && (need_sent_q[out_index_q] == '0));
  leave_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_ok);
  acquire_parks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_acquire && d_touches && (((unsent_q | sent_q) & ~d_cu_mask) != '0) |-> d_park_o);
`endif

endmodule

bind rz_scope_detector rz_det_props #(.Cfg(Cfg)) u_det_props (
    .*,
    .out_index_q(u_promo.out_index_q)
);
