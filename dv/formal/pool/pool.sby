[tasks]
answer
grant bounded
decode bounded
bch bounded
out bounded
reach

[options]
answer: mode prove
answer: depth 3
grant: mode bmc
grant: depth 14
decode: mode bmc
decode: depth 10
bch: mode bmc
bch: depth 11
out: mode bmc
out: depth 12
reach: mode cover
reach: depth 14
timeout 1800

[engines]
answer: smtbmc yices
bounded: abc bmc3
reach: smtbmc yices

[script]
grant: read_slang -DFORMAL -DPOOL_ANY_END_ORDER --top mgz_pool_formal mgz_pkg.sv mgz_pool_store_stub.sv mgz_pool_alloc.sv mgz_pool.sv mgz_pool_order_pkg.sv mgz_pool_order_chk.sv mgz_pool_formal.sv
~grant: read_slang -DFORMAL --top mgz_pool_formal mgz_pkg.sv mgz_pool_store_stub.sv mgz_pool_alloc.sv mgz_pool.sv mgz_pool_order_pkg.sv mgz_pool_order_chk.sv mgz_pool_formal.sv
prep -top mgz_pool_formal
# each proof keeps its own assertions, so the solver sees a smaller cone
answer: delete */u_chk.a_grant_free */u_chk.a_grant_shape */u_chk.a_decode_* */u_chk.a_bch_* */u_chk.a_out_*
grant: delete */u_chk.a_decode_* */u_chk.a_bch_* */u_chk.a_out_*
decode: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_bch_* */u_chk.a_out_*
bch: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_decode_* */u_chk.a_out_*
out: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_decode_* */u_chk.a_bch_*

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/pool/mgz_pool_alloc.sv
../../../rtl/pool/mgz_pool.sv
../../../rtl/pool/mgz_pool_order_pkg.sv
../../../rtl/pool/mgz_pool_order_chk.sv
mgz_pool_store_stub.sv
mgz_pool_formal.sv
