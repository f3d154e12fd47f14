// Directed checks of single D-cache blocks with forced inputs (tops tb_elm_dcache_dc2_rules,
// tb_elm_dcache_wbb_rules, tb_elm_dcache_snoop_rules).
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/pkg/elm_mem_pkg.sv
rtl/pkg/elm_safety_pkg.sv
-f rtl/dcache/dcache.f
dv/unit/dcache_rules/tb_elm_dcache_dc2_rules.sv
dv/unit/dcache_rules/tb_elm_dcache_wbb_rules.sv
dv/unit/dcache_rules/tb_elm_dcache_snoop_rules.sv
