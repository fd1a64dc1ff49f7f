[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang fg_pkg.sv fg_cfg_if.sv fg_loop_if.sv fg_phase_if.sv fg_trunc_if.sv fg_seq_if.sv fg_pwm_if.sv fg_stat_if.sv fg_dpwm_phase.sv fg_dpwm.sv fg_dpwm_props.sv fg_dpwm_formal.sv --top fg_dpwm_formal
prep -top fg_dpwm_formal

[files]
../rtl/fg_pkg.sv
../rtl/fg_cfg_if.sv
../rtl/fg_loop_if.sv
../rtl/fg_phase_if.sv
../rtl/fg_trunc_if.sv
../rtl/fg_seq_if.sv
../rtl/fg_pwm_if.sv
../rtl/fg_stat_if.sv
../rtl/fg_dpwm_phase.sv
../rtl/fg_dpwm.sv
fg_dpwm_props.sv
fg_dpwm_formal.sv
