// Safety-unit test (elm_safety); tops tb_elm_safety (Application, 11 array error ports) and
// tb_elm_safety_mgmt (Management, 2 array error ports) and tb_elm_safety_one_port (Management,
// 1 array error port); the clock-stop test tb_elm_safety_clkstop (Application, 8 ports as in
// elm_core) and tb_elm_safety_clkstop_mgmt (Management, 2). Paths from the repository root.
+incdir+dv/unit/safety
// Lint waivers of the testbench (each with its reason)
dv/unit/safety/safety_tb.vlt
// Design
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/biu/elm_biu_pkg.sv
rtl/pkg/elm_safety_pkg.sv
-f rtl/safety/safety.f
// Testbench
dv/unit/safety/safety_tb_if.sv
dv/unit/safety/safety_tb_pkg.sv
dv/unit/safety/safety_tb_csr_file.sv
dv/unit/safety/tb_elm_safety.sv
dv/unit/safety/tb_elm_safety_mgmt.sv
dv/unit/safety/tb_elm_safety_one_port.sv
dv/unit/safety/tb_elm_safety_clkstop.sv
dv/unit/safety/tb_elm_safety_clkstop_mgmt.sv
