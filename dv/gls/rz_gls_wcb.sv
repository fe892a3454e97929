// rz_l1_wcb with its entry view packed, for a netlist that keeps the write
// combining buffer as RTL. Entry i sits at [i], as in the netlist's flat ports.
module rz_gls_wcb
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter int unsigned NumBanks = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,

    // Store from the pipeline
    input  logic                    store_i,
    input  line_t                   store_line_i,
    input  logic [LineBytes-1:0]    store_mask_i,
    input  logic [LineW-1:0]        store_data_i,
    output logic                    free_o,

    // Lookup of the line in the tag stage
    input  line_t                   s1_line_i,
    output logic                    s1_open_hit_o,
    output logic [WcbIdxW-1:0]      s1_open_idx_o,
    output logic                    s1_reserved_hit_o,
    output logic [WcbIdxW-1:0]      s1_reserved_idx_o,

    // Lookup of the line being queued from the side
    input  line_t                   side_line_i,
    output logic                    side_open_hit_o,
    output logic [WcbIdxW-1:0]      side_open_idx_o,
    output logic                    side_reserved_hit_o,
    output logic [WcbIdxW-1:0]      side_reserved_idx_o,
    output logic                    side_normal_hit_o,

    // Entry to drain next
    input  logic [4:0]              cfg_high_water_i,
    input  logic [15:0]             cfg_age_limit_i,
    input  logic                    store_wait_i,
    output logic                    pick_valid_o,
    output logic [WcbIdxW-1:0]      pick_idx_o,

    // Close an open entry into a bank queue
    input  logic                    close_i,
    input  logic [WcbIdxW-1:0]      close_idx_i,
    input  logic                    close_reserved_i,
    input  logic                    close_drain_i,
    input  logic                    close_hazard_i,
    input  logic [WcbIdxW-1:0]      close_hazard_idx_i,

    // Sent on the network
    input  logic                    send_i,
    input  logic [WcbIdxW-1:0]      send_idx_i,
    input  logic                    send_reserved_i,

    // Acknowledged by the bank
    input  logic                    ack_i,
    input  logic [WcbIdxW-1:0]      ack_idx_i,

    // Drain snapshot
    input  logic                    snapshot_i,
    output logic                    snap_any_o,

    // Entry view
    output wcb_state_e [WcbEntries-1:0] state_o,
    output line_t [WcbEntries-1:0] line_o,
    output logic [WcbEntries-1:0][LineBytes-1:0] mask_o,
    output logic [WcbEntries-1:0][LineW-1:0] data_o,
    output logic [WcbEntries-1:0]   snap_o,
    output logic [WcbEntries-1:0]   drain_line_o,
    output logic [WcbEntries-1:0]   hazard_o,
    output logic [NumBanks-1:0]     bank_busy_o
);

  wcb_state_e             state[WcbEntries];
  line_t                  line [WcbEntries];
  logic [LineBytes-1:0]   mask [WcbEntries];
  logic [    LineW-1:0]   data [WcbEntries];

  for (genvar entry = 0; entry < WcbEntries; entry++) begin : g_entry
    assign state_o[entry] = state[entry];
    assign line_o[entry]  = line[entry];
    assign mask_o[entry]  = mask[entry];
    assign data_o[entry]  = data[entry];
  end

  rz_l1_wcb #(
      .NumBanks(NumBanks)
  ) u_wcb (
      .*,
      .state_o(state),
      .line_o (line),
      .mask_o (mask),
      .data_o (data)
  );

endmodule
