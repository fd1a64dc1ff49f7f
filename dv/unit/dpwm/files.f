../../../rtl/fg_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_loop_if.sv
../../../rtl/fg_phase_if.sv
../../../rtl/fg_trunc_if.sv
../../../rtl/fg_seq_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_dpwm_phase.sv
../../../rtl/fg_dpwm.sv
../../../rtl/checkers/fg_dpwm_checker.sv
dpwm_ref_pkg.sv
tb_dpwm.sv
