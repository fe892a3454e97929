// L1 tag and data arrays, valid bits, PLRU state and the hit compare
module rz_l1_array
  import rz_pkg::*;
  import rz_l1_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,

    // Tag ports, never both in one cycle
    input  logic              tag_read_i,
    input  logic [SetW-1:0]   tag_read_set_i,
    input  logic              tag_write_i,
    input  logic [SetW-1:0]   tag_write_set_i,
    input  logic [WayW-1:0]   tag_way_i,
    input  logic [L1TagW-1:0] tag_wdata_i,

    // Hit compare on the tags read in the previous cycle
    input  logic              lookup_i,
    input  logic [SetW-1:0]   lookup_set_i,
    input  logic [L1TagW-1:0] lookup_tag_i,
    output logic              lookup_hit_o,
    output logic [WayW-1:0]   lookup_way_o,

    // Victim for tag_write_set_i, never the way named by the hold inputs
    input  logic              hold_i,
    input  logic [SetW-1:0]   hold_set_i,
    input  logic [WayW-1:0]   hold_way_i,
    output logic [WayW-1:0]   victim_way_o,

    // Data port
    input  logic              data_req_i,
    input  logic              data_write_i,
    input  logic [SetW-1:0]   data_set_i,
    input  logic [WayW-1:0]   data_way_i,
    input  logic [LineW-1:0]  data_wdata_i,
    output logic [LineW-1:0]  data_rdata_o,

    // Valid and PLRU updates
    input  logic              evict_i,
    input  logic              drop_i,
    input  logic [SetW-1:0]   drop_set_i,
    input  logic [WayW-1:0]   drop_way_i,
    input  logic              install_i,
    input  logic [SetW-1:0]   install_set_i,
    input  logic [WayW-1:0]   install_way_i,
    input  logic              touch_i,
    input  logic [SetW-1:0]   touch_set_i,
    input  logic [WayW-1:0]   touch_way_i,
    input  logic              flash_i
);

  logic [L1Ways-1:0] valid_q[L1Sets];
  logic [L1Ways-2:0] plru_q [L1Sets];
  logic [L1TagW-1:0] tag_rdata[L1Ways];

  // Tag RAMs, one per way
  // The write has its own address, which comes from fill work only, so the
  // CU request that picks the read address never reaches a tag write.
  for (genvar way = 0; way < L1Ways; way++) begin : g_tag
    logic way_write;

    assign way_write = tag_write_i && (tag_way_i == WayW'(way));

    rz_ram_1r1w #(
        .Depth(L1Sets),
        .Width(L1TagW)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .we_i   (way_write),
        .waddr_i(tag_write_set_i),
        .wdata_i(tag_wdata_i),
        .re_i   (tag_read_i),
        .raddr_i(tag_read_set_i),
        .rdata_o(tag_rdata[way])
    );
  end

  // Data RAM, indexed by set and way
  rz_ram_sp #(
      .Depth(L1Sets * L1Ways),
      .Width(LineW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .req_i  (data_req_i),
      .we_i   (data_write_i),
      .addr_i ({data_set_i, data_way_i}),
      .wdata_i(data_wdata_i),
      .rdata_o(data_rdata_o)
  );

  // Hit compare
  logic [L1Ways-1:0] hit_ways;

  always_comb begin
    lookup_way_o = '0;
    for (int unsigned way = 0; way < L1Ways; way++) begin
      hit_ways[way] = valid_q[lookup_set_i][way] && (tag_rdata[way] == lookup_tag_i);
      if (hit_ways[way]) lookup_way_o = WayW'(way);
    end
  end

  assign lookup_hit_o = (hit_ways != '0);

  // Victim choice
  // The held way is being installed one stage later, so we count it as valid
  // and as already touched. Otherwise two back-to-back fills of one set could
  // pick the same way.
  logic              hold_here;
  logic [L1Ways-1:0] victim_valid;
  logic [L1Ways-2:0] victim_plru;
  logic [L1Ways-2:0] held_plru;
  logic [WayW-1:0]   plru_victim;
  logic [L1Ways-2:0] unused_plru;
  logic [WayW-1:0]   unused_victim;

  assign hold_here = hold_i && (hold_set_i == tag_write_set_i);

  rz_plru_tree #(
      .Ways(L1Ways)
  ) u_victim_touch (
      .state_i    (plru_q[tag_write_set_i]),
      .touch_way_i(hold_way_i),
      .state_o    (held_plru),
      .victim_o   (unused_victim)
  );

  assign victim_plru = hold_here ? held_plru : plru_q[tag_write_set_i];

  rz_plru_tree #(
      .Ways(L1Ways)
  ) u_victim (
      .state_i    (victim_plru),
      .touch_way_i('0),
      .state_o    (unused_plru),
      .victim_o   (plru_victim)
  );

  always_comb begin
    victim_valid = valid_q[tag_write_set_i];
    if (hold_here) victim_valid[hold_way_i] = 1'b1;
    victim_way_o = plru_victim;
    for (int way = L1Ways - 1; way >= 0; way--) begin
      if (!victim_valid[way]) victim_way_o = WayW'(way);
    end
  end

  // PLRU touch
  logic [L1Ways-2:0] touched_plru;
  logic [WayW-1:0]   unused_touch_victim;

  rz_plru_tree #(
      .Ways(L1Ways)
  ) u_touch (
      .state_i    (plru_q[touch_set_i]),
      .touch_way_i(touch_way_i),
      .state_o    (touched_plru),
      .victim_o   (unused_touch_victim)
  );

  // Valid bits and PLRU state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L1Sets; set++) begin
        valid_q[set] <= '0;
        plru_q[set]  <= '0;
      end
    end else begin
      if (flash_i) begin
        for (int unsigned set = 0; set < L1Sets; set++) valid_q[set] <= '0;
      end else begin
        if (evict_i) valid_q[tag_write_set_i][tag_way_i] <= 1'b0;
        if (drop_i) valid_q[drop_set_i][drop_way_i] <= 1'b0;
        if (install_i) valid_q[install_set_i][install_way_i] <= 1'b1;
      end
      if (touch_i) plru_q[touch_set_i] <= touched_plru;
    end
  end

`ifndef SYNTHESIS
  hit_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> $onehot0(hit_ways));
  tag_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tag_read_i && tag_write_i));
  evict_with_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_i |-> tag_write_i);
  install_not_evicted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i && evict_i |-> (install_set_i != tag_write_set_i) || (install_way_i != tag_way_i));
  install_not_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(install_i && drop_i));
`endif

endmodule
