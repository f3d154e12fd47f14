// Rename unit test (elm_rename); tops tb_elm_rename (Application) and tb_elm_rename_mgmt
// (Management).
+incdir+dv/unit/rename
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
-f rtl/rename/rename.f
dv/unit/rename/rn_tb_pkg.sv
dv/unit/rename/tb_elm_rename.sv
dv/unit/rename/tb_elm_rename_mgmt.sv
