// tb_elm_biu_mgmt: the bus-interface unit bench (tb_elm_biu) in the Management configuration
// (four external IDs).
module tb_elm_biu_mgmt;
  tb_elm_biu #(.Cfg(elm_cfg_pkg::ElmCfgMgmt)) u_tb ();
endmodule : tb_elm_biu_mgmt
