// Unit test of the load-store unit in the Management configuration: tb_elm_lsu with
// Cfg = ElmCfgMgmt (one address pipe, LQ and SQ of 8, 2 MSHRs, two-wide dispatch and retire,
// 32-entry ROB, 4 checkpoints). Same plusargs.
module tb_elm_lsu_mgmt;
  tb_elm_lsu #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
