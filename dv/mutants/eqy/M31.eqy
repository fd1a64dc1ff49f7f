# M31 moves the out_of_range capture from the first preload step to every later one. The
# capture only equals the design's once the operands and the step counter are inside the
# partition, so they are kept unmatched, and the induction depth covers a full wrap of the
# five-bit step counter. The divider's input wires are unmatched too, because they show the
# step counter while the loop is idle, where induction would compare two unsynchronized copies.
[gold]
read_slang @RTL@/fg_pkg.sv @RTL@/fg_vloop_pkg.sv @RTL@/fg_cfg_if.sv @RTL@/fg_stat_if.sv @RTL@/fg_pwm_if.sv @RTL@/fg_loop_if.sv @RTL@/fg_phase_if.sv @RTL@/fg_seq_if.sv @RTL@/fg_vloop_mul.sv @RTL@/fg_vloop_ff.sv @RTL@/fg_vloop_preload.sv @RTL@/fg_vloop.sv @EQY@/fg_vloop_flat.sv --top fg_vloop_flat
prep -flatten -top fg_vloop_flat
memory_map
opt_clean

[gate]
read_slang @RTL@/fg_pkg.sv @RTL@/fg_vloop_pkg.sv @RTL@/fg_cfg_if.sv @RTL@/fg_stat_if.sv @RTL@/fg_pwm_if.sv @RTL@/fg_loop_if.sv @RTL@/fg_phase_if.sv @RTL@/fg_seq_if.sv @RTL@/fg_vloop_mul.sv @RTL@/fg_vloop_ff.sv @MUTANT@ @RTL@/fg_vloop.sv @EQY@/fg_vloop_flat.sv --top fg_vloop_flat
prep -flatten -top fg_vloop_flat
memory_map
opt_clean

[match fg_vloop_flat]
gold-nomatch u_vloop.u_preload.out_of_range
gate-nomatch u_vloop.u_preload.out_of_range
gold-nomatch u_vloop.u_preload.ref_product
gate-nomatch u_vloop.u_preload.ref_product
gold-nomatch u_vloop.u_preload.divisor
gate-nomatch u_vloop.u_preload.divisor
gold-nomatch u_vloop.u_preload.reference
gate-nomatch u_vloop.u_preload.reference
gold-nomatch u_vloop.u_preload.dividend
gate-nomatch u_vloop.u_preload.dividend
gold-nomatch u_vloop.u_preload.trial
gate-nomatch u_vloop.u_preload.trial
gold-nomatch u_vloop.u_preload.quotient_bit
gate-nomatch u_vloop.u_preload.quotient_bit
gold-nomatch u_vloop.pre_step
gate-nomatch u_vloop.pre_step
gold-nomatch u_vloop.u_preload.pre_step
gate-nomatch u_vloop.u_preload.pre_step
gold-nomatch u_vloop.preloading
gate-nomatch u_vloop.preloading
gold-nomatch u_vloop.u_preload.preloading
gate-nomatch u_vloop.u_preload.preloading

[strategy sat]
use sat
depth 5

[strategy induction]
use sby
depth 40
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
