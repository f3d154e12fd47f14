// Multiplier and divider test in the Management configuration: tb_elm_muldiv with
// Cfg = ElmCfgMgmt (one ALU: branches, single-cycle micro-ops, multiplies and divides share
// ALU 0 and its write port). Same plusargs.
module tb_elm_muldiv_mgmt;
  tb_elm_muldiv #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
