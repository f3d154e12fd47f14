// Elmwood-CPU: every RTL source of the core in dependency order, paths relative to the
// repository root. Prepend one technology list: rtl/common/tech/generic/tech.f (simulation) or
// rtl/common/tech/asap7/tech.f (ASAP7 synthesis).
+incdir+rtl/common
// Level 0: packages
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mem_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/pkg/elm_safety_pkg.sv
// Level 1: common cells
-f rtl/common/common.f
// Level 2: units
-f rtl/mmu/mmu.f
-f rtl/frontend/frontend.f
-f rtl/icache/icache.f
-f rtl/decode/decode.f
-f rtl/rename/rename.f
-f rtl/issue/issue.f
-f rtl/exec/exec.f
-f rtl/fpu/fpu.f
-f rtl/lsu/lsu.f
-f rtl/commit/commit.f
-f rtl/biu/biu.f
-f rtl/safety/safety.f
// The D-cache after the safety unit: its error-event and injection ports use elm_safety_pkg
-f rtl/dcache/dcache.f
// Level 3: top (the configuration wrapper rtl/top/elm_core_top.sv is given to the tools
// separately, as their top file)
rtl/top/elm_core.sv
