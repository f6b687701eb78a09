[tasks]
wide
narrow

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
wide: read_slang --top mgz_demap_scale_miter -GRAW_W=34 -GMAG_W=33 mgz_pkg.sv mgz_demap_scale.sv mutant.sv mgz_demap_scale_miter.sv
narrow: read_slang --top mgz_demap_scale_miter -GRAW_W=18 -GMAG_W=18 mgz_pkg.sv mgz_demap_scale.sv mutant.sv mgz_demap_scale_miter.sv
prep -top mgz_demap_scale_miter
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/demap/mgz_demap_scale.sv
@ROOT@/dv/mutants/equiv/mgz_demap_scale_miter.sv
mutant.sv
