// Cover points of the crossbar

module rz_cov_xbar_xpoint #(
    parameter int unsigned LevelW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic normal_room,
    input logic reserved_room,
    input logic [LevelW-1:0] normal_level,
    input logic reserved_level
);
  xbar_normal_lane_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !normal_room);
  xbar_reserved_lane_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !reserved_room);
  xbar_reset_busy_c :
  cover property (@(posedge clk_i) ((normal_level != '0) || reserved_level) ##1 !rst_ni);
endmodule

bind rz_xbar_xpoint rz_cov_xbar_xpoint #(
    .LevelW(LevelW)
) u_cov_xbar_xpoint (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .normal_room   (normal_room),
    .reserved_room (reserved_room),
    .normal_level  (level_normal),
    .reserved_level(head_reserved_valid_o)
);
