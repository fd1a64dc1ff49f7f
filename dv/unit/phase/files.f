../../../rtl/fg_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_lane_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_loop_if.sv
../../../rtl/fg_seq_if.sv
../../../rtl/fg_phase_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_phase_avg.sv
../../../rtl/fg_phase_mean.sv
../../../rtl/fg_phase.sv
../../../rtl/checkers/fg_phase_checker.sv
tb_phase_env.sv
tb_phase.sv
