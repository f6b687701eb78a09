[tasks]
order general
deep single
reach general

[options]
order: mode bmc
order: depth 18
deep: mode bmc
deep: depth 26
reach: mode cover
reach: depth 26
timeout 3000

[engines]
smtbmc bitwuzla

[script]
general: read_slang -DFORMAL --top mgz_tdi_formal -G STREAMS=2 -G NFEC_MAX=4 mgz_pkg.sv mgz_tdi_pkg.sv mgz_tdi_blocks.sv mgz_tdi_order_chk.sv mgz_tdi_formal.sv
single: read_slang -DFORMAL --top mgz_tdi_formal -G STREAMS=2 -G NFEC_MAX=4 -G ONE_STREAM=1 mgz_pkg.sv mgz_tdi_pkg.sv mgz_tdi_blocks.sv mgz_tdi_order_chk.sv mgz_tdi_formal.sv
prep -top mgz_tdi_formal

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/tdi/mgz_tdi_pkg.sv
../../../rtl/tdi/mgz_tdi_blocks.sv
../../../rtl/tdi/mgz_tdi_order_chk.sv
mgz_tdi_formal.sv
