// Generic (behavioral) technology wrappers: RAMs, clock gate and synchronizers.
// No dependencies; list before rtl/common/common.f.
rtl/common/tech/generic/elm_ram_1p.sv
rtl/common/tech/generic/elm_ram_2p.sv
rtl/common/tech/generic/elm_clk_gate.sv
rtl/common/tech/generic/elm_sync.sv
rtl/common/tech/generic/elm_rst_sync.sv
