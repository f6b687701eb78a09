[tasks]
first
second

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
first: read_slang --top mgz_bitdi_rows_miter -GWAYS=12 mgz_pkg.sv mgz_ram_pkg.sv mgz_bitdi_pkg.sv mgz_ram_cut.sv mgz_bitdi_rows.sv mutant.sv mgz_bitdi_rows_miter.sv
second: read_slang --top mgz_bitdi_rows_miter -GWAYS=1 mgz_pkg.sv mgz_ram_pkg.sv mgz_bitdi_pkg.sv mgz_ram_cut.sv mgz_bitdi_rows.sv mutant.sv mgz_bitdi_rows_miter.sv
hierarchy -top mgz_bitdi_rows_miter
# the cut RAMs have no drivers: their read data become free signals here,
# before any optimization can pick a value for them
setundef -undriven -anyseq
prep -top mgz_bitdi_rows_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/common/mgz_ram_pkg.sv
@ROOT@/rtl/bitdi/mgz_bitdi_pkg.sv
@ROOT@/rtl/bitdi/mgz_bitdi_rows.sv
@ROOT@/dv/mutants/equiv/mgz_ram_cut.sv
@ROOT@/dv/mutants/equiv/mgz_bitdi_rows_miter.sv
mutant.sv
