// Clock-stop test of the safety unit in the Management configuration: tb_elm_safety_clkstop
// with Cfg = ElmCfgMgmt and two array error ports. Same plusargs.
module tb_elm_safety_clkstop_mgmt;
  tb_elm_safety_clkstop #(
      .Cfg        (elm_cfg_pkg::ElmCfgMgmt),
      .NumErrPorts(2)
  ) u_tb ();
endmodule
