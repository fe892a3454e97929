// Claims this run's coverage file

module rz_cov_run;
  import "DPI-C" function void rz_cov_claim_file();

  initial rz_cov_claim_file();
endmodule

bind tb_l1 rz_cov_run u_cov_run ();
bind tb_rz_l2_bank rz_cov_run u_cov_run ();
bind tb_rz_scope_detector rz_cov_run u_cov_run ();
bind rz_xbar_tb rz_cov_run u_cov_run ();
bind tb_rz_mem_port rz_cov_run u_cov_run ();
bind tb_rz_ctrl rz_cov_run u_cov_run ();
bind rz_tb_top rz_cov_run u_cov_run ();
