checkers/fg_dpwm_checker.sv
checkers/fg_frame_checker.sv
checkers/fg_phase_checker.sv
checkers/fg_regs_checker.sv
checkers/fg_satdet_checker.sv
checkers/fg_satdet_phase_checker.sv
checkers/fg_sense_checker.sv
checkers/fg_seq_checker.sv
checkers/fg_vloop_checker.sv
