// Safety unit, in dependency order. Needs rtl/pkg (elm_cfg_pkg, elm_pkg, elm_bus_pkg,
// elm_safety_pkg), the bus interface package (rtl/biu/elm_biu_pkg.sv, for the timeout event)
// and the common cells (elm_prio_enc, elm_rr_arb, elm_gray_sync, elm_pulse_sync,
// elm_handshake_sync, elm_sync) listed before it.
// Level 1: records, CSRs and the watchdog
rtl/safety/elm_safety_records.sv
rtl/safety/elm_safety_csr.sv
rtl/safety/elm_safety_wdt.sv
// Level 2: top
rtl/safety/elm_safety.sv
