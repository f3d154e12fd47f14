// Load-store unit, in dependency order. Needs rtl/pkg/elm_cfg_pkg.sv, elm_pkg.sv, elm_bus_pkg.sv,
// elm_mem_pkg.sv, the common cells (rtl/common/common.f), rtl/mmu/elm_mmu_lq_va.sv and
// rtl/issue/elm_iq_head_flag.sv (the LQ's and SQ's ROB-head flags) first.
rtl/lsu/elm_lsu_pkg.sv
rtl/lsu/elm_lsu_ssp.sv
rtl/lsu/elm_lsu_lq.sv
rtl/lsu/elm_lsu_sq.sv
rtl/lsu/elm_lsu_hu.sv
rtl/lsu/elm_lsu_ag.sv
rtl/lsu/elm_lsu_dc1.sv
rtl/lsu/elm_lsu_dc2.sv
rtl/lsu/elm_lsu.sv
