// Top-level testbench classes for rz_scc
package rz_tb_pkg;
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;

  // Reference model
  import "DPI-C" function void rz_ref_init(input int num_cu, input int num_banks);
  import "DPI-C" function void rz_ref_mem_init(input longint line_addr, input bit [511:0] line512);
  import "DPI-C" function void rz_ref_poison_line(input longint line_addr);
  import "DPI-C" function void rz_ref_unpoison_line(input longint line_addr);
  import "DPI-C" function int rz_ref_check_line(
      input longint line_addr, input bit [511:0] line512, input longint cycle);
  import "DPI-C" function void rz_ref_set_print_limit(input int limit);
  import "DPI-C" function int rz_ref_issue(
      input int cu, input int wf, input int tag, input int op, input longint addr,
      input bit [63:0] mask64, input bit [511:0] data512, input int amo, input int size64,
      input longint operand, input longint compare, input int order, input int scope,
      input longint cycle);
  import "DPI-C" function int rz_ref_complete(
      input int cu, input int tag, input bit [511:0] data512, input int err, input longint cycle);
  import "DPI-C" function int rz_ref_final(input longint cycle);
  import "DPI-C" function int rz_ref_errors();
  import "DPI-C" function void rz_ref_report();

  // Register map from the software header
  import "DPI-C" function int rz_tb_reg_offset(input string name);
  import "DPI-C" function int rz_tb_reg_has_reset(input string name);
  import "DPI-C" function int unsigned rz_tb_reg_reset(input string name);
  import "DPI-C" function int rz_tb_reg_count();
  import "DPI-C" function string rz_tb_reg_name(input int index);
  import "DPI-C" function int unsigned rz_tb_reg_field(input string name);

  typedef class rz_tb_env;

  `include "rz_tb_util.svh"
  `include "rz_tb_txn.svh"
  `include "rz_tb_cu.svh"
  `include "rz_tb_mem.svh"
  `include "rz_tb_apb.svh"
  `include "rz_tb_env.svh"
  `include "rz_tb_traffic.svh"
  `include "rz_tb_case.svh"
  `include "rz_tb_tests.svh"

endpackage
