[tasks]
prove

[options]
timeout 600
prove: mode prove
prove: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang fg_pkg.sv fg_cfg_if.sv fg_loop_if.sv fg_phase_if.sv fg_trunc_if.sv fg_seq_if.sv fg_pwm_if.sv fg_stat_if.sv fg_regs_recip.sv fg_regs_log.sv fg_regs_commit.sv fg_regs.sv fg_dpwm_phase.sv fg_dpwm.sv fg_dpwm_props.sv fg_regs_props.sv fg_shadow_formal.sv --top fg_shadow_formal
prep -top fg_shadow_formal

[files]
../rtl/fg_pkg.sv
../rtl/fg_cfg_if.sv
../rtl/fg_loop_if.sv
../rtl/fg_phase_if.sv
../rtl/fg_trunc_if.sv
../rtl/fg_seq_if.sv
../rtl/fg_pwm_if.sv
../rtl/fg_stat_if.sv
../rtl/fg_regs_recip.sv
../rtl/fg_regs_log.sv
../rtl/fg_regs_commit.sv
../rtl/fg_regs.sv
../rtl/fg_dpwm_phase.sv
../rtl/fg_dpwm.sv
fg_dpwm_props.sv
fg_regs_props.sv
fg_shadow_formal.sv
