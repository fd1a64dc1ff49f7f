Forging-VRC architecture
========================

Forging-VRC regulates the NPU core rail of a camera SoC with a buck converter of one to eight interleaved phases. A voltage loop turns the sampled output error into one duty command, each phase adds its own balance trim, and a counter PWM per phase drives the high-side and low-side gate enables. Beside the loop, every phase's inductor current is sampled once every four clocks, and a slope detector watches each on-time for the knee where the inductor starts to saturate. When it sees one, it cuts that phase's high side at most six clocks after the confirming sample reached the ports. This lets the board use low-profile inductors without the large margin that a fixed peak limit needs.

The whole block runs on one clock near 450 MHz with one synchronous reset. ADC strobes, sample valids and PWM edges are clock enables in that domain, so the design needs no synchronizer, and no array is large enough to need a RAM macro. The ports, registers, number formats and fixed latencies are given in the interface specification, and this document explains how the units produce them.

Units
-----

.. code-block:: text

               APB                 Vin        error ADC
                |                   |            |
           +----v----+         +----v-----+  +---v------+
           | fg_regs |-------->| fg_satdet|  | fg_vloop |---- duty ----+
           +----+----+  cfg    +----^-----+  +---^------+              |
                |                   | lanes      | reports       +-----v-----+
   current  +---v------+            |            +---------------| fg_dpwm   |--> hs_on, ls_on
   ADCs --->| fg_sense |------------+----------------------------> +-----^-----+
            +----------+   lanes    |                            truncation |
                              +-----v----+     mask, offsets, trims         |
                              | fg_phase |----------------------------------+
                              +-----+----+
                                    | saturation fault
                              +-----v----+
                              |  fg_seq  |--> vref_code, pgood, run, kill
                              +----------+

==========  ==========================================================================================
unit        job
==========  ==========================================================================================
fg_regs     APB slave, programmed, pending and active register sets, commit, status, interrupt, fault log
fg_sense    conversion strobes, sample capture, slot check, offset and gain trim, blanking and tag
fg_satdet   one pipeline per lane of four phases: fit, baseline, decision, knee learning, peak fallback
fg_vloop    error intake, three-pole two-zero compensator, nonlinear load-step path, anti-windup
fg_phase    average currents, interleave offsets, phase add and drop, balance trims, shedding
fg_dpwm     master counter, per-phase sequencers, dither, dead times, on-time limits, truncation, kill
fg_seq      enable, pre-bias start, soft start, DVFS slew, OVP, UVP, OCP, hiccup and latch, power good
==========  ==========================================================================================

The units talk through SystemVerilog interfaces with modports (``fg_cfg_if``, ``fg_lane_if``, ``fg_pwm_if``, ``fg_trunc_if``, ``fg_loop_if``, ``fg_phase_if``, ``fg_seq_if`` and ``fg_stat_if``), and every shared width, field, state and constant table is in ``fg_pkg``. The top, ``fg_top``, has flat ports only.

Sample lanes
------------

Each current ADC converts one sample every four clocks. fg_sense strobes phase p in the slot that makes its sample come back in slot ``p mod 4``, whatever the programmed ADC latency, so the four phases of a lane always return in four different clocks. A lane therefore carries at most one sample per clock and never needs arbitration or a queue. The price is that a lane must finish everything it does for one phase within the four clocks before that phase's next sample.

Every sample carries a tag taken at its strobe: the phase's cycle id, whether the high side was on, whether it was inside the blanking time and how many strobes of that on-time came before it. Describing the strobe rather than the return matters, because with a long ADC latency a sample taken at the end of the on-time comes back well after the high side has fallen.

The trim is a multiply by the gain and a subtraction of the gain times the offset. The product of gain and offset is prepared at commit time, and the rounding constant is folded into the partial products, so the multiply stage has no adder behind it. Saturation to the lane width waits for the next stage.

Truncation path
---------------

The six-clock target is measured from the confirming sample's valid at the ports to ``hs_on`` going low, so the path is budgeted edge by edge.

====  =========  ==================================================================================
edge  unit       work
====  =========  ==================================================================================
1     fg_sense   input flops on valid and code
2     fg_sense   slot check, tag, gain multiply with the offset term and rounding folded in
3     fg_sense   saturate from the product's top bits, lane register
4     fg_satdet  compare against precomputed thresholds, persistence, truncation request flop
5     fg_dpwm    ``hs_on`` flop low
6     (spare)    one stage that synthesis may claim
====  =========  ==================================================================================

Edge 4 only has room for an add and a compare. We get there by making every decision term linear in the newest sample with integer weights. Over a window of m samples the slope fit uses ``w_k = 2k - (m - 1)``, so the weighted sum S is the slope times ``m(m^2-1)/6`` and the newest sample's weight is 3 to 7. Writing ``S = (m - 1) x + P``, where P depends only on older samples, the ratio test ``256 S >= RATIO B N_m`` becomes ``(m - 1) x >= T - P`` with everything on the right known four clocks ahead. The curvature test uses the quadratic weights of the same window in the same way. fg_satdet keeps each phase's window in four-entry register files indexed by slot and spends the four clocks between samples preparing the next thresholds.

Saturation detection
--------------------

