# synthesis of one top of a build at the slow corner
# words: top file_list sdc out_dir threads liberty_files..
lassign $argv top file_list sdc_file out_dir threads
set liberty_files [lrange $argv 5 end]

set_thread_count $threads

# the first library sets the time unit, so the macros' own come last
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files

# file list: sources relative to the list, -G lines are top parameters
set list_dir [file dirname $file_list]
set list_channel [open $file_list r]
set sources {}
set parameters {}
foreach line [split [read $list_channel] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[string match "-G*" $word]} {
    # a unit run of a build keeps only the parameters that the unit has
    set parameter [string range $word 2 end]
    set name [lindex [split $parameter =] 0]
    if {![info exists ::env(SYNTH_UNIT_PARAMETERS)] || $name in $::env(SYNTH_UNIT_PARAMETERS)} {
      lappend parameters -parameter $parameter
    }
  } else {
    lappend sources [file join $list_dir $word]
  }
}
close $list_channel

set_design_rules -same_polarity
read_rtl -top $top -define MGZ_RAM_MACROS -ignore_assertions {*}$parameters $sources
read_sdc $sdc_file

# buffer wide fan-outs here so that the timing reports below see them
set_layout_estimate -figures {pin_trees 8}

# the stages guide the equivalence check of the layout's netlist
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

puts "== results"
report_results
puts "== worst slack"
report_worst_slack -max -digits 1
puts "== critical path"
report_checks -path_delay max -format full -digits 1
puts "== estimate"
report_estimate
puts "== memories"
report_memories
puts "== cells"
report_cell_usage -flat
write_netlist -flat [file join $out_dir $top.v]
