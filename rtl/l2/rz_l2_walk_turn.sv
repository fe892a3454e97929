// Turns of the L2 bank's walk engine for system-scope fences and atomics.
// A CU whose walk request is answered with retry is owed a turn, and turns go
// round-robin to owed CUs, so at most num_cu - 1 walks of other CUs start
// before it. While the CU with the turn waits for an atomic, no other CU may
// allocate an MSHR for that atomic's line.
module rz_l2_walk_turn
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Crossbar access in D
    input  logic                 d_valid_i,
    input  logic                 d_walk_i,
    input  logic                 d_atomic_i,
    input  logic     [CuIdW-1:0] d_cu_i,
    input  logic [LineAddrW-1:0] d_line_i,
    input  logic                 d_retry_i,
    input  logic                 d_commit_i,

    // Decision inputs
    output logic turn_o,
    output logic locked_o
);

  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;

  logic [    NumCu-1:0] owed_q;
  logic                 grant_valid_q;
  logic [      CuW-1:0] grant_cu_q;
  logic                 lock_valid_q;
  logic [LineAddrW-1:0] lock_line_q;

  logic [      CuW-1:0] d_cu;
  logic                 d_holder;
  logic                 refused;
  logic                 release_turn;
  logic [    NumCu-1:0] unused_pick;
  logic [      CuW-1:0] pick_index;
  logic                 pick_valid;
  logic                 give_turn;

  assign d_cu = d_cu_i[CuW-1:0];

  logic unused_cu;
  assign unused_cu = ^d_cu_i;
  assign d_holder = grant_valid_q && (grant_cu_q == d_cu);

  // A newcomer goes straight in only when nobody is owed a turn
  assign turn_o = grant_valid_q ? d_holder : (owed_q == '0);
  assign locked_o = lock_valid_q && !d_holder && (d_line_i == lock_line_q);

  assign refused = d_valid_i && d_walk_i && d_retry_i;
  assign release_turn = d_valid_i && d_holder && d_commit_i;

  // Owed CUs
  rz_rr_arb #(
      .N(NumCu)
  ) u_turn_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (owed_q),
      .advance_i    (give_turn),
      .grant_o      (unused_pick),
      .grant_idx_o  (pick_index),
      .grant_valid_o(pick_valid)
  );

  assign give_turn = !grant_valid_q && pick_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      grant_valid_q <= 1'b0;
      grant_cu_q    <= '0;
      lock_valid_q  <= 1'b0;
      lock_line_q   <= '0;
    end else begin
      if (refused && !d_holder) owed_q[d_cu] <= 1'b1;
      if (give_turn) begin
        owed_q[pick_index] <= 1'b0;
        grant_valid_q      <= 1'b1;
        grant_cu_q         <= pick_index;
      end

      // The holder's atomic locks its line from its first refusal
      if (refused && d_holder && d_atomic_i) begin
        lock_valid_q <= 1'b1;
        lock_line_q  <= d_line_i;
      end

      if (release_turn) begin
        grant_valid_q <= 1'b0;
        lock_valid_q  <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Walks started by other CUs while a CU waits for its turn or holds it
  logic        walk_start;
  logic [CuW-1:0] start_cu;
  int unsigned ahead_q[NumCu];

  assign walk_start = d_valid_i && d_walk_i && !d_retry_i;
  assign start_cu = d_cu;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCu; c++) ahead_q[c] <= 0;
    end else begin
      for (int unsigned c = 0; c < NumCu; c++) begin
        if (!owed_q[c] && !(grant_valid_q && (grant_cu_q == CuW'(c)))) begin
          ahead_q[c] <= 0;
        end else if (walk_start && (start_cu != CuW'(c))) begin
          ahead_q[c] <= ahead_q[c] + 1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCu; c++) begin : g_ahead
    walks_ahead_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_q[c] < NumCu);
  end

  holder_not_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_q |-> !owed_q[grant_cu_q]);
  lock_with_turn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_valid_q |-> grant_valid_q);
  // The holder's flit stays at its crosspoint head, so its next normal-lane
  // access in D is the walk request it was refused for.
  holder_comes_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_i && d_holder |-> d_walk_i);
  start_with_turn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_i && d_walk_i && !d_retry_i |-> turn_o);
`endif

endmodule
