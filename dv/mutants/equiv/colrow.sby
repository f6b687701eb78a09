[tasks]
colrow

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top mgz_bitdi_colrow --top mgz_bitdi_colrow_mutant mgz_pkg.sv mgz_bitdi_pkg.sv mgz_bitdi_colrow_cut.sv original.sv mutant.sv
proc
dffunmap
select -assert-none t:$adff t:$aldff t:$adffe t:$aldffe t:$dffsr t:$dffsre
# the cut blocks leave both copies, their outputs becoming shared inputs and
# their inputs compared outputs; then every register of both copies becomes a
# shared input and its next value a compared output, so the proof covers one
# cycle from any common state
expose -evert
expose -evert-dff
opt_clean
select -assert-none t:$dff t:$ff
miter -equiv -flatten -make_assert mgz_bitdi_colrow mgz_bitdi_colrow_mutant miter
hierarchy -top miter
# the shared inputs make both copies' logic identical apart from the mutated
# line, and merging it leaves the solver only that line's cone
opt

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/bitdi/mgz_bitdi_pkg.sv
@ROOT@/dv/mutants/equiv/mgz_bitdi_colrow_cut.sv
original.sv
mutant.sv
