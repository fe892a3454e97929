// Response output of the L2 bank. We count the crossbar's credits here, one
// counter per CU and lane, and load the output register with a drain command
// on the reserved lane or else with the response queue's pick, taking the
// credit at the load. The register can load again while its flit is on the
// wire, because the crossbar takes any flit sent with a credit, so responses
// leave one per cycle. A credit pulse is registered as it arrives, counts as
// a credit at once and is added to its counter in the same cycle. A normal
// credit comes off its counter while its response sits in the register, so
// the counters never wait for the queue's pick.
module rz_l2_rsp_port
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned Depth = 1,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic [BankIdW-1:0] bank_index_i,

    // Credit pulses from the crossbar
    input logic [NumCu-1:0] credit_normal_i,
    input logic [NumCu-1:0] credit_reserved_i,

    // Response queue
    output logic  [NumCu-1:0] normal_credit_o,
    input  logic              queue_pop_i,
    input  xrsp_t             queue_rsp_i,
    input  logic  [CuIdW-1:0] queue_cu_i,
    output logic              queue_hold_o,

    // Drain commands
    input  logic [NumCu-1:0] cmd_valid_i,
    output logic [NumCu-1:0] cmd_grant_o,

    // Response network
    output logic                 xrsp_valid_o,
    output xrsp_t                xrsp_o,
    output logic     [CuIdW-1:0] xrsp_cu_o,
    output rz_lane_e             xrsp_lane_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // Pulses, registered with no logic in front
  logic [NumCu-1:0] normal_pulse_q;
  logic [NumCu-1:0] reserved_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_pulse_q   <= '0;
      reserved_pulse_q <= '0;
    end else begin
      normal_pulse_q   <= credit_normal_i;
      reserved_pulse_q <= credit_reserved_i;
    end
  end

  // Output register, declared ahead of the counters that read it
  logic                  out_valid_q;
  xrsp_t                 out_rsp_q;
  logic     [ CuIdW-1:0] out_cu_q;
  rz_lane_e              out_lane_q;

  // Credits at hand
  logic     [CountW-1:0] normal_count_q  [NumCu];
  logic     [ NumCu-1:0] normal_sent;
  logic     [ NumCu-1:0] reserved_q;
  logic     [ NumCu-1:0] reserved_credit;

  always_comb begin
    for (int unsigned c = 0; c < NumCu; c++) begin
      normal_sent[c] = out_valid_q && (out_lane_q == RZ_LANE_NORMAL) &&
          (out_cu_q[CuW-1:0] == CuW'(c));
      normal_credit_o[c] = (32'(normal_count_q[c]) + 32'(normal_pulse_q[c])) > 32'(normal_sent[c]);
    end
  end

  assign reserved_credit = reserved_q | reserved_pulse_q;

  // Drain commands, one per cycle to a CU with a reserved credit
  logic           cmd_send;
  logic [CuW-1:0] cmd_index;

  rz_rr_arb #(
      .N(NumCu)
  ) u_cmd_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (cmd_valid_i & reserved_credit & {NumCu{enable_i}}),
      .advance_i    (cmd_send),
      .grant_o      (cmd_grant_o),
      .grant_idx_o  (cmd_index),
      .grant_valid_o(cmd_send)
  );

  assign queue_hold_o = cmd_send;

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCu; c++) normal_count_q[c] <= CountW'(Depth);
      reserved_q <= '1;
    end else begin
      for (int unsigned c = 0; c < NumCu; c++) begin
        normal_count_q[c] <= normal_count_q[c] + CountW'(normal_pulse_q[c]) - CountW'(normal_sent[c]);
      end
      reserved_q <= reserved_credit & ~(cmd_grant_o &{NumCu{cmd_send}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_cu_q    <= '0;
      out_lane_q  <= RZ_LANE_NORMAL;
    end else begin
      out_valid_q <= cmd_send || queue_pop_i;
      if (cmd_send) begin
        out_cu_q   <= CuIdW'(cmd_index);
        out_lane_q <= RZ_LANE_RESERVED;
      end else if (queue_pop_i) begin
        out_cu_q   <= queue_cu_i;
        out_lane_q <= RZ_LANE_NORMAL;
      end
    end
  end

  // A drain command sets no field but its kind and bank
  always_ff @(posedge clk_i) begin
    if (cmd_send) begin
      out_rsp_q      <= '0;
      out_rsp_q.kind <= RZ_XRSP_DRAIN_CMD;
      out_rsp_q.bank <= bank_index_i;
    end else if (queue_pop_i) begin
      out_rsp_q <= queue_rsp_i;
    end
  end

  assign xrsp_valid_o = out_valid_q;
  assign xrsp_o       = out_rsp_q;
  assign xrsp_cu_o    = out_cu_q;
  assign xrsp_lane_o  = out_lane_q;

`ifndef SYNTHESIS
  // The crossbar never returns more credits than were taken
  for (genvar c = 0; c < NumCu; c++) begin : g_credit_check
    normal_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(normal_count_q[c]) + 32'(normal_pulse_q[c]) <= Depth);
    normal_sent_counted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        normal_sent[c] |-> (32'(normal_count_q[c]) + 32'(normal_pulse_q[c])) != 0);
    reserved_bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(reserved_q[c] && reserved_pulse_q[c]));
  end
  pop_with_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_pop_i |-> normal_credit_o[queue_cu_i[CuW-1:0]] && !cmd_send);
  command_with_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_send |-> $onehot(
      cmd_grant_o
  ) && ((cmd_grant_o & reserved_credit) != '0));
  no_send_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !xrsp_valid_o);
`endif

endmodule
