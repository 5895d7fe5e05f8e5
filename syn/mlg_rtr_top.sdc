# Timing of mlg_rtr_top, also used for mlg_rtr_core and its units

set core_period 10.42
set wrapper_period 40.0

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# A unit without the wrapper pins gets no wrck and no wrapper budgets.
set wrapper_clock_ports [get_ports -quiet wrck]
set has_wrapper [expr {[llength $wrapper_clock_ports] > 0}]
if {$has_wrapper} {
  create_clock -name wrck -period $wrapper_period $wrapper_clock_ports
  set_clock_uncertainty -setup 0.50 [get_clocks wrck]
  set_clock_uncertainty -hold 0.10 [get_clocks wrck]
}

# Port groups
set reset_ports [get_ports -quiet {rst_n wrstn}]
set wrapper_inputs [get_ports -quiet {wsi selectwir capturewr shiftwr updatewr}]
set wrapper_outputs [get_ports -quiet wso]
set clock_ports [get_ports -quiet {clk wrck}]
set core_inputs [all_inputs]
foreach group [list $clock_ports $reset_ports $wrapper_inputs] {
  if {[llength $group] > 0} {
    set core_inputs [delete_from_list $core_inputs $group]
  }
}
set core_outputs [all_outputs]
if {[llength $wrapper_outputs] > 0} {
  set core_outputs [delete_from_list $core_outputs $wrapper_outputs]
}

# Core port budgets
# Logic outside the block gets 30% of the period on each side, and its
# fastest path one twentieth of the period for hold.
set core_max_delay [expr {0.30 * $core_period}]
set core_min_delay [expr {0.05 * $core_period}]
set_input_delay -max $core_max_delay -clock clk $core_inputs
set_input_delay -min $core_min_delay -clock clk $core_inputs
set_output_delay -max $core_max_delay -clock clk $core_outputs
set_output_delay -min 0.0 -clock clk $core_outputs

# Wrapper port budgets
if {$has_wrapper} {
  set wrapper_max_delay [expr {0.30 * $wrapper_period}]
  set wrapper_min_delay [expr {0.05 * $wrapper_period}]
  set_input_delay -max $wrapper_max_delay -clock wrck $wrapper_inputs
  set_input_delay -min $wrapper_min_delay -clock wrck $wrapper_inputs
  set_output_delay -max $wrapper_max_delay -clock wrck $wrapper_outputs
  set_output_delay -min 0.0 -clock wrck $wrapper_outputs
}

# Reset budgets
# Both resets get a budget on clk so that every port is constrained. The
# exceptions below then cut them.
if {[llength $reset_ports] > 0} {
  set_input_delay -max $core_max_delay -clock clk $reset_ports
  set_input_delay -min $core_min_delay -clock clk $reset_ports
}

# Drive and load
set driven_inputs [all_inputs]
if {[llength $clock_ports] > 0} {
  set driven_inputs [delete_from_list $driven_inputs $clock_ports]
}
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $driven_inputs
set_load 0.010 [all_outputs]

# Exceptions
# rst_n asserts asynchronously and is released through the reset
# synchronizer in mlg_rtr_top, which feeds the core and the wrapper's W_SAFE
# logic, and wrstn is the wrapper's own asynchronous reset, so neither port
# has a timing relation to a clock.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Every path between wrck and clk is a test-mode path or passes mlg_sync.
# The W_SAFE select crosses through the synchronizer. The test selects of
# the WIR, which also turn the W_SAFE forcing off, change only while clk is
# stopped. The update stages drive the core, and the capture stages sample
# it, only in WS_EXTEST, WS_INTEST_RING and W_CLAMP, where the test
# controller gives one clk pulse per update, so launch and capture never
# share a clock window.
if {$has_wrapper} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks wrck]
}
