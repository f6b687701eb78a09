[tasks]
large
small

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
large: read_slang --top mgz_bch_miter -GLANES=360 -GCHIEN_PAR=90 -GSLOTS=6 mgz_pkg.sv mgz_ram_pkg.sv mgz_bch_gf_pkg.sv mgz_bch_cut.sv mgz_bch.sv mutant.sv mgz_bch_miter.sv
small: read_slang --top mgz_bch_miter -GLANES=90 -GCHIEN_PAR=30 -GSLOTS=3 mgz_pkg.sv mgz_ram_pkg.sv mgz_bch_gf_pkg.sv mgz_bch_cut.sv mgz_bch.sv mutant.sv mgz_bch_miter.sv
hierarchy -top mgz_bch_miter
# the cut blocks have no drivers: their outputs become free signals here,
# before any optimization can pick a value for them
setundef -undriven -anyseq
prep -top mgz_bch_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/common/mgz_ram_pkg.sv
@ROOT@/rtl/bch/mgz_bch_gf_pkg.sv
@ROOT@/rtl/bch/mgz_bch.sv
@ROOT@/dv/mutants/equiv/mgz_bch_cut.sv
@ROOT@/dv/mutants/equiv/mgz_bch_miter.sv
mutant.sv
