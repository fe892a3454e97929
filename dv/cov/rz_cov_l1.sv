// Cover points of the L1 data cache

module rz_cov_l1_miss #(
    parameter int unsigned Entries = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Entries-1:0] free_vec
);
  l1_miss_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_vec == '0);
  l1_miss_reset_busy_c :
  cover property (@(posedge clk_i) free_vec != '1 ##1 !rst_ni);
endmodule

module rz_cov_l1_wcb #(
    parameter int unsigned Entries = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Entries-1:0] free_vec
);
  l1_wcb_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_vec == '0);
  l1_wcb_reset_busy_c :
  cover property (@(posedge clk_i) free_vec != '1 ##1 !rst_ni);
endmodule

module rz_cov_l1_issue #(
    parameter int unsigned NumBanks = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumBanks-1:0] return_normal,
    input logic [NumBanks-1:0] return_reserved,
    input logic [NumBanks-1:0] take_normal,
    input logic [NumBanks-1:0] take_reserved
);
  l1_credit_at_take_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((return_normal & take_normal) != '0) || ((return_reserved & take_reserved) != '0));
endmodule

module rz_cov_l1_front (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] held_count,
    input logic cu_take,
    input logic select_item
);
  l1_request_buffer_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_count == 2'd2);
  l1_fill_meets_request_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) select_item && cu_take);
endmodule

module rz_cov_l1_pick #(
    parameter int unsigned Entries = 16,
    parameter int unsigned IndexW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pick_valid,
    input logic [IndexW-1:0] pick_idx,
    input logic [Entries-1:0] open_vec,
    input logic pick_closed
);
  l1_wcb_pick_closed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pick_closed);
  l1_wcb_pick_stale_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pick_valid && !open_vec[pick_idx]);
endmodule

// A fill is dropped by a flash invalidate when the flash lands in its cycle
// or marked its read entry earlier. Marks of the entry's own line by a store
// are told apart by keeping our own flag per entry.
module rz_cov_l1 #(
    parameter int unsigned Entries = 32,
    parameter int unsigned IndexW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flash,
    input logic [Entries-1:0] read_vec,
    input logic [Entries-1:0] free_vec,
    input logic install_stage,
    input logic install_error,
    input logic [IndexW-1:0] install_entry
);
  logic [Entries-1:0] flashed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flashed_q <= '0;
    else flashed_q <= (flashed_q | (flash ? read_vec : '0)) & ~free_vec;
  end

  l1_fill_dropped_by_flash_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      install_stage && !install_error && (flash || flashed_q[install_entry]));
endmodule

bind rz_l1_miss rz_cov_l1_miss #(
    .Entries(MissEntries)
) u_cov_l1_miss (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .free_vec(free_vec)
);

bind rz_l1_wcb rz_cov_l1_wcb #(
    .Entries(WcbEntries)
) u_cov_l1_wcb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .free_vec(free_vec)
);

bind rz_l1 rz_cov_l1 #(
    .Entries(MissEntries),
    .IndexW (MissIdxW)
) u_cov_l1 (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flash        (flash_now),
    .read_vec     (u_miss.read_vec),
    .free_vec     (u_miss.free_vec),
    .install_stage(u_respond.s1_install),
    .install_error(s1.err),
    .install_entry(s1.miss)
);

bind rz_l1_issue rz_cov_l1_issue #(
    .NumBanks(NumBanks)
) u_cov_l1_issue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .return_normal  (return_normal_q),
    .return_reserved(return_reserved_q),
    .take_normal    (take_normal),
    .take_reserved  (take_reserved)
);

bind rz_l1_front rz_cov_l1_front u_cov_l1_front (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .held_count (held_count_q),
    .cu_take    (cu_take),
    .select_item(select_item)
);

bind rz_l1_wcb rz_cov_l1_pick #(
    .Entries(WcbEntries),
    .IndexW (WcbIdxW)
) u_cov_l1_pick (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pick_valid (pick_valid),
    .pick_idx   (pick_idx),
    .open_vec   (open_vec),
    .pick_closed(pick_closed)
);
