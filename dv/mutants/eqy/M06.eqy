# M06 keeps report_wait up while stage2 is high instead of dropping it. The argument runs
# through the sequencer state and the start pipeline, so those stay inside the partition,
# and start is compared one clock late so that it is no cut point.
[gold]
read_slang @RTL@/fg_pkg.sv @RTL@/fg_dpwm_phase.sv @EQY@/fg_dpwm_phase_flat.sv --top fg_dpwm_phase_flat
prep -flatten -top fg_dpwm_phase_flat
rename -hide w:phase_start w:u_phase.start

[gate]
read_slang @RTL@/fg_pkg.sv @MUTANT@ @EQY@/fg_dpwm_phase_flat.sv --top fg_dpwm_phase_flat
prep -flatten -top fg_dpwm_phase_flat
rename -hide w:phase_start w:u_phase.start

[match fg_dpwm_phase_flat]
gold-nomatch u_phase.state
gate-nomatch u_phase.state
gold-nomatch u_phase.state_next
gate-nomatch u_phase.state_next
gold-nomatch u_phase.ready
gate-nomatch u_phase.ready
gold-nomatch u_phase.park
gate-nomatch u_phase.park
gold-nomatch u_phase.pulse_open
gate-nomatch u_phase.pulse_open
gold-nomatch u_phase.end_pulse
gate-nomatch u_phase.end_pulse
gold-nomatch u_phase.stage1
gate-nomatch u_phase.stage1
gold-nomatch u_phase.stage2
gate-nomatch u_phase.stage2
gold-nomatch u_phase.report_wait
gate-nomatch u_phase.report_wait
gold-nomatch u_phase.report_now
gate-nomatch u_phase.report_now

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
