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

# The neighbouring units' registers share this unit's clock tree, so port
# delays count from the clock at the registers. In layout (syn/config.mk sets
# MGZ_PORTS_FROM_PIN) they take the clock pin of one of the unit's registers
# as reference: ideal before clock tree synthesis, the tree's latency after.
# Synthesis puts them on a virtual clock of the same period, which it
# counts from the registers.
proc mgz_port_delays {clock period inputs outputs} {
  global max_share min_share
  if {[info exists ::env(MGZ_PORTS_FROM_PIN)]} {
    set ref [list -clock $clock -reference_pin \
      [lindex [all_registers -clock $clock -edge_triggered -clock_pins] 0]]
  } else {
    create_clock -name ${clock}_ports -period $period
    set ref [list -clock ${clock}_ports]
  }
  if {[llength $inputs] > 0} {
    set_input_delay {*}$ref -max [expr {$max_share * $period}] $inputs
    set_input_delay {*}$ref -min [expr {$min_share * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay {*}$ref -max [expr {$max_share * $period}] $outputs
    set_output_delay {*}$ref -min [expr {$min_share * $period}] $outputs
  }
}

mgz_port_delays clk $core_period $core_inputs $core_outputs
if {[llength $sat_data_ports] > 0} {
  mgz_port_delays sat_clk $sat_period $sat_data_ports $sat_ready_ports
}

# exceptions

if {[llength [get_clocks -quiet sat_clk]] > 0} {
  # the clocks come from separate sources, and the paths between them stay
  # timed only for the bound below
  set core_clocks [get_clocks -quiet {clk clk_ports}]
  set sat_clocks [get_clocks -quiet {sat_clk sat_clk_ports}]
  set_clock_groups -asynchronous -allow_paths -group $core_clocks -group $sat_clocks

  # the cell FIFO's Gray pointers and the entries that they guard must cross
  # within one core cycle, so that a synchronized pointer never runs ahead
  # of its entry; clock latency does not matter across unrelated clocks
  set_max_delay -ignore_clock_latency $core_period \
    -from [all_registers -clock sat_clk] -to [all_registers -clock clk]
  set_max_delay -ignore_clock_latency $core_period \
    -from [all_registers -clock clk] -to [all_registers -clock sat_clk]

  # hold has no meaning between unrelated clocks
  set_false_path -hold -from $core_clocks -to $sat_clocks
  set_false_path -hold -from $sat_clocks -to $core_clocks
}

# resets are asserted asynchronously and released through mgz_rst_sync, whose
# outputs are timed inside the whole build
set_false_path -from $reset_ports

# reset nets stay unbuffered until placement, so recovery and removal checks
# are left out until clock tree synthesis (syn/pnr_reset_timing.tcl)
set_false_path -to [all_registers -async_pins]
