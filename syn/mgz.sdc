# ASAP7 times are in picoseconds
set core_period 2222
set sat_period 4444

# a unit's ports meet other units' registers, so each side gets 30% of the
# cycle; the hold side assumes 5% of it
set max_share 0.30
set min_share 0.05

create_clock -name clk -period $core_period [get_ports clk]

set reset_ports [get_ports {rst_n}]
set sat_data_ports {}
set sat_ready_ports {}
if {[llength [get_ports -quiet sat_clk]] > 0} {
  create_clock -name sat_clk -period $sat_period [get_ports sat_clk]
  set reset_ports [get_ports {rst_n sat_rst_n}]
  set sat_data_ports [get_ports {s_axis_tdata* s_axis_tuser* s_axis_tvalid}]
  set sat_ready_ports [get_ports s_axis_tready]
}

# ports
set core_inputs [all_inputs]
foreach excluded [list [get_ports {clk sat_clk} -quiet] $sat_data_ports] {
  if {[llength $excluded] > 0} {
    set core_inputs [delete_from_list $core_inputs $excluded]
  }
}
set core_outputs [all_outputs]
if {[llength $sat_ready_ports] > 0} {
  set core_outputs [delete_from_list $core_outputs $sat_ready_ports]
}

set_input_delay -clock clk -max [expr {$max_share * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {$min_share * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {$max_share * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {$min_share * $core_period}] $core_outputs

if {[llength $sat_data_ports] > 0} {
  set_input_delay -clock sat_clk -max [expr {$max_share * $sat_period}] $sat_data_ports
  set_input_delay -clock sat_clk -min [expr {$min_share * $sat_period}] $sat_data_ports
  set_output_delay -clock sat_clk -max [expr {$max_share * $sat_period}] $sat_ready_ports
  set_output_delay -clock sat_clk -min [expr {$min_share * $sat_period}] $sat_ready_ports
}

# exceptions

if {[llength [get_clocks -quiet sat_clk]] > 0} {
  # the clocks come from separate sources, and the paths between them stay
  # timed only for the bound below
  set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks sat_clk]

  # the cell FIFO's Gray pointers and the entries that they guard must cross
  # within one core cycle, so that a synchronized pointer never runs ahead
  # of its entry; clock latency does not matter across unrelated clocks
  set_max_delay -ignore_clock_latency $core_period \
    -from [all_registers -clock sat_clk] -to [all_registers -clock clk]
  set_max_delay -ignore_clock_latency $core_period \
    -from [all_registers -clock clk] -to [all_registers -clock sat_clk]

  # hold has no meaning between unrelated clocks
  set_false_path -hold -from [get_clocks clk] -to [get_clocks sat_clk]
  set_false_path -hold -from [get_clocks sat_clk] -to [get_clocks clk]
}

# resets are asserted asynchronously and released through mgz_rst_sync, whose
# outputs are timed inside the whole build
set_false_path -from $reset_ports

# reset nets stay unbuffered until placement, so recovery and removal checks
# are left out until clock tree synthesis (syn/pnr_reset_timing.tcl)
set_false_path -to [all_registers -async_pins]
