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

Every sample carries a tag taken at its strobe: the phase's cycle id, whether the high side was on, whether it was inside the blanking time and how many strobes of that on-time came before it. Describing the strobe rather than the return matters, because with a long ADC latency a sample taken at the end of the on-time comes back well after the high side has fallen. An on-time sample that reads code zero is marked as blanked when it reaches the multiply stage, because the converter's floor cuts the ramp off there and a fit across the floor would see a knee. A lightly loaded phase at 300 kHz starts its ramp several amps under the floor, and such false cuts would come in every cycle and hold the phase's current negative, where every ramp starts under the floor again.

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

The window grows from four samples to WINDOW inside each on-time and then slides. A sample confirms a knee when the ratio test has passed on PERSIST consecutive samples and the curvature test has passed at least once within the run or the window before it. The ratio test compares the fitted slope with the baseline, and the curvature test shows that the ramp bends upward inside the window rather than being steep from the start. We ask for curvature only once because a bend stays inside a four-sample window for at most three samples, and asking for it on every sample of a four-sample run would never confirm. The ratio threshold also carries a margin in LSB per sample that shrinks with the noise of the fit as the window grows. A four-sample fit is about three times noisier than an eight-sample one, and a ratio alone that suits the long window lets noise confirm on the first decision samples of every on-time. The two settings split the work. A long window lags a fresh knee, so RATIO is set lower for a longer WINDOW to keep detection within two samples, and SLOPE_MARGIN is set from the sense noise. The interface specification gives the rule for both. At a coarse sense scale RATIO lifts the threshold too little above the noise, and a long fit then lags the knee by more than the margin can allow for. FIT caps the fit at the newest samples (four on such a board) while the window still slides over WINDOW samples, so the curvature rule and the readouts keep their meaning. The cap is looked up from the cycle's record in the first stage after the lane and only changes which constants the precompute uses, so the decision stays an add and a compare at edge 4.

The baseline is the slope that a healthy inductor should show. It is computed from the Vin telemetry, the reference code scaled into Vin units and a programmed 1/L per phase, so a DVFS step moves it within four clocks, or six while the rail is out of its window under the error rule. With ERR_SCALE set, a rail that has sagged out of its window is taken at the Vout of its error sample instead, the same Vout that the pre-check uses below, so one headroom and one product per phase serve both. At the top of the error code the pre-check takes Vout as zero, and the expected slope instead takes the fall's product, formed at the sample's own Vout, off the rise's, so it can only err low, and such a cycle teaches nothing. At 5 V in a sag of 100 mV makes the ramp about 2.6 % steeper than the reference says, and the ratio test would count that towards a knee while the correction catches up. A learned correction per phase follows the early slope of clean cycles, which absorbs inductor tolerance. The correction keeps seven bits below the baseline's, so that it can average over many cycles. At a coarse sense scale the teaching window spans only about one standard deviation of the early slope, so the taught mean barely follows the slope and a fast correction wanders several percent under it, where noise passes the ratio test. There the recommended BASE_SHIFT is 6, and a correction kept in whole baseline units would not move at all. A phase that parks keeps its last cycle's teaching until it starts again. A cycle teaches the correction only when its early window shows no bend and its early slope lies within a quarter of the present baseline. We keep the window symmetric on purpose. A one-sided test, or one that leaves out cycles by their current, keeps only the cycles whose noise happened to pull the slope down, and the baseline then sinks until noise confirms. A cycle that is saturated from its first sample has an early slope at least 1.6 times the healthy one, so it falls outside the window and cannot drag the baseline up, as long as the baseline is less than 28 % high. The correction is an offset learned at one headroom, so a large change of input leaves it off in proportion to the inductor's error, and the interface specification bounds that error for boards whose input moves.

Each slope confirmation also moves the phase's learned knee a step towards the confirming sample, which is what the peak limit and the pre-check use. Learning may only lower the knee to three quarters of the programmed KNEE_INIT, and a confirmation below that floor is taken for noise and ignored. An earlier design let every confirmation move the knee and stopped teaching once early samples reached it. One false confirmation then pulled the knee into the ripple, teaching was left to the cycles with low samples, and further false confirmations followed. Bounding the knee and taking it out of teaching breaks that loop.

