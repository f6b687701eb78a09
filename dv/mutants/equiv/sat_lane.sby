[tasks]
m07
m19

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
m07: read_slang -DMUTANT_M07 --top mgz_sat_lane_miter mgz_pkg.sv mgz_cellin_pkg.sv mgz_cellin_sat_lane.sv mutant.sv mgz_sat_lane_miter.sv
m19: read_slang -DMUTANT_M19 --top mgz_sat_lane_miter mgz_pkg.sv mgz_cellin_pkg.sv mgz_cellin_sat_lane.sv mutant.sv mgz_sat_lane_miter.sv
prep -top mgz_sat_lane_miter
async2sync
dffunmap

[files]
@ROOT@/rtl/common/mgz_pkg.sv
@ROOT@/rtl/cellin/mgz_cellin_pkg.sv
@ROOT@/rtl/cellin/mgz_cellin_sat_lane.sv
@ROOT@/dv/mutants/equiv/mgz_sat_lane_miter.sv
mutant.sv
