[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top mgz_rotate_formal -G LANES=3 -G WIDTH=8 mgz_ldpc_issue_decode.sv mgz_ldpc_rotate.sv mgz_ldpc_rotate_chk.sv mgz_rotate_formal.sv
prep -top mgz_rotate_formal

[files]
../../../rtl/ldpc/mgz_ldpc_issue_decode.sv
../../../rtl/ldpc/mgz_ldpc_rotate.sv
../../../rtl/ldpc/mgz_ldpc_rotate_chk.sv
mgz_rotate_formal.sv