At short on-times there are not enough useful samples to fit a slope. At each start fg_satdet counts how many samples can still cut the pulse, and below ``3 + PERSIST`` it switches the cycle to peak mode, where every post-blanking sample is compared with the learned knee current. At 4 MHz and 12 V in the on-time can be shorter than the truncation latency itself, so the phase also predicts the peak before the pulse starts. The request is raised in the clock that drops ``hs_on`` after the last clock whose predicted current is still below the limit, and the pulse is cancelled only when the current at the rise already reaches the limit or a single clock would. An earlier version cancelled every pulse whose predicted peak crossed the limit at all. Under a load step that threw away pulses overshooting by a few percent, the loop counted each of them as a full shortfall, and the command fell until UVP tripped.

The same check runs in slope mode, for pulses that reach the limit before their slope tests could confirm a knee. Under overload at 4 MHz a phase that has been cut at its limit starts its next pulse just below the knee, and the current crosses the knee inside the blanking time, where no post-blanking sample can show the bend. Such a pulse can still be long enough for slope mode (at PERIOD 112 a TON of 27 has just ``3 + PERSIST`` useful samples), so without the check it would run its whole on-time into saturation. In a slope-mode cycle the pre-check counts down from the smallest slope-mode on-time instead of the cycle's own, so it requests only while the pulse it leaves would be in peak mode. A cycle whose predicted crossing comes later is left to its slope tests, and the knee keeps learning from them. Both candidate counts are formed beside the mode compare four clocks after the start, so the compare path of the pre-check is unchanged.

The prediction starts from the current at the rise, not from the off-time sample itself. The newest off-time sample was taken at least ADC_LAT + DT_LH + 1 clocks before the rise, and the current keeps falling until the high side turns on, so starting from the sample put the peak high by that fall and cut the pulse early. On the regulation board that is about 6 LSB, one clock of on-time at 12 V in and more at 5 V. We move the sample down by the off-time slope over the clocks from its strobe to the rise. The slope is the reference in Vin codes times 1/L, which fg_satdet works out next to the expected slope on the same pipeline, and the clock count comes from the sample's age on the lane, ADC_LAT and DT_LH. The reference stands for Vout only while the rail is near it. A rail that sags under the peak limit (0.33 V against 0.55 V in the peak-fallback test) falls far more slowly and rises faster, and a prediction from the reference would cut late. So when the newest error sample puts Vout more than PG_WIN below the reference, the cycle takes the sample itself as the current at the rise, and the real fall then covers the sag's error in the rise. That rule only cuts early, but it costs a knee-limited rail most of a clock of on-time per pulse, and a load step into that band could hold the rail below its window until UVP. With ERR_SCALE set, fg_satdet instead works Vout out of the error sample, the reference less the error scaled into reference codes, and uses it for both the rise and the fall. Three stages in front of the slope multipliers form it (a small product, a subtract with a floor at zero and the Vin scaling), so none of the stated latencies moves. A sample at the top of the error code only says that Vout is at least that far down, so it counts as Vout zero, which again can only cut early. We use the raw error sample rather than ``pgood``, whose debounce would keep the pre-check cautious for hundreds of clocks after a dipped rail has come back, and which also falls for a rail above its reference, where the prediction is safe. We also tried predicting such a cycle as if Vout were zero, which can never cut late, but it cut three clocks early and held a dipped rail out of its window. During DT_LH the low side's body diode carries the current and it falls faster, so an optional DIODE setting adds the diode's share. Left at zero it makes the prediction high by a few LSB, which cuts early rather than late. The whole gap is formed in 1/64 LSB with no rounding. The pipeline runs alongside the correction update. In the clock after the start the rise is rounded up and the half LSB taken off the diode term. Two clocks after the start the sample is taken with its clock count and its gap to the limit. In the third the off-time slope is multiplied by the clock count while the scaled gap and the diode term are added, and the rise takes the correction. In the fourth the gap G and the first multiple of the rise are formed, so the first compare, against the rise of one to seven clocks that a request from that clock would leave, is made five clocks after the start and requests in the sixth. Later compares step the rise by R once per clock, so a pulse of J clocks with DT_LH 4 and J of two or less is requested in clock s + 6 as the timing rules ask.

