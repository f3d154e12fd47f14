// tb_elm_dcache: unit test top of elm_dcache in the Application configuration (two pipes,
// 8 ways, 8 MSHRs). The bench is tb_elm_dcache_env; plusargs select the test.
module tb_elm_dcache;
  tb_elm_dcache_env #(.Cfg(elm_cfg_pkg::ElmCfgApp)) u_env ();
endmodule
