// ALU, branch and CSR-path test in the Management configuration: tb_elm_exec_ops with
// Cfg = ElmCfgMgmt (one ALU). Same plusargs.
module tb_elm_exec_ops_mgmt;
  tb_elm_exec_ops #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
