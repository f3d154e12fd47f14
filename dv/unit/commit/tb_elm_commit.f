// Commit unit test (elm_commit); tops tb_elm_commit (Application) and tb_elm_commit_mgmt
// (Management). Paths relative to the repository root.
+incdir+dv/agents
+incdir+dv/unit/commit
+incdir+rtl/common
-f rtl/common/tech/generic/tech.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mem_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/pkg/elm_safety_pkg.sv
-f rtl/common/common.f
-f rtl/commit/commit.f
dv/unit/commit/cm_tb_pkg.sv
dv/unit/commit/tb_elm_commit.sv
dv/unit/commit/tb_elm_commit_mgmt.sv
