// L1 instruction cache, in dependency order (after rtl/pkg and rtl/common lists).
rtl/icache/elm_ic_predecode.sv
rtl/icache/elm_ic_refill.sv
rtl/icache/elm_icache.sv
