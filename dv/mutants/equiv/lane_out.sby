[tasks]
mem
sat

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
mem: read_slang --top mgz_lane_out_miter -GSAT=0 mgz_pkg.sv mgz_cellin_pkg.sv mgz_cellin_lane_out.sv mutant.sv mgz_lane_out_miter.sv
sat: read_slang --top mgz_lane_out_miter -GSAT=1 mgz_pkg.sv mgz_cellin_pkg.sv mgz_cellin_lane_out.sv mutant.sv mgz_lane_out_miter.sv
prep -top mgz_lane_out_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/cellin/mgz_cellin_pkg.sv
@ROOT@/rtl/cellin/mgz_cellin_lane_out.sv
@ROOT@/dv/mutants/equiv/mgz_lane_out_miter.sv
mutant.sv
