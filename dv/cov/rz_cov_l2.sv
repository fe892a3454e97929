// Cover points of the L2 bank

module rz_cov_l2_mshr #(
    parameter int unsigned Entries = 64,
    parameter int unsigned FreeW = 7,
    parameter int unsigned CountW = 3,
    parameter int unsigned Targets = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [FreeW-1:0] free_count,
    input logic [Entries-1:0] valid,
    input logic [CountW-1:0] count[Entries]
);
  logic list_full;

  always_comb begin
    list_full = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (valid[i] && (32'(count[i]) == Targets)) list_full = 1'b1;
    end
  end

  l2_mshr_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_count == '0);
  l2_target_list_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_full);
  l2_mshr_reset_busy_c :
  cover property (@(posedge clk_i) (32'(free_count) != Entries) ##1 !rst_ni);
endmodule

module rz_cov_l2_rsp_queue #(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Depth-1:0] valid
);
  l2_rsp_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid == '1);
  l2_rsp_queue_reset_busy_c :
  cover property (@(posedge clk_i) (valid != '0) ##1 !rst_ni);
endmodule

module rz_cov_l2_wb_queue #(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Depth-1:0] valid
);
  l2_wb_queue_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid == '1);
  l2_wb_queue_reset_busy_c :
  cover property (@(posedge clk_i) (valid != '0) ##1 !rst_ni);
endmodule

// Atomic forwarding from A to M, back to back on one address
module rz_cov_l2_exec (
    input logic clk_i,
    input logic rst_ni,
    input logic back_to_back,
    input logic size64,
    input logic add,
    input logic smin,
    input logic smax,
    input logic umin,
    input logic umax,
    input logic xchg,
    input logic cas
);
  l2_forward_add32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && add && !size64);
  l2_forward_add64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && add && size64);
  l2_forward_smin32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && smin && !size64);
  l2_forward_smin64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && smin && size64);
  l2_forward_smax32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && smax && !size64);
  l2_forward_smax64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && smax && size64);
  l2_forward_umin32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && umin && !size64);
  l2_forward_umin64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && umin && size64);
  l2_forward_umax32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && umax && !size64);
  l2_forward_umax64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && umax && size64);
  l2_forward_xchg32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && xchg && !size64);
  l2_forward_xchg64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && xchg && size64);
  l2_forward_cas32_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && cas && !size64);
  l2_forward_cas64_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) back_to_back && cas && size64);
endmodule

module rz_cov_l2_tag_stage (
    input logic clk_i,
    input logic rst_ni,
    input logic advance,
    input logic retry,
    input logic pool_short,
    input logic cu_short
);
  l2_retry_response_pool_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance && retry && pool_short);
  l2_retry_response_cu_limit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance && retry && cu_short && !pool_short);
endmodule

// Why the D stage answered retry. The chain follows the priority of the
// decision in rz_l2_decide.
module rz_cov_l2_bank #(
    parameter int unsigned FreeW = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic xreq_source,
    input logic walk_source,
    input logic retry,
    input logic refuse,
    input logic walk_retry,
    input logic retry_in,
    input logic system_fence,
    input logic system_atomic,
    input logic walk_busy,
    input logic walk_turn,
    input logic cam_hit,
    input logic hit_any,
    input logic query_error,
    input logic held_hit,
    input logic walk_locked,
    input logic open_found,
    input logic victim_dirty,
    input logic wb_room,
    input logic walk_way_pending,

    input logic drain_ordered,
    input logic drain_sent,
    input logic [FreeW-1:0] mshr_free,
    input logic xreq_valid,
    input logic reserved_lane,
    input logic maint_walk,
    input logic walk_invalidate
);
  typedef enum logic [3:0] {
    ReasonNone,
    ReasonResponseRoom,
    ReasonFenceWalk,
    ReasonAtomicWalk,
    ReasonAtomicMshr,
    ReasonAtomicWriteBack,
    ReasonTargetError,
    ReasonTargetFull,
    ReasonPartialWalk,
    ReasonPartialMshr,
    ReasonNoWay,
    ReasonWriteBackRoom,
    ReasonMissWalk,
    ReasonMissMshr
  } reason_e;

  reason_e reason;

  always_comb begin
    reason = ReasonNone;
    if (xreq_source && retry) begin
      if (retry_in) reason = ReasonResponseRoom;
      else if (system_fence) reason = ReasonFenceWalk;
      else if (system_atomic && (walk_busy || !walk_turn || cam_hit)) reason = ReasonAtomicWalk;
      else if (system_atomic && hit_any) reason = refuse ? ReasonAtomicMshr : ReasonAtomicWriteBack;
      else if (cam_hit) reason = query_error ? ReasonTargetError : ReasonTargetFull;
      else if (hit_any) reason = (held_hit || walk_locked) ? ReasonPartialWalk : ReasonPartialMshr;
      else if (!open_found) reason = ReasonNoWay;
      else if (victim_dirty && !wb_room) reason = ReasonWriteBackRoom;
      else if (walk_locked) reason = ReasonMissWalk;
      else reason = ReasonMissMshr;
    end
  end

  l2_retry_fence_walk_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonFenceWalk);
  l2_retry_atomic_walk_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonAtomicWalk);
  l2_refuse_atomic_mshr_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonAtomicMshr);
  l2_retry_atomic_write_back_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonAtomicWriteBack);
  l2_retry_target_error_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonTargetError);
  l2_retry_target_full_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonTargetFull);
  l2_retry_partial_walk_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonPartialWalk);
  l2_refuse_partial_mshr_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonPartialMshr);
  l2_retry_no_way_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonNoWay);
  l2_retry_write_back_room_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonWriteBackRoom);
  l2_retry_miss_walk_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonMissWalk);
  l2_refuse_miss_mshr_c : cover property (@(posedge clk_i) disable iff (!rst_ni) reason == ReasonMissMshr);

  // Walk visits put back. A visit never finds its way with an MSHR, since
  // the way is held from the cycle it is picked until D decides the visit.
  // The walk formal set proves this, so that case has no cover point.
  l2_walk_retry_write_back_room_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      walk_source && walk_retry && !walk_way_pending);

  // Drains and maintenance
  det_drain_ordered_mshr_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_ordered && (mshr_free == '0));
  det_drain_sent_mshr_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_sent && (mshr_free == '0));
  l2_drain_write_mshr_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xreq_valid && reserved_lane && (mshr_free == '0));
  maint_flush_traffic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) maint_walk && !walk_invalidate && xreq_valid);
  maint_invalidate_traffic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) maint_walk && walk_invalidate && xreq_valid);
