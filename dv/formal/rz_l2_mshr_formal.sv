// Formal harness of rz_l2_mshr, read with NumMshr set to 4 in rz_pkg
module rz_l2_mshr_formal
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned NumCu = 2,
    parameter int unsigned ReplayDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 t_valid_i,
    input logic [LineAddrW-1:0] t_line_i,
    input l2_req_t              t_req_i,
    input logic                 d_alloc_i,
    input logic                 d_join_i,
    input logic                 fill_i,
    input logic [  MshrIdW-1:0] fill_index_i,
    input logic                 fill_last_i,
    input logic                 fill_err_i,
    input logic                 replay_done_i,
    input logic                 replay_ready_i,
    input logic                 rd_ready_i,
    input logic                 rd_block_i
);

  // T stage lookup and the D register it loads
  logic                  lookup_hit;
  logic [   MshrIdW-1:0] lookup_index;
  logic                  d_valid_q;
  logic [ LineAddrW-1:0] d_line_q;
  l2_req_t               d_req_q;
  logic                  d_hit_q;
  logic [   MshrIdW-1:0] d_index_q;
  logic [  L2CountW-1:0] query_count;
  logic                  query_err;
  logic                  alloc_ok;
  logic [   MshrIdW-1:0] alloc_index;
  logic                  alloc;
  logic                  join_entry;
  logic                  replay_free;
  logic                  replay_valid;
  l2_req_t               replay_target;
  logic [   MshrIdW-1:0] replay_index;
  logic [   L2SlotW-1:0] replay_slot;
  logic                  rd_valid;
  logic [   MshrIdW-1:0] rd_mshr;
  logic                  replay_done;
  logic [   MshrIdW-1:0] replay_done_index;
  logic [   L2SlotW-1:0] replay_done_slot;

  logic                  unused_fill_merge;
  logic [ LineBytes-1:0] unused_fill_keep;
  logic [    L2WayW-1:0] unused_replay_way;
  logic                  unused_replay_err;
  logic                  unused_replay_install;
  logic                  unused_replay_merge;
  logic [ LineAddrW-1:0] unused_rd_line;

  assign alloc = d_alloc_i;
  assign join_entry = d_join_i;

  // Merged lines and the owed-entry grants are not driven
  rz_l2_mshr #(
      .NumCu(NumCu)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (1'b1),
      .lookup_line_i      (t_line_i),
      .lookup_hit_o       (lookup_hit),
      .lookup_index_o     (lookup_index),
      .query_index_i      (d_index_q),
      .query_count_o      (query_count),
      .query_err_o        (query_err),
      .alloc_cu_i         ('0),
      .alloc_ok_o         (alloc_ok),
      .alloc_index_o      (alloc_index),
      .target_valid_i     (d_valid_q),
      .target_join_i      (d_hit_q),
      .alloc_i            (alloc),
      .alloc_line_i       (d_line_q),
      .alloc_way_i        ('0),
      .alloc_merge_i      (1'b0),
      .join_i             (join_entry),
      .join_index_i       (d_index_q),
      .target_i           (d_req_q),
      .refuse_i           (1'b0),
      .visit_i            (1'b0),
      .visit_cu_i         ('0),
      .replay_done_i      (replay_done),
      .replay_done_index_i(replay_done_index),
      .replay_done_slot_i (replay_done_slot),
      .replay_free_o      (replay_free),
      .fill_query_index_i (fill_index_i),
      .fill_i             (fill_i),
      .fill_index_i       (fill_index_i),
      .fill_last_i        (fill_last_i),
      .fill_err_i         (fill_err_i),
      .fill_merge_o       (unused_fill_merge),
      .fill_keep_o        (unused_fill_keep),
      .keep_write_i       (1'b0),
      .keep_index_i       ('0),
      .keep_mask_i        ('0),
      .replay_valid_o     (replay_valid),
      .replay_target_o    (replay_target),
      .replay_index_o     (replay_index),
      .replay_slot_o      (replay_slot),
      .replay_way_o       (unused_replay_way),
      .replay_err_o       (unused_replay_err),
      .replay_install_o   (unused_replay_install),
      .replay_merge_o     (unused_replay_merge),
      .replay_ready_i     (replay_ready_i),
      .rd_valid_o         (rd_valid),
      .rd_ready_i         (rd_ready_i),
      .rd_line_o          (unused_rd_line),
      .rd_mshr_o          (rd_mshr),
      .rd_block_i         (rd_block_i)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // The match goes to D with this cycle's allocation and free applied, as
  // the bank's tag stage does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_line_q  <= '0;
      d_req_q   <= '0;
      d_hit_q   <= 1'b0;
      d_index_q <= '0;
    end else begin
      d_valid_q <= t_valid_i;
      d_line_q  <= t_line_i;
      d_req_q   <= t_req_i;
      d_hit_q   <= lookup_hit && !(replay_free && (replay_done_index == lookup_index));
      d_index_q <= lookup_index;
      if (alloc && (d_line_q == t_line_i)) begin
        d_hit_q   <= 1'b1;
        d_index_q <= alloc_index;
      end
    end
  end

  // Four lines are enough to fill every entry
  always_comb assume (t_line_i[LineAddrW-1:2] == '0);

  // D allocates on a miss with a free entry and joins a hit with room
  always_comb begin
    if (alloc) assume (d_valid_q && !d_hit_q && alloc_ok);
    if (join_entry) begin
      assume (d_valid_q && d_hit_q && !query_err && (32'(query_count) < L2Targets));
    end
  end

  // Reads sent and not yet filled
  logic [NumMshr-1:0] reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      if (fill_i && fill_last_i) reading_q[fill_index_i] <= 1'b0;
      if (rd_valid && rd_ready_i) reading_q[rd_mshr] <= 1'b1;
    end
  end

  always_comb begin
    if (fill_i) assume ((32'(fill_index_i) < NumMshr) && reading_q[fill_index_i]);
  end

  // Replays taken into T leave D in order
  logic [MshrIdW-1:0] replay_index_q[ReplayDepth];
  logic [L2SlotW-1:0] replay_slot_q [ReplayDepth];
  logic [$clog2(ReplayDepth+1)-1:0] replay_count_q;
  logic replay_take;

  assign replay_take = replay_valid && replay_ready_i;
  assign replay_done = replay_done_i;
  assign replay_done_index = replay_index_q[0];
  assign replay_done_slot = replay_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_count_q <= '0;
      for (int unsigned i = 0; i < ReplayDepth; i++) begin
        replay_index_q[i] <= '0;
        replay_slot_q[i]  <= '0;
      end
    end else begin
      if (replay_done) begin
        for (int unsigned i = 0; i + 1 < ReplayDepth; i++) begin
          replay_index_q[i] <= replay_index_q[i+1];
          replay_slot_q[i]  <= replay_slot_q[i+1];
        end
      end
      if (replay_take) begin
        replay_index_q[32'(replay_count_q)-32'(replay_done)] <= replay_index;
        replay_slot_q[32'(replay_count_q)-32'(replay_done)]  <= replay_slot;
      end
      replay_count_q <= replay_count_q + ($clog2(ReplayDepth + 1))'(replay_take) -
          ($clog2(ReplayDepth + 1))'(replay_done);
    end
  end

  always_comb begin
    if (replay_ready_i) assume (32'(replay_count_q) < ReplayDepth);
    if (replay_done) assume (replay_count_q != '0);
  end

  // One D-stage command per cycle
  always_comb begin
    assume (32'(alloc) + 32'(join_entry) + 32'(replay_done) + 32'(fill_i) <= 1);
  end

endmodule
