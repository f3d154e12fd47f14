// L1 instruction cache, in dependency order (after rtl/pkg and rtl/common lists). elm_icache
// also instantiates elm_pmp of rtl/mmu/mmu.f (a module: the two lists may come in any order).
rtl/icache/elm_ic_predecode.sv
rtl/icache/elm_ic_refill.sv
rtl/icache/elm_icache.sv
