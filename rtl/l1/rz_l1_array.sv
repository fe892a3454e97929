// L1 tag and data arrays, valid bits, PLRU state and the hit compare
module rz_l1_array
  import rz_pkg::*;
  import rz_l1_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,

    // Tag read in stage 0
    input  logic              tag_read_i,
    input  logic [SetW-1:0]   tag_read_set_i,

    // Hit compare on the tags read in the previous cycle
    input  logic              lookup_i,
    input  logic [SetW-1:0]   lookup_set_i,
    input  logic [L1TagW-1:0] lookup_tag_i,
    input  logic [L1TagW-1:0] lookup_next_tag_i,
    output logic              lookup_hit_o,
    output logic [WayW-1:0]   lookup_way_o,

    // Fill victim: the set of the fill in stage 0, and the victim way of
    // the fill in stage 1, whose tag is written in that cycle
    input  logic [SetW-1:0]   fill_set_i,
    input  logic              fill_i,
    input  logic              fill_write_i,
    input  logic [SetW-1:0]   fill_write_set_i,
    input  logic [L1TagW-1:0] fill_write_tag_i,
    output logic [WayW-1:0]   fill_way_o,

    // Data port
    input  logic              data_req_i,
    input  logic              data_write_i,
    input  logic [SetW-1:0]   data_set_i,
    input  logic [WayW-1:0]   data_way_i,
    input  logic [LineW-1:0]  data_wdata_i,
    output logic [LineW-1:0]  data_rdata_o,

    // Valid and PLRU updates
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
  // A fill writes its tag from stage 1, so the CU request that picks the
  // read address never reaches a tag write.
  for (genvar way = 0; way < L1Ways; way++) begin : g_tag
    logic way_write;

    assign way_write = fill_write_i && (fill_way_o == WayW'(way));

    rz_ram_1r1w #(
        .Depth(L1Sets),
        .Width(L1TagW)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .we_i   (way_write),
        .waddr_i(fill_write_set_i),
        .wdata_i(fill_write_tag_i),
        .re_i   (tag_read_i),
        .raddr_i(tag_read_set_i),
        .rdata_o(tag_rdata[way])
    );
  end

  // A read in the cycle of a tag write to its set returns the old tag, so
  // the written tag is kept beside it and the compare takes it instead.
  // The valid bits of the set are read with the tags, as they will be after
  // this cycle's updates, so the compare does not wait for a 64-way mux
  // behind the stage-1 set.
  logic              bypass_q;
  logic [WayW-1:0]   bypass_way_q;
  logic [L1TagW-1:0] bypass_tag_q;
  logic [L1Ways-1:0] read_valid;
  logic [L1Ways-1:0] lookup_valid_q;

  always_comb begin
    read_valid = valid_q[tag_read_set_i];
    if (flash_i) begin
      read_valid = '0;
    end else begin
      if (fill_write_i && (fill_write_set_i == tag_read_set_i)) read_valid[fill_way_o] = 1'b0;
      if (drop_i && (drop_set_i == tag_read_set_i)) read_valid[drop_way_i] = 1'b0;
      if (install_i && (install_set_i == tag_read_set_i)) read_valid[install_way_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q       <= 1'b0;
      bypass_way_q   <= '0;
      bypass_tag_q   <= '0;
      lookup_valid_q <= '0;
    end else if (tag_read_i) begin
      bypass_q       <= fill_write_i && (fill_write_set_i == tag_read_set_i);
      bypass_way_q   <= fill_way_o;
      bypass_tag_q   <= fill_write_tag_i;
      lookup_valid_q <= read_valid;
    end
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

  // Hit compare, on a copy of the stage-1 tag of our own
  logic [L1Ways-1:0] hit_ways;
  logic [L1TagW-1:0] lookup_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lookup_tag_q <= '0;
    else lookup_tag_q <= lookup_next_tag_i;
  end

  always_comb begin
    lookup_way_o = '0;
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if (bypass_q && (bypass_way_q == WayW'(way))) begin
        hit_ways[way] = lookup_valid_q[way] && (bypass_tag_q == lookup_tag_q);
      end else begin
        hit_ways[way] = lookup_valid_q[way] && (tag_rdata[way] == lookup_tag_q);
      end
      if (hit_ways[way]) lookup_way_o = WayW'(way);
    end
  end

  assign lookup_hit_o = (hit_ways != '0);

  // Victim choice
  // The valid bits and the PLRU state of the fill's set are registered in
  // stage 0, and its victim is chosen from them in stage 1. The fill ahead
  // of it, if it was in stage 1 then and in the same set, is being
  // installed, so we count its way as valid and as already touched.
  // Otherwise two back-to-back fills of one set could pick the same way.
  logic [L1Ways-1:0] snap_valid_q;
  logic [L1Ways-2:0] snap_plru_q;
  logic              snap_hold_q;
  logic [WayW-1:0]   snap_hold_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q    <= '0;
      snap_plru_q     <= '0;
      snap_hold_q     <= 1'b0;
      snap_hold_way_q <= '0;
    end else begin
      snap_valid_q    <= valid_q[fill_set_i];
      snap_plru_q     <= plru_q[fill_set_i];
      snap_hold_q     <= fill_i && (fill_write_set_i == fill_set_i);
      snap_hold_way_q <= fill_way_o;
    end
  end

  logic [L1Ways-1:0] victim_valid;
  logic [L1Ways-2:0] victim_plru;
  logic [L1Ways-2:0] held_plru;
  logic [WayW-1:0]   plru_victim;
  logic [L1Ways-2:0] unused_plru;
  logic [WayW-1:0]   unused_victim;

  rz_plru_tree #(
      .Ways(L1Ways)
  ) u_victim_touch (
      .state_i    (snap_plru_q),
      .touch_way_i(snap_hold_way_q),
      .state_o    (held_plru),
      .victim_o   (unused_victim)
  );

  assign victim_plru = snap_hold_q ? held_plru : snap_plru_q;

  rz_plru_tree #(
      .Ways(L1Ways)
  ) u_victim (
      .state_i    (victim_plru),
      .touch_way_i('0),
      .state_o    (unused_plru),
      .victim_o   (plru_victim)
  );

  always_comb begin
    victim_valid = snap_valid_q;
    if (snap_hold_q) victim_valid[snap_hold_way_q] = 1'b1;
    fill_way_o = plru_victim;
    for (int way = L1Ways - 1; way >= 0; way--) begin
      if (!victim_valid[way]) fill_way_o = WayW'(way);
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
        if (fill_write_i) valid_q[fill_write_set_i][fill_way_o] <= 1'b0;
        if (drop_i) valid_q[drop_set_i][drop_way_i] <= 1'b0;
        if (install_i) valid_q[install_set_i][install_way_i] <= 1'b1;
      end
      if (touch_i) plru_q[touch_set_i] <= touched_plru;
    end
  end

`ifndef SYNTHESIS
  lookup_tag_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_tag_q == lookup_tag_i);
  lookup_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> (lookup_valid_q == valid_q[lookup_set_i]));
  hit_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> $onehot0(hit_ways));
  install_is_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> fill_write_i && (install_set_i == fill_write_set_i) && (install_way_i == fill_way_o));
  install_not_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(install_i && drop_i));
`endif

endmodule
