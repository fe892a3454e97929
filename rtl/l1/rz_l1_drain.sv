// L1 drain engine
// A drain snapshots the WCB and ends when every snapshot entry has been
// acknowledged, which covers lines queued or sent before the snapshot too.
// Only the bank commands, flush requests and releases that were present at
// the snapshot are answered by it. Anything that arrives later starts the
// next drain as soon as this one ends.
module rz_l1_drain
  import rz_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // Requests
    input  logic                command_i,
    input  logic [BankW-1:0]    command_bank_i,
    input  logic                flush_i,
    input  logic                release_i,

    // WCB and miss table
    input  logic                snap_any_i,
    output logic                snapshot_o,
    output logic                finish_o,

    // Drain-done flits
    output logic [NumBanks-1:0] done_pending_o,
    input  logic [NumBanks-1:0] done_sent_i,

    output logic                flush_done_o
);

  logic                active_q;
  logic [NumBanks-1:0] command_pending_q;
  logic [NumBanks-1:0] command_covered_q;
  logic [NumBanks-1:0] done_pending_q;
  logic                flush_pending_q;
  logic                flush_covered_q;
  logic                flush_done_q;
  logic [NumBanks-1:0] command_arrival;

  assign command_arrival = command_i ? (NumBanks'(1) << command_bank_i) : '0;
  assign snapshot_o = !active_q && ((command_pending_q != '0) || flush_pending_q || release_i);
  assign finish_o = active_q && !snap_any_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q          <= 1'b0;
      command_pending_q <= '0;
      command_covered_q <= '0;
      done_pending_q    <= '0;
      flush_pending_q   <= 1'b0;
      flush_covered_q   <= 1'b0;
      flush_done_q      <= 1'b0;
    end else begin
      flush_done_q <= 1'b0;
      done_pending_q <= done_pending_q & ~done_sent_i;

      if (snapshot_o) begin
        active_q          <= 1'b1;
        command_covered_q <= command_pending_q;
        command_pending_q <= command_arrival;
        flush_covered_q   <= flush_pending_q;
        flush_pending_q   <= flush_i;
      end else begin
        command_pending_q <= command_pending_q | command_arrival;
        if (flush_i) flush_pending_q <= 1'b1;
      end

      if (finish_o) begin
        active_q          <= 1'b0;
        command_covered_q <= '0;
        done_pending_q    <= (done_pending_q & ~done_sent_i) | command_covered_q;
        flush_covered_q   <= 1'b0;
        flush_done_q      <= flush_covered_q;
      end
    end
  end

  assign done_pending_o = done_pending_q;
  assign flush_done_o = flush_done_q;

`ifndef SYNTHESIS
  // A bank keeps one command outstanding per CU, so a new command never
  // meets a pending, covered or unsent one for the same bank.
  command_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((command_pending_q | command_covered_q | done_pending_q) & command_arrival) == '0);
  done_sent_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_sent_i & ~done_pending_q) == '0);
  finish_after_snapshot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(snapshot_o && finish_o));
`endif

endmodule
