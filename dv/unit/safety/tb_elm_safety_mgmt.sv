// Unit test of the safety unit in the Management configuration: tb_elm_safety with
// Cfg = ElmCfgMgmt and two array error ports. Same plusargs.
module tb_elm_safety_mgmt;
  tb_elm_safety #(
      .Cfg        (elm_cfg_pkg::ElmCfgMgmt),
      .NumErrPorts(2)
  ) u_tb ();
endmodule
