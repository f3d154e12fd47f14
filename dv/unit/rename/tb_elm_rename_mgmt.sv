// Unit test of the rename unit in the Management configuration: tb_elm_rename with
// Cfg = ElmCfgMgmt (two-wide, 48 integer and 40 FP registers, 4 checkpoints). Same plusargs.
module tb_elm_rename_mgmt;
  tb_elm_rename #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
