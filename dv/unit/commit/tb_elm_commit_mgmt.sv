// Unit test of the commit unit in the Management configuration: tb_elm_commit with
// Cfg = ElmCfgMgmt (two-wide, 32-entry ROB, one ALU, one address pipe). Same plusargs.
module tb_elm_commit_mgmt;
  tb_elm_commit #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
