// Bus-interface unit bench (elm_biu); tops tb_elm_biu (Application) and tb_elm_biu_mgmt
// (Management). Uses the top-level testbench's AXI slave model, memory and checker.
+incdir+dv/agents
+incdir+dv/scoreboards
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
-f rtl/biu/biu.f
dv/tb/elm_tb_pkg.sv
dv/agents/elm_tb_elf.c
dv/agents/elm_tb_axi_slave.sv
dv/assertions/elm_axi_checker.sv
dv/unit/biu/biu_tb_requester.sv
dv/unit/biu/tb_elm_biu.sv
dv/unit/biu/tb_elm_biu_mgmt.sv
