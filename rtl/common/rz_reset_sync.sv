// Reset synchronizer: asserts asynchronously, releases on the second clock edge
// The second stage drives asynchronous resets downstream by design.
/* verilator lint_off SYNCASYNCNET */
module rz_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_q <= 2'b00;
    else stage_q <= {stage_q[0], 1'b1};
  end

  assign rst_no = stage_q[1];

endmodule
/* verilator lint_on SYNCASYNCNET */
