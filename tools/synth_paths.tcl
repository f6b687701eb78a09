# worst ideal-clock paths into and out of some units of a whole-build netlist
# words: top netlist sdc threads units liberty_files..
lassign $argv top netlist sdc_file threads units
set liberty_files [lrange $argv 5 end]

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc_file

foreach unit $units {
  puts "== into $unit"
  report_checks -path_delay max -to [get_pins $unit.*/D] -path_count 1 -digits 1
  puts "== out of $unit"
  report_checks -path_delay max -from [get_pins $unit.*/CLK] -path_count 1 -digits 1
}
