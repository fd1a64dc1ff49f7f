../../../rtl/fg_pkg.sv
../../../rtl/fg_cfg_if.sv
../../../rtl/fg_stat_if.sv
../../../rtl/fg_pwm_if.sv
../../../rtl/fg_trunc_if.sv
../../../rtl/fg_loop_if.sv
../../../rtl/fg_phase_if.sv
../../../rtl/fg_seq_if.sv
../../../rtl/fg_regs_recip.sv
../../../rtl/fg_regs_log.sv
../../../rtl/fg_regs_commit.sv
../../../rtl/fg_regs.sv
../../../rtl/checkers/fg_regs_checker.sv
regs_model_pkg.sv
tb_regs.sv
