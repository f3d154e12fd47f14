// tb_elm_dcache_mgmt: unit test top of elm_dcache in the Management configuration (one pipe,
// 2 ways, 2 MSHRs). The bench is tb_elm_dcache_env; plusargs select the test.
module tb_elm_dcache_mgmt;
  tb_elm_dcache_env #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_env ();
endmodule
