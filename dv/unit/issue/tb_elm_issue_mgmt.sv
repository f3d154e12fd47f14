// Unit test of the issue unit in the Management configuration: tb_elm_issue with
// Cfg = ElmCfgMgmt (two-wide dispatch, queues of 8, one ALU, one address pipe, 48 integer and
// 40 FP registers, 4 checkpoints). Same plusargs.
module tb_elm_issue_mgmt;
  tb_elm_issue #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
