// Unit test of the safety unit with a single array error port (the smallest NumErrPorts, four
// sources): tb_elm_safety with Cfg = ElmCfgMgmt and NumErrPorts = 1. Same plusargs.
module tb_elm_safety_one_port;
  tb_elm_safety #(
      .Cfg        (elm_cfg_pkg::ElmCfgMgmt),
      .NumErrPorts(1)
  ) u_tb ();
endmodule
