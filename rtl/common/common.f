// Common cells, in dependency order. A technology list (rtl/common/tech/<tech>/tech.f) comes
// first on the command line.
// Level 0: packages
rtl/common/elm_gray_pkg.sv
rtl/common/elm_secded72_pkg.sv
// Level 1: combinational cells
rtl/common/elm_prio_enc.sv
rtl/common/elm_onehot_to_bin.sv
rtl/common/elm_popcount.sv
rtl/common/elm_parity_gen.sv
rtl/common/elm_secded72_enc.sv
rtl/common/elm_secded72_dec.sv
// Level 1: sequential cells without submodules
rtl/common/elm_lfsr.sv
rtl/common/elm_credit_counter.sv
rtl/common/elm_fifo.sv
rtl/common/elm_rr_arb.sv
rtl/common/elm_age_matrix.sv
// Level 2: cells built from the above (elm_prio_enc) and the technology's elm_sync
rtl/common/elm_fixed_arb.sv
rtl/common/elm_pulse_sync.sv
rtl/common/elm_handshake_sync.sv
rtl/common/elm_gray_sync.sv
