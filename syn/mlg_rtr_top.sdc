# Timing of mlg_rtr_top, also used for mlg_rtr_core and its units

# 96 MHz
set core_period [expr {1000.0 / 96.0}]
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
# Both resets get a budget on clk so that every port is constrained. Where
# rst_n reaches the flip-flops of the core directly, this budget times its
# release for recovery and removal.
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

# Reset exceptions
# With the wrapper pins the top holds the reset synchronizer, and rst_n
# reaches only the flip-flops of it and of the W_SAFE synchronizer. Both
# second stages keep their reset value at the first edge after the release,
# so the release has no timing relation to clk there. A core or unit alone
# expects a release already in step with clk, so its rst_n keeps the budget
# above for recovery and removal. wrstn is the wrapper's own asynchronous
# reset.
set wrapper_reset_ports [get_ports -quiet wrstn]
set core_reset_ports [get_ports -quiet rst_n]
if {[llength $wrapper_reset_ports] > 0} {
  set_false_path -from $wrapper_reset_ports
}
if {$has_wrapper && [llength $core_reset_ports] > 0} {
  set_false_path -from $core_reset_ports
}

# Test-mode crossings
# Every path between wrck and clk but the W_SAFE select is a test-mode path.
# The test selects of the WIR, which also turn the W_SAFE forcing off, change
# only while clk is stopped. The update stages drive the core, and the
# capture stages sample it, only in WS_EXTEST, WS_INTEST_RING and W_CLAMP,
# where the test controller gives one clk pulse per update, so launch and
# capture never share a clock window. These paths are cut from the wrapper
# inputs and from every wrck flip-flop except the W_SAFE select, because a
# clock group or a false path on the select would override its bound below.
set safe_select {}
if {$has_wrapper} {
  set wrapper_starts $wrapper_inputs
  foreach register [all_registers -clock wrck] {
    if {[string match *u_wir.wir_safe_r* [get_full_name $register]]} {
      lappend safe_select $register
    } else {
      lappend wrapper_starts $register
    }
  }
  set_false_path -from $wrapper_starts -to [get_clocks clk]
  set_false_path -from [get_clocks clk] -to [get_clocks wrck]
}

# W_SAFE crossing
# The select reaches the first flip-flop of its synchronizer while clk runs.
# Its data path is bounded to half a clk period, clock latency left out, so a
# new select settles before the second clk edge after the wrck edge that
# loads it, and the other half covers the skew between the two clock trees.
# Hold is cut, because the synchronizer resolves a change in any window. A
# unit without rst_n has no synchronizer behind the select.
if {[llength $safe_select] > 0 && [llength $core_reset_ports] > 0} {
  set safe_first [get_pins *u_safe_sync.sync_meta_r*/D]
  set safe_max_delay [expr {0.5 * $core_period}]
  set_max_delay -ignore_clock_latency $safe_max_delay -from $safe_select -to $safe_first
  set_false_path -hold -from $safe_select -to $safe_first
}
