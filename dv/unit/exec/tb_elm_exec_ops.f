// ALU, branch and CSR-path test of elm_exec; tops tb_elm_exec_ops (Application) and
// tb_elm_exec_ops_mgmt (Management). Paths relative to the repository root.
+incdir+dv/agents
+incdir+dv/unit/exec
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
-f rtl/exec/exec.f
dv/unit/exec/ex_tb_pkg.sv
dv/unit/exec/tb_elm_exec_ops.sv
dv/unit/exec/tb_elm_exec_ops_mgmt.sv
