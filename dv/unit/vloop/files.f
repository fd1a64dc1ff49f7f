../../../rtl/fg_pkg.sv
../../../rtl/fg_vloop_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_phase_if.sv
../../../rtl/fg_seq_if.sv
../../../rtl/fg_loop_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_vloop_mul.sv
../../../rtl/fg_vloop_preload.sv
../../../rtl/fg_vloop_ff.sv
../../../rtl/fg_vloop_lift.sv
../../../rtl/fg_vloop_loss.sv
../../../rtl/fg_vloop_window.sv
../../../rtl/fg_vloop.sv
../../../rtl/checkers/fg_vloop_checker.sv
vloop_ref_pkg.sv
tb_vloop.sv