A prediction is only as good as its sample, so the pre-check stays silent when the newest sample is not an off-time sample of the previous cycle, when it was taken before the phase's last pulse fell, or when it is more than about 60 clocks old. The peak test during the pulse still runs in those cycles. In the first cycle after a commit activation the sample may have been taken under the old period, ADC_LAT or knee, so that cycle counts no fall and can only cut early. We first withheld the pre-check there, but at 4 MHz that left every phase's first pulse after a commit, a DVFS step included, without any protection.

PWM
---

fg_dpwm runs one master counter and one sequencer per phase. A phase starts when the master counter meets its interleave offset. At the start it latches every setting it uses for the cycle, drops the low side, waits DT_LH, raises the high side for the on-time, drops it, waits DT_HL and raises the low side until the next start. The on-time is the duty command plus the phase's trim, multiplied by the latched period during the DT_LH wait. Its four fractional bits feed a first-order sigma-delta accumulator, so the average on-time over 16 cycles matches the command exactly. A skipped cycle that starts while the low side is on keeps it on. It has no high-side edge to guard, and dropping the low side would let a negative inductor current lift the switch node to Vin through the high side's body diode, which at PERIOD 112 is enough to stop a light-load rail from following a DVFS ramp down. When the command and the trim add to zero or less at the start, the low side never drops, and when the on-time only turns out zero from the low-duty accumulator, three clocks after the start, the low side is back on in the next clock.

A truncation request carries the cycle id of its sample, and fg_dpwm acts on it only if the id is the current one. The on-time bound leaves room for both dead times and the minimum off time, so in steady state no start can come early. After a period or offset change a start may still arrive too soon, and it is then deferred rather than cutting a dead time.

Voltage loop
------------

fg_vloop accepts one error sample every 16 clocks and runs a fixed-point IIR in units of duty (``fg_vloop``, with the multiplier in ``fg_vloop_mul``, the loss accounting in ``fg_vloop_loss``, the error mean in ``fg_vloop_window``, the reference feed-forward in ``fg_vloop_ff``, the ramp lift in ``fg_vloop_lift`` and the soft-start preload in ``fg_vloop_preload``), so a commit that changes the switching frequency does not disturb the output voltage. One pipelined multiplier works on a fixed schedule. The history terms are summed during the 16 clocks before a sample arrives, so only the newest error's product and the nonlinear term follow the valid. The history holds the delivered duty, the clamped output minus the mean shortfall of truncated pulses, and each shortfall is used once. We lower all three history values by it rather than only the newest, because with a type III set the two faster poles would otherwise multiply the drop by about five. Truncation therefore never winds up the integrator, and one cut pulse moves the command by its own shortfall only.

Each phase remembers the period reciprocal and the balance trim of the cycle it is running, so a pulse that ends after a period commit is converted into duty with the period it was timed with, and the part of the pulse that its own positive trim asked for is taken off. Its loss is multiplied at once on a small multiplier of its own and kept as the phase's newest loss. A three-level compare tree finds the least newest loss over the active phases, and each report takes that least value into a pending register per phase, where a newer report of the phase replaces it. We take the least value because a higher command still helps while any phase delivers it in full. Counting the cuts of a few phases made the history lose what the integral gain wins back only through a standing error, and one cut pulse in 30 left the rail 37 mV low. At the next sample an adder tree sums the pending losses in three clocks, and the shared multiplier scales the sum by the active-count reciprocal. We replace rather than add because the history stands for the duty delivered now, and a stalled error ADC would otherwise pile up every cycle of the stall into one step. AW_SHIFT divides each loss before the sum, and its reset value is 3. A set with a slow integrator needs it, because a round of cuts on every phase moves the command at once while the integrator takes hundreds of samples to win it back. The b terms can also run on the mean of the last 2^ERR_AVG errors. The output ripple moves the error by about an LSB within a switching period, and since every phase latches the command at its own start, an unfiltered b0 term hands each phase a different command and works against the current balance. A sample whose sum is above the on-time bound in duty holds the whole history, so the integrator cannot wind above what the PWM can deliver when MIN_OFF is large. The bound is worked out from the sample's settings on two small multipliers in the first steps of the schedule. We hold instead of clamping because a direct-form type III does not take a clamp well. Clamping the newest value alone excites the fast poles, and clamping all three turns every kick of the lead network into a permanent step down.

