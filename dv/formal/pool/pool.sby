[tasks]
answer
grant bounded any_order
decode bounded
bch bounded
out bounded
reach
invariants
grant_step step any_order
order_step step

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
invariants: mode bmc
invariants: depth 8
step: mode prove
step: depth 1
~invariants: timeout 1800
invariants: timeout 900

[engines]
answer: smtbmc yices
bounded: abc bmc3
reach: smtbmc yices
invariants: abc bmc3
step: smtbmc bitwuzla

[script]
any_order: read_slang -DFORMAL -DPOOL_ANY_END_ORDER --top mgz_pool_formal mgz_pkg.sv mgz_pool_store_stub.sv mgz_pool_alloc.sv mgz_pool.sv mgz_pool_order_pkg.sv mgz_pool_order_chk.sv mgz_pool_formal.sv
~any_order: read_slang -DFORMAL --top mgz_pool_formal mgz_pkg.sv mgz_pool_store_stub.sv mgz_pool_alloc.sv mgz_pool.sv mgz_pool_order_pkg.sv mgz_pool_order_chk.sv mgz_pool_formal.sv
prep -top mgz_pool_formal
# each proof keeps its own assertions, so the solver sees a smaller cone; the
# helper invariants serve the induction steps and are checked on their own
answer: delete */u_chk.a_grant_free */u_chk.a_grant_shape */u_chk.a_decode_* */u_chk.a_bch_* */u_chk.a_out_* */i_* */*.i_*
grant: delete */u_chk.a_decode_* */u_chk.a_bch_* */u_chk.a_out_* */i_* */*.i_*
decode: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_bch_* */u_chk.a_out_* */i_* */*.i_*
bch: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_decode_* */u_chk.a_out_* */i_* */*.i_*
out: delete */u_chk.a_alloc_* */u_chk.a_grant_* */u_chk.a_decode_* */u_chk.a_bch_* */i_* */*.i_*
reach: delete */i_* */*.i_*
grant_step: delete */u_chk.a_decode_* */u_chk.a_bch_* */u_chk.a_out_*

[files]
../../../rtl/common/mgz_pkg.sv
../../../rtl/pool/mgz_pool_alloc.sv
../../../rtl/pool/mgz_pool.sv
../../../rtl/pool/mgz_pool_order_pkg.sv
../../../rtl/pool/mgz_pool_order_chk.sv
mgz_pool_store_stub.sv
mgz_pool_formal.sv
