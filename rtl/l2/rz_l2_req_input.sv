// Request input of the L2 bank. The ready comes from a flop, and while it is
// high we take whatever flit is offered. A flit goes straight on to T when
// the buffer is empty and T is free for it, and otherwise into one of two
// buffer entries. T takes a buffered reserved-lane flit first, then the
// older entry. The ready drops for the next cycle when both entries could be
// full after this one.
module rz_l2_req_input
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter type xreq_t = rz_xreq_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Request network
    input  logic     xreq_valid_i,
    output logic     xreq_ready_o,
    input  xreq_t    xreq_i,
    input  rz_lane_e xreq_lane_i,
    output logic     accept_o,

    // Head for T, taken when T is free for a crossbar flit
    output logic    head_valid_o,
    output l2_req_t head_o,
    input  logic    take_i
);

  localparam int unsigned Entries = 2;

  logic    [Entries-1:0] valid_q;
  l2_req_t               req_q        [Entries];
  logic                  first_q;
  logic                  ready_q;
  l2_req_t               offered;
  logic    [Entries-1:0] reserved;
  logic                  buffered;
  logic                  head_index;
  logic                  bypass;
  logic                  pop;
  logic                  write;
  logic                  write_index;
  logic    [Entries-1:0] valid_next;
  logic                  first_next;

  logic                  unused_drain;
  assign unused_drain = xreq_i.drain;

  always_comb begin
    offered.kind   = xreq_i.kind;
    offered.cu     = xreq_i.cu;
    offered.lane   = xreq_lane_i;
    offered.id     = xreq_i.id;
    offered.addr   = xreq_i.addr;
    offered.mask   = xreq_i.mask;
    offered.data   = xreq_i.data;
    offered.amo    = xreq_i.amo;
    offered.size64 = xreq_i.size64;
    offered.order  = xreq_i.order;
    offered.scope  = xreq_i.scope;
  end

  // A reserved-lane entry passes an older normal one
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      reserved[i] = valid_q[i] && (req_q[i].lane == RZ_LANE_RESERVED);
    end
    if (valid_q == 2'b11)
      head_index = (reserved[!first_q] && !reserved[first_q]) ? !first_q : first_q;
    else head_index = valid_q[1];
  end

  assign accept_o = xreq_valid_i && ready_q;
  assign buffered = (valid_q != '0);
  assign head_valid_o = buffered || accept_o;
  assign head_o = buffered ? req_q[head_index] : offered;

  assign bypass = !buffered && accept_o && take_i;
  assign pop = buffered && take_i;
  assign write = accept_o && !bypass;
  assign write_index = valid_q[0];

  always_comb begin
    valid_next = valid_q;
    if (pop) valid_next[head_index] = 1'b0;
    if (write) valid_next[write_index] = 1'b1;
    if (valid_next == 2'b11) first_next = write ? !write_index : first_q;
    else first_next = valid_next[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      valid_q <= valid_next;
      first_q <= first_next;
      ready_q <= enable_i && (valid_next != 2'b11);
    end
  end

  // Payload needs no reset, valid_q guards every use.
  always_ff @(posedge clk_i) begin
    if (write) req_q[write_index] <= offered;
  end

  assign xreq_ready_o = ready_q;

`ifndef SYNTHESIS
  ready_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> valid_q != 2'b11);
  write_to_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !valid_q[write_index]);
  bypass_only_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> valid_q == '0);
  head_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffered && !take_i |=> head_valid_o && (valid_q != '0));
  lanes_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q == 2'b11) |-> (req_q[0].cu != req_q[1].cu) || (req_q[0].lane != req_q[1].lane));
`endif

endmodule
