// AXI slave model and protocol checker self-test (paths relative to the repository root).
+incdir+dv/agents
+incdir+dv/scoreboards
rtl/pkg/elm_bus_pkg.sv
dv/tb/elm_tb_pkg.sv
dv/agents/elm_tb_elf.c
dv/agents/elm_tb_axi_slave.sv
dv/assertions/elm_axi_checker.sv
dv/tb/elm_tb_clk_rst.sv
dv/unit/dv_agents/elm_tb_axi_master.sv
dv/unit/dv_agents/elm_tb_axi_selftest.sv