The window grows from four samples to WINDOW inside each on-time and then slides. A sample confirms a knee when the ratio test has passed on PERSIST consecutive samples and the curvature test has passed at least once within the run or the window before it. The ratio test compares the fitted slope with the baseline, and the curvature test shows that the ramp bends upward inside the window rather than being steep from the start. We ask for curvature only once because a bend stays inside a four-sample window for at most three samples, and asking for it on every sample of a four-sample run would never confirm. The ratio threshold also carries a margin in LSB per sample that shrinks with the noise of the fit as the window grows. A four-sample fit is about three times noisier than an eight-sample one, and a ratio alone that suits the long window lets noise confirm on the first decision samples of every on-time. The two settings split the work. A long window lags a fresh knee, so RATIO is set lower for a longer WINDOW to keep detection within two samples, and SLOPE_MARGIN is set from the sense noise. The interface specification gives the rule for both.

The baseline is the slope that a healthy inductor should show. It is computed from the Vin telemetry, the reference code scaled into Vin units and a programmed 1/L per phase, so a DVFS step moves it within four clocks. A learned correction per phase follows the early slope of clean cycles, which absorbs inductor tolerance. A cycle teaches the correction only when its early window shows no bend and its early slope lies within a quarter of the present baseline. We keep the window symmetric on purpose. A one-sided test, or one that leaves out cycles by their current, keeps only the cycles whose noise happened to pull the slope down, and the baseline then sinks until noise confirms. A cycle that is saturated from its first sample has an early slope at least 1.6 times the healthy one, so it falls outside the window and cannot drag the baseline up.

Each slope confirmation also moves the phase's learned knee a step towards the confirming sample, which is what the peak limit and the pre-check use. Learning may only lower the knee to three quarters of the programmed KNEE_INIT, and a confirmation below that floor is taken for noise and ignored. An earlier design let every confirmation move the knee and stopped teaching once early samples reached it. One false confirmation then pulled the knee into the ripple, teaching was left to the cycles with low samples, and further false confirmations followed. Bounding the knee and taking it out of teaching breaks that loop.

At short on-times there are not enough useful samples to fit a slope. At each start fg_satdet counts how many samples can still cut the pulse, and below ``3 + PERSIST`` it switches the cycle to peak mode, where every post-blanking sample is compared with the learned knee current. At 4 MHz and 12 V in the on-time can be shorter than the truncation latency itself, so peak mode also predicts the peak from the last off-time sample and the expected rise, and cancels the pulse before it starts.

PWM
---

fg_dpwm runs one master counter and one sequencer per phase. A phase starts when the master counter meets its interleave offset. At the start it latches every setting it uses for the cycle, drops the low side, waits DT_LH, raises the high side for the on-time, drops it, waits DT_HL and raises the low side until the next start. The on-time is the duty command plus the phase's trim, multiplied by the latched period during the DT_LH wait. Its four fractional bits feed a first-order sigma-delta accumulator, so the average on-time over 16 cycles matches the command exactly.

A truncation request carries the cycle id of its sample, and fg_dpwm acts on it only if the id is the current one. The on-time bound leaves room for both dead times and the minimum off time, so in steady state no start can come early. After a period or offset change a start may still arrive too soon, and it is then deferred rather than cutting a dead time.

Voltage loop
------------

fg_vloop accepts one error sample every 16 clocks and runs a fixed-point IIR in units of duty, so a commit that changes the switching frequency does not disturb the output voltage. One pipelined multiplier works on a fixed schedule. The history terms are summed during the 16 clocks before a sample arrives, so only the newest error's product and the nonlinear term follow the valid. The history holds the delivered duty, the clamped output minus the mean shortfall of truncated pulses, and each shortfall is used once. We lower all three history values by it rather than only the newest, because with a type III set the two faster poles would otherwise multiply the drop by about five. Truncation therefore never winds up the integrator, and one cut pulse moves the command by its own shortfall only.

Phase management and sequencing
-------------------------------

fg_phase averages each phase's current over whole switching cycles, adds and drops phases with load, trims each phase's duty toward the mean and sheds a phase that keeps truncating. A per-sample average would have picked up each phase's position on its ripple at the frame evaluation, which at 300 kHz biased the balance by more than the 5% it has to reach. Mask and offsets change only at a master wrap, and while a commit is in flight they wait for its activation, so a new period and its offsets always arrive together.

fg_seq ramps the reference from zero at enable. It keeps the gates off while the reference is still below a precharged output, so re-enabling a charged rail does not trip OVP. Soft start then begins from a preload: fg_vloop divides the reference by the Vin code and writes that duty into its history, and no phase starts until the loop has its first command. A precharged output is therefore neither discharged through the low sides by skipped pulses nor pushed up. We tried holding the low sides off during soft start instead, but the change from discontinuous to continuous conduction at the start of run overshot into OVP. It then soft-starts, follows DVFS targets at a programmed slew, and handles OVP, UVP, OCP and the saturation fault with a kill, a log entry and either a hiccup restart or a latch.

Register commit
---------------

Software writes a programmed set and commits it. The commit copies the programmed set into a pending copy, spends 32 clocks preparing the values that depend on it (the period reciprocal by an iterative divider, the sense offset terms, the interleave offsets) and activates it at the next master wrap. Every phase then picks up the new settings at its own next start, so no setting changes inside a switching cycle.