A DVFS ramp at light load has the problem that the soft-start taper solves at start. Its charging current keeps the valley current positive, so the body diode's help in DT_LH is gone while the ramp runs and comes back when it stops, and the slow integrator would follow that step for tens of thousands of clocks. With LIFT_EN the loop moves its history at the first sample of a ramp by the gap between the ideal duty of the reference and the duty it holds, at most the duty of DT_LH, and takes the same amount back once the ramp is over. Under a load that keeps the valley positive the gap is zero, so the lift only acts where the diode's share is real.

Phase management and sequencing
-------------------------------

fg_phase averages each phase's current over whole switching cycles, adds and drops phases with load, trims each phase's duty toward the mean and sheds a phase that keeps truncating. A per-sample average would have picked up each phase's position on its ripple at the frame evaluation, which at 300 kHz biased the balance by more than the 5% it has to reach. A cycle normally sums ``floor(PERIOD / 4)`` samples and is divided by that count through a reciprocal table in ``fg_pkg``, because dividing by PERIOD / 4 read 2.6 % low at PERIOD 115. Mask and offsets change only at a master wrap, and while a commit is in flight they wait for its activation, so a new period and its offsets always arrive together. When phases leave the mask, the others do not jump to their new offsets. Each moves towards its target by at most ``floor(PERIOD / 128) + 1`` clocks a frame, so no period stretches by a large share of a slot and the longer low-side times do not pull several amperes out of the inductors at once. Only a join, a new PERIOD or a stopped sequencer loads the targets at once. A moving phase has cycles a little shorter than PERIOD, so its cycle averages count ``floor((PERIOD - STEP) / 4)`` samples. A phase that joins, and every phase after a load step, takes its next cycle average whole rather than filtering it into a stale value, and the add and drop counts wait until every active phase has a fresh average, because the old averages of joining phases once dropped a phase right after a step up.

fg_seq ramps the reference from zero at enable. It keeps the gates off while the reference is still below a precharged output, so re-enabling a charged rail does not trip OVP. Soft start then begins from a preload: fg_vloop divides the reference by the Vin code, takes off the share of DT_LH in the period when LEAD_EN is set, and writes that duty into its history, and no phase starts until the loop has its first command. The DT_LH share is there because soft start normally runs unloaded. The valley current is then negative, and the high side's body diode conducts through DT_LH, so the rail would otherwise climb by about Vin * DT_LH / PERIOD above the reference (55 mV in our 0.72 V start) before the slow integrator could pull it back. A precharged output is therefore neither discharged through the low sides by skipped pulses nor pushed up. We tried holding the low sides off during soft start instead, but the change from discontinuous to continuous conduction at the start of run overshot into OVP. It then soft-starts, follows DVFS targets at a programmed slew, and handles OVP, UVP, OCP and the saturation fault with a kill, a log entry and either a hiccup restart or a latch.

Two parts of fg_seq are there for the edges of the range. At PERIOD 112 the four clocks of DT_LH are a large share of the period, and the ramp's own charging current is enough to keep the valley current near zero, so the loop ends soft start at a duty well above the one that holds an unloaded rail. With SS_TAPER the ramp interval doubles at 128, 64, 32 and 16 codes from the target, and the loop follows the current down instead of meeting the whole step at once. The second part is the release brake. A large load release at 300 kHz leaves every phase firing for several samples, because the type III set answers a steady error only through its integrator. When the error crosses RELEASE_TH, fg_seq raises the OVP kind of kill without leaving run, and it drops it again two codes past the lowest error, near the peak. A running minimum and one compare per sample are all it needs.

