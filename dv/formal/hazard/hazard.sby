[tasks]
large check lanes360
small check lanes90
large_reach reach lanes360
small_reach reach lanes90

[options]
check: mode bmc
reach: mode cover
lanes360: depth 15
lanes90: depth 18
timeout 900

[engines]
check: abc bmc3
reach: smtbmc yices

[script]
lanes360: read_slang --top mgz_seq_formal -G LANES=360 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
lanes90: read_slang --top mgz_seq_formal -G LANES=90 mgz_pkg.sv mgz_seq_fetch.sv mgz_seq_hazard.sv mgz_seq_report.sv mgz_seq_scan.sv mgz_seq.sv mgz_seq_formal.sv
prep -top mgz_seq_formal

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/seq/mgz_seq_fetch.sv
../../../rtl/seq/mgz_seq_hazard.sv
../../../rtl/seq/mgz_seq_report.sv
../../../rtl/seq/mgz_seq_scan.sv
../../../rtl/seq/mgz_seq.sv
mgz_seq_formal.sv
