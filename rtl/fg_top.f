fg_pkg.sv
fg_satdet_pkg.sv
fg_vloop_pkg.sv
fg_cfg_if.sv
fg_stat_if.sv
fg_lane_if.sv
fg_pwm_if.sv
fg_trunc_if.sv
fg_loop_if.sv
fg_phase_if.sv
fg_seq_if.sv
fg_regs_recip.sv
fg_regs_log.sv
fg_regs_commit.sv
fg_regs.sv
fg_sense.sv
fg_satdet_phase.sv
fg_satdet_lane.sv
fg_satdet.sv
fg_vloop_mul.sv
fg_vloop_preload.sv
fg_vloop_ff.sv
fg_vloop_lift.sv
fg_vloop_loss.sv
fg_vloop_window.sv
fg_vloop.sv
fg_phase_avg.sv
fg_phase_mean.sv
fg_phase.sv
fg_dpwm_phase.sv
fg_dpwm.sv
fg_seq.sv
fg_top.sv
