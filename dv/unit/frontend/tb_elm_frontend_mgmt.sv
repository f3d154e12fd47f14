// Unit test of the front end in the Management configuration: tb_elm_frontend with
// Cfg = ElmCfgMgmt (two-wide packets, 8 KiB 2-way I-cache). Same plusargs.
module tb_elm_frontend_mgmt;
  tb_elm_frontend #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule
