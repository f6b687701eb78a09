common/mgz_pkg.sv
common/mgz_ram_pkg.sv
bitdi/mgz_bitdi_pkg.sv
demap/mgz_demap_pkg.sv
bch/mgz_bch_gf_pkg.sv
cellin/mgz_cellin_pkg.sv
regs/mgz_regs_pkg.sv
bch/mgz_bch.sv
bch/mgz_bch_bm.sv
bch/mgz_bch_chien.sv
bch/mgz_bch_correct.sv
bch/mgz_bch_search.sv
bch/mgz_bch_syndrome.sv
bitdi/mgz_bitdi.sv
bitdi/mgz_bitdi_colrow.sv
bitdi/mgz_bitdi_geometry.sv
bitdi/mgz_bitdi_merge.sv
bitdi/mgz_bitdi_natural.sv
bitdi/mgz_bitdi_parity.sv
bitdi/mgz_bitdi_plan.sv
bitdi/mgz_bitdi_queue.sv
bitdi/mgz_bitdi_rows.sv
cellin/mgz_cellin.sv
cellin/mgz_cellin_admit.sv
cellin/mgz_cellin_buffer.sv
cellin/mgz_cellin_loss.sv
cellin/mgz_cellin_lane_out.sv
cellin/mgz_cellin_mem_cells.sv
cellin/mgz_cellin_mem_ring.sv
cellin/mgz_cellin_sat_fifo.sv
cellin/mgz_cellin_sat_lane.sv
common/mgz_afifo.sv
common/mgz_fifo.sv
common/mgz_ram_1r1w.sv
common/mgz_ram_sp.sv
common/mgz_rst_sync.sv
common/mgz_sync.sv
demap/mgz_demap.sv
demap/mgz_demap_minima.sv
demap/mgz_demap_rotated.sv
demap/mgz_demap_rotated_side.sv
demap/mgz_demap_scale.sv
ldpc/mgz_ldpc.sv
ldpc/mgz_ldpc_correct.sv
ldpc/mgz_ldpc_cnu.sv
ldpc/mgz_ldpc_commit.sv
ldpc/mgz_ldpc_min_gen.sv
ldpc/mgz_ldpc_issue_decode.sv
ldpc/mgz_ldpc_rotate.sv
out/mgz_out.sv
out/mgz_out_pack.sv
pool/mgz_pool.sv
pool/mgz_pool_alloc.sv
pool/mgz_pool_hd.sv
pool/mgz_pool_llr.sv
regs/mgz_regs.sv
regs/mgz_regs_axil.sv
regs/mgz_regs_bank.sv
regs/mgz_regs_mem.sv
regs/mgz_regs_stream.sv
seq/mgz_seq.sv
seq/mgz_seq_fetch.sv
seq/mgz_seq_hazard.sv
seq/mgz_seq_report.sv
seq/mgz_seq_scan.sv
mgz_top.sv
-GLANES=90
-GSTREAMS=2
-GSLOTS=3
-GCHIEN_PAR=30