An OVP fault holds the low sides on to discharge the output. Held for long, the low sides and the output capacitor ring the output below 0 V, so the discharge ends at the first current sample at or below NEG_LIMIT, after 512 clocks at most, or when the stop ends, whichever comes first, and every gate is off from then on. Error samples take no part, because the first one after the fault may have been converted before the reference settled at zero. In soft start a phase that starts from idle begins from zero current, and a full first pulse would leave its current half a ripple high. Its first pulse is therefore a little under half and its second a little over a whole one, which keeps a precharged rail from dipping or rising at the start at 300 kHz. The taper's exponent is registered from the previous clock's reference, so the distance subtract stays off the ramp's compare.

Current balance
---------------

The differential mode of the phases is what the balance has to control, and it is stiff and slow. For phase p, ``L di_p/dt = Vin d_p - Vout - R_p i_p``, and Vout is common to every phase, so a duty offset between two phases sets their current difference to ``Vin * dd / R`` with time constant L/R. On the reference board (12 V, 150 nH, 3.6 mΩ) that is 0.051 A per duty LSB of 2^-16, or 7.4 A per clock of on-time at 1 MHz, and L/R is 42 µs, which is 12.5 cycles at 300 kHz and 168 cycles at 4 MHz. A resistance spread of ±20 % needs trims of only about ±16 duty LSB at 40 % load, so the trims are small and the loop around them must not wander.

We use proportional and integral action on each phase's own whole-cycle average. At every frame (once per switching period), each phase of the balancing set compares its newest cycle average Y_p with the mean of the set, and its trim becomes ``KP * E`` plus an integrator that accumulates ``KI * E``. The integrator removes a steady offset, for example one that the duty command carries at a phase's own start position, and the proportional term gives the damping. The whole set is evaluated on one wrap, and the highest-index phase of the set takes minus the sum of the other errors, so the errors of one frame add up to exactly zero. Without that last step each error is rounded down by 15/32 of its LSB on average, the integrators drift together (the voltage loop absorbs their common part, so nothing stops it), and at 4 MHz and 5 V one of them reached the clamp within about 1.2 ms. A phase's newest average is at most one period old at the frame, which at the bandwidth below costs a few degrees of phase.

The gains are divided by Vin and PERIOD. Written in switching cycles, the closed balance loop is then

``s^2 + (1 / tau_c + BAL_GAIN * a) s + BAL_KI * a / 16 = 0`` with ``a = V_lsb * Tclk / (I_lsb * L)``,

where tau_c is L/R in cycles, V_lsb the Vin code LSB and I_lsb the current LSB. Only the small ``1 / tau_c`` term depends on the frequency, so one register setting serves the whole 300 kHz to 4 MHz range. On a board with 50 mA per current LSB and 5 mV per Vin code, a is 1/675, and BAL_GAIN 255 with BAL_KI 200 gives ``s^2 + 0.378 s + 0.0185`` plus the ``1 / tau_c`` term. The roots are 0.057 and 0.33 per cycle at 4 MHz, 0.053 and 0.35 at 1 MHz, and 0.045 and 0.41 at 300 kHz, so a step settles well within 200 cycles at every frequency. What remains after that is the cycle-to-cycle wander that the loop's command jitter drives, and the proportional term is what holds it down. That is why the setting is this fast. At 50 mA per LSB, 136 and 108 left 6.2 % and 6.9 % in the 300 kHz step at six and eight phases, and 68 and 27 left 10.5 %. We do not go faster, because the average and the trim together lag the plant by one to two cycles, and with a two-cycle lag a proportional step of 0.38 per cycle already leaves a pole at 0.87.

The balance also relies on the voltage loop's error mean. With ERR_AVG zero, b0 turns the output ripple into command steps of a few hundred LSB between the phase starts, and at 300 kHz the wander that those steps drive left 6.3 % in the step from 10 % to 40 % on one random stream. With ERR_AVG 4 the same run settles to 2.8 %, so a board that enables the balance sets ERR_AVG 4 with it.

BAL_EN should be set before the rail is enabled. The law has no limit on the step of one frame, so switching it on in run from a large imbalance moves the trims by up to TRIM_MAX at once. In one 300 kHz run the balance-off spread had reached 270 %, and switching on from there made a phase truncate and the rail trip UVP.

