// MSHR line and target order properties, bound into rz_l2_mshr
module rz_l2_mshr_props
  import rz_pkg::*;
  import rz_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [  NumMshr-1:0] valid_q,
    input logic [LineAddrW-1:0] line_q [NumMshr],

    input logic                  alloc_i,
    input logic    [MshrIdW-1:0] alloc_index_o,
    input logic                  join_i,
    input logic    [MshrIdW-1:0] join_index_i,
    input l2_req_t               target_i,
    input logic                  replay_free_o,
    input logic    [MshrIdW-1:0] replay_done_index_i,

    input logic                  replay_valid_o,
    input logic                  replay_ready_i,
    input l2_req_t               replay_target_o,
    input logic    [MshrIdW-1:0] replay_index_o,
    input logic    [L2SlotW-1:0] replay_slot_o
);

  // Targets are told apart by their source and transaction id
  typedef logic [CuIdW+TxnIdW-1:0] target_key_t;

  function automatic target_key_t target_key(l2_req_t target);
    return {target.cu, target.id};
  endfunction

  // No two valid entries hold one line
  logic lines_unique;

  always_comb begin
    lines_unique = 1'b1;
    for (int unsigned a = 0; a < NumMshr; a++) begin
      for (int unsigned b = a + 1; b < NumMshr; b++) begin
        if (valid_q[a] && valid_q[b] && (line_q[a] == line_q[b])) lines_unique = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb if (rst_ni) assert (lines_unique);
`else
  lines_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lines_unique);
`endif

  // Each entry's targets in the order they joined, and how many have replayed
  logic replay_take;

  assign replay_take = replay_valid_o && replay_ready_i;

  for (genvar e = 0; e < NumMshr; e++) begin : g_entry
    target_key_t                  joined_q   [L2Targets];
    logic        [L2CountW-1:0]   count_q;
    logic        [L2CountW-1:0]   replayed_q;
    logic                         allocated;
    logic                         joined;
    logic                         replayed;
    logic                         freed;

    assign allocated = alloc_i && (alloc_index_o == MshrIdW'(e));
    assign joined = join_i && (join_index_i == MshrIdW'(e));
    assign replayed = replay_take && (replay_index_o == MshrIdW'(e));
    assign freed = replay_free_o && (replay_done_index_i == MshrIdW'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q    <= '0;
        replayed_q <= '0;
      end else if (allocated) begin
        joined_q[0] <= target_key(target_i);
        count_q     <= L2CountW'(1);
        replayed_q  <= '0;
      end else begin
        if (joined) begin
          joined_q[count_q[L2SlotW-1:0]] <= target_key(target_i);
          count_q <= count_q + 1'b1;
        end
        if (replayed) replayed_q <= replayed_q + 1'b1;
      end
    end

    // A replay is the next target in join order, in its own slot, and the
    // entry is freed only after its last target replayed
    logic replay_ok;
    logic free_ok;

    assign replay_ok = !replayed || ((replayed_q < count_q) &&
        (replay_slot_o == replayed_q[L2SlotW-1:0]) &&
        (target_key(replay_target_o) == joined_q[replayed_q[L2SlotW-1:0]]));
    assign free_ok = !freed || (valid_q[e] && (replayed_q == count_q));

`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        assert (replay_ok);
        assert (free_ok);
      end
    end
`else
    replay_in_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        replayed |-> (replayed_q < count_q) && (replay_slot_o == replayed_q[L2SlotW-1:0]) &&
        (target_key(replay_target_o) == joined_q[replayed_q[L2SlotW-1:0]]));
    free_after_last_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        freed |-> valid_q[e] && (replayed_q == count_q));
`endif
  end

endmodule

bind rz_l2_mshr rz_l2_mshr_props u_mshr_props (.*);
