// AXI4 master protocol checks on one memory port
module rz_tb_axi_check
  import rz_pkg::*;
#(
    parameter int Port = 0,
    parameter int NumBanks = 1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input rz_axi_req_t req_i,
    input rz_axi_rsp_t rsp_i
);

  localparam int BankBits = (NumBanks > 1) ? $clog2(NumBanks) : 0;

  function automatic int bank_of_addr(logic [AddrW-1:0] addr);
    return (NumBanks > 1) ? int'((addr >> 6) % NumBanks) : 0;
  endfunction

  function automatic logic [AxiIdW-1:0] write_id(logic [AddrW-1:0] addr);
    return (NumBanks > 1) ? {1'(bank_of_addr(addr) % 2), 6'd0} : '0;
  endfunction

  function automatic bit burst_ok(rz_axi_ax_t ax);
    return ax.len == 8'd1 && ax.size == 3'd5 && ax.burst == AxiBurstIncr && ax.addr[5:0] == '0 &&
           !ax.lock && ax.cache == 4'b0011 && ax.prot == '0 && ax.qos == '0;
  endfunction

  function automatic bit port_ok(logic [AddrW-1:0] addr);
    return ((NumBanks > 1) ? bank_of_addr(addr) / 2 : 0) == Port;
  endfunction

  // Beat and ID state
  logic w_second_q;
  logic [127:0] rd_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_second_q <= 1'b0;
    end else if (req_i.w_valid && rsp_i.w_ready) begin
      w_second_q <= !w_second_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
    end else begin
      if (rsp_i.r_valid && req_i.r_ready && rsp_i.r.last) rd_busy_q[rsp_i.r.id] <= 1'b0;
      if (req_i.ar_valid && rsp_i.ar_ready) rd_busy_q[req_i.ar.id] <= 1'b1;
    end
  end

  // Valid held with stable payload until ready. The payload is kept in
  // flops because $stable misses changes here in Verilator 5.052.
  logic aw_wait_q;
  logic w_wait_q;
  logic ar_wait_q;
  rz_axi_ax_t aw_q;
  rz_axi_w_t w_q;
  rz_axi_ax_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= req_i.aw_valid && !rsp_i.aw_ready;
      w_wait_q <= req_i.w_valid && !rsp_i.w_ready;
      ar_wait_q <= req_i.ar_valid && !rsp_i.ar_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_q <= req_i.aw;
    w_q <= req_i.w;
    ar_q <= req_i.ar;
  end

  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_wait_q |-> req_i.aw_valid && req_i.aw == aw_q);
  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_wait_q |-> req_i.w_valid && req_i.w == w_q);
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_wait_q |-> req_i.ar_valid && req_i.ar == ar_q);

  // Full-line INCR bursts on this port's banks
  aw_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.aw_valid |-> burst_ok(req_i.aw));
  ar_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.ar_valid |-> burst_ok(req_i.ar));
  aw_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid |-> port_ok(req_i.aw.addr) && req_i.aw.id == write_id(req_i.aw.addr));
  ar_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid |-> port_ok(req_i.ar.addr) &&
                                      req_i.ar.id[6] == write_id(req_i.ar.addr)[6]);

  // WLAST on the second beat only
  w_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid |-> req_i.w.last == w_second_q);

  // No read ID reused while outstanding
  ar_id_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && rsp_i.ar_ready |-> !rd_busy_q[req_i.ar.id]);

endmodule
