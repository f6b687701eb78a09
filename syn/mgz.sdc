# ASAP7 times are in picoseconds
set core_period 2222
set sat_period 4444

# the block's own ports keep 30% of the cycle for the far side and assume 5%
# for hold
set max_share 0.30
set min_share 0.05

# A port between two units is named source_destination_meaning, and its
# signal must arrive at the sink by a share of the cycle. The sink takes that
# share as its input delay and the source the rest of the cycle as its output
# delay, so that the shares of a path from register to register add up to
# one period, through any unit that it crosses without a register too. Such a
# unit has the difference of the two shares for its path.
set unit_names {regs cellin demap bitdi pool seq ldpc bch out tdi}
set default_arrival 0.50
# every source keeps its port stable this long after the edge, and every
# sink counts on it for hold; below the fastest flop's clock-to-output at BC
set min_arrival 0.01

# connections that arrive earlier or later than the default, by whole port
# name or by a prefix that ends in an underscore, the longest prefix first
set arrival_exceptions {
  regs_all_ 0.15
    {configuration flops, which every sink first selects by stream}
  cellin_regs_code_slot 0.25
    {the register block looks up the code slot's bank and header from it}
  cellin_regs_table_set 0.25
    {the register block looks up the table set's bank from it}
  cellin_regs_modcod 0.10
    {a flop, behind which the register block's MODCOD lookup takes 12 levels}
  regs_cellin_code_hdr 0.70
    {looked up from cellin_regs_code_slot in the same cycle}
  regs_cellin_code_bank 0.40
    {looked up from cellin_regs_code_slot, and compared again by the cell
     input before cellin_pool_alloc_valid}
  regs_cellin_table_bank 0.40
    {looked up from cellin_regs_table_set, and compared again by the cell
     input before cellin_pool_alloc_valid and cellin_regs_tbl_rd_addr}
  regs_cellin_modcod_entry 0.55
    {looked up from cellin_regs_modcod in the same cycle}
  cellin_regs_tbl_rd_ 0.70
    {the cell input's table port arbitration, also from
     regs_cellin_table_bank; the register block registers the request}
  pool_cellin_alloc_ 0.15
    {pool flops, which the cell input passes on to cellin_regs_bank_admit
     and cellin_regs_evt}
  cellin_regs_bank_admit 0.35
    {made from pool_cellin_alloc_rsp_valid in the same cycle, and the
     register block's bank counters take most of the cycle}
  cellin_pool_alloc_valid 0.55
    {made from regs_cellin_code_bank and regs_cellin_table_bank in the same
     cycle}
  cellin_pool_alloc_req 0.45
    {the frame is built through stream configuration multiplexers, and the
     pool's grant and slot write take most of the cycle}
  cellin_demap_ 0.55
    {the cell input's lane multiplexer}
  demap_cellin_ 0.20
    {the demapper's room flags, each a flop; the cell input picks one by its
     own beat's kind and pops its lanes with it}
  demap_bitdi_ 0.35
    {the demapper's output queue drives them, and the bit deinterleaver
     decodes the beat}
  bitdi_demap_ready 0.30
    {a flop, behind which the demapper's stall takes most of the cycle}
  regs_pool_rb_ 0.20
    {register block flops, from which the pool makes pool_regs_rb_ready}
  pool_regs_rb_ 0.65
    {pool_regs_rb_ready is made from the readback request, the first-touch
     port and the BCH read in the same cycle}
  seq_pool_ 0.30
    {sequencer flops; the first-touch port also reaches pool_regs_rb_ready}
  pool_seq_ 0.45
    {the pool's frame offer, which the sequencer also takes into
     seq_regs_desc_rd_valid in the same cycle}
  seq_regs_desc_rd_valid 0.75
    {made from pool_seq_ and ldpc_seq_ in the same cycle}
  seq_ldpc_squash 0.25
    {a flop, which gates the LDPC core's notices and hard decisions}
  ldpc_seq_ 0.40
    {gated by seq_ldpc_squash, whose buffer tree to its many loads comes
     first, and the sequencer also takes them into seq_regs_desc_rd_valid}
  ldpc_pool_hd_ 0.40
    {ldpc_pool_hd_valid is gated by seq_ldpc_squash, as ldpc_seq_}
  bch_pool_hd_rd_ 0.45
    {the BCH unit's read address and the pool's bank decode share the cycle}
  pool_bch_valid 0.70
    {the pool's offer is a multiplexer over its order queue, and the BCH
     unit registers it}
  pool_bch_frame 0.70
    {as pool_bch_valid}
  out_pool_pop_stream 0.20
    {a flop, from which the pool reads its done head in the same cycle}
  pool_out_head 0.75
    {read from out_pool_pop_stream in the same cycle}
  out_pool_free_valid 0.45
    {the output unit's response logic and the pool's subslot release share
     the cycle}
  out_regs_ 0.60
    {out_regs_complete comes from the output unit's write response logic,
     and the register block registers them}
  out_bch_ 0.30
    {output unit flops, behind which the BCH unit's correction request takes
     most of the cycle}
  bch_out_valid 0.35
    {the BCH unit's output queue drives it, and the output unit's packing
     takes most of the cycle}
}

proc mgz_arrival {name} {
  global default_arrival arrival_exceptions
  set share $default_arrival
  set longest 0
  foreach {key value reason} $arrival_exceptions {
    if {$name eq $key} {
      return $value
    }
    if {[string index $key end] eq "_" && [string match ${key}* $name]
        && [string length $key] > $longest} {
      set share $value
      set longest [string length $key]
    }
  }
  return $share
}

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
proc mgz_port_reference {clock period} {
  if {[info exists ::env(MGZ_PORTS_FROM_PIN)]} {
    return [list -clock $clock -reference_pin \
      [lindex [all_registers -clock $clock -edge_triggered -clock_pins] 0]]
  }
  if {[llength [get_clocks -quiet ${clock}_ports]] == 0} {
    create_clock -name ${clock}_ports -period $period
  }
  return [list -clock ${clock}_ports]
}

proc mgz_port_delays {clock period inputs outputs} {
  global max_share min_share
  set ref [mgz_port_reference $clock $period]
  if {[llength $inputs] > 0} {
    set_input_delay {*}$ref -max [expr {$max_share * $period}] $inputs
    set_input_delay {*}$ref -min [expr {$min_share * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay {*}$ref -max [expr {$max_share * $period}] $outputs
    set_output_delay {*}$ref -min [expr {$min_share * $period}] $outputs
  }
}

# ports between units, grouped by their share
set unit_pattern "^([join $unit_names |])_([join $unit_names |]|all)_"
set block_inputs {}
set block_outputs {}
set unit_ports [dict create]
foreach {direction ports} [list input $core_inputs output $core_outputs] {
  foreach port $ports {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {[regexp $unit_pattern $name]} {
      dict lappend unit_ports [list $direction [mgz_arrival $name]] $port
    } elseif {$direction eq "input"} {
      lappend block_inputs $port
    } else {
      lappend block_outputs $port
    }
  }
}

set ref [mgz_port_reference clk $core_period]
dict for {group ports} $unit_ports {
  lassign $group direction share
  if {$direction eq "input"} {
    set_input_delay {*}$ref -max [expr {$share * $core_period}] $ports
    set_input_delay {*}$ref -min [expr {$min_arrival * $core_period}] $ports
  } else {
    set_output_delay {*}$ref -max [expr {(1.0 - $share) * $core_period}] $ports
    set_output_delay {*}$ref -min [expr {-$min_arrival * $core_period}] $ports
  }
}

mgz_port_delays clk $core_period $block_inputs $block_outputs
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
