common/mgz_fifo_chk.sv
common/mgz_ram_1r1w_chk.sv
bch/mgz_bch_chk.sv
bitdi/mgz_bitdi_chk.sv
bitdi/mgz_bitdi_merge_chk.sv
bitdi/mgz_bitdi_parity_chk.sv
bitdi/mgz_bitdi_rows_chk.sv
cellin/mgz_cellin_chk.sv
demap/mgz_demap_chk.sv
demap/mgz_demap_rotated_side_chk.sv
ldpc/mgz_ldpc_chk.sv
ldpc/mgz_ldpc_rotate_chk.sv
out/mgz_out_chk.sv
pool/mgz_pool_order_pkg.sv
pool/mgz_pool_order_chk.sv
pool/mgz_pool_chk.sv
regs/mgz_regs_chk.sv
seq/mgz_seq_chk.sv
mgz_top_chk.sv
