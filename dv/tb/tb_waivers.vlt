`verilator_config
// the bus models keep their own bookkeeping in blocking variables inside
// clocked processes, and only their port outputs use nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/tb/*"
// counters and flags start at a declared value and are then updated by the
// models, which is the intent in a testbench
lint_off -rule PROCASSINIT -file "*dv/tb/*"
// the testbench drives both resets and samples them in its monitors
lint_off -rule SYNCASYNCNET -file "*dv/tb/tb.sv"
// the package holds the whole register map, of which a test uses part
lint_off -rule UNUSEDPARAM -file "*dv/tb/tb_pkg.sv"
// task and function arguments are 32-bit integers of which a field is used
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*" -match "Bits of function variable are not used*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_axi_mem.sv" -match "Bits of signal are not used: 'id'*"
// members that Verilator declares for every covergroup, read only through
// options that the testbench does not set, and the sample arguments, which
// it also declares as members
lint_off -rule VARHIDDEN -file "*dv/tb/tb_scoreboard.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_scoreboard.sv" -match "Signal is not driven, nor used: '*'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_scoreboard.sv" -match "Function variable is not used: '*'"
