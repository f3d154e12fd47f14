// L1 data cache unit test; tops tb_elm_dcache (Application) and tb_elm_dcache_mgmt (Management).
+incdir+dv/unit/dcache
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/pkg/elm_mem_pkg.sv
rtl/pkg/elm_safety_pkg.sv
-f rtl/dcache/dcache.f
dv/unit/dcache/dc_tb_pkg.sv
dv/unit/dcache/tb_elm_dcache_env.sv
dv/unit/dcache/tb_elm_dcache.sv
dv/unit/dcache/tb_elm_dcache_mgmt.sv
