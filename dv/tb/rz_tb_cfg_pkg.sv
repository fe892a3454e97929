// Build configuration of the top-level testbench
`ifndef TB_NUM_CU
`define TB_NUM_CU 16
`endif
`ifndef TB_NUM_BANKS
`define TB_NUM_BANKS 8
`endif
`ifndef TB_DET_ENTRIES
`define TB_DET_ENTRIES 256
`endif

package rz_tb_cfg_pkg;
  import rz_pkg::*;

  localparam rz_cfg_t TbCfg = '{
      num_cu: `TB_NUM_CU,
      num_banks: `TB_NUM_BANKS,
      det_entries: `TB_DET_ENTRIES,
      sync_slots: 4,
      xbar_depth: RzDefaultCfg.xbar_depth,
      wbq_depth: 16,
      addr_w: 40
  };

  localparam int NumCu = `TB_NUM_CU;
  localparam int NumBanks = `TB_NUM_BANKS;
  localparam int NumPorts = rz_num_ports(TbCfg);
  localparam int BankBits = (NumBanks > 1) ? $clog2(NumBanks) : 0;
  localparam int MaxWaves = 16;
  localparam int ClkPeriod = 10;

  // L2 capacity in lines, 64 KiB per bank
  localparam int L2Lines = NumBanks * 1024;

endpackage
