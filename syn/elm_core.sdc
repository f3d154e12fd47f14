# Timing constraints of elm_core_top for the ASAP7 reference flow (units: ps).
# Core clock 400 MHz, safety reference clock 100 MHz, asynchronous to each other: every
# crossing goes through the common synchronizer cells, so the two clocks form exclusive groups.
# Inputs and outputs get 20 % of the core period as external delay, relative to the core clock;
# the reference-clock reset is relative to the reference clock.

set core_period 2500
set ref_period  10000
set io_pct      0.2

create_clock -name clk_core -period $core_period [get_ports clk_i]
create_clock -name clk_ref  -period $ref_period  [get_ports clk_ref_i]

# The two clocks are unrelated; the only paths between them end in two-flop synchronizers
# (elm_sync, elm_pulse_sync, elm_gray_sync, elm_handshake_sync). Reason for the bound instead of
# a false path: the Gray-coded counter and the handshake data bus are sampled as a word, so
# their bits must arrive within one period of the faster clock of each other; every crossing
# path is held to one core period, without clock latency. Hold is not checked across the
# crossing: the receiving synchronizer resolves any arrival.
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks clk_core] -to [get_clocks clk_ref]
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks clk_ref] -to [get_clocks clk_core]
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_ref]
set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_core]

# Every input but the clocks is timed against the core clock; rst_ref_ni is then timed against
# the reference clock (the later set_input_delay on that port replaces the first).
set_input_delay  [expr {$core_period * $io_pct}] -clock clk_core [all_inputs -no_clocks]
set_output_delay [expr {$core_period * $io_pct}] -clock clk_core [all_outputs]
set_input_delay  [expr {$ref_period * $io_pct}]  -clock clk_ref  [get_ports rst_ref_ni]
