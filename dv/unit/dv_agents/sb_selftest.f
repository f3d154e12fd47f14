// Commit and memory scoreboard self-test (paths relative to the repository root).
+incdir+dv/agents
+incdir+dv/scoreboards
rtl/pkg/elm_bus_pkg.sv
dv/tb/elm_tb_pkg.sv
dv/agents/elm_tb_elf.c
dv/unit/dv_agents/elm_tb_sb_selftest.sv
