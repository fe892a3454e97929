// Credit counter for one crosspoint lane
module rz_xbar_credit #(
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              take_i,
    input  logic              return_i,
    output logic              credit_o,
    output logic [CountW-1:0] count_o
);

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              credit_q;

  always_comb begin
    count_d = count_q;
    if (take_i && !return_i) count_d = count_q - 1'b1;
    else if (return_i && !take_i) count_d = count_q + 1'b1;
  end

  // The credit bit is a flop of its own and stays low for the first cycle
  // out of reset, so a credit is never seen while the buffer is in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= CountW'(Depth);
      credit_q <= 1'b0;
    end else begin
      count_q  <= count_d;
      credit_q <= (count_d != '0);
    end
  end

  assign credit_o = credit_q;
  assign count_o  = count_q;

`ifndef SYNTHESIS
  take_with_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> credit_q && (count_q != '0));
  return_not_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_i |-> (count_q != CountW'(Depth)));
  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);
  credit_backed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q |-> (count_q != '0));
  credit_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !credit_o);
`endif

endmodule
