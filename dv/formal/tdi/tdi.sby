[tasks]
order bounded
reach

[options]
order: mode bmc
order: depth 24
reach: mode cover
reach: depth 24
timeout 1800

[engines]
order: abc bmc3
reach: smtbmc yices

[script]
read_slang -DFORMAL --top mgz_tdi_formal -G STREAMS=2 -G NFEC_MAX=4 mgz_pkg.sv mgz_tdi_pkg.sv mgz_tdi_blocks.sv mgz_tdi_order_chk.sv mgz_tdi_formal.sv
prep -top mgz_tdi_formal

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/tdi/mgz_tdi_pkg.sv
../../../rtl/tdi/mgz_tdi_blocks.sv
../../../rtl/tdi/mgz_tdi_order_chk.sv
mgz_tdi_formal.sv
