../../../rtl/fg_pkg.sv
../../../rtl/fg_satdet_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_lane_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_trunc_if.sv
../../../rtl/fg_seq_if.sv
../../../rtl/fg_satdet_phase.sv
../../../rtl/fg_satdet_lane.sv
../../../rtl/fg_satdet.sv
../../../rtl/checkers/fg_satdet_checker.sv
../../../rtl/checkers/fg_satdet_phase_checker.sv
tb_satdet_env.sv
tb_satdet.sv
