// L1 data cache, in dependency order. Needs rtl/pkg/elm_cfg_pkg.sv, elm_pkg.sv, elm_bus_pkg.sv,
// elm_mem_pkg.sv, elm_safety_pkg.sv and the common cells (rtl/common/common.f) first.
rtl/dcache/elm_dcache_mshr.sv
rtl/dcache/elm_dcache_wbb.sv
rtl/dcache/elm_dcache_dev.sv
rtl/dcache/elm_dcache_ptw.sv
rtl/dcache/elm_dcache_tag.sv
rtl/dcache/elm_dcache_data.sv
rtl/dcache/elm_dcache_dc1.sv
rtl/dcache/elm_dcache_dc2.sv
rtl/dcache/elm_dcache_clean.sv
rtl/dcache/elm_dcache_snoop.sv
rtl/dcache/elm_dcache_hold.sv
rtl/dcache/elm_dcache_lstate.sv
rtl/dcache/elm_dcache_arb.sv
rtl/dcache/elm_dcache.sv
