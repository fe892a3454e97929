// Reset synchronizer of the block, with a clocked copy for the control block
// The second stage drives asynchronous resets downstream and is sampled by
// the control block's reset flops, both by design.
/* verilator lint_off SYNCASYNCNET */
module rz_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ctrl_rst_no
);

  logic [1:0] stage_q;
  logic [1:0] ctrl_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_q <= 2'b00;
    else stage_q <= {stage_q[0], 1'b1};
  end

  assign rst_no = stage_q[1];

  // The control block's reset comes from two flops with no reset of their
  // own, so it asserts and releases just after clock edges and the APB
  // response never changes between edges. They sample rst_no, which is low
  // for the whole cycle before its release, so every rst_ni pulse that
  // resets the units reaches them.
  always_ff @(posedge clk_i) begin
    ctrl_stage_q <= {ctrl_stage_q[0], stage_q[1]};
  end

  assign ctrl_rst_no = ctrl_stage_q[1];

endmodule
/* verilator lint_on SYNCASYNCNET */
