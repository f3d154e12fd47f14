// Load-store unit test (elm_lsu); tops tb_elm_lsu (Application) and tb_elm_lsu_mgmt
// (Management). Paths relative to the repository root.
+incdir+dv/agents
+incdir+dv/unit/lsu
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/pkg/elm_mem_pkg.sv
rtl/mmu/elm_mmu_lq_va.sv
rtl/issue/elm_issue_pkg.sv
rtl/issue/elm_iq_head_flag.sv
-f rtl/lsu/lsu.f
dv/unit/lsu/lsu_tb_pkg.sv
dv/unit/lsu/tb_elm_lsu.sv
dv/unit/lsu/tb_elm_lsu_mgmt.sv
