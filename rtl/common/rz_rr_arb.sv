// Round-robin arbiter; the pointer moves past the winner when advance_i is set
module rz_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [N-1:0]    req_i,
    // A single requester has no pointer to move
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            advance_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [N-1:0]    grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    output logic            grant_valid_o
);

  logic [N-1:0] priority_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Requests at or above the pointer win first, else the lowest request.
  assign masked_req = req_i & ~(priority_q - 1'b1);
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_idx_o = IdxW'(i);
    end
  end

  // Pointer is one-hot, one past the last winner
  if (N > 1) begin : g_pointer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        priority_q <= N'(1);
      end else if (advance_i && grant_valid_o) begin
        priority_q <= {grant_o[N-2:0], grant_o[N-1]};
      end
    end
  end else begin : g_single
    assign priority_q = 1'b1;
  end

`ifndef SYNTHESIS
  onehot_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  grant_subset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  pointer_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(priority_q));
`endif

endmodule
