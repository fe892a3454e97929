// L1 fill buffer for read and atomic responses waiting for the pipeline
// Each miss entry has at most one response in flight, so a buffer with one
// slot per miss entry can never overflow. The line sits in a register-file
// RAM and is read as the entry leaves, arriving one cycle later.
module rz_l1_fill
  import rz_pkg::*;
  import rz_l1_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,

    input  logic             push_i,
    input  fill_rec_t        push_rec_i,
    input  logic [LineW-1:0] push_data_i,

    output logic             valid_o,
    output fill_rec_t        head_o,
    input  logic             pop_i,
    output logic [LineW-1:0] pop_data_o
);

  localparam int unsigned Depth = MissEntries;
  localparam int unsigned PtrW = MissIdxW;

  fill_rec_t       rec_q[Depth];
  fill_rec_t       head_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW:0]   count_q;
  logic [PtrW-1:0] next_read_ptr;
  logic            valid_q;

  // The head record is kept in a register of its own, so the front end's
  // pick starts at a flop and not behind a 32-way read mux. It is loaded
  // from the record the read pointer moves to, or from the one pushed into
  // that slot.
  assign valid_o = valid_q;
  assign head_o = head_q;
  assign next_read_ptr = pop_i ? read_ptr_q + 1'b1 : read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      valid_q     <= 1'b0;
      head_q      <= '0;
      for (int unsigned i = 0; i < Depth; i++) rec_q[i] <= '0;
    end else begin
      if (push_i) begin
        rec_q[write_ptr_q] <= push_rec_i;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      read_ptr_q <= next_read_ptr;
      if (push_i && (write_ptr_q == next_read_ptr)) head_q <= push_rec_i;
      else if (pop_i) head_q <= rec_q[read_ptr_q + 1'b1];
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      else if (pop_i && !push_i) count_q <= count_q - 1'b1;
      valid_q <= push_i || (count_q > (PtrW + 1)'(pop_i));
    end
  end

  rz_ram_1r1w #(
      .Depth(Depth),
      .Width(LineW)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (pop_i),
      .raddr_i(read_ptr_q),
      .rdata_o(pop_data_o)
  );

`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (32'(count_q) < Depth) || pop_i);
  pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);
  valid_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q == (count_q != '0));
  head_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (head_q == rec_q[read_ptr_q]));
`endif

endmodule
