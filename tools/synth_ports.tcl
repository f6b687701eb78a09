# worst ideal-clock path of each port class of a unit's netlist, against
# the port delays of the constraints
# words: top netlist sdc threads liberty_files..
lassign $argv top netlist sdc_file threads
set liberty_files [lrange $argv 4 end]

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc_file

set inputs [delete_from_list [all_inputs] [get_ports -quiet {clk sat_clk}]]
set outputs [all_outputs]
set data_pins [all_registers -data_pins]
set clock_pins [all_registers -clock_pins]

puts "== input to register"
report_checks -from $inputs -to $data_pins -group_path_count 1 -format end -digits 1
puts "== register to output"
report_checks -from $clock_pins -to $outputs -group_path_count 1 -format end -digits 1
puts "== input to output"
report_checks -from $inputs -to $outputs -group_path_count 1 -format end -digits 1
puts "== register to register"
report_checks -from $clock_pins -to $data_pins -group_path_count 1 -format end -digits 1
