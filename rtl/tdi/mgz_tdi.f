../common/mgz_pkg.sv
../common/mgz_ram_pkg.sv
mgz_tdi_pkg.sv
../common/mgz_ram_sp.sv
../common/mgz_ram_1r1w.sv
../common/mgz_fifo.sv
mgz_tdi_take.sv
mgz_tdi_blocks.sv
mgz_tdi_turn.sv
mgz_tdi_write.sv
mgz_tdi_fill.sv
mgz_tdi_fecbuf.sv
mgz_tdi_addr.sv
mgz_tdi_readout.sv
mgz_tdi.sv
