// MMU unit test of the translation structures' contents (elm_mmu + both elm_utlb); tops
// tb_elm_mmu_tlbs (Application) and tb_elm_mmu_tlbs_mgmt (Management). Paths relative to the
// repository root.
+incdir+dv/unit/mmu
dv/unit/mmu/tb_elm_mmu.vlt
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
rtl/pkg/elm_mmu_pkg.sv
-f rtl/mmu/mmu.f
dv/unit/mmu/mmu_tb_pkg.sv
dv/unit/mmu/tb_elm_mmu_tlbs.sv
dv/unit/mmu/tb_elm_mmu_tlbs_mgmt.sv
