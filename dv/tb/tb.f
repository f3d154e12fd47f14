// Top-level testbench of elm_core (paths relative to the repository root). Compile with
// verilator --binary --timing --assert --top-module tb_elm_core -f rtl/common/tech/generic/tech.f
// -f rtl/elm_core.f -f dv/tb/tb.f; the configuration is -GCfgName='"management"'.
// The co-simulation needs dv/cosim/elm_cosim.cc and Spike's libraries on the command line (the
// runner adds them).
+incdir+dv/agents
+incdir+dv/scoreboards
dv/tb/elm_tb_pkg.sv
dv/cosim/elm_cosim_pkg.sv
dv/agents/elm_tb_elf.c
dv/tb/elm_tb_clk_rst.sv
dv/agents/elm_tb_axi_slave.sv
dv/agents/elm_tb_snoop.sv
dv/agents/elm_tb_irq.sv
dv/agents/elm_tb_safety.sv
dv/assertions/elm_axi_checker.sv
dv/tb/elm_tb_htif.sv
dv/tb/elm_tb_prot_paths.sv
dv/tb/elm_tb_safe_check.sv
dv/tb/elm_tb_fault_latency.sv
dv/tb/elm_tb_perf.sv
dv/tb/elm_tb_lsu_check.sv
dv/coverage/elm_cov_trace.sv
dv/coverage/elm_cov_core.sv
dv/tb/tb_elm_core.sv
