[tasks]
prove
cover

[options]
prove: timeout 600
prove: mode prove
prove: depth 8
# The first wrap after reset ends the reset period of 450 clocks. The covers hold once
# reached, so the task looks for them only in its last steps.
cover: mode cover
cover: depth 470
cover: skip 465
# Traces are simulated from their witness, which is far quicker at this depth than
# reading every signal back from the solver
cover: vcd_sim on
cover: timeout 1800

[engines]
prove: smtbmc bitwuzla
cover: smtbmc --nopresat yices

[script]
# The PWM covers have a task of their own in fg_dpwm.sby
prove: read_slang fg_pkg.sv fg_cfg_if.sv fg_loop_if.sv fg_phase_if.sv fg_trunc_if.sv fg_seq_if.sv fg_pwm_if.sv fg_stat_if.sv fg_regs_recip.sv fg_regs_log.sv fg_regs_commit.sv fg_regs.sv fg_dpwm_phase.sv fg_dpwm.sv fg_dpwm_props.sv fg_regs_props.sv fg_shadow_formal.sv --top fg_shadow_formal
cover: read_slang -D FG_COVER fg_pkg.sv fg_cfg_if.sv fg_loop_if.sv fg_phase_if.sv fg_trunc_if.sv fg_seq_if.sv fg_pwm_if.sv fg_stat_if.sv fg_regs_recip.sv fg_regs_log.sv fg_regs_commit.sv fg_regs.sv fg_dpwm_phase.sv fg_dpwm.sv fg_regs_props.sv fg_shadow_formal.sv --top fg_shadow_formal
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
