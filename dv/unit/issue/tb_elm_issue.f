// Issue-unit test (elm_issue); tops tb_elm_issue (Application) and tb_elm_issue_mgmt
// (Management). Paths relative to the repository root.
+incdir+dv/agents
+incdir+dv/unit/issue
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_bus_pkg.sv
-f rtl/issue/issue.f
dv/unit/issue/iq_tb_pkg.sv
dv/unit/issue/tb_elm_issue.sv
dv/unit/issue/tb_elm_issue_mgmt.sv
