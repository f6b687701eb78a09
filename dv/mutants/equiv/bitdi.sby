[tasks]
bitdi

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top mgz_bitdi --top mgz_bitdi_mutant --blackboxed-module mgz_bitdi_plan --blackboxed-module mgz_bitdi_natural --blackboxed-module mgz_bitdi_colrow --blackboxed-module mgz_bitdi_parity --blackboxed-module mgz_bitdi_queue mgz_pkg.sv mgz_ram_pkg.sv mgz_bitdi_pkg.sv mgz_ram_1r1w.sv mgz_fifo.sv mgz_bitdi_plan.sv mgz_bitdi_queue.sv mgz_bitdi_rows.sv mgz_bitdi_parity.sv mgz_bitdi_colrow.sv mgz_bitdi_geometry.sv mgz_bitdi_merge.sv mgz_bitdi_natural.sv original.sv mutant.sv
proc
dffunmap
select -assert-none t:$adff t:$aldff t:$adffe t:$aldffe t:$dffsr t:$dffsre
# the five blocks below the bit deinterleaver's own logic are cut, their
# outputs becoming shared inputs and their inputs compared outputs; then
# every register of both copies becomes a shared input and its next value a
# compared output, so the proof covers one cycle from any common state
expose -evert
expose -evert-dff
opt_clean
select -assert-none t:$dff t:$ff
miter -equiv -flatten -make_assert mgz_bitdi mgz_bitdi_mutant miter
hierarchy -top miter
opt

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/common/mgz_ram_pkg.sv
@ROOT@/rtl/bitdi/mgz_bitdi_pkg.sv
@ROOT@/rtl/common/mgz_ram_1r1w.sv
@ROOT@/rtl/common/mgz_fifo.sv
@ROOT@/rtl/bitdi/mgz_bitdi_plan.sv
@ROOT@/rtl/bitdi/mgz_bitdi_queue.sv
@ROOT@/rtl/bitdi/mgz_bitdi_rows.sv
@ROOT@/rtl/bitdi/mgz_bitdi_parity.sv
@ROOT@/rtl/bitdi/mgz_bitdi_colrow.sv
@ROOT@/rtl/bitdi/mgz_bitdi_geometry.sv
@ROOT@/rtl/bitdi/mgz_bitdi_merge.sv
@ROOT@/rtl/bitdi/mgz_bitdi_natural.sv
original.sv
mutant.sv