endmodule

bind rz_l2_mshr rz_cov_l2_mshr #(
    .Entries(NumMshr),
    .FreeW  (FreeW),
    .CountW (L2CountW),
    .Targets(L2Targets)
) u_cov_l2_mshr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .free_count(free_count_q),
    .valid     (valid_q),
    .count     (count_q)
);

bind rz_l2_rsp_queue rz_cov_l2_rsp_queue #(
    .Depth(Depth)
) u_cov_l2_rsp_queue (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .valid (valid_q)
);

bind rz_l2_wb_queue rz_cov_l2_wb_queue #(
    .Depth(Depth)
) u_cov_l2_wb_queue (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .valid (valid_q)
);

bind rz_l2_exec_stage rz_cov_l2_exec u_cov_l2_exec (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .back_to_back(m_valid_i && (m_op_i == L2_OP_ATOMIC) && a_forward && (a_op_q == L2_OP_ATOMIC) &&
                  (a_req_q.addr == m_req_i.addr)),
    .size64      (m_req_i.size64),
    .add         (m_req_i.amo == RZ_AMO_ADD),
    .smin        (m_req_i.amo == RZ_AMO_SMIN),
    .smax        (m_req_i.amo == RZ_AMO_SMAX),
    .umin        (m_req_i.amo == RZ_AMO_UMIN),
    .umax        (m_req_i.amo == RZ_AMO_UMAX),
    .xchg        (m_req_i.amo == RZ_AMO_XCHG),
    .cas         (m_req_i.amo == RZ_AMO_CAS)
);

bind rz_l2_tag_stage rz_cov_l2_tag_stage u_cov_l2_tag_stage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .advance   (t_advance),
    .retry     (t_retry),
    .pool_short(pool_short),
    .cu_short  (cu_short)
);

bind rz_l2_bank rz_cov_l2_bank #(
    .FreeW(MshrIdW + 1)
) u_cov_l2_bank (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .xreq_source     (u_decide.valid_i && (u_decide.src_i == L2_SRC_XREQ)),
    .walk_source     (u_decide.valid_i && (u_decide.src_i == L2_SRC_WALK)),
    .retry           (u_decide.retry_o),
    .refuse          (u_decide.refuse_o),
    .walk_retry      (u_decide.walk_retry_o),
    .retry_in        (u_decide.retry_i),
    .system_fence    (u_decide.sys_fence),
    .system_atomic   (u_decide.sys_atomic),
    .walk_busy       (u_decide.walk_busy_i),
    .walk_turn       (u_decide.walk_turn_i),
    .cam_hit         (u_decide.cam_hit_i),
    .hit_any         (u_decide.hit_any),
    .query_error     (u_decide.query_err_i),
    .held_hit        (u_decide.walk_held_i[u_decide.hit_way]),
    .walk_locked     (u_decide.walk_locked_i),
    .open_found      (u_decide.open_found),
    .victim_dirty    (u_decide.victim_dirty),
    .wb_room         (u_decide.wb_room_i),
    .walk_way_pending(u_decide.lines_i[u_decide.replay_way_i].pending),
    .drain_ordered   (u_detector.issue_all != '0),
    .drain_sent      (u_detector.event_drain_cmd_o),
    .mshr_free       (u_mshr.free_count_q),
    .xreq_valid      (xreq_valid_i),
    .reserved_lane   (xreq_lane_i == RZ_LANE_RESERVED),
    .maint_walk      (u_walk.maint_q),
    .walk_invalidate (u_walk.invalidate_q)
);
