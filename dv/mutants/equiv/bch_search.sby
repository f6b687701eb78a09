[tasks]
large search
small search
fail_read

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
large: read_slang --top mgz_bch_search_miter -GCHIEN_PAR=90 mgz_pkg.sv mgz_ram_pkg.sv mgz_bch_gf_pkg.sv mgz_bch_search_cut.sv mgz_bch_search.sv mutant.sv mgz_bch_search_miter.sv
small: read_slang --top mgz_bch_search_miter -GCHIEN_PAR=30 mgz_pkg.sv mgz_ram_pkg.sv mgz_bch_gf_pkg.sv mgz_bch_search_cut.sv mgz_bch_search.sv mutant.sv mgz_bch_search_miter.sv
# mgz_bch reads the search's fail flag only with its done pulse, as the
# search miter assumes
fail_read: read_slang -DFAIL_WITH_DONE --top mgz_bch_miter -GLANES=360 -GCHIEN_PAR=90 -GSLOTS=6 mgz_pkg.sv mgz_ram_pkg.sv mgz_bch_gf_pkg.sv mgz_bch_cut.sv mgz_bch.sv mgz_bch_miter.sv
fail_read: hierarchy -top mgz_bch_miter
search: hierarchy -top mgz_bch_search_miter
# the cut blocks have no drivers: their outputs become free signals here,
# before any optimization can pick a value for them
setundef -undriven -anyseq
search: prep -top mgz_bch_search_miter
fail_read: prep -top mgz_bch_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/common/mgz_ram_pkg.sv
@ROOT@/rtl/bch/mgz_bch_gf_pkg.sv
@ROOT@/rtl/bch/mgz_bch_search.sv
@ROOT@/rtl/bch/mgz_bch.sv
@ROOT@/dv/mutants/equiv/mgz_bch_cut.sv
@ROOT@/dv/mutants/equiv/mgz_bch_miter.sv
@ROOT@/dv/mutants/equiv/mgz_bch_search_cut.sv
@ROOT@/dv/mutants/equiv/mgz_bch_search_miter.sv
mutant.sv