TRIM_MAX must leave room for the command offsets as well as the resistance spread. At 300 kHz the offsets reach about 260 duty LSB, so we use TRIM_MAX 1023 rather than the reset value of 256, on which two trims sat in a 30 % to 80 % step.

BAL_SHIFT multiplies both gains by 2^BAL_SHIFT after the multiply, so KP and KI stay inside their 17 bits. It is there for coarse current LSBs, because the register value of a given response scales with ``I_lsb / V_lsb``. The register values of this response are therefore 255 and 200 times ``I_lsb / (10 V_lsb)``, with BAL_SHIFT taking any factor that does not fit in eight bits. The testbench board of the verification plan senses 25.6 A over the codes at every width, so at 10 bits (25 mA per LSB) the setting is BAL_GAIN 128 and BAL_KI 100, at 8 bits (100 mA) it is 255 and 200 with BAL_SHIFT 1, and at 12 bits (6.25 mA) it is 32 and 25.

The Vin scale uses a 128-entry reciprocal of the top seven bits of the Vin code, which is within 3 % above 5 V. The gains are zero while the Vin code is below 32, so the balance holds still until telemetry arrives.

A phase that joins the active set keeps trim zero until its first whole-cycle average in the set, and then joins the balancing set and the mean. Without that, the stale or zero average of a parked phase would pull the mean for a cycle. A phase that leaves the set, by a drop, a shed or a commit, loses its trim and integrator in the clock after the mask changes, so it comes back from zero. A stop of the sequencer or a clear of BAL_EN after the wrap also cancels the rest of that frame's writes, so a hiccup restart inside one frame cannot bring back the trims of before the fault.

A phase that truncates runs below the mean, and its integrator would wind up to TRIM_MAX and push the phase back into its knee once the truncation stops. A frame therefore takes no positive integral step for a phase that reported a truncated pulse since the previous frame. The proportional term still acts. Note that a truncated pulse reports its commanded on-time with the trim included, so the voltage loop's shortfall also counts the trim's part of the cut. That is left as it is and listed in the design review.

The frame pipeline forms the mean of the balancing set and the two gains in parallel and then updates one phase per clock through one shared step:

====  =========================================================================
step  work
====  =========================================================================
1     error ``MY - Y_p`` from a shift register of the snapshots, so no phase mux
2     saturate to 18 bits in 1/16 LSB, select the phase's integrator
3     the last phase's error from the running sum, and the truncation hold of the integral error
4     ``E * KP`` and ``E * KI``, each as two partial products of half of E
5     partial products shifted by BAL_SHIFT and added with the rounding constant, and for the integral with the integrator
6     integrator clamp and write-back
7     trim add
8     trim clamp and write
====  =========================================================================

The mean of the set is formed from the snapshot in five stages: pair sums on the wrap edge, quad sums, the total, the two partial products of the total with the count reciprocal (15 by 18 and 8 by 17 bits) and their add. The gains take six stages from the Vin snapshot (table, two partial products of the scale, their add and clamp, the gain products, the clamp), so they are ready in clock W + 7, when the first phase reaches step 4. Step 5 is a four-operand add (two partial products, the integrator and a constant), which synthesis builds as one carry-save layer in front of one adder. Whole 17x17 and 18x18 multiplies left no margin at 450 MHz, so the gain scale and the cycle-average scaling are split the same way. With it, synthesis at the slow corner meets the 2,222 ps clock with 46 ps to spare by its layout estimate. The slowest balance path is the BAL_SHIFT select into that add, and the slowest path of the unit is still the cycle-average scaling. The trims of eight phases are written within 21 clocks of the wrap, well inside the shortest period of 112 clocks.

Register commit
---------------

Software writes a programmed set and commits it. The commit copies the programmed set into a pending copy, spends 32 clocks preparing the values that depend on it (the period reciprocal by an iterative divider, the sense offset terms, the interleave offsets) and activates it at the next master wrap. Every phase then picks up the new settings at its own next start, so no setting changes inside a switching cycle.
