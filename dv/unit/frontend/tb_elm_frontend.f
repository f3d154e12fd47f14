// Front-end unit test (elm_frontend + elm_icache); tops tb_elm_frontend (Application) and
// tb_elm_frontend_mgmt (Management).
+incdir+dv/unit/frontend
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
rtl/mmu/elm_pmp.sv
-f rtl/icache/icache.f
-f rtl/frontend/frontend.f
dv/unit/frontend/fe_tb_pkg.sv
dv/unit/frontend/tb_elm_frontend.sv
dv/unit/frontend/tb_elm_frontend_mgmt.sv
