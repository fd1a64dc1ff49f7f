../../../rtl/fg_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_lane_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_sense.sv
../../../rtl/checkers/fg_sense_checker.sv
tb_sense_bench.sv
tb_sense.sv
