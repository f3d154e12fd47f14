// ASAP7 technology wrappers: RAMs on the platform's fakeram macros, clock gate on its ICG cell.
// List before rtl/common/common.f. Macro and cell models for simulation and lint are in
// dv/models/asap7/ (dv/models/asap7/models.f); synthesis takes them from the platform Liberty.
// Level 0: macro table
rtl/common/tech/asap7/elm_asap7_ram_pkg.sv
// Level 1: one macro by index
rtl/common/tech/asap7/elm_asap7_ram_macro.sv
// Level 2: wrappers
rtl/common/tech/asap7/elm_ram_1p.sv
rtl/common/tech/asap7/elm_ram_2p.sv
rtl/common/tech/asap7/elm_clk_gate.sv
// Synchronizers: the platform has no dedicated synchronizer cell; its standard flops are
// used through the generic two-flop cells.
rtl/common/tech/generic/elm_sync.sv
rtl/common/tech/generic/elm_rst_sync.sv
