[tasks]
fill

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top mgz_tdi_fill_miter mgz_pkg.sv mgz_tdi_pkg.sv mgz_tdi_fill.sv mutant.sv mgz_tdi_fill_miter.sv
prep -top mgz_tdi_fill_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/tdi/mgz_tdi_pkg.sv
@ROOT@/rtl/tdi/mgz_tdi_fill.sv
@ROOT@/dv/mutants/equiv/mgz_tdi_fill_miter.sv
mutant.sv
