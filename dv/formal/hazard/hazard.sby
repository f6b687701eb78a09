[tasks]
large check bounded360
small check bounded90
large_reach reach bounded360
small_reach reach bounded90
large_induct induct induct360
small_induct induct induct90

[options]
check: mode bmc
reach: mode cover
induct: mode prove
bounded360: depth 15
bounded90: depth 18
induct: depth 10
timeout 900

[engines]
check: abc bmc3
reach: smtbmc yices
induct: smtbmc yices

[script]
bounded360: read_slang --top mgz_seq_formal -G LANES=360 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
bounded90: read_slang --top mgz_seq_formal -G LANES=90 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
induct360: read_slang --top mgz_seq_formal -G LANES=360 -G ITERATION_HELPERS=1 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
induct90: read_slang --top mgz_seq_formal -G LANES=90 -G ITERATION_HELPERS=1 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
prep -top mgz_seq_formal

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/seq/mgz_seq_fetch.sv
../../../rtl/seq/mgz_seq_hazard.sv
../../../rtl/seq/mgz_seq_report.sv
../../../rtl/seq/mgz_seq_scan.sv
../../../rtl/seq/mgz_seq.sv
mgz_seq_formal.sv
