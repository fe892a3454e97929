// Cover points of the scope-mismatch detector

module rz_cov_det #(
    parameter int unsigned NumCu = 16,
    parameter int unsigned Ways = 4,
    parameter int unsigned WayW = 2,
    parameter int unsigned SetW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic d_valid,
    input logic d_atomic,
    input logic d_commit,
    input logic d_acquire,
    input logic d_wg,
    input logic park,
    input logic [NumCu-1:0] x_mask,
    input logic [NumCu-1:0] hit_pending,
    input logic [Ways-1:0] free_ways,
    input logic [Ways-1:0] quiet_ways,
    input logic alloc_commit,
    input logic [NumCu-1:0] evict_pending,
    input logic [SetW-1:0] d_set,
    input logic [WayW-1:0] victim,

    input logic t_advance,
    input logic t_op,
    input logic t_acquire,
    input logic [SetW-1:0] t_set,
    input logic [Ways-1:0] t_stored_hit
);
  det_message_passing_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      d_commit && park && d_atomic && d_acquire && d_wg && ((hit_pending & ~x_mask) != '0));
  det_own_acquire_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      d_commit && d_atomic && d_acquire && ((hit_pending & x_mask) != '0) && !park);
  det_set_all_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid && d_atomic && (free_ways == '0) && (quiet_ways == '0));
  det_evict_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_commit && (evict_pending != '0));

  // The acquire reads the entry in T while D evicts it
  det_evict_race_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_commit && (evict_pending != '0) && t_advance && t_op && t_acquire && (t_set == d_set) &&
      t_stored_hit[victim]);
endmodule

module rz_cov_det_promo #(
    parameter int unsigned NumCu = 16,
    parameter int unsigned Slots = 4,
    parameter int unsigned Entries = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Entries-1:0] valid,
    input logic [NumCu-1:0] current[Entries],
    input logic [NumCu-1:0] fresh[Entries]
);
  logic row_full;
  logic shared_releaser;

  // Rows that wait on each releasing CU
  always_comb begin
    row_full = 1'b0;
    shared_releaser = 1'b0;
    for (int unsigned c = 0; c < NumCu; c++) begin
      if (valid[c*Slots+:Slots] == '1) row_full = 1'b1;
    end
    for (int unsigned releaser = 0; releaser < NumCu; releaser++) begin
      int unsigned rows;
      rows = 0;
      for (int unsigned c = 0; c < NumCu; c++) begin
        logic waits;
        waits = 1'b0;
        for (int unsigned k = 0; k < Slots; k++) begin
          if (valid[c*Slots+k] && (current[c*Slots+k][releaser] || fresh[c*Slots+k][releaser])) waits = 1'b1;
        end
        rows += 32'(waits);
      end
      if (rows >= 2) shared_releaser = 1'b1;
    end
  end

  det_two_promoters_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_releaser);
  det_promo_row_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_full);
  det_promo_reset_busy_c :
  cover property (@(posedge clk_i) (valid != '0) ##1 !rst_ni);
endmodule

bind rz_scope_detector rz_cov_det #(
    .NumCu(NumCu),
    .Ways (DetWays),
    .WayW (DetWayW),
    .SetW (SetW)
) u_cov_det (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .d_valid      (d_valid_q),
    .d_atomic     (d_atomic),
    .d_commit     (d_commit),
    .d_acquire    (d_acquire_q),
    .d_wg         (d_wg_q),
    .park         (park),
    .x_mask       (x_mask),
    .hit_pending  (hit_pending),
    .free_ways    (free_ways),
    .quiet_ways   (quiet_ways),
    .alloc_commit (d_alloc_commit),
    .evict_pending(evict_pending),
    .d_set        (d_set_q),
    .victim       (d_victim),
    .t_advance    (t_advance_i),
    .t_op         (t_op),
    .t_acquire    ((t_order_i == RZ_ORD_ACQUIRE) || (t_order_i == RZ_ORD_ACQ_REL)),
    .t_set        (t_set),
    .t_stored_hit (t_stored_hit)
);

bind rz_det_promo rz_cov_det_promo #(
    .NumCu  (NumCu),
    .Slots  (Slots),
    .Entries(Entries)
) u_cov_det_promo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid  (valid_q),
    .current(current_q),
    .fresh  (fresh_q)
);
