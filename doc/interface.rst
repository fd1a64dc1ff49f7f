Forging-VRC interface specification
===================================

Forging-VRC controls a buck converter of one to eight interleaved phases. This document gives everything that can be seen at the ports and registers, with the fixed latencies, the number formats and the outcome wherever two requests meet on one register or resource. The reference model and the tests are written from it. The design itself is explained in the architecture document.

Clock counts below are counted in clocks of ``clk``. "Clock t" is the clock period in which a port or signal holds a value, and an action "at clock t" takes effect on the edge that ends clock t, so its result is seen from clock t+1.

Build parameters
----------------

============  =======  =======  ==================================================
parameter     range    default  meaning
============  =======  =======  ==================================================
NUM_PHASES    1 to 8   6        phases built; ``NUM_LANES`` is NUM_PHASES / 4 rounded up
SAMPLE_WIDTH  8 to 12  10       current ADC code width
WINDOW        4 to 8   6        longest slope window, in samples
============  =======  =======  ==================================================

The trimmed current is a signed number of ``CUR_W = SAMPLE_WIDTH + 2`` bits. Fields of the register map that hold a current are 14 bits wide and are read and written sign-extended from CUR_W bits. A write that strobes neither byte 0 nor byte 1 leaves such a field as it is.

Ports
-----

===============  ===  =========================  =====================================================
port             dir  width                      meaning
===============  ===  =========================  =====================================================
clk              in   1                          controller clock, near 450 MHz
rst_n            in   1                          synchronous reset, active low
paddr            in   12                         APB4 address
psel             in   1                          APB4 select
penable          in   1                          APB4 enable
pwrite           in   1                          APB4 write
pwdata           in   32                         APB4 write data
pstrb            in   4                          APB4 byte strobes
pprot            in   3                          APB4 protection, ignored
pready           out  1                          APB4 ready
prdata           out  32                         APB4 read data
pslverr          out  1                          APB4 error
isense_strobe    out  NUM_PHASES                 conversion strobe per phase, one clock wide
isense_valid     in   NUM_PHASES                 sample valid per phase
isense_code      in   NUM_PHASES x SAMPLE_WIDTH  unsigned code, phase p at ``[p*SAMPLE_WIDTH +: SAMPLE_WIDTH]``
verr_valid       in   1                          error ADC sample valid
verr_code        in   9                          signed code of Vref minus Vout
vin_valid        in   1                          Vin telemetry valid
vin_code         in   12                         unsigned Vin code
vref_code        out  12                         reference DAC code, the error ADC's reference
hs_on            out  NUM_PHASES                 high-side gate enable, straight from a flop
ls_on            out  NUM_PHASES                 low-side gate enable, straight from a flop
irq              out  1                          interrupt, active high
pgood            out  1                          power good
===============  ===  =========================  =====================================================

Every output comes from a flop except ``pready``, ``prdata`` and ``pslverr``, which are decoded from flops and the APB inputs.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low at a clock edge, every flop takes its reset value on that edge. During reset and in the first clock after it, ``hs_on``, ``ls_on``, ``isense_strobe``, ``vref_code``, ``irq`` and ``pgood`` are low. ``pready``, ``prdata`` and ``pslverr`` are low in every clock in which ``rst_n`` is low, and every input valid (``isense_valid``, ``verr_valid``, ``vin_valid``) is ignored. A valid that arrives in the first clock with ``rst_n`` high is taken normally, and an APB transfer whose access phase is in that clock completes in it.

A reset in mid-traffic therefore abandons every conversion in flight, every pending commit, the fault log and every learned value. The register sets return to the reset values in the register tables.

APB access
----------

The slave has no wait states. In every clock with ``rst_n`` high, ``pready`` equals ``psel and penable``, so every access phase completes in its first clock. A write takes effect on the edge that ends its access phase. A read returns, in its access phase, the register contents as they were in that clock, and a read side effect (the fault-log pop) takes place on the edge that ends the access phase. ``prdata`` is zero outside a read's access phase.

Byte strobes select the bytes that a write changes. A write with no strobe set changes nothing and never reports an error, whatever its address. ``pprot`` is ignored. A commit needs ``pstrb[0]`` and ``pwdata[0]``.

``pslverr`` is high in the access phase, and the access has no effect, when any of these holds:

- the address is not a multiple of four;
- the address is not in the register map, including the per-phase block of a phase at or above NUM_PHASES;
- the access writes a read-only register (ID, STATE, FAULT_LOG, LOG_STATUS, DUTY, KNEE, BASE, AVG_TRIM);
- the access writes ``COMMIT`` with bit 0 set while a commit is in flight.

A read with ``pslverr`` returns zero.

Register sets and the commit
----------------------------

Settings have three copies. Software writes and reads the programmed set. Writing ``COMMIT`` with bit 0 set copies the programmed set into the pending set on the edge that ends the write. The pending set is then prepared for ``PREP_CLOCKS`` = 32 clocks, in which the period reciprocal, the sense offset terms and the interleave offsets are computed. The pending set becomes the active set on the first master wrap edge that comes at least 32 clocks after the copy edge. ``COMMIT`` bit 0 reads one from the clock after the copy until the clock of the activating edge, inclusive, and zero from the clock after it.

Writes to the programmed set while a commit is in flight change only the programmed set and belong to the next commit. A second commit while one is in flight is refused with ``pslverr``.

The units use only the active set. Every phase latches the settings that it uses for a switching cycle at that cycle's start, so a new active set reaches each phase at its next start. Registers marked "live" in the tables below are not shadowed and act on the edge that ends the write.

With c the clock of the COMMIT write's access phase, the activating wrap clock w is the first wrap clock with ``w - c >= 32``. The new active set is used from clock w + 1. ``COMMIT`` reads one in clocks c + 1 to w.

Values are clamped when they are copied into the pending set, in the order of the table. A clamp sets ``STATUS.CFG_ERR`` on the copy edge, and so does clearing PHASE_EN bits of phases that are not built. The programmed set keeps the value that was written.

=====================  ==========================================================================
field                  clamp at the copy
=====================  ==========================================================================
PERIOD                 to 112 to 1500
DT_LH, DT_HL           to 4 to 63
MIN_ON, MIN_OFF        zero becomes 1
MAX_ON                 raised to MIN_ON (after the timing check); a value above PERIOD is legal
ADC_LAT                zero becomes 1
PHASE_EN               bits at NUM_PHASES and above are cleared; a mask that is then empty becomes 1
MIN_PHASES             to 1 to NUM_PHASES
PERSIST                to 1 to 4
timing as a whole      if PERIOD - DT_LH - DT_HL - MIN_OFF < MIN_ON, the four fields DT_LH, DT_HL,
                       MIN_OFF and MIN_ON take their reset values
=====================  ==========================================================================

Register map
------------

Addresses are byte offsets. Access types: RW read and write, RO read only (a write is an error), W1C read, write one to clear, RC read, any write clears, POP read removes.

Global registers
~~~~~~~~~~~~~~~~

=======  ===========  ====  =========================================================================
offset   name         type  contents
=======  ===========  ====  =========================================================================
0x000    ID           RO    [7:0] 0x46, [11:8] NUM_PHASES, [15:12] SAMPLE_WIDTH, [19:16] WINDOW, [31:24] version 0x01
0x004    CTRL         RW    live. [0] EN, converter enable
0x008    COMMIT       RW    [0] write 1 to commit, reads 1 while a commit is in flight
0x00C    STATUS       W1C   sticky event bits, see below
0x010    IRQ_EN       RW    live. [15:0] one enable per STATUS bit
0x014    STATE        RO    [2:0] sequencer state, [3] release brake engaged, [15:8] active phase
                            mask, [23:16] shed mask, [27:24] retries used, [28] pgood, [29] nonlinear
                            path engaged for the sample whose command is on the duty output (zero
                            while the loop does not run), [30] Vin seen, [31] commit in flight
0x018    FAULT_LOG    POP   oldest log entry, zero when the log is empty
0x01C    LOG_STATUS   RO    [3:0] entries held
0x020    SHED         W1C   [7:0] shed bits; writing one re-enables that phase
0x024    DUTY         RO    [15:0] duty command
=======  ===========  ====  =========================================================================

Shadowed settings
~~~~~~~~~~~~~~~~~

All fields below are RW in the programmed set and act through the commit. Unused bits read zero.

=======  ============  ==========================================================  ==================
offset   name          fields                                                      reset
=======  ============  ==========================================================  ==================
0x040    PERIOD        [10:0] PERIOD, switching period in clocks                   450
0x044    DEADTIME      [5:0] DT_LH, [13:8] DT_HL, clocks                           8, 8
0x048    ON_LIMITS     [7:0] MIN_ON, [15:8] MIN_OFF, clocks                        4, 8
0x04C    MAX_ON        [10:0] MAX_ON, clocks                                       1500
0x050    SENSE         [6:0] BLANK, clocks; [12:8] ADC_LAT, clocks                 12, 4
0x054    PHASE_CFG     [7:0] PHASE_EN, [11:8] MIN_PHASES, [12] AUTO_PHASE,         all built, 1, 0, 0
                       [13] BAL_EN
0x058    SAT_CFG       [7:0] RATIO (Q4.4), [15:8] CURV_MIN (Q4.4),                 0x18, 0x04, 2, 0,
                       [18:16] PERSIST, [19] PEAK_BACKSTOP, [22:20] KNEE_SHIFT,    2, 3
                       [26:24] BASE_SHIFT
0x05C    KNEE_MARGIN   [13:0] current                                              0
0x060    BASE_BOUND    [15:0] slope, Q.4                                           0x0100
0x064    VREF_SCALE    [11:0] Q2.10                                                0x400
0x068    VLOOP_CFG     [0] COEF_SEL, [1] NL_EN, [2] NL_USE_B, [3] FF_EN,           0, 0, 0, 0, 0, 0,
                       [4] LEAD_EN, [7:5] ERR_AVG, [15:8] NL_THRESH,               64, 3, 0
                       [18:16] AW_SHIFT, [24] LIFT_EN
0x06C    NL_GAIN       [15:0] duty per error LSB, Q0.16                            0
0x070    DUTY_MAX      [15:0] Q0.16                                                0xE000
0x074    ADD_TH        [13:0] current                                              0x1FFF
0x078    DROP_TH       [13:0] current                                              0
0x07C    BALANCE       [7:0] BAL_GAIN, [10:8] AVG_SHIFT, [12:11] BAL_SHIFT,        0, 4, 0, 256
                       [26:16] TRIM_MAX
0x080    PHASE_TIMING  [7:0] DWELL, frames; [15:8] SHED_COUNT, cycles              8, 0
0x084    VREF_TARGET   [11:0] DAC code                                             0
0x088    SLEW          [15:0] SS_INTERVAL, [31:16] DVFS_INTERVAL, clocks per code  64, 64
0x08C    VPROT         [7:0] OVP_TH, [15:8] UVP_TH, [19:16] VDEB,                  64, 64, 4, 0, 0, 0
                       [27:20] RELEASE_TH, [28] SS_TAPER, [29] PRE_TRACK
0x090    OCP           [13:0] OCP_LIMIT, [19:16] OCP_DEB                           0x1FFF, 4
0x094    HICCUP        [15:0] HICCUP_TIME, units of 256 clocks; [19:16] RETRY_MAX  1024, 3
0x098    PGOOD         [7:0] PG_WIN, [15:8] PG_DEB                                 16, 16
0x09C    SAT_MARGIN    [7:0] SLOPE_MARGIN, LSB per sample (Q4.4);                  0x18, 0
                       [11:8] FIT, longest slope fit in samples
0x0B8    DISCHARGE     [13:0] NEG_LIMIT, signed current                            0
0x0BC    PRECHECK      [11:0] DIODE, body-diode drop in Vin codes;                 0, 0
                       [23:16] ERR_SCALE, reference codes per error LSB (Q4.4)
0x0C0    COEF_A        six words: B0, B1, B2, A1, A2, A3, each [23:0] signed       0
0x0D8    BAL_KI        [7:0] BAL_KI, integral balance gain                         0
0x0E0    COEF_B        six words, as COEF_A                                        0
=======  ============  ==========================================================  ==================

Counters
~~~~~~~~

Counters are 16 bits and stop at 0xFFFF. A write with ``pstrb[0]`` or ``pstrb[1]`` set clears one. An event in the same clock as the clearing write is counted, so the counter then holds the events of that clock. Events of several phases in one clock all count. Each event is counted on the edge that ends the clock of its event pulse, one clock after the event itself for the PWM's stale, late, defer and dropped-start events and for early error samples.

=======  =================  =====================================================
offset   name               counts
=======  =================  =====================================================
0x0A0    CNT_SAMPLE_ERR     current-ADC valids with no sample due
0x0A4    CNT_STALE          truncation requests for an older cycle
0x0A8    CNT_DEFER          deferred starts
0x0AC    CNT_START_DROP     starts dropped while another was deferred
0x0B0    CNT_LATE           truncation requests after their pulse had ended
0x0B4    CNT_VERR_EARLY     error samples sooner than 16 clocks after the last
=======  =================  =====================================================

Per-phase registers
~~~~~~~~~~~~~~~~~~~

Phase p has a block at 0x100 + 0x20 p. GAIN, OFFSET, INV_L and KNEE_INIT are shadowed. A current field merges the strobed bytes, keeps bits ``[CUR_W-1:0]`` and reads them sign-extended to 14 bits. The reset values 0x1FFF are the exception and read as written until a write strobes byte 0 or 1 of the field.

=======  ==========  ====  ===================================================================  =======
offset   name        type  contents                                                             reset
=======  ==========  ====  ===================================================================  =======
+0x00    GAIN        RW    [11:0] unsigned Q1.11                                                0x800
+0x04    OFFSET      RW    [12:0] signed, ADC codes                                             0
+0x08    INV_L       RW    [15:0] expected slope per volt code, see Baseline                    0
+0x0C    KNEE_INIT   RW    [13:0] signed current                                                0x1FFF
+0x10    KNEE        RO    [13:0] learned knee current                                          0x1FFF
+0x14    BASE        RO    [15:0] signed baseline correction rounded to Q.4                     0
+0x18    AVG_TRIM    RO    [13:0] average current, [27:16] signed balance trim                  0
+0x1C    COUNT       RC    [15:0] truncated cycles, [23:16] dropped samples; both stop at max;  0
                           ``pstrb[1:0]`` clears the first and ``pstrb[2]`` the second
=======  ==========  ====  ===================================================================  =======

STATUS bits
~~~~~~~~~~~

===  ============  ========================================================
bit  name          set by
===  ============  ========================================================
0    CFG_ERR       a clamp at a commit copy
1    SAMPLE_DROP   a due current sample that did not arrive
2    SAMPLE_ERR    a current valid with no sample due
3    VERR_EARLY    an error sample sooner than 16 clocks after the last
4    STALE         a truncation request for an older cycle
5    DEFER         a deferred start
6    START_DROP    a dropped start
7    LATE          a truncation request after its pulse ended
8    TRUNC         a truncated or cancelled pulse
9    SHED          a phase shed
10   OVP           overvoltage fault
11   UVP           undervoltage fault
12   OCP           overcurrent fault
13   SAT_FAULT     saturation fault (sheds would empty the phase set)
14   LOG_OVF       a fault-log entry dropped because the log was full
15   PGOOD_FALL    ``pgood`` fell
===  ============  ========================================================

A bit is set on the edge that ends the clock of its event. For a counted event that is the clock in which its counter counts. It is the report clock for TRUNC, the first clock of the kill for OVP, UVP, OCP and SAT_FAULT, the first clock of the SHED bit for SHED, the first clock with ``pgood`` low for PGOOD_FALL and the push clock for LOG_OVF.

A hardware set and a software clear of the same bit in one clock leave the bit set. ``irq`` is the OR of ``STATUS and IRQ_EN``, registered, so it follows a change of either by one clock.

Fault log
~~~~~~~~~

The log holds eight entries. An entry is [31:28] cause, [27:24] phase (0xF when the cause has none), [23:0] bits [31:8] of a free-running clock counter that reads zero in the first clock after reset, taken in the clock of the push. Causes are 1 OVP, 2 UVP, 3 OCP, 4 saturation fault and 5 shed.

Events raise pending bits, and one pending bit is pushed per clock in the order OVP, UVP, OCP, saturation fault, then shed of phase 0 to 7, so events of one clock are all logged over the following clocks. An event in clock t is pushed in clock t + 1 at the earliest. The clock of a fault is the first clock of its kill, and that of a shed the first clock of its SHED bit. A pending bit that is raised again before it is pushed is pushed once, and an OCP entry keeps the phase of its first raise. A source raised again in its own push clock gives a second entry. A push and a pop in the same clock both happen. A push into a full log drops the new entry and sets ``STATUS.LOG_OVF``. Reading ``FAULT_LOG`` returns the oldest entry and removes it, and a read of an empty log returns zero and changes nothing.

Shed bits and knee registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing one to a ``SHED`` bit clears it, and the phase may return to the active set at the next frame evaluation. A new shed of the same phase in the same clock wins and the bit stays set.

A write to ``KNEE_INIT`` with any strobe marks the phase, even when the value is unchanged. Marks made before a commit's copy load at that commit's activation, on the edge that ends clock w + 1, and marks made after the copy wait for the next commit. A load and a learning update of the same phase in one clock give the loaded value. A load also sets the knee floor from the loaded value (see Requests and learning).

Current sensing
---------------

Slots and strobes
~~~~~~~~~~~~~~~~~

A two-bit slot counter runs from reset release: the first clock with ``rst_n`` high (clock 0) has slot 0 and every clock adds one. Phase p's strobe is high in every clock t from clock 1 on whose slot equals ``(p - L) mod 4``, where L is the ADC_LAT active in clock t - 1, whether or not the converter is enabled. That strobe makes a sample due in clock t + L, so the samples of phase p are always due in slot ``p mod 4`` and the four phases of a lane never meet.

In the clock in which a sample is due, ``isense_valid[p]`` high delivers it. A due sample without a valid is a dropped sample: the phase's drop counter and ``STATUS.SAMPLE_DROP`` are raised, and the phase's slope window restarts. A valid in a clock when no sample of that phase is due is discarded, counted in ``CNT_SAMPLE_ERR``, and sets ``STATUS.SAMPLE_ERR``. A change of ADC_LAT moves the strobe slot from clock w + 2 of its activation on. A strobe that would come fewer than four clocks after the previous strobe of the same phase is skipped, so strobes stay at least four clocks apart. When two conversions of a phase fall due in the same clock, they count as one due sample with the newer strobe's tag. Samples due within 32 clocks of the activation may therefore be counted as dropped or as errors.

Tag
~~~

Each sample carries the PWM position of its phase in the clock of its strobe:

=======  ================================================================================
field    meaning
=======  ================================================================================
cyc      the phase's cycle id (four bits, see the PWM section)
on       ``hs_on[p]`` was high
blanked  on, and fewer than BLANK clocks had passed since ``hs_on[p]`` rose, or the conversion read code zero
idx      strobes of this phase in this on-time before this one, stopping at 31; zero when not on
=======  ================================================================================

With ``hs_on[p]`` first high in clock r, a strobe in clock t ≥ r of the same on-time is blanked when ``t - r < BLANK``. BLANK is latched at the phase's start and is zero until the first start after reset. A sample that is on and whose code is zero is blanked too, whenever it was strobed. Code zero is the converter's floor, and a ramp that starts below it reads flat there and then rises, which a fit would take for a knee. At 12 V in and PERIOD 1500 a lightly loaded phase starts its ramp near -7 A, under the -3.2 A floor of the reference board's sense. A sample that is on and not blanked is post-blanking. Blanked samples never feed slope, peak or OCP decisions but do feed the phase's average current. A drop marker carries the tag of its missing conversion and is never blanked for its code.

Trim
~~~~

The trimmed current of code c is

``x = sat( floor( (c * GAIN - OFS_TERM + 1024) / 2048 ) )``

where ``OFS_TERM = OFFSET * GAIN`` is prepared during the commit and ``sat`` limits to the signed CUR_W range. GAIN and OFFSET are the active values in the clock after the valid.

Lane timing
~~~~~~~~~~~

A sample whose valid is at the ports in clock t is on its lane in clock t + 3, provided ``rst_n`` is high at the edges ending clocks t, t + 1 and t + 2. A dropped sample appears on the lane as a drop marker in clock d + 3, where d is its due clock, with the tag of the missing conversion and a current of zero. The drop and error events reach the registers in clock d + 3 and t + 3. A lane with nothing to carry drives zero.

Saturation detection
--------------------

Window and fit
~~~~~~~~~~~~~~

The post-blanking samples of one on-time of phase p are numbered n = 0, 1, 2 and so on in arrival order. A drop marker of the phase restarts the numbering, and a sample whose cycle id differs from the window's starts a new window. A blanked or off-time sample of the phase ends the window, so the next post-blanking sample starts a new one at n = 0 even when its cycle id has come round again after 16 starts without post-blanking samples (pulses cancelled by the pre-check, for example). The window of sample n holds the newest ``m = min(n + 1, M)`` samples, ``x_0`` oldest to ``x_(m-1)`` newest, where M is the cycle's fit length:

- ``M = WINDOW`` when FIT is 0 to 3 (the reset value 0 leaves the fit as long as the window);
- ``M = min(FIT, WINDOW)`` when FIT is 4 to 15.

FIT is latched at the start with the other detection settings, so every sample of a cycle uses the same M. Decisions are made from n = 3 on. With the integer weights

- slope ``w_k = 2k - (m - 1)``, normalizer ``N_m = m (m^2 - 1) / 6`` (10, 20, 35, 56, 84 for m = 4 to 8),
- quadratic ``q_k``: (1 -1 -1 1), (2 -1 -2 -1 2), (5 -1 -4 -4 -1 5), (5 0 -3 -4 -3 0 5), (7 1 -3 -5 -5 -3 1 7), normalizer ``NQ_m`` = 4, 14, 56, 84, 168,

the sums are ``S = sum(w_k x_k)`` and ``Q = sum(q_k x_k)``. The fitted slope is ``S / N_m`` LSB per sample and the quadratic coefficient is ``Q / NQ_m``. The Q.4 slope readout is ``floor((S * R_m + 32768) / 65536)`` with ``R_m`` = 104858, 52429, 29959, 18725, 12483, and it is within one LSB of a floating-point least-squares fit of the same samples.

Every figure of a sample is taken over its own m samples: S, Q, N_m, NQ_m, R_m and the slope readout here, and D_m of the ratio test and NQ_m of the curvature test below. With WINDOW 6 and FIT 4, for example, samples n = 3 to 5 and every later one are all decided on a fit over their newest four samples, with ``w = (-3 -1 1 3)``, N_4 = 10, D_4 = 16 and the curvature weights (1 -1 -1 1). The early slope F (see Baseline) is taken at n = 3, where m is 4 whatever FIT is. The persistence run and the recency span of the curvature test below count decision samples and do not change with FIT, and the span stays ``PERSIST + WINDOW - 1`` with the built WINDOW.

Baseline
~~~~~~~~

The expected slope of phase p, in Q.4 LSB per sample, is

``E_p = min(32767, floor( max(0, VIN - floor(VREF * VREF_SCALE / 1024)) * INV_L_p / 4096 ))``

where VIN is the newest Vin code and VREF the ``vref_code`` output. E_p in clock c uses the newest Vin code whose valid was at clock c - 4 or earlier, ``vref_code`` of clock c - 4 and the active settings of clock c - 4 (``EXP_SLOPE_LAT`` = 4). Until the first Vin valid after reset, the slope tests are disarmed and never confirm, while the peak tests run.

The formula takes Vout as the reference. When the error rule of the pre-check is on and its error sample is low (see Pre-check), E_p of clock c takes the Vout V of that rule instead, as R_p does:

``E_p = min(32767, floor( max(0, VIN - V) * INV_L_p / 4096 ))``

So the baseline follows a rail that has sagged out of its window, where the reference would understate the slope. At 5 V in and 0.9 V out, a rail 100 mV low rises 2.4 % faster than the reference says, which the ratio test would otherwise take as part of a knee. The correction then learns only what Vout does not explain, such as an inductor away from its INV_L. Under the error rule E_p takes the error sample and the settings as R_p does (the sample whose valid came in clock c - 7 or earlier, and ERR_SCALE, VREF_SCALE and ``vref_code`` of clock c - 6), with VIN and INV_L_p of clock c - 4. A step of ``vref_code`` therefore reaches E_p four clocks later while the rail is in its window and six clocks later while it is out of it.

At the code ceiling (e = 255), where R_p and F_p take V = 0, E_p takes the V that the formula gives for e = 255 instead. Vout lies at least that far down, so E_p can only come out low there, which costs false truncations rather than late ones. A cycle whose start takes such a sample does not teach the correction (below), because its E_p does not show Vout. For example, at 5 V in towards VREF 1800 (0.9 V) with ERR_SCALE 0x40 and INV_L 777, e = 255 gives V = 77 (0.385 V) and E_p = 175, where V = 0 would give 189, 8 % above the slope of a rail at that Vout.

Each phase keeps a signed correction in 1/128 of the Q.4 unit, ``c_p``, zero after reset. The baseline and everything else use it rounded to Q.4, ``C_p = floor((c_p + 64) / 128)``, which BASE reads. The baseline of a cycle is ``B = max(0, E_p + C_p)``, with E_p of the start clock and C_p after the update for the previous cycle (below). B is latched for the whole cycle.

The early slope ``F`` of a cycle is the Q.4 slope readout at n = 3 (m = 4). A cycle teaches the correction when its slope tests were armed, its start did not take an error sample at the code ceiling under the error rule, its first four post-blanking conversions all arrived with no drop marker among them (drop markers of blanked or off-time conversions do not count) and are the samples n = 0 to 3 of one window (a conversion at code zero among them ends the window, and the cycle does not teach), the curvature test at n = 3 failed, and F lies within a quarter of the cycle's baseline:

``B - floor(B / 4) <= F <= B + floor(B / 4)``

The learned knee, the cycle's request and the ratio test take no part. The window is symmetric about the baseline, so noise on F is accepted alike above and below it and does not bias the correction. It also leaves out a cycle that is saturated from its first post-blanking sample, whose early slope is at least 1.6 times the healthy one, as long as B lies less than 28 % above the healthy slope. For example, with B = 160 (10 LSB per sample) a cycle teaches when F is 120 to 200, and with B = 0 only F = 0 teaches.

The sample at n = 3 must be on the lane before the clock of the phase's next start, or the cycle does not teach. At that start the correction becomes

``c_p = clamp(c_p + floor((128 (F - E_cycle) - c_p + H) / 2^BASE_SHIFT), -128 BASE_BOUND, 128 BASE_BOUND)``, with ``H = 2^(BASE_SHIFT-1)`` (zero when BASE_SHIFT is zero),

where E_cycle, BASE_SHIFT and BASE_BOUND are the values latched at the finished cycle's start, so a commit between the two starts does not change the update. BASE_BOUND above 32767 acts as 32767. With BASE_SHIFT zero the correction becomes ``F - E_cycle`` at once, within its clamp. The step is rounded to nearest, because a floor would leave the correction low by about ``2^(BASE_SHIFT-1) / 128`` Q.4 on average. The correction keeps seven bits below the baseline's, because a step in whole Q.4 units is zero whenever F lies within ``2^(BASE_SHIFT-1)`` of B. At a coarse sense scale the teaching window is no wider than that: with 8-bit samples at 5 V B lies near 30 to 50, so from BASE_SHIFT 5 on no cycle could move the correction, and at BASE_SHIFT 3 only the cycles at the edges of the window moved it, which held it wherever it had wandered (-11 against a healthy 0 on a 180 nH phase at PERIOD 1500). The finer correction moves by the mean of what it is taught at every BASE_SHIFT. That mean carries a small bias of its own at a coarse scale, because F takes steps of 1.6 Q.4 against a window with whole-unit edges, and the correction settles up to about 1 Q.4 off the healthy slope (about 1 low at a healthy slope of 34 Q.4 and 0.4 high at 40). A phase that parks, or whose cycle a kill ends, keeps the teaching of its last cycle for its next start, however long it stays idle (after a hiccup, for example).

The correction is an offset in Q.4 LSB per sample, so it holds only near the headroom at which it was learned. An inductor whose real slope lies a fraction s above E_p (s below zero for an inductor stiffer than its INV_L_p) needs ``C_p = s E_p``. When the input falls from 12 V to 5 V at 0.75 V out, E_p falls to 0.38 of its value, and a correction learned at 12 V leaves B about ``1.65 s`` of the healthy slope off until cycles at the new input have taught it again. Below about s = -0.11 (inductance 12 % above INV_L_p) B then lies so far under F that no cycle teaches, and clean cycles are cut. Above about s = 0.2 (inductance 17 % under INV_L_p) B lies 28 % or more above the healthy slope, cycles saturated from their first sample then teach, and B can climb towards the saturated slope. A board whose input can move that far while phases run or park must therefore program each INV_L_p within 10 % of its own inductor.

Tests and confirmation
~~~~~~~~~~~~~~~~~~~~~~

For a decision sample (n ≥ 3):

- ratio test: ``256 S >= (RATIO * B + SLOPE_MARGIN * D_m) * N_m``, with ``D_m`` = 16, 11, 9, 7, 6 for m = 4 to 8;
- curvature test: ``16 Q >= CURV_MIN * NQ_m``.

The margin term keeps sense noise from passing the ratio test in short windows. ``SLOPE_MARGIN / 16`` is the margin in LSB per sample at m = 4, and D_m scales it with the noise of the fitted slope, which falls as ``1 / sqrt(N_m)``. For example, with ±2 LSB of uniform noise the slope of a four-sample fit has a standard deviation of 0.63 LSB per sample. The reset value adds 1.5 LSB per sample there, about 2.4 standard deviations, and 0.56 LSB per sample at m = 8. SLOPE_MARGIN is latched at the start with the other detection settings.

The sample confirms a knee when the cycle is in slope mode, the tests are armed, no request has been raised in this cycle, the ratio test passed on this sample and on the PERSIST - 1 decision samples before it in the same window run, and the curvature test passed on at least one of the last ``PERSIST + WINDOW - 1`` decision samples of the run, this one included. Requiring the curvature test on every sample of the run would make PERSIST = 4 unreachable at WINDOW = 4, because a bend stays inside a four-sample window for at most three samples.

Software chooses RATIO by WINDOW and SLOPE_MARGIN by the sense noise, because the two do different jobs. A fit over a full window lags a fresh knee. Two samples after a knee of slope ratio r that falls on a sample, the noiseless fit reaches ``1 + (r - 1)(3m - 5) / N_m`` of the baseline, which for r = 1.6 is 1.42 at m = 4 and only 1.14 at m = 8. To confirm such a knee within two samples, RATIO must lie below that figure for m = WINDOW, and we place it about halfway:

``RATIO = 16 + floor(4.8 (3 WINDOW - 5) / N_WINDOW)``, which is 0x13, 0x12, 0x11, 0x11 and 0x11 for WINDOW 4 to 8.

The noise is then left to the margin term, which is largest where the fit is shortest. SLOPE_MARGIN is set to about 2.4 standard deviations of the four-sample slope for the board's own sense noise, so 0x18 for ±2 LSB.

At a coarse sense scale RATIO no longer lifts the threshold clear of the noise, so the margin term has to do it, and a long fit then lags a knee by more than the margin leaves room for. Let h be the healthy slope at the board's lowest Vin, in LSB per sample, and sigma_4 the standard deviation of the four-sample slope for the board's sense noise, in LSB per sample (``sqrt(u (u + 1) / 15)`` for noise spread evenly over the integers from -u to u LSB, so 0.632 for ±2 LSB). The scale is coarse where ``(RATIO - 16) * h / 16`` is below one third of an LSB per sample, with RATIO by WINDOW as above. There the settings are:

- FIT = 4, so every decision uses a fit over the newest four samples;
- ``SLOPE_MARGIN = round(48 * sigma_4)``, about 3 standard deviations, which is 0x1E for ±2 LSB;
- RATIO keeps its value by WINDOW.

Elsewhere FIT stays 0 and SLOPE_MARGIN is set as in the paragraph before. A board takes h at its highest Vout and, where its inductors spread, on its phase with the largest inductance, whose slope is the lowest. For example, an 8-bit sense of 100 mA per LSB on a 150 nH phase from 7 V to 1.1 V has h = 3.5. At WINDOW 6 (RATIO 0x11) RATIO adds only 0.22 LSB per sample, so the scale is coarse and FIT is 4 with SLOPE_MARGIN 0x1E. At WINDOW 4 (RATIO 0x13) it adds 0.66, so FIT stays 0 and SLOPE_MARGIN 0x18. At 10 bits h is 14, and FIT 0 and 0x18 hold at every window. RATIO is not raised to 0x13 with the shorter fit, because it would lift the threshold with the healthy slope and lose knees at high Vin, while the noise that the margin holds back does not grow with Vin. Together RATIO 0x11 and 0x1E lift the four-sample threshold by 2.1 LSB per sample at the lowest Vin, close to the 2.2 of WINDOW 4 with its own settings. Even so, at such a scale a knee of 1.6 cannot be told from noise within two samples at 0.1% false in 98% of cycles (see the design review, section "Decision bound at 8-bit samples").

BASE_SHIFT follows the same h, taken at the board's lowest Vin and highest Vout on its phase with the largest inductance, tolerance included. Where a quarter of h is less than two standard deviations of the early slope (``h < 8 sigma_4``, 5.1 LSB per sample for ±2 LSB), the teaching window of a quarter of B on either side holds only the middle of F's spread. The mean of the cycles it keeps then barely follows the slope, so the correction wanders by about ``16 sigma_4 / sqrt(2^(BASE_SHIFT+1))`` Q.4, 2.5 at BASE_SHIFT 3 and 0.9 at 6 for ±2 LSB. A baseline a few percent under the healthy slope lets noise pass the ratio test, and a long pulse offers many decisions: about 50 per pulse at 5 V in and PERIOD 1500 on an 8-bit board against 12 at PERIOD 450. There BASE_SHIFT is 6. Elsewhere it keeps its reset value 3, which learns eight times faster. The slower correction takes time to learn. The window also weakens the pull of each taught cycle at such a scale, and about one cycle in three teaches, so an INV_L 10 % off its inductor is 63 % learned after about 600 to 1,100 cycles and 90 % after 1,300 to 2,400 (2 to 8 ms at 300 kHz), against about 100 and 260 cycles at BASE_SHIFT 3, in a model of the teaching rule with ±2 LSB of uniform noise at h = 2.1 and 2.5. Clean cycles of an inductor softer than its INV_L may be cut meanwhile, and after a large change of input (see above) the correction is taught again as slowly. For example, the 8-bit board of the example above (h = 3.5) takes BASE_SHIFT 6. The test boards at 5 V in and 0.75 V out have h = 2.5 at 150 nH and 2.1 at 180 nH with 8-bit samples and 5.04 at 150 nH with 9-bit samples, so they take 6, and h = 10 at 150 nH with 10-bit samples, where BASE_SHIFT stays 3. The 9-bit board lies just under the bound at 0.75 V out and just over it at 0.55 V (5.27), where either setting serves.

Peak test: a post-blanking sample with ``x >= KNEE - KNEE_MARGIN`` (compared as signed numbers one bit wider) requests truncation in peak mode, and also in slope mode when PEAK_BACKSTOP is set. KNEE is the learned knee current latched at the start. A sample cannot read above the trimmed full scale of the sense, so a limit above it is never reached, and a board that relies on the peak test keeps KNEE_INIT - KNEE_MARGIN at or under that full scale, as it does OCP_LIMIT.

Mode
~~~~

With ``hs_on[p]`` high from clock r for TON clocks, a strobe in clock t with ``t - r >= BLANK`` is useful when ``t + ADC_LAT + 5 < r + TON``, that is, its truncation would shorten the pulse. Usefulness follows the strobe's timing alone, because the mode is set before any code of the on-time exists, so a strobe whose conversion later reads code zero still counts. The cycle is in slope mode when it has at least ``3 + PERSIST`` useful strobes and in peak mode otherwise.

In peak mode the phase also checks before the pulse, so that it can end the pulse before the predicted current reaches the limit. The prediction starts from the current at the rise of ``hs_on``, which is worked out from the newest off-time sample and the slope at which the current falls until the high side turns on.

A slope-mode cycle makes the same check, but its request acts only when the pulse it leaves would be in peak mode, that is when an on-time of ``c + 1 - r`` clocks (c the request clock below) would have fewer than ``3 + PERSIST`` useful strobes. Such a cycle reaches the limit before its slope tests could confirm a knee. This happens when a phase that has been cut at its limit starts its pulse near the knee, so that the current crosses it inside the blanking time, where no post-blanking sample can show the bend. Without the check such a pulse would run its whole on-time into saturation whenever PEAK_BACKSTOP is clear, and with PEAK_BACKSTOP set the sampled peak test would end it only a latency after the crossing. A slope-mode cycle whose predicted crossing leaves enough useful strobes is left to its slope tests, so its pre-check raises nothing.

The pre-check works in 1/256 LSB, two bits finer than the baseline, because at long on-times the floor of E_p alone would move a cut by most of a clock. Alongside E_p, each phase has a rise R_p, an off-time fall F_p, both in 1/256 LSB per clock (Q.6 LSB per sample), and a dead-time fall D_p in 1/256 LSB. With ``REF = floor(VREF * VREF_SCALE / 1024)`` and ``P = max(0, VIN - REF) * INV_L_p``,

- ``R_p = min(131071, ceil(P / 1024))``;
- ``F_p = min(131071, floor(REF * INV_L_p / 1024))``;
- ``D_p = floor(DIODE * DT_LH * INV_L_p / 1024)``.

R_p, F_p and D_p in clock c use the Vin code, ``vref_code`` and the active settings of clock c - 4, as E_p does. F_p is the fall while the low side conducts, and D_p is the extra fall while the low side's body diode carries the current through DT_LH. DIODE is the diode's forward drop in Vin codes. With DIODE zero (its reset value) the dead time is counted at the off-time slope, so the prediction is high by the diode's share and the cut can only come earlier.

The two formulas take Vout as REF, which holds while the rail is near its reference. When ERR_SCALE is not zero, a rail that has sagged is taken at the Vout that the error samples show. ERR_SCALE is the error LSB in reference codes, unsigned Q4.4 (4.0 on the reference board, where the error LSB is 2 mV and the reference code 0.5 mV). In clock c let e be the newest error sample whose valid came in clock c - 7 or earlier, accepted or not, and take ERR_SCALE, VREF_SCALE and ``vref_code`` (VREF) of clock c - 6. The error rule is on in clock c when that ERR_SCALE is not zero and at least one error valid has come since reset in clock c - 7 or earlier. The sample is low when ``e > PG_WIN``, with the PG_WIN active in the sample's valid clock (the same test as the window below, applied to this sample). When the error rule is on and the sample is low, R_p and F_p of clock c are worked out from

``V = floor( max(0, 16 VREF - e * ERR_SCALE) * VREF_SCALE / 16384 )`` for e below 255, and ``V = 0`` for e = 255,

instead of REF:

- ``R_p = min(131071, ceil(max(0, VIN - V) * INV_L_p / 1024))``;
- ``F_p = min(131071, floor(V * INV_L_p / 1024))``,

with VIN and INV_L_p of clock c - 4 as before. Otherwise R_p and F_p are the ones given above, with REF of clock c - 4. E_p takes the same V (see Baseline), and D_p does not depend on the error rule. Here e is positive, so ``e * ERR_SCALE`` is at most 65025 and ``16 VREF`` at most 65520, both in 1/16 reference code, and V is at most REF's largest value (14 bits). V is rounded down, and a lower V raises R_p and lowers F_p, so the rounding can only cut early.

For example, at 12 V in and 0.75 V out (VREF 1500, VREF_SCALE 102) with ERR_SCALE 0x40, a sample e = 40 (80 mV low) gives ``16 * 1500 - 40 * 64 = 21440``, V = floor(21440 * 102 / 16384) = 133 (0.665 V), against REF = 149.

The error code stops at 255 (510 mV on the reference board), so a sample at 255 only says that Vout is at least that far below the reference. The formula would then give a V above Vout by any amount, and a V above Vout lowers R_p and raises F_p, which cuts late. For example, in a soft start at 5 V in and PERIOD 450 towards VREF_TARGET 1800 into a load above the capacity of the limit (UVP is masked in soft start), a rail at 0.25 V gives e = 255 and V = 0.39 V. With J + k about 36 the prediction comes out about 3 LSB low, and the cut lands about a clock late. A sample at the ceiling therefore takes V = 0, the steepest rise and no fall from Vout. The prediction is then high by the fall that Vout would give, so such a cycle can only cut early, at any depth of sag. D still counts, because the diode's drop adds to the fall at any Vout.

A cycle latches the R_p, F_p and D_p of its start clock as its R_s, F and D, and whether the error rule was on in its start clock. It is in the window when the newest error sample whose valid came before its start clock has ``e <= PG_WIN``, with the PG_WIN active in that sample's valid clock, that is when Vout was at most PG_WIN below the reference. Every error valid counts, accepted or not, and no cycle is in the window before the first error valid after reset. A cycle counts the fall when it is settled (below) and either is in the window or had the error rule on in its start clock. Its rise is ``R = max(0, R_s + 4 C_p)``, with C_p the correction that its baseline B uses, so R is four times B with the fraction of E_p kept and rounded up.

With ERR_SCALE zero (its reset value) the error rule is never on and the pre-check works from the reference alone. The reference stands for Vout only while the rail is in its window. A rail that sags under a peak limit falls more slowly in the off-time than the reference says and rises faster in the on-time, so a prediction from the reference would come out low and cut late. For example, with the rail at 0.33 V against a 0.55 V reference, the fall over 14 clocks is over-counted by 2 LSB. A cycle out of the window therefore takes the sample itself as the current at the rise and counts no fall at all. This is safe but costly. The prediction is high by the whole fall, 4.3 to 5.6 LSB per pulse at 4 MHz and 12 V in on the reference board, so six knee-limited phases carry 0.65 to 0.85 A less than in the window. A rail that dips past PG_WIN under a load step inside that band then has every pulse cut short of the limit and climbs back slowly, if at all. The error rule gives such a cycle its fall back, counted with the rise at the Vout of its error sample. A rail above its reference stays in the window, because there the reference over-counts the rise and under-counts the fall, which can only cut early.

We tried two other rules. Letting the current rise as if Vout were zero out of the window can never cut late, but it cut about three clocks early at 12 V in, and a rail that dipped under a load step then stayed down at 0.677 V. Taking the window from ``pgood`` instead would keep the pre-check cautious for PG_DEB samples after the rail is back, and would also drop it for a rail above its reference, where the prediction is safe.

Let x be the newest sample of the phase on its lane by clock s + 2, drop markers not counted, and a the clock in which it was on the lane. The cycle makes a pre-check only when all of the following hold:

- x is an off-time sample;
- the tag of x carries the previous cycle's id, which is the new id minus one, modulo 16;
- a is s - 60 or later;
- the strobe of x, in clock ``a - 3 - ADC_LAT`` with the cycle's ADC_LAT, is not before the newest clock f up to s + 2 in which ``hs_on[p]`` fell (high in clock f - 1 and low in clock f). The rule holds when ``hs_on[p]`` has not fallen since reset.

A cycle that fails one of these gets no pre-check request, and its peak test during the pulse still acts. The last two rules keep a sample that was taken before the phase's last pulse, which shows the current before that pulse's rise, from cutting late.

A commit can also make the sample stale, because it may have been taken under an old period, ADC_LAT, knee or KNEE_MARGIN. A cycle is settled when no commit activated between the phase's previous start s' and its own start, that is, no activating wrap clock w with ``s' <= w < s``. The first cycle of a phase after reset has no previous start and is not settled. A cycle that is not settled still makes its pre-check, but counts no fall, with the error rule or without it, which can only cut early whatever was in force when x was taken. This also covers the knee load of an activation, because a start in clock w + 1 still latches the old knee. A first version made no pre-check at all in such a cycle, which left a 4 MHz pulse without protection after every commit, a DVFS step included, because at that on-time the peak test cannot act.

The strobe of x came in clock ``a - 3 - ADC_LAT``, and x is the current at the end of that clock. Up to the rise ``r = s + 1 + DT_LH`` the current falls for

``k = (s + 2 - a) + 1 + DT_LH + ADC_LAT``

clocks, with the cycle's DT_LH and ADC_LAT. With ``L = KNEE - KNEE_MARGIN``, the gap between the limit and the current at the rise, in 1/256 LSB, is

``G = 256 (L - x) - 128 + F k + D`` for a cycle that counts the fall, and ``G = 256 (L - x) - 128`` otherwise.

The term -128 takes the sample half an LSB above its code, which covers the rounding of the conversion and the trim. The current after j clocks of ``hs_on`` is predicted as ``(256 L - G + R j) / 256``. The pulse may run for J clocks, the largest j >= 0 with ``R j < G``, or zero when G is zero or negative. J is unbounded when R is zero and G is positive. G and J are exact, and every rounding of the rule (the half LSB, R_p rounded up, F_p and D_p rounded down) makes the prediction higher, so the rule itself never cuts late.

The pre-check request carries the new cycle's id and is raised in clock

``c = max(start + PRECHECK_LAT, r - 1 + J)``, with ``r = start + 1 + DT_LH`` the rise of ``hs_on``.

It is raised only when it shortens the pulse, that is when ``c <= r + TON - 2``, and in slope mode only when, in addition, an on-time of ``c + 1 - r`` clocks would have fewer than ``3 + PERSIST`` useful strobes. This holds when ``J < TON`` (the full pulse is predicted to reach L, ``R * TON >= G``) and ``DT_LH + TON > PRECHECK_LAT``, so a skipped pulse, a pulse predicted to end below L and a pulse that ends before the pre-check can act get no request. A request in clock r - 1 + J leaves exactly J clocks of ``hs_on``, and with J = 0 it cancels the pulse. That happens only when G is at most R, that is when the current at the rise is predicted at or above L or a single clock would reach it. When r - 1 + J falls before ``start + PRECHECK_LAT``, the request comes in that clock and cancels the pulse (c < r) or ends it after ``c + 1 - r`` clocks. Truncation overrides MIN_ON, so a pulse ended by the pre-check can be shorter than MIN_ON.

A pre-check request that is raised counts as raised in clock c. A peak hit whose request falls before c raises the cycle's request, and the pre-check then raises nothing. A peak hit whose request would fall in clock c or later raises nothing of its own, and a slope confirmation whose request falls in clock c is the same request and teaches the knee as any confirmation does. A peak hit during the pulse therefore still ends it early when the current rises faster than predicted. In a cycle whose pre-check raises no request, a slope-mode cycle whose request is withheld included, peak hits act as they would without the pre-check. A pre-check request that comes after the pulse has ended (after a kill, for example) counts in ``CNT_LATE`` like any other late request.

For example, take the regulation board at 12 V in and 0.75 V out (Vin code 2400, VREF 1500, VREF_SCALE 102, INV_L 777), so REF = 149, P = 2251 * 777 = 1749027, R_s = 1709 and F = 113. With a correction C_p = 2 the rise is R = 1717, DT_LH is 8, ADC_LAT 4, L = 280 and TON = 28. An off-time sample x = 101 that was on the lane in clock s + 1 fell for k = 1 + 1 + 8 + 4 = 14 clocks, so with DIODE zero G = 256 * 179 - 128 + 113 * 14 = 47278. The pulse may run J = 27 clocks (1717 * 27 = 46359 is below G, while 1717 * 28 = 48076 is not), the request comes in clock r + 26 = s + 35, and the pulse delivers 27 of its 28 clocks. With DIODE 140 (0.7 V at 5 mV per code), D = floor(140 * 8 * 777 / 1024) = 849, G = 48127 and J = 28, so the pulse is left whole. With x = 300 instead, G is negative, J = 0 and the request in clock s + 8 cancels the pulse.

The error of the prediction, counted in clocks of cut position, is the error of the predicted current divided by the rise per clock R / 256. The table is for cycles in the window. A prediction that is high cuts early and one that is low cuts late. A cut lands exactly in the clock in which the uncut pulse would have crossed L when the prediction is exact, and it comes ``ceil(e / (R / 256))`` clocks early at most for a prediction e LSB high. The table gives each term on the board of the load-step section with 10-bit samples (25 mA per LSB), 150 nH, DT_LH 8 and ADC_LAT 4, where the current rises by 6.7 LSB per clock at 12 V in and 0.75 V out and by 2.52 LSB per clock at 5 V in.

==========================================  =====================  ======  ===============  ===============
term                                        size in LSB            effect  12 V, clocks     5 V, clocks
==========================================  =====================  ======  ===============  ===============
floor in F_p                                below k / 256          early   below 0.01       below 0.03
floor in D_p                                below 1 / 256          early   0                0
R_p rounded up                              below J / 256          early   below 0.02       below 0.21
rounding of x with the half-LSB term        0 to 1                 early   0 to 0.15        0 to 0.4
sense noise of n LSB                        n                      either  0.15 n           0.4 n
body diode with DIODE zero                  DT_LH * Vd / L         early   0.5              1.3
DIODE above the diode's real drop by 0.2 V  0.12 DT_LH             late    0.07             0.2
resistive drop at 7 A, off-time fall        3 % of F k             early   0.03             0.08
resistive drop on the rise, 5 A to 10 A     0.4 to 0.8 % of R J    early   0.04 (J 28)      0.6 to 1.2 (J 135)
Vout PG_WIN (32 mV) under the reference     0.019 (J + k)          late    0.12 (J 28)      1.1 (J 135)
inductance off its INV_L by 20 %            20 % of F k            either  0.2              0.5
the same on the rise, until C has learned   0.2 J clocks           either  5.6 (J 28)       27 (J 135)
==========================================  =====================  ======  ===============  ===============

The rule's own rounding (the first four terms) adds at most about 1.6 LSB and always towards an early cut. With a noiseless sample, an inductor at its INV_L and DIODE matching the board, a cut therefore lands at most ``ceil(410 / R)`` clocks early (one clock where R is 410 or more) and never late, as long as the plant's own terms stay under about a clock. Three of them do not at long on-times. A 135-clock rise at 5 V in (a 300 kHz pulse held in peak mode by a long blanking time) is 1.5 to 2.9 LSB lower than R says through the resistive drop, so some cuts come two clocks early, and a rail PG_WIN below its reference in the window can make a cut one clock late. In normal operation such a pulse is in slope mode, where the pre-check acts only when the current starts near the limit. The inductance tolerance on the rise is the largest term until the correction C_p has learned the phase's real slope, and at 4 MHz a peak-mode phase never teaches it. A board whose inductors spread must therefore give the peak limit a margin. In peak mode KNEE_MARGIN must be at least the peak sense noise n, in LSB and rounded up, plus ``s / (1 - s) (R / 256) J`` for inductors that may lie a fraction s below the inductance of their INV_L, with J the longest peak-mode run. The second term is zero when every INV_L_p matches its own inductor. For example, ±2 LSB of noise and inductors at their INV_L give 2, and inductors at ±20 % (s / (1 - s) = 0.25) add about 12 LSB at 4 MHz and 12 V on the reference board. DIODE is set from the lowest drop that the body diode shows, because a setting above the real drop cuts late. With DIODE zero the body diode is a known bias towards early cuts, and at 5 V in with DT_LH 8 it alone can make a cut two clocks early. In a cycle that counts no fall (not settled, or out of the window with ERR_SCALE zero) the prediction is high by the whole fall, less what a sag adds to the rise, so its cuts come up to about a clock early at 12 V in and up to three clocks early at 5 V.

This lets the peak limit act at high Vin, low Vout and 4 MHz, where the on-time is shorter than the truncation latency.

Out of the window under the error rule, the terms of the table hold as they are except the last Vout term, which is replaced by the terms below. A Vout error of 1 mV over one clock moves the current through 150 nH by 14.8 µA, so it moves the prediction by ``0.00059 (J + k)`` LSB.

===========================================  ============================  ======  ============  ============
term                                         size in LSB                   effect  12 V, clocks  5 V, clocks
===========================================  ============================  ======  ============  ============
V rounded down to a Vin code (0 to 5 mV)     0 to 0.003 (J + k)            early   0 to 0.02     0 to 0.18
rounding of the error code (1 mV)            0.0006 (J + k)                either  0.004         0.04
ERR_SCALE 1 % off the board, 100 mV sag      0.0006 (J + k)                either  0.004         0.04
rail falling 0.067 mV per clock after it     0.00004 (23 + J + k) (J + k)  late    0.02 (J 28)   0.4 (J 135)
newest sample low, older one within PG_WIN   as the PG_WIN term above      late    0.12 (J 28)   1.1 (J 135)
===========================================  ============================  ======  ============  ============

The sample is taken 7 to 23 clocks before the start (an error valid every 16 clocks), plus the error converter's own latency. The fourth term takes the fastest fall of the board, 18 A of load above the phases' current on 600 µF, over the sample's age and the pulse, and a slower converter adds its latency to that age. The last term covers a rail that has just left the window: for that cycle V is still REF, as in the window. The terms take e below 255. A sample at the code ceiling adds no late term, because V = 0 lies below every Vout, and the cycle is early by ``0.00059 Vout (J + k)`` LSB with Vout in mV. Together the new terms stay under a tenth of a clock at 12 V in and under about half a clock at 5 V in, so a cycle out of the window cuts as a cycle in the window does, instead of up to three clocks early. It also loses the margin that the missing fall gave it, so sense noise on x now reaches the limit out of the window as it does in it. ERR_SCALE must therefore go with the KNEE_MARGIN that the peak-mode rule above gives. For example, the top-level test ``peak_fallback`` (±2 LSB of noise, 6 A knees, PERIOD 112) lets 491 of 1061 pulses saturate uncut with ERR_SCALE 0x40 and KNEE_MARGIN 0, by at most 0.04 A, and none with KNEE_MARGIN 2. Run with ERR_SCALE 0x40, the sweep of the top-level test ``precheck_position`` at PERIOD 450 lands every cut with Vout more than 10 mV below the reference 0 or 1 clock early, at 12 V and at 5 V in, where at 5 V such cuts landed up to three clocks early with ERR_SCALE zero. At PERIOD 1500 and 5 V in they land at most two clocks early instead of three.

With ERR_SCALE 0x40 a rail that dipped out of the window under a load step comes back as follows on the reference board at 12 V in, PERIOD 112, six phases, every inductor at a 7 A knee (KNEE_INIT 280), no sense noise, KNEE_MARGIN 0 and the recommended settings otherwise. The load is 1 S plus a constant current that has been 3 A for at least 30,000 clocks of RUN and then steps to 36.5 A. That is about 37.2 A in all, 0.8 A under the load at which a slow ramp leaves the window (see Capacity at the limit below), so inside the 0.65 to 0.85 A that cycles without the fall would lose. The rail falls out of PG_WIN within 200 clocks of the step. Vout must be back within PG_WIN (32 mV) of the reference, and ``pgood`` high, within 20,000 clocks of the step, and both must then hold to the end of a 100,000-clock run after it. No protection may trip. With ERR_SCALE zero the same step took about 75,000 clocks to return.


Requests and learning
~~~~~~~~~~~~~~~~~~~~~

The first confirmation or peak hit of a cycle raises the phase's truncation request in the clock after the sample is on the lane, with the sample's cycle id, so ``hs_on`` falls five clocks after the sample's valid (``TRUNC_LAT`` = 5). Later samples of the cycle raise nothing.

A slope confirmation also teaches the knee, unless its sample lies below the knee floor. The floor is ``KNEE_FLOOR = K0 - floor(K0 / 4)``, where K0 is the KNEE_INIT value last loaded into the knee by a load, or 0x1FFF, the reset value of KNEE_INIT, after a reset. With x the confirming sample and ``x >= KNEE_FLOOR``, ``KNEE = KNEE + floor((min(x, K0) - KNEE) / 2^KNEE_SHIFT)``, taking effect before the phase's next start. The update is made in the clock after the sample is on the lane, which is the clock of its request. A confirmation with x below the floor changes nothing. Peak hits teach nothing.

For a positive K0 the knee therefore stays between three quarters of K0 and K0, and one update lowers it by at most ``(KNEE - KNEE_FLOOR) / 2^KNEE_SHIFT`` rounded up. The cap is there because a confirming sample lies past the bend by up to the detection latency, so a knee learned upwards from it would put the peak limit and the pre-check's limit above the inductor's real knee, and a pulse cut there would already be saturating. KNEE_INIT is therefore the rating of the inductor at its coolest, and learning only follows the knee down as the part warms. A false confirmation far down the ramp cannot move it at all. With K0 = 200 the floor is 150, and a confirmation at x = 120 leaves the knee alone. With the reset value 0x1FFF the floor (6144) is above every current, so the knee learns only after software has loaded a KNEE_INIT near the inductor's rating.

Capacity at the limit
~~~~~~~~~~~~~~~~~~~~~

A phase whose every pulse is cut carries a mean current that the cut current, the period and the two slopes fix, whatever the loop commands. Let I be that mean, R the inductor's DCR plus one switch's on-resistance, ``a = Vout + I R``, ``b = Vin - Vout - I R`` and t_clk the clock period. Below its knee I_k the inductor has inductance L, so the current rises by ``b t_clk / L`` and falls by ``a t_clk / L`` per clock. Above the knee the inductance drops to L / s and both slopes are s times steeper (s = 2 on the board of the top-level testbench). The body diode adds ``Vd (DT_LH + DT_HL) t_clk / L`` to the fall of each period. In continuous conduction, with every pulse cut at the current I_p and ``T = PERIOD t_clk``:

- When I_p is at or under the knee (peak mode, I_p at most KNEE - KNEE_MARGIN), the ripple is ``dI = (a T + Vd (DT_LH + DT_HL) t_clk) b / (L Vin)`` and the phase carries ``I_p - dI / 2``.
- When I_p lies above the knee (slope mode, where the cut follows the knee by the detection latency), the current spends ``t_s = (I_p - I_k) L Vin / (s a b)`` of the period above the knee, at a mean of ``(I_p + I_k) / 2``. The rest of the period, ``T - t_s``, is a triangle from I_k down by ``(T - t_s) a b / (L Vin)`` and back, and the phase carries the time-weighted mean of the two parts.

N such phases carry N times that mean, and it grows as Vout falls. A larger load pulls the rail down until the capacity meets it, and when that point lies below the UVP threshold, UVP trips and the sequencer goes through FAULT_WAIT and retries (hiccup). The loop cannot prevent it, because every pulse already ends at its limit.

On the reference board of the load-step section (150 nH, 3.6 mOhm, 0.7 V diodes, DT_LH and DT_HL 4) at 12 V in and 0.75 V out with every knee at 7 A:

- At PERIOD 112 in peak mode with KNEE 280 and KNEE_MARGIN 0 (I_p = 7 A), a = 0.773 V, b = 11.23 V and dI = 1.28 A, so a phase carries 6.36 A and six carry 38.2 A. A pre-check cut one clock early lowers the peak by 0.17 A, so the figure lies between 37.2 and 38.2 A. In the top-level test ``capacity_limit_4m`` a constant load raised by 25 mA every 2,000 clocks takes the rail out of PG_WIN at 37.3 A, 38.0 A with the 1 S load, in both simulators (37.325 A and 38.04 A in the simulator, 37.300 A and 38.02 A under Verilator).
- At PERIOD 1500 in slope mode, with the recommended PERSIST 1, the cuts land at 11.3 A to 11.4 A. At 11.3 A, with a = 0.755 V, the current spends 205 clocks above the knee and falls to -6.7 A, so a phase carries 1.40 A and six carry 8.4 A at 0.75 V. At the UVP threshold (0.622 V, a = 0.632 V) the valley rises to -4.2 A and six phases carry 15.9 A. In the top-level test ``capacity_limit_300k``, with a constant load raised by 0.1 A every 6,000 clocks, the rail is out of PG_WIN at a constant load of 9.4 A and UVP trips at 14.4 A in the simulator, and at 9.2 A and 14.8 A under Verilator, each with the 1 S load besides (10.1 A and 15.0 A in all in the simulator, 9.9 A and 15.4 A under Verilator). The trip comes 0.9 A under the 15.9 A that the formula gives for the mean cut of 11.308 A in the simulator, and 0.6 A under the 16.0 A that it gives for the mean cut of 11.334 A under Verilator. The formula gives the mean of ideal ramps and takes the resistive drop at the mean current, while UVP acts on a Vout sample that the ripple of the output also moves. A load of 24.75 A (24 A and the 1 S load at 0.75 V) therefore ends in UVP and hiccup on this rail.

PWM
---

Master counter
~~~~~~~~~~~~~~

A master counter runs from 0 to PERIOD - 1 whenever the block is out of reset. The clock in which it holds PERIOD - 1 is the wrap clock, and the edge that ends it is the wrap edge, where the active set, the phase mask and the interleave offsets change. A frame is the time from one wrap edge to the next.

Cycle
~~~~~

Phase p starts in the clock in which the master counter equals its offset, the phase is in the active mask, the sequencer runs, the loop is ready and no kill is asserted. The loop is ready from the clock in which its first command since it last stopped is on the duty output (a soft start begins switching with the preloaded command, not with a zero command whose skipped pulses would hold the low sides on against a precharged output). Let s be that clock. On the edge ending s the phase latches its settings and the cycle id steps by one, modulo 16. The cycle id is zero after reset, so the first cycle has id 1. The on-time of the cycle is known in clock s + 3. ``ls_on`` is low from clock s + 1. ``hs_on`` is high from clock ``r = s + 1 + DT_LH`` for TON clocks, and ``ls_on`` rises ``DT_HL`` clocks after ``hs_on`` falls and stays high until the next start.

The on-time is computed from the duty command D and the phase's trim T in clock s, and the latched PERIOD:

1. ``y = floor((D + T) * P / 4096)``, a Q.4 count of clocks, with P the latched PERIOD, or ``floor(PERIOD / 2) - floor(PERIOD / 32)`` for a first pulse and ``PERIOD + floor(PERIOD / 8)`` for a second pulse (see below). When ``D + T <= 0`` the pulse is skipped.
2. With ``UB = min(MAX_ON, PERIOD - DT_LH - DT_HL - MIN_OFF)``, TON is UB when ``y >= 16 UB`` or when MIN_ON exceeds UB.
3. When ``y < 16 MIN_ON``, the phase adds y to its low-duty accumulator L, zero after reset. If L then reaches ``16 MIN_ON``, TON is MIN_ON and L drops by ``16 MIN_ON``, and otherwise the pulse is skipped.
4. Otherwise a four-bit accumulator per phase, zero after reset, adds ``y mod 16``, and TON is ``floor(y / 16)`` plus its carry. Cycles under steps 1 to 3 leave it unchanged, and cycles outside step 3 leave L unchanged.

A start in clock s gives a first pulse when the sequencer is in SOFT_START in clock s and the phase is idle in clock s. The next start of the same phase gives a second pulse when the phase has not been idle since the first pulse, whatever the sequencer state. Every other start uses PERIOD itself. The changed y goes through steps 2 to 4 like any other, so a first pulse can fall under MIN_ON and be skipped or given MIN_ON by the low-duty accumulator, and the reports, the truncation and every other user of the on-time see the resulting TON.

A phase is idle from reset, and from the clock after the edge on which it parks (see Inactive phases) or on which a kill ends its cycle with both enables low (see Kill), up to and including the clock of its next start. A phase in any part of a cycle, its low-side time included, is not idle.

An idle phase starts from zero inductor current, so a full first pulse would leave its current centred half a ripple above the steady waveform, and on an unloaded rail that surplus charges the output. At 12 V in and PERIOD 1500 it is half of the 15 A ripple of each phase. A half pulse ends at the peak of the steady waveform and leaves no offset, but the output still takes the charge of each phase's first half ripple while the phases after it have not started. The first pulse is therefore a thirty-second of the full pulse shorter than half, and the second pulse is an eighth longer than the full pulse. The pair leaves an intended net offset. In an ideal unloaded phase at 12 V in and PERIOD 1500 the first pulse ends its period 1.0 A below the steady waveform and the second pulse adds 2.0 A (an eighth of the 16 A that Vin drives through the inductor in a full on-time), so the phase runs on 1.0 A above the steady waveform, about 6 A over six phases. That charge makes up for the first half ripples that the output has given while the later phases had not started, and the loop takes the offset out in soft start. On the reference board at 12 V in and PERIOD 1500, unloaded from a 0.72 V precharge, the lowest Vout in soft start was 0.687 V with a full first pulse, 0.699 V with a half pulse, and with this first pulse 0.6985 V, 0.7021 V and 0.7075 V with second pulses a thirty-second, a sixteenth and an eighth longer than the full pulse, against a bound of 0.705 V.

Over 16 consecutive cycles with one command in the range of step 4, the average of TON equals ``y / 16`` exactly. Below MIN_ON the phase gives MIN_ON pulses at the density that averages ``y / 16``, within one pulse over any run. For example, at PERIOD 112 and MIN_ON 4 a command of 1 % (y = 17) gives a 4-clock pulse in about one cycle of four instead of in every cycle, which would be 3.6 % and lift a soft start from 0 V into OVP.

A skipped pulse keeps ``hs_on`` low and raises ``ls_on`` at clock r + DT_HL, unless the cycle is held.

In steady state no start comes early. After a period or offset change a start may come while the phase is still in its on-time, its DT_HL time or fewer than MIN_OFF clocks into its ``ls_on`` time (counting the start clock, with the previous cycle's MIN_OFF). That start is deferred to the first clock in which they are all done, and ``CNT_DEFER`` counts it. A start that comes while another is deferred is dropped and counted in ``CNT_START_DROP``. A start that comes in the clock in which the deferred start goes ahead is that same start and is not dropped. A deferred start goes ahead only if the phase is still active, the sequencer runs and no kill is asserted, and otherwise the phase parks when it is done. A kill clears a deferred start without counting a drop.

Held cycles
~~~~~~~~~~~

A skipped cycle has no ``hs_on`` edge and needs no dead time. If it opened the low side anyway, a negative inductor current would flow through the high side's body diode and hold the switch node at Vin for both dead times, which at PERIOD 112 and 12 V in is about 0.86 V of average on a rail that is being lowered. A skipped cycle whose start comes from the low-side time therefore keeps the low side on. A start comes from the low-side time when ``ls_on`` is high in its clock s, which is true of every start except that of an idle phase. There are two cases:

1. When ``D + T <= 0`` in clock s, the cycle is held from clock s + 1 and ``ls_on`` never falls.
2. Otherwise, when TON is zero (skipped by step 3, or UB zero) and in clock s + 3 the phase is still in its DT_LH time and no kill is asserted, the cycle is held from clock s + 4. ``ls_on`` is low in clocks s + 1 to s + 3 and high from s + 4.

A held cycle keeps ``ls_on`` high up to the end of its DT_HL time, after which its low-side time follows as usual. Apart from ``ls_on``, a held cycle runs exactly as the same cycle without the hold. Its report comes in clock r (c + 1 or s + 3 if it is ended early), its low-side time and MIN_OFF count from clock r + DT_HL as for any skipped pulse, so a start is deferred and a phase parks at the same clocks, and the cycle id, the accumulators and the first and second pulse marks change as they would. The start of an idle phase is never held, so a first pulse that is skipped raises ``ls_on`` at r + DT_HL. A second pulse that is skipped is held like any other.

For example, with DT_LH = DT_HL = 4 and MIN_OFF = 8, a cycle started in clock 100 from the low-side time with ``D + T = 0`` has ``ls_on`` high in every clock, reports in clock 105, and allows the next start from clock 116. With D + T positive but TON zero from the low-duty accumulator, ``ls_on`` is low in clocks 101 to 103 only.

Truncation
~~~~~~~~~~

A request in clock c whose cycle id equals the phase's current one forces ``hs_on`` low from clock c + 1, or cancels the pulse if it comes between s + 1 and r - 1, also for a pulse that would have been skipped. ``ls_on`` rises DT_HL clocks after ``hs_on`` falls, or DT_HL clocks after c + 1 for a cancelled pulse. In a held cycle a request cancels the would-be pulse and is reported in the same way, but ``ls_on`` stays high. A request in clock s + 1 or s + 2 ends the DT_LH time, so the phase is in its DT_HL time in clock s + 3 and the cycle is held only under case 1 of Held cycles. A request in clock s + 3 does not prevent case 2. Truncation overrides MIN_ON. A request in the last high clock still counts as a truncation. A request in clock s is compared with the id of the cycle that is ending. A request for the current cycle after its pulse ended counts in ``CNT_LATE``. A request with any other cycle id counts in ``CNT_STALE`` and changes nothing.

Kill
~~~~

A kill from the sequencer forces every ``hs_on`` low from the next clock. It has two kinds. With the cutting kind (UVP, OCP, the saturation fault, and an OVP fault whose discharge has ended) ``ls_on`` goes low with it, so every phase is idle from the clock after the kill reaches it. With the discharging kind (an OVP fault until its discharge ends, and the release brake) an active phase in its DT_LH time or on-time goes through its DT_HL time and then holds ``ls_on`` high, which discharges the output. A phase that is out of the active mask goes to both enables low instead, even if its low side was on, and an idle phase stays idle. A held cycle meets a kill in clock c as the low-side time does. A cutting kill, and a discharging kill of a phase outside the active mask, take both enables low from c + 1, and the phase is idle from c + 1. A discharging kill of a phase in the mask keeps ``ls_on`` high, and the phase goes on through its DT_HL time into its low-side time. No phase starts while a kill is asserted, and a killed phase returns at its first start after the kill is released, so neither dead time is ever cut.

Reports
~~~~~~~

In the first clock in which ``hs_on`` is low again (r + TON for a full pulse, c + 1 after a truncation or kill in clock c, r for a skipped pulse, and s + 3 for a pulse cancelled before s + 3), the phase reports its cycle id, the commanded TON (zero when skipped), the delivered on-time (clocks ``hs_on`` was high) and whether a truncation request ended it. A pulse ended by a kill reports no truncation. A truncated report counts in the phase's COUNT register and sets ``STATUS.TRUNC``.

Inactive phases
~~~~~~~~~~~~~~~

A phase that leaves the active mask, or any phase when the sequencer stops running, finishes its current cycle and then holds both enables low from the clock after its next would-be start, when the master counter meets its offset. Inactive phases have offset zero. If the phase is still busy then, it parks as soon as it is done, and a start that comes while the parking is pending counts as a dropped start. A phase that is back in the active mask when it is done starts its next cycle then instead of parking, as a deferred start does.

Voltage loop
------------

Error intake
~~~~~~~~~~~~

An error valid in clock t is accepted when no sample was accepted in clocks t - 15 to t - 1, and otherwise discarded and counted in ``CNT_VERR_EARLY``. The first valid after reset is accepted. Accepted samples are numbered n and feed both the compensator and the protection. The sequencer acts on a sample in clock t + 1, so its state, kill and ``pgood`` change from clock t + 2. Samples are accepted in every sequencer state.

Compensator
~~~~~~~~~~~

The loop works in duty, so a change of period leaves the output voltage undisturbed. Values are fixed point in units of 2^-32 duty. For accepted sample n with code e[n]:

``u[n] = sum_{k=0..2} b_k * m[n-k] + sum_{k=1..3} floor(a_k * v[n-k] / 2^22)``

with b_k and a_k the signed 24-bit coefficients of the selected set, and ``m[n] = (16 / 2^K) * sum_{j=0..2^K-1} e[n-j]`` the mean of the last 2^K errors in units of 1/16 LSB, with ``K = min(4, ERR_AVG)`` of clock t. Only samples that reached the compensator since the loop last started count, and missing older ones are zero. With ERR_AVG zero, m[n] is 16 e[n]. The nonlinear path, the set choice and the protection always use e[n] itself.

The mean is there for current balance. The output ripple moves e by an LSB or so within a switching period, and b0 turns each LSB into a step of 266 command LSB (for the vin12 set). Each phase latches the command at its own start, so with ERR_AVG zero the phases see systematically different commands. With ERR_AVG 4, in steady state under 24 A at 12 V in, the command's standard deviation falls from 286 to 91 LSB at PERIOD 1500, from 119 to 16 LSB at PERIOD 450 and from 88 to 27 LSB at PERIOD 112, and the output ripple from 21.6 to 12.1 mV at PERIOD 1500. The price is a delay of about 2^(K-1) samples in the proportional path. The set is B when COEF_SEL is set, or when the nonlinear path is engaged on this sample and NL_USE_B is set, and A otherwise. The settings are those active in clock t. The history part of u[n] (every term but ``b_0 m[n]``) is summed during the interval before sample n with the coefficients of sample n - 1's clock, for both sets, so a new coefficient set acts fully from the second accepted sample after its activation.

The nonlinear term engages when NL_EN is set and ``|e[n]| > NL_THRESH``, and is ``g[n] = sign(e[n]) * NL_GAIN * (|e[n]| - NL_THRESH) * 65536``. It acts outside the recursion.

The command is ``D = clamp(floor((u[n] + g[n] + 32768) / 65536), 0, DUTY_MAX)`` in Q0.16, and it is on the duty output from clock ``t + VLOOP_LAT`` (6) for a valid in clock t, so a phase that starts in that clock uses it.

The history is the delivered duty, ``v[n] = max(0, u[n]) - sf[n]``, and the two older values are lowered by the same amount, ``v[n-1] - sf[n]`` and ``v[n-2] - sf[n]``, before they are used for sample n + 1 and stored in their place. Moving the whole history by the shortfall lowers the next command by ``sf[n] (a1 + a2 + a3)``, which is sf[n] for a compensator with its integrator pole at one, and leaves the faster poles unexcited. Lowering only v[n] would let those poles multiply the drop (by about five for a typical type III set). Each lowered value stops at -2^32, the lowest value of v[n].

A sample whose ``u[n]`` is above ``65536 * DH`` holds the history instead. DH is the highest duty that the PWM can deliver with the settings active in clock t, ``DH = min(DUTY_MAX, floor(UB * RECIP / 65536))``, where ``UB = min(MAX_ON, PERIOD - DT_LH - DT_HL - MIN_OFF)`` is the on-time bound of the PWM section and ``RECIP = floor(2^32 / PERIOD)``. Such a sample still gives its command, but v, the error history (m[n-1] and m[n-2]) and the history part all stay as they were, so sample n + 1 uses the history part of sample n. Its raw error still enters the window of the mean, so it counts in m of the samples after it. The pending losses and FF that it took are dropped, and if it is the first sample after a preload, the next sample is treated as the first. The command itself is still clamped with DUTY_MAX only. For example, at PERIOD 112 with both dead times at 8 and MIN_OFF 60, UB is 36 clocks and DH is 0x5249, so a sample with u above 0.32 holds the history even when DUTY_MAX is 0xE000.

We hold rather than clamp, because clamping only v[n] lets the fast poles turn the clamp into a drop several times its size, and clamping all three values rectifies the kicks of the lead network into a drift down. In a run that brought DH from above the command to 0.143, the first made the command fall from 0.160 to 0.080 within six samples and the second walked it to zero within 30,000 clocks.

Shortfall
~~~~~~~~~

The loop counts only the duty that no active phase delivered. While one phase still delivers the whole command, a higher command still raises the output, so the integrator has to keep its action. If the loop took the losses of a few phases out of its history anyway, a steady loss would leave a steady error, because the history only comes back through the integral gain ``b0 + b1 + b2``. For example, on the rail of the top-level testbench at PERIOD 450 with every knee at 7 A, an earlier revision cut about one pulse in 30 under 24 A, and because its loop counted each cut, the rail settled 37 mV low. In the top-level test ``regulate_trunc`` the step from 6 A to 24 A now cuts 82 pulses in the simulator and 83 under Verilator in the 30,000 clocks after it, about one in five phase cycles, and from 20,000 clocks after the step on the highest phase current is 6.68 A and 6.71 A, under the 7 A knee. With the rule below the rail then holds 0.7505 V in the simulator and 0.7503 V under Verilator (``make test`` and ``make coverage``).

Every phase keeps the loss of its newest pulse N_p and one pending loss L_p, both in units of 2^-24 duty and zero after reset. A report of a phase that is in the active mask in the report clock F gives

``N_p = max(0, max(0, TON_cmd - TON_dlv) * floor(RECIP_c / 256) - 256 * max(0, T_c))``,

where ``RECIP_c = floor(2^32 / PERIOD)`` with the PERIOD active in the clock of that cycle's start, and T_c is the phase's trim in that clock, the one the PWM added to the command. A cycle that started before a period commit is therefore converted with its own period. The part of the on-time that a positive trim asked for was never in the loop's command, so its loss is not the loop's. A negative trim adds nothing. For example, at PERIOD 450 a pulse of a phase with trim +200 that is cut by 2 clocks loses ``2 * 37282 - 51200 = 23364``, about 0.0014 duty, instead of 0.0044.

N_p is written on the edge that ends clock F + 2 and cleared on the edge that ends every other clock in which the loop does not run or the phase is out of the active mask. The report then counts

``C = min(N_q)`` over the phases q in the active mask of clock F + 3, with the N values of that clock,

which include its own. C replaces L_p instead of adding to it, so when the error samples stop for longer than a period, the history is lowered by at most the newest cycle of each phase. The report counts only if the loop runs in clocks F to F + 6, and it counts towards the first accepted sample whose valid comes in clock F + 6 or later. A loss therefore counts only when the newest pulse of every active phase was cut as well, and then only as far as the least of those cuts. A phase that has just been added has no loss yet, so no report counts until it has been cut too.

Every accepted sample that reaches the compensator takes all pending losses and clears them, and

``sf[n] = min(2^32, floor(S * CR / 256))`` with ``S = sum_p floor(L_p / 2^AW_SHIFT)``,

where CR is the active-count reciprocal ``round(65536 / n_active)`` with the count active in clock t, and AW_SHIFT is taken from clock t. A sample on which the nonlinear path is engaged clears the pending losses without using them (sf is zero), because part of the commanded on-time was the nonlinear term, which lies outside the history, and a truncation back to the linear command must not wind the integrator down. A sample whose valid comes in a clock in which the sequencer asserts a kill (the release brake) does the same, because the brake cuts pulses on purpose and the load no longer needs them.

While every phase is cut in every cycle, one round of reports lowers the history by about the least loss of a pulse. AW_SHIFT spreads that over about 2^AW_SHIFT rounds. The reset value is 3, because the cuts that a change of period or knee brings can catch every phase once, and the integrator of a type III set takes hundreds of samples to win back what one round takes. For example, with the vin12 set the integrator adds about 0.05 command LSB per sample and error LSB. If a commit from 300 kHz to 4 MHz under 22.7 A cancelled the first 4 MHz pulse of every phase, the sixth report would count a whole pulse of 0.064 duty and lower the command by about 0.011 at AW_SHIFT 0, and by about 0.0013 at AW_SHIFT 3.

Reference feed-forward
~~~~~~~~~~~~~~~~~~~~~~

A type III set with its zeros near the output filter has a small integral gain, so on its own the loop follows a DVFS ramp with a lag of several tens of millivolts. With FF_EN set, the loop moves its history by the duty that each reference step needs, and the compensator only has to correct what is left.

Every 32 clocks, in the clocks c whose count since reset is a multiple of 32 (the first clock with ``rst_n`` high has count 0), the loop takes VIN, the newest Vin code whose valid came before clock c, and the VREF_SCALE of clock c. From clock c + 33 to c + 64 it uses

``FF_STEP = 64 * min(2^20 - 1, floor(VREF_SCALE * 65536 / VIN))``,

in units of 2^-32 duty per reference code, and zero when no Vin valid has come or VIN is zero. Before the first result FF_STEP is zero. For example, VREF_SCALE 0x400 and a Vin code of 3000 give 22369 * 64, which is 0.00033 duty per code.

In every clock F in which the loop runs, FF_EN is set and ``vref_code`` differs from its value in clock F - 1, FF_STEP is added to a pending sum FF when the code rose and subtracted when it fell, except in the first clock of soft start, whose reference the preload already holds. FF stops at -2^31 and 2^31 - 1. A step in clock F counts towards the first sample that reaches the compensator with its valid in clock F + 1 or later, so samples taken before the preload is in place leave FF pending. That sample takes FF[n] and clears it, and FF is cleared in every clock in which the loop does not run. The history then becomes

``v[n] = max(-2^32, max(0, u[n]) + FF[n] - sf[n])``,

and each of the two older values is first raised by FF[n], stopping at -2^32 and 2^32 - 1, and then lowered by sf[n] as above. Like the shortfall, FF[n] acts on the command of sample n + 1. A sample on which the nonlinear path is engaged still takes FF[n].

On the reference board of the load-step section under a 12 A load, with FF_EN set, DVFS_INTERVAL 48 (about 4.7 mV/us), DT_LH and DT_HL 4 and the compensator sets of the start bounds at 5 V and 12 V in, a ramp of VREF_TARGET from 0.55 V to 0.9 V and back keeps Vout within 32 mV of the reference DAC voltage at PERIOD 1500, 450 and 112, during the ramp and for 60,000 clocks after the target is committed, and ``pgood`` stays high. Without FF_EN the same ramps lag by up to 44 mV and ``pgood`` falls.

Ramp lift
~~~~~~~~~

A reference ramp charges the output capacitor with a current of ``C dV/dt``, 2.8 A on the reference board at DVFS_INTERVAL 48. Under a heavy load that current changes nothing that the loop needs. At light load it decides the sign of the valley current. Before an upward ramp the valley is negative, so the body diode of the high side holds the switch node at Vin for most of DT_LH and the rail needs less duty than ``VREF / VIN``. While the ramp runs, the charging current keeps the valley positive and that help is gone, and once the ramp stops it comes back. A downward ramp does the opposite. At PERIOD 112 with DT_LH 4 the body diode is worth up to 0.036 duty, and the integrator takes tens of thousands of clocks to follow such a change, so without help the rail fell 45 mV behind the ramp and overshot by 35 mV after it.

With LIFT_EN set, the loop therefore moves its history at the start of a ramp by the gap between the ideal duty of the reference and the duty it holds, at most the duty of DT_LH, and takes the same amount back once the ramp is over. Under a load that keeps the valley positive, the history holds at least the ideal duty and the gap is zero.

A sample n whose valid comes in clock t is ramping when the state is RUN and ``vref_code`` differs from VREF_TARGET in clock t, and rising when ``vref_code`` is below VREF_TARGET in that clock. The loop keeps a ramp flag H, the lift in force K and a pending lift P, the last two signed in units of 2^-32 duty. All three are zero after reset.

Every sample that reaches the compensator takes P as its lift L[n] in clock t. A sample that does not hold the history clears P on the edge that ends clock t + 6. A sample that holds the history leaves P as it is, so the lift waits for the next sample that does not hold it and is never lost to a hold. No other sample can write P between clocks t and t + 6, because samples are at least 16 clocks apart. L[n] acts together with FF[n] wherever FF[n] moves the history:

``v[n] = max(-2^32, max(0, u[n]) + FF[n] + L[n] - sf[n])``,

and each of the two older values is first raised by ``FF[n] + L[n]``, stopping at -2^32 and 2^32 - 1, and then lowered by sf[n]. A sample that holds the history drops its FF[n] but not the lift, which stays in P.

A sample that reaches the compensator, does not hold the history and has LIFT_EN set in clock t then acts on H, as H stands in clock t + 6:

- H clear and the sample ramping: the sample starts a ramp. H is set on the edge that ends clock t + 6, and K and P both become ``+S`` for a rising sample and ``-S`` otherwise on the edge that ends clock t + 9;
- H set and the sample not ramping: the sample ends the ramp. H is cleared on the edge that ends clock t + 6, and P becomes ``-K`` and K zero on the edge that ends clock t + 9;
- otherwise nothing changes.

The size of the lift is

``S = min(max(Q - x, 0), W, 2^31 - 1)`` with ``Q = VREF * FF_STEP`` and ``W = DT_LH * RECIP``,

where VREF is ``vref_code`` of clock t, FF_STEP the value in use in clock t (see Reference feed-forward, whether or not FF_EN is set), DT_LH and ``RECIP = floor(2^32 / PERIOD)`` are those of clock t, and x is v[n-1] after it has been raised by ``FF[n] + L[n]`` and before sf[n] lowers it. Q is the duty that holds the reference with an ideal switch, W the duty of DT_LH.

A value that sample n writes to P is taken by the first later sample m that does not hold the history, and it first moves the command of sample m + 1. The start lift and the take-back follow the same rule. When no sample holds the history in between, m is n + 1, so both first move the command of sample n + 2, the second sample after the one that starts or ends the ramp.

H, K and P are cleared on the edge that ends every clock in which LIFT_EN is clear, the loop does not run or the state is not RUN. The clear wins over a sample's own update, so a sample whose clocks t + 6 to t + 9 include such a clock makes no update of its own. A clear in clocks t to t + 5 does not cancel the sample's update, which then acts on the cleared H in clock t + 6. A soft start never sets H, because the state is not RUN, and the taper serves its ramp instead.

For example, at 12 V in (Vin code 2400, VREF_SCALE 102) and PERIOD 112 with DT_LH 4, FF_STEP is 64 * 2785 = 178240 and W is 4 * 38347922 = 153391688 (0.0357 duty). A ramp up from VREF 1100 (0.55 V) with x = 128849018 (0.0300 duty) gives Q = 196064000 (0.0456 duty) and a lift of 67214982 (0.0156 duty). Without holds, the command of the ramp's third sample is about 0.0156 higher. The first sample that finds ``vref_code`` equal to VREF_TARGET sets P to -67214982, and the take-back lowers the command of the second sample after it by about 0.0156. If the sample right after the ending one holds the history, P keeps -67214982 and the take-back moves to the command after the next sample that does not hold.

The ramp is over at the first sample that finds ``vref_code`` equal to VREF_TARGET, even while the last reference step is still pending in FF. A target that moves again before that keeps the ramp and its lift, also when the direction reverses. A load step during a ramp is left to the nonlinear path and the compensator. When the loop stops during a ramp, the history is cleared with the lift. Clearing LIFT_EN during a ramp leaves the lift in the history for the integrator to remove.

On the reference board at PERIOD 112 with a 1 S load only and the recommended settings, the ramps of the feed-forward example stay within 23 mV of the reference DAC voltage on the way up at 5 V and 12 V in and within 26 mV on the way down at 5 V in, and ``pgood`` stays high (top-level test ``dvfs_light``). The ramp down at 12 V in still lags by up to 35.5 mV. In its middle the command is zero, and a skipped pulse still opens the low side for both dead times, so with the inductor current negative the switch node sits at Vin for 8 of 112 clocks. That is 0.86 V on average, above the rail, and the rail cannot fall at the rate of the ramp whatever the loop commands. Under 12 A the gap is zero except at PERIOD 1500, where the ripple of each inductor is larger than its share of the load, and the ramps of the feed-forward example stay within 17.2 mV.

Stops and soft start
~~~~~~~~~~~~~~~~~~~~

The history, the error samples and the pending losses are cleared in every clock in which the sequencer is not in soft start or run, and the command is then zero. Soft start begins from a preload, and the first two pulses of every phase that starts from idle in soft start are shaped to start its current without a surplus (see Cycle). In the first clock S of SOFT_START the loop takes R = ``floor(VREF * VREF_SCALE / 1024)``, the reference in Vin codes, from ``vref_code`` and the VREF_SCALE of clock S, and VIN, the newest Vin code whose valid came before clock S, and works out

``D0 = min(DUTY_MAX, max(Q - LEAD, floor(Q / 2)))`` with ``Q = floor(65536 * R / VIN)``,

where ``LEAD = floor(DT_LH * RECIP / 65536)`` when LEAD_EN is set and zero otherwise, with LEAD_EN, DT_LH and RECIP of clock S. With LEAD_EN set, D0 is the duty that holds the reference on an unloaded rail, and without it the duty that holds it under load. An unloaded rail in continuous conduction has a negative inductor current when the low side opens, so the high side's body diode holds the switch node at Vin during DT_LH until the current is back at zero. That takes all of DT_LH at 1 MHz, and LEAD takes its share off. At short periods the current returns to zero within about one on-time, so at most half of Q is taken off. For example, at 12 V in, PERIOD 450 and DT_LH 8, a 0.72 V reference gives Q = 3904 and LEAD = 1165, so D0 is 2739. At PERIOD 112 LEAD is 4681 and D0 is 1952. The recommended settings set LEAD_EN for every start, loaded ones included. Under load a preload low by LEAD makes the loop catch up from below. With SS_INTERVAL 48, no feed-forward and no taper a start from 0.4 V with 6 A on during pre-bias overshot into OVP that way, and with the recommended ramp and FF_EN the catch-up is a dip that the start bounds allow for. D0 is zero while no Vin valid has come, and when R is zero or VIN is not above R, because a buck cannot hold such a reference and the telemetry is then not trusted. In clock ``S + PRELOAD_LAT`` the three history values become ``65536 * D0``. The first accepted sample n whose valid comes in that clock or later and that does not hold the history takes its own mean as the two older ones, ``m[n-1] = m[n-2] = m[n]``, so its history part is ``sum_{k=1..3} floor(a_k * 65536 * D0 / 2^22) + (b_1 + b_2) * m[n]`` with the coefficients active in clock S of the set that sample n selects, and the history that it leaves for sample n + 1 also uses ``m[n-1] = m[n]``. A zero error history would turn the error at the handover into a step, and the zeros of a type III set answer a step with a kick. For example, a start into 0.78 V with a 0.75 V target hands over at e = -14, and with a zero error history the command rose to 0.1 within 200 clocks and tripped OVP. Samples accepted before that clock feed the protection but not the compensator, and do not take the pending losses, which hold only reports from clock S on. D0 is clamped with the DUTY_MAX of clock S, and the preloaded history sums use the coefficients of both sets active in clock S. The first command is then ``(a1 + a2 + a3) D0`` plus the error terms, which is D0 for a set with its integrator pole at one. The preload and its gating follow clock S even if the state moves on to RUN before S + PRELOAD_LAT, and gated samples raise no nonlinear-path request. A sample produces a command only if the loop runs in all of clocks t to t + 5. Each sample on which the nonlinear path is engaged also asks phase management to add every enabled phase. The request is raised in clock t + VLOOP_LAT, together with the command, and the frame that takes it is given under "Phase management". For example, a sample engaged at clock 69765 raises its request at 69771, so a frame at 69769 does not see it and the next one does.


Load steps with the nonlinear path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The nonlinear path lets the command jump on a large error and brings every enabled phase back at the next frame, while the compensator keeps its own history. The bounds below hold on the reference board of the top-level testbench with the recommended settings of its input range (see Recommended settings), at 5 V, 7.2 V and 12 V in. They are what the top-level load-step tests check.

=====================  ================================================================
board                  value
=====================  ================================================================
input                  5 V, 7.2 V or 12 V
phases                 6, each 150 nH (no saturation at these currents), 0.6 mOhm DCR
power stages           3 mOhm on-resistance per switch, 0.7 V body diodes
output capacitor       600 uF with 0.5 mOhm ESR
load                   1 S plus a constant current stepped from 3 A to 21 A and back
current sense          0.025 A per code of the trimmed current (10-bit samples)
=====================  ================================================================

VREF_TARGET is set for 0.75 V. Before the step up the rail has regulated at 3 A for at least 60,000 clocks, so phase management has dropped to MIN_PHASES, three phases.

Each step is measured over the 60,000 clocks after it. The undershoot is 0.75 V minus the lowest Vout, the overshoot is the highest Vout minus 0.75 V, and the recovery is the number of clocks from the step to the last clock with Vout outside 0.75 V ± 10 mV. After the step up every enabled phase must be active. The bounds are the same at the three inputs.

==========  ==========  ==========  =========  ===============
PERIOD      step        undershoot  overshoot  recovery
==========  ==========  ==========  =========  ===============
1500        3 to 21 A   80 mV       80 mV      12,000 clocks
1500        21 to 3 A   30 mV       60 mV      25,000 clocks
450         3 to 21 A   80 mV       20 mV      25,000 clocks
450         21 to 3 A   30 mV       60 mV      25,000 clocks
112         3 to 21 A   65 mV       20 mV      10,000 clocks
112         21 to 3 A   30 mV       60 mV      25,000 clocks
==========  ==========  ==========  =========  ===============

The undershoot on the step up is set mostly by NL_THRESH (40 mV) and by the time until the next phase starts, which is longest at PERIOD 1500.

Phase management
----------------

Each phase averages its current over whole switching cycles, so that the ripple does not depend on where in its cycle a phase happens to be at the frame evaluation. A cycle's sum S adds the trimmed values of the first N samples on the lane whose tag carries that cycle's id, blanked and off-time samples included. A sample at code zero stands for a current at or under the converter's floor, so the average of a phase whose valley lies under the floor comes out high, and by more for a phase with more ripple. The balance then leaves such phases unequal, so a board places the floor of its current sense below the lowest valley over the loads where the balance must hold. On the reference board at 12 V in and PERIOD 1500 the valleys at 30 % load (18 A) lie near -4.8 A, under the -3.2 A floor, and the worst phase settles 7.8 % from the mean (top-level test ``balance_step_light``). N is taken at the cycle's start with the phase's latched PERIOD. It is ``N = floor(PERIOD / 4)`` when the phase's move flag is clear in the start clock and ``N = floor((PERIOD - STEP) / 4)`` when it is set, with ``STEP = floor(PERIOD / 128) + 1``. The move flag of a phase is updated on every wrap edge where offsets may change (see Interleave offsets below). It is set when the phase takes its new offset from the last row of that table and the offset differs from its target G_p, and cleared otherwise. Reset clears it. A phase whose offset moves earlier has cycles of PERIOD - STEP clocks, which hold only floor((PERIOD - STEP) / 4) samples with their id, so the whole count would let no average complete during a move. A phase at its target keeps the whole count, because the samples left out lie near the current's minimum and would raise each phase's average by a share of its own ripple. The cycle that is running when a move begins was started with the whole count and gives no average. At PERIOD 1500 N is 375 (RN 2863311) or 372 (RN 2886402). When the N-th sample arrives, the cycle average in 1/256 units is ``Y = floor(S * RN / 2^22)`` with ``RN = floor(2^30 / N)``, the mean of the N samples summed, and the phase's average follows it as ``A = A + floor((Y - A) / 2^AVG_SHIFT)``. A drop marker is treated as a sample with the marker's tag and the current of the phase's previous real sample on the lane (zero after reset), so a single missing sample does not void a cycle of several hundred samples. A sample with an id that is neither the running sum's nor that of one of the phase's two newest starts voids the running sum, so that cycle gives no average. A new id of one of the two newest starts begins a new sum with the N and RN of that start, and samples after the N-th are ignored. The new average is visible from clock t + 7 when the N-th sample is on the lane in clock t, with the AVG_SHIFT of clock t + 5, and A is updated only if the phase is in the active mask in clock t. A phase out of the mask keeps no sum, so samples taken after it parks never complete an average. A phase that returns to the mask begins its next sum at its first start after the return. Inactive phases keep their last average. The first average after a phase has joined the mask must not start from that stale value, and a load step makes every average stale. Each phase therefore has a reseed mark, and when the mark is set in clock t + 4, A takes Y itself (``A = Y``) instead of moving towards it. The mark of a phase is set on a wrap edge where the phase joins the mask while the sequencer runs in the wrap clock, and the mark of every phase is set on the wrap edge of a frame that takes a nonlinear-path request. The new Y clears the mark on the edge that ends clock t + 4, and a set on the same edge wins. Reset clears every mark, and a start of the sequencer sets none, so the first averages after a start still move from the old values. AVG_TRIM reads ``floor(A / 256)``. The same Y is also kept as the phase's newest cycle average Y_p, and it sets the phase's ready bit R_p. Both are seen from clock t + 5.

Frames are evaluated on the averages, mask, SHED bits and shed marks of the wrap clock W, with the settings active after its edge. With CR the active-count reciprocal, the mean of the active phases is ``M8 = floor(sum(A) * CR / 2^16)`` in 1/256 units and ``M = floor(M8 / 256)``. M8 is kept two bits wider than the average, and ADD_TH and DROP_TH are compared with M as signed 14-bit numbers.

- balance (BAL_EN): the trims are updated from the newest cycle averages, as given under Current balance below;
- add and drop (AUTO_PHASE): after DWELL consecutive frames with M > ADD_TH the lowest-index enabled, unshed, inactive phase is added, and after DWELL consecutive frames with M < DROP_TH the highest-index active phase is dropped, never below MIN_PHASES. Either run count restarts when its condition fails or when it reaches DWELL, even if nothing could be added or the drop was cancelled, and both are held at zero while the sequencer does not run or AUTO_PHASE is clear. Both also restart in a frame that takes a nonlinear-path request, and both are held at zero in every frame in which a phase of the mask of clock W has R_p clear or its reseed mark set in clock W. A phase that has just joined still carries the average of its last time in the mask, and a mean that includes it would count towards a drop right after a load step. The runs therefore start counting from the first frame in which every active phase has a fresh average. For example, at 7.2 V in and PERIOD 450 the three phases that joined at the step from 3 A to 21 A still read 0.3, 0.15 and 0.05 A, the mean stayed below DROP_TH for eight frames, and a phase was dropped at 21 A. DWELL zero acts as one. An add whose run reaches DWELL cancels a drop in the same frame, even when it finds no phase to add. A nonlinear-path request is held until the next evaluation and adds every enabled, unshed phase there. The voltage loop raises it in clock t + VLOOP_LAT for an engaged sample whose valid came in clock t, and the frame at W takes the requests raised in clocks W' + 1 to W, W' being the previous wrap clock, provided the sequencer runs in every clock from the request to W;
- without AUTO_PHASE the active set is ``PHASE_EN and not SHED``.

In these rules a phase counts as shed from the frame that resolves its shed, so an add, a nonlinear-path request and the set without AUTO_PHASE leave out a phase whose shed waits for its wrap edge as well as one whose SHED bit is set.

Each phase counts its run of consecutive truncated pulses, and a report changes the run on the edge that ends the report clock. A phase is marked for shedding in every clock in which its run is at least SHED_COUNT and SHED_COUNT is not zero, with the SHED_COUNT active in that clock. The run also counts while SHED_COUNT is zero. A mark stays until a frame takes it, and the frame at W takes the phases marked in clock W or before, so a report in clock W itself reaches only the next frame. Runs and marks are cleared in every clock in which the sequencer does not run. A frame that takes a mark clears that phase's run and mark on the edge that ends W, over any report in clock W, and from then on the phase counts no truncated pulses while its shed waits for its wrap edge and while it is shed. A mark made under an earlier SHED_COUNT is taken like any other. A phase dropped by AUTO_PHASE keeps its run. A frame raises the saturation fault only if the sequencer runs in clock W. Adds, drops and sheds of one frame are resolved together on the mask that remains after every removal (a drop takes the highest-index phase of that mask), starting from the mask in force after the edge of W (or the one still waiting for a commit), while the mean and the trims use the mask of clock W. An add whose run reaches DWELL cancels a drop in the same frame, even when it finds no phase to add, and so does a nonlinear-path request. A drop that would go below MIN_PHASES is cancelled. When the resolved set would be empty, the mask is kept, that frame's sheds are discarded without setting a SHED bit, and the sequencer takes a saturation fault (its kill comes ten clocks after W). Otherwise the resolved mask takes effect at the next wrap edge, and the SHED bits of the shed phases are set on that same edge, so a SHED bit and the mask never overlap. The offsets follow the mask as given under Interleave offsets below. While a commit is in flight, a mask change waits for the activation and takes effect with it.

Current balance
~~~~~~~~~~~~~~~

Each phase p has a trim T_p, a signed number of duty LSBs (2^-16) that is added to the duty command at the phase's starts, and an integrator I_p in units of 1/256 duty LSB. Both are zero after reset. A frame at W updates them for the balancing set B, the phases that are in the mask of clock W and have R_p set in clock W. R_p is cleared on the edge that ends every clock in which the phase is out of the active mask or the sequencer is in neither soft start nor run, and a clear and a new average in the same clock leave it clear. A phase therefore joins B at the first frame after its first whole-cycle average in the mask. The frame uses the Y_p of clock W and the PERIOD, BAL_GAIN, BAL_KI, BAL_SHIFT and TRIM_MAX active after the edge of W.

The mean of the balancing set is ``MY = floor(sum(Y_p) * CR_B / 2^16)`` over B, in 1/256 units, with CR_B the count reciprocal ``round(65536 / n)`` of the number n of phases in B.

The gains are scaled by Vin and the period, so that one setting gives the same response in switching cycles at every frequency and input voltage. With V the newest Vin code whose valid came before clock W (zero while none has come since reset):

- ``RV = 0`` when V is below 32, and ``RV = floor(2^17 / (2 * floor(V / 32) + 1))`` otherwise;
- ``RP = floor(RECIP / 2^9)`` with ``RECIP = floor(2^32 / PERIOD)``;
- ``SC = min(2^18 - 1, floor(RP * RV / 2^12))``, which is close to ``2^32 / (PERIOD * V)``;
- ``KP = min(2^17 - 1, floor(BAL_GAIN * SC / 256))`` and ``KI = min(2^17 - 1, floor(BAL_KI * SC / 256))``. BAL_SHIFT acts after the multiply below, so the clamp is reached only for a Vin code below about 300 at PERIOD 112.

Each phase p of B then takes, in this order, with s = BAL_SHIFT:

- the error ``E = clamp(floor((MY - Y_p) / 16), -2^17, 2^17 - 1)`` in 1/16 current LSB, except for the highest-index phase of B, which takes ``E = clamp(-S, -2^17, 2^17 - 1)`` with S the sum of the E of the other phases of B. The errors of a frame therefore add up to zero, and the integrators cannot drift together through the rounding of E;
- the integral error ``EI``, which is zero when E is positive and the phase had a report marked truncated in clocks W' + 1 to W (W' the previous wrap clock), and E otherwise;
- the integrator ``I_p = clamp(floor((256 * I_p + EI * KI * 2^s + 2^7) / 2^8), -256 * TRIM_MAX, 256 * TRIM_MAX)``, where the I_p on the right is its value in clock W + 6 + p;
- the trim ``T_p = clamp(floor((E * KP * 2^s + 2^11) / 2^12) + floor(I_p / 256), -TRIM_MAX, TRIM_MAX)``, with the new I_p.

For the phase with index p, I_p is written on the edge that ends clock W + 10 + p and T_p on the edge that ends clock W + 12 + p, so its new trim is on the trim output from clock W + 13 + p (``BAL_LAT`` for phase 0). A frame updates nothing when the sequencer does not run in clock W, and once a clear condition of the next paragraph other than the mask has held in a clock after W, the writes of that frame in later clocks are dropped too, so a restart inside a frame never brings back its old trims. Phases that are in the mask but not in B keep their T and I.

In every clock in which BAL_EN is clear in the active set, the sequencer is in neither soft start nor run, or phase p is out of the active mask, T_p and I_p are cleared on the edge that ends that clock, and a write of either by a frame update in that clock is lost. A dropped or shed phase therefore has a zero trim from the second clock after the wrap edge that removes it, and an added phase starts with T = 0 and I = 0 and keeps them until it has joined B. AVG_TRIM[27:16] reads T_p.

On each wrap edge W where the mask may change (see Interleave offsets), the mask takes the newer of ``PHASE_EN and not SHED``, less the sheds that wait for their wrap edge, of the last clock up to W - 4 in which the sequencer did not run and that set was not empty, and the resolution of the last frame evaluated while it ran. The resolution of a frame at W' counts as of clock W' + 8, and it is dropped when the sequencer does not run in that clock. An empty set is never loaded, so the mask is never empty. While the sequencer does not run, a change must therefore come at least five clocks before a wrap clock to reach the mask on its edge. A shed that a frame resolved while the sequencer ran still lands on the next wrap edge when the sequencer has stopped in between. Its SHED bit is set on that edge, the shed is logged, and the mask loaded there leaves the phase out, so a phase that was saturating stays off across a hiccup. After reset the mask holds every built phase.

Interleave offsets
~~~~~~~~~~~~~~~~~~

The target offset of an active phase with rank k (the number of active phases of lower index) is ``G = floor(k * PERIOD * CR / 65536)``, with CR the reciprocal of the number of phases in the mask and the PERIOD that is active after the wrap edge. Inactive phases have offset zero. With six phases at PERIOD 450 the targets are 0, 75, 150, 225, 300 and 375.

Offsets change only on wrap edges, and only on those where the mask may change (no commit in flight, or the activating edge). On such an edge each phase p takes its new offset O_p as follows, with G_p the target for the mask in force after the edge and ``STEP = floor(PERIOD / 128) + 1`` with the PERIOD active after the edge. The rows are tried in order. A commit changes PERIOD when the PERIOD it activates differs from the one active in the wrap clock W. An activating edge that keeps PERIOD is treated like any other wrap edge.

=============================================================  ==========================================
case at the wrap edge                                          new O_p
=============================================================  ==========================================
phase out of the mask after the edge                           0
edge activates a commit that changes PERIOD                    G_p
sequencer in neither soft start nor run in wrap clock W        G_p
some phase joins the mask on this edge                         G_p
otherwise (phase in the mask before and after the edge)        ``O_p + clamp(G_p - O_p, -STEP, STEP)``
=============================================================  ==========================================

An offset therefore moves towards its target by at most STEP per frame and never overshoots it, and a phase that stays active while phases only leave the mask never has its interleave reloaded in one go. Between two of its starts that are not deferred, such a phase sees a period between ``PERIOD - STEP`` and ``PERIOD + STEP``. For example, a drop from six phases to five at PERIOD 1500 (STEP 12) moves the targets of ranks 1 to 4 from 250, 500, 750 and 1000 to 299, 599, 899 and 1199, and the phase of rank 4 reaches its target in 17 frames, with 16 periods of 1512 clocks and one of 1507. A move is not a state of its own. A second drop, a shed or a change of PHASE_EN that only removes phases changes the targets, and each offset goes on from where it stands. This also holds on an activating edge, so a commit that keeps PERIOD (every DVFS step, for example) neither ends a move nor reloads an offset, and a drop or shed that waited for the activation moves as well. While the sequencer runs, a new PHASE_EN is active after its activating edge and reaches the mask through the frame evaluated in that wrap clock, one wrap edge later (or with the next activation if another commit is in flight then). A commit that changes PERIOD loads every target, because the old offsets no longer fit the new period. A saturation fault keeps the mask and its targets, and once the sequencer has stopped, the next wrap edge loads the targets.

An edge where a phase joins loads every target at once. Adds come from a load step or a rising mean, and there the shorter periods of the phases that move earlier bring current when it is wanted. Moving the others slowly after an add from three phases to six would leave two phases on one slot for several frames, and at PERIOD 1500 it lengthened the recovery of the 3 A to 21 A step to about 21,000 clocks.

After reset the mask holds every built phase and each offset its target at PERIOD 450. Without the move, the drop above would lengthen four periods by 49 to 199 clocks in one frame, and the longer low-side times would take about 5.5 A out of the inductors at once.

Sequencing and protection
-------------------------

=============  ===================================================================================
state          behaviour
=============  ===================================================================================
OFF            CTRL.EN is low. No switching, ``vref_code`` is zero, retries are reset.
PREBIAS        entered when EN is set. Gates stay off and OVP and UVP are masked while the reference ramps up from zero towards the pre-bias top. Moves to soft start at the first accepted error sample that is not negative, or when the ramp reaches the top.
SOFT_START     switching from a preloaded loop, ramp continues to VREF_TARGET, up or down, UVP masked. Moves to run when it arrives.
RUN            the reference follows VREF_TARGET by one code every DVFS_INTERVAL clocks. The release brake may hold the phases off.
FAULT_WAIT     kill held, reference zero, for HICCUP_TIME x 256 clocks, then back to PREBIAS.
LATCHED        kill held until EN is cleared.
=============  ===================================================================================

The sequencer runs in SOFT_START and RUN, the two states in which the phases switch, and wherever this document asks whether the sequencer runs, either of them is meant.

A precharged output therefore starts without a false OVP. Soft start begins from the duty that holds the present reference on an unloaded rail, so a precharged output is neither discharged through the low sides nor pushed up (see the loop's preload). The pre-bias top is VREF_TARGET when PRE_TRACK is clear. With PRE_TRACK set it is ``min(4095, VREF_TARGET + 4 * OVP_TH)``, the OVP level in reference codes. An output above VREF_TARGET but below the top then keeps the gates off until the reference has climbed to it, and soft start ramps it down to the target. Without PRE_TRACK such an output passes through soft start in one clock and is brought down by the loop in run, where the nonlinear path sees the whole difference at once. An output above the top starts soft start at the top and trips OVP. Clearing EN in any state returns to OFF, and a fault in the same clock as EN low is dropped. EN seen in clock c gives PREBIAS from clock c + 1.

The reference steps by one code towards its aim, up or down, whenever the ramp timer reaches the interval I. The aim is the pre-bias top in PREBIAS and VREF_TARGET otherwise. The timer starts at zero in the first PREBIAS clock E, counts every clock, and restarts at each step, so without the taper below the reference reaches code k in clock E + k I. The timer carries over from PREBIAS into SOFT_START. In run I is DVFS_INTERVAL, the timer rests while the reference equals the target, and the first step comes DVFS_INTERVAL clocks after the target moves. In PREBIAS I is SS_INTERVAL, and the timer rests while the reference equals the top. In SOFT_START I is ``SS_INTERVAL * 2^s``, where s is the taper of the previous clock. With SS_TAPER set it is taken from D = ``|VREF_TARGET - vref_code|`` of that clock: 4 for D up to 16, 3 up to 32, 2 up to 64, 1 up to 128 and 0 above. It is zero when SS_TAPER was clear in that clock and in the first clock after reset. An interval of zero acts as one. The reference is zero from the first clock of OFF, FAULT_WAIT and LATCHED.

The taper is there for short periods. The ramp charges the output capacitor with a current of ``C dV/dt`` (0.7 A on the reference board at SS_INTERVAL 192), and at PERIOD 112 the dead times decide how much duty an unloaded rail needs. With that current flowing, the valley current stays near zero, and when the ramp stops it goes negative and the high side's body diode adds most of DT_LH to every pulse. The duty that holds 0.75 V at 12 V in falls from about 0.052 to 0.030, and the integrator takes tens of thousands of clocks to follow. A ramp that stopped at once left the rail 36 mV above the target 20,000 clocks into run. The taper halves the current four times over the last 64 mV, so the loop follows it down. It adds 512 intervals to a start, about 98,000 clocks at SS_INTERVAL 192.

Start bounds
~~~~~~~~~~~~

The reference board of the load-step section, at 5 V and at 12 V in, with the recommended settings of its input range (see Recommended settings) at any PERIOD from 112 to 1500, meets the bounds below in every start. The output starts at 0 V or precharged to any P up to VREF_TARGET + 70 mV, and the load is one of three:

- unloaded, no load up to clock 60,000 of RUN;
- loaded in run, 3 A and 1 S from the first clock of RUN;
- loaded, 3 A and 1 S from before EN. The load discharges a precharged output while the gates are off, so the lower bound of soft start starts from V_S, Vout in the first clock of SOFT_START (P for the other two).

=======================================  ======================================================
interval                                 Vout
=======================================  ======================================================
EN to the first clock of RUN             below max(P, VREF_TARGET) + 40 mV
SOFT_START                               above min(V_S, VREF_TARGET) - 15 mV (unloaded and
                                         loaded in run) or - 30 mV (loaded, - 40 mV at
                                         PERIOD 112)
clocks 0 to 59,999 of RUN                below max(P, VREF_TARGET) + 40 mV,
                                         above VREF_TARGET - 30 mV (unloaded and loaded) or
                                         VREF_TARGET - 60 mV (loaded in run)
clocks 55,000 to 59,999 of RUN           mean within VREF_TARGET ± 10 mV
=======================================  ======================================================

No protection trips. The preload is the duty of an unloaded rail (LEAD_EN), and at PERIOD 112 a rail that carries its load through soft start needs about twice that, so it falls until the loop has caught up. That is the reason for the wider bound of the loaded start. With LEAD_EN clear the same start stays within 15 mV, but an unloaded output precharged to 0.77 V then rises to 0.811 V at 12 V in. The wider lower bound of the load that comes on in run covers the 3 A step on an unloaded rail at PERIOD 112, where the duty must rise by about 0.03 and the nonlinear path does the first part. An output precharged above the target is brought down in soft start along the ramp (PRE_TRACK), so it reaches run at the target.

Protections act in soft start and run:

- OVP: VDEB consecutive accepted error samples with ``e <= -OVP_TH``;
- UVP: VDEB consecutive accepted error samples with ``e >= UVP_TH`` (run only);
- OCP: OCP_DEB consecutive post-blanking samples of one phase with ``x >= OCP_LIMIT``, acting at the end of the clock in which the last sample is on the lane;
- saturation fault: requested by phase management.

A debounce count of zero acts as one. Debounce counters are cleared outside the states where their protection acts, and a sample that fails its test clears its count. Blanked samples, off-time samples and drop markers leave the OCP count unchanged. A fault asserts the kill on the next edge, raises its STATUS bit and log entry, and goes to FAULT_WAIT while fewer than RETRY_MAX retries have been used since EN was set, and to LATCHED otherwise, so RETRY_MAX zero latches at the first fault. Faults in one clock are all logged, and the kill kind follows the first in the order OVP, UVP, OCP, saturation fault. The kill kind holds through FAULT_WAIT and LATCHED, except that an OVP discharge ends as given below. FAULT_WAIT ends on the edge that ends the first clock in which it has lasted at least HICCUP_TIME x 256 clocks (one clock for zero), with the HICCUP_TIME active in that clock. A commit that lowers HICCUP_TIME below the clocks already waited therefore ends the wait in the first clock of the new value.

``pgood`` is high in run after PG_DEB (zero acts as one) consecutive accepted samples with ``|e| <= PG_WIN``, counted from the first clock of run. It falls at the first sample outside the window or when the state leaves run.

OVP discharge
~~~~~~~~~~~~~

An OVP fault that acts in clock f asserts the discharging kill from clock f + 1, so the active phases hold their low sides on and discharge the output. Held for long, the low sides and the output capacitor form a tank that rings the output below 0 V (to -0.515 V after an OVP at 0.75 V and 6 A on the reference board). The discharge therefore ends, and the kill turns to the cutting kind, on the edge that ends the first clock d >= f + 1 in which the state is FAULT_WAIT or LATCHED and either of these holds:

- a current sample of a phase in the active mask of clock d is on its lane in clock d, is not a drop marker, and has ``x <= NEG_LIMIT``, both as signed numbers, with the NEG_LIMIT active in clock d;
- d = f + 512, that is, the discharge has lasted 512 clocks.

Every current sample counts, blanked, on-time and off-time alike, and a single sample is enough, because an early end only leaves the output higher. The kill is of the cutting kind from clock d + 1, so every phase has both enables low from clock d + 2, and that kind holds until the state leaves FAULT_WAIT or LATCHED.

A discharge that has not ended when the state leaves FAULT_WAIT or LATCHED (to PREBIAS after the wait, or to OFF when EN is cleared) ends on that edge. The kill is of the cutting kind in the first clock of the new state, so every phase has both enables low from the second clock of that state, and it is released in the clock after. For example, with HICCUP_TIME 0 an OVP acting in clock f is followed by FAULT_WAIT in clock f + 1, a cutting kill in clock f + 2 (the first clock of PREBIAS), no kill from clock f + 3, and every phase is idle from clock f + 3. A phase that parks on this kill starts its next cycle from idle.

Error samples do not end a discharge. The reference is zero in FAULT_WAIT and LATCHED, but the error converter's latency is the board's, so a sample converted before the reference settled may read far below the output and would end the discharge well above the target.

NEG_LIMIT is the current at which every low side lets go. With its reset value 0 the discharge ends at the first sample at or below zero, so the low sides only take the inductor currents down to zero, the load takes the rest of an overvoltage down, and the output stays above 0 V. The limit must lie inside the range of the current sense, because a current below the sense floor reads as the floor. The sense of the reference board reads down to -3.2 A (-128 codes), and the recommended -100 (-2.5 A) leaves room for the offset trim. After the latched OVP of the top-level test ``hiccup_latch`` (0.75 V, 6 A, PERIOD 450, 12 V in) the phases then let go at -2.4 A within 300 clocks and the output stays at 0.75 V, where low sides held on rang it to -0.515 V. A phase of that board reaches about -20 A only when the output has rung down to 0 V, so any limit inside the sense range acts well before.

The 512-clock bound serves a sense that never reads NEG_LIMIT, for example a unipolar converter whose trimmed floor is above zero. On the reference board the quarter period of the tank is about 2,400 clocks with eight phases and longer with fewer, so 512 clocks leave the output at about 95 % of its level at the fault whatever the sense reads.

The release brake is not ended by these conditions. It keeps the discharging kind until its own release (see Release brake), and outside FAULT_WAIT and LATCHED no sample ends a discharge. A fault while the brake is engaged takes the kill over with its own kind, and an OVP fault then discharges and ends as above.

Release brake
~~~~~~~~~~~~~

A load release leaves the inductors carrying the old load current, and the surplus charges the output capacitor until the currents have fallen to the new load. The loop alone answers too late, because its mean of the error and its integrator take several samples, and every phase that starts in that time adds a pulse. With RELEASE_TH not zero, the sequencer therefore brakes the phases: it asserts the kill of the OVP kind while the brake is engaged, so no phase starts, a pulse in flight ends at once and the low sides carry the currents down. The state, the protections and ``pgood`` go on as without the brake, and STATE[3] reads one while the brake is engaged.

The brake acts on accepted error samples. A sample whose valid comes in clock t acts in clock t + 1, and the kill follows from clock t + 2. A sample acts on the brake only when the state is RUN in clocks t + 1 and t + 2.

- A sample with ``|e| <= PG_WIN`` arms the brake.
- A sample with ``e <= -RELEASE_TH`` engages an armed brake. The brake keeps P, the lowest e of the samples since it engaged, starting with this one.
- While the brake is engaged, a sample with ``e >= P + 2`` releases it. Any other sample lowers P to its e when that is lower.
- The brake is also released after 32 consecutive clocks of its engagement without a sample, and after 2048 clocks of engagement, on the edge that ends the 32nd or 2048th clock. Clock g, the first clock in which STATE[3] is high, counts as the first of both.
- The brake is disarmed while it is engaged, so after a release it engages again only after a sample inside the ``pgood`` window. The sample that releases the brake acts while it is engaged and does not arm it, even when it lies inside the window. It is released and disarmed in every clock in which the state is not RUN.

Only a release from regulation engages the brake. An output that enters run far from the target, or that is coming down from above it, is left to the loop. The releasing sample arms nothing because the error is often still near the window when the brake lets go. In a DVFS ramp down at light load with the recommended PG_WIN 16 and RELEASE_TH 18, for example, the error can sit between -16 and -18 for thousands of clocks, and a release at -16 that armed the brake would let the next sample at -18 engage it again, so the phases would be held off through much of the ramp. The brake lets go two LSB (4 mV) past the peak. By then the inductor currents are close to the new load, and holding the low sides longer would only drive them below it. With every low side on, L / N and C form a tank with a quarter period of about 2,400 clocks at eight phases on the reference board, so a brake held without error samples would pull the output towards 0 V. The two time limits keep the hold short of that. A fault in the same clock takes the kill over with its own kind.

The samples taken under the brake clear the loop's pending losses without using them (see Shortfall), because the pulses that the brake cuts were cut on purpose.

Load release
~~~~~~~~~~~~

The floor of a release is the overshoot with every high side off and the low sides on. With N active phases of inductance L, an output capacitance C with ESR R_C, and a surplus ΔI of the summed inductor currents over the new load, the currents fall together at ``k = N VREF / L`` or faster, and Vout peaks when the capacitor current has fallen to ``k C R_C``. From a clock with surplus ΔI the output rises by at most

``F(ΔI) = ΔI^2 / (2 k C) + k C R_C^2 / 2`` when ``ΔI >= k C R_C``, and ``F(ΔI) = R_C ΔI`` otherwise.

On the reference board (150 nH, 600 uF, 0.5 mOhm) a surplus of 7 A per phase gives 17.1 mV at two phases, 51.3 mV at six and 68.3 mV at eight.

The controller cannot turn the high sides off at the release itself. Pulses in flight, and phases that start before the kill, keep raising the summed current until the kill reaches the gates. The release bound therefore starts from the kill clock K, the first clock after the brake engages in which every ``hs_on`` is low. In K the ESR drop R_C ΔI_K is already part of Vout, so the rest of the rise is at most ΔI_K^2 / (2 k C), and

``B = v_K + ΔI_K^2 / (2 k C)`` above VREF,

with v_K the distance of Vout above VREF and ΔI_K the surplus, both in clock K. The time to K is bounded as well: K comes at most ``T_B = 24`` clocks (the testbench's longest error-sample interval of 20 clocks and the sample's 4 clocks to the gates) after the first clock with Vout at or above VREF + 2 mV * RELEASE_TH. For example, eight phases with a surplus of 56 A and v_K of 35 mV give B = 100 mV.

On the reference board at 5 V and at 12 V in, with the recommended settings of the range, PERIOD 1500 or 112 and a build of two, six or eight phases, the rail first carries 7 A per phase and 1 S for at least 40,000 clocks. The constant-current part then drops to zero in one clock. Over the 60,000 clocks after the release Vout stays below VREF + B and above VREF - 50 mV, K meets its time limit, and no protection trips.

OVP_TH must sit above the largest B that the board can see, with 2 LSB for rounding and the error ADC's noise:

``OVP_TH >= ceil(B_max / 2 mV) + 2``, with ``B_max = max(2 mV * RELEASE_TH, 10 mV + R_C ΔI_max) + ΔI_max T_B T_CLK / C + ΔI_max^2 / (2 k C)``,

T_CLK = 2.222 ns and 10 mV for the regulation band before the release. ΔI_max is the largest summed surplus over a switching period for the largest release: the release itself, plus the peak of the summed ripple and the rise of the pulses in flight over T_B. On the reference board every phase going from 7 A to none at eight phases, with about 4 A of ripple and in-flight rise, gives ΔI_max = 60 A and B_max = 40 + 5.3 + 75.0 = 120.3 mV, so OVP_TH must be at least 63, and the recommended 64 (128 mV) meets the rule. RELEASE_TH must lie above PG_WIN, so that regulation and DVFS tracking inside the ``pgood`` window never brake.

Recommended settings
--------------------

One setting of every loop, phase and protection field serves a rail like the reference board of the load-step section over each of two input ranges, 5 V to 10.6 V and 10.6 V to 12 V. The two compensator sets cover the two ranges. COEF_A holds the set for the high range and COEF_B the set for the low range, both are written in either range, and COEF_SEL picks the one in use, so a board whose input crosses 10.6 V changes only COEF_SEL. Software moves to the low range when Vin falls below 10.4 V and back to the high range when it rises above 10.8 V, so that a drifting input does not commit at every sample of telemetry. The boundary lies high because the vin5 set keeps its margin up to about 11 V (phase margin 61 degrees at a crossover of 138 kHz at 11.2 V on the model of the compensator design script), while the vin12 set, whose crossover falls with the input, recovered too slowly below about 10 V. For example, at 9.8 V and PERIOD 1500 the step from 3 A to 21 A recovered in 16,687 clocks with the vin12 set and in 9,730 at 10.2 V with the vin5 set (top-level test ``step_range`` at those inputs, ``make test``). Every top-level test uses these settings unless it tests a setting.

==============  ======================================  ======================================
field           5 V to 10.6 V                           10.6 V to 12 V
==============  ======================================  ======================================
COEF_A          B0 1087463, B1 -2161988, B2 1074562,    as in the low range
                A1 8262779, A2 -4667556, A3 599081
COEF_B          B0 2609911, B1 -5188772, B2 2578948,    as in the low range
                A1 8262779, A2 -4667556, A3 599081
COEF_SEL        1                                       0
NL_EN           1                                       1
NL_USE_B        0                                       0
NL_THRESH       20 (40 mV)                              20
NL_GAIN         300                                     300
FF_EN           1                                       1
ERR_AVG         4                                       4
AW_SHIFT        3                                       3
DUTY_MAX        0xE000                                  0xE000
LEAD_EN         1                                       1
LIFT_EN         1                                       1
PHASE_EN        every built phase                       every built phase
MIN_PHASES      half the built phases, rounded up       as in the low range
AUTO_PHASE      1                                       1
ADD_TH          6 A (240 codes)                         6 A
DROP_TH         2 A (80 codes)                          2 A
DWELL           8                                       8
SHED_COUNT      0                                       0
BAL_EN          1                                       1
BAL_GAIN        128                                     128
BAL_KI          100                                     100
BAL_SHIFT       0                                       0
AVG_SHIFT       4                                       4
TRIM_MAX        1023                                    1023
SS_INTERVAL     192                                     192
DVFS_INTERVAL   48                                      48
OVP_TH, UVP_TH  64, 64 (128 mV)                         64, 64
VDEB            4                                       4
RELEASE_TH      18 (36 mV)                              18
SS_TAPER        1                                       1
PRE_TRACK       1                                       1
OCP_LIMIT       the board's limit, at or under the      the board's limit
                trimmed full scale
OCP_DEB         4                                       4
HICCUP_TIME     1024                                    1024
RETRY_MAX       3                                       3
PG_WIN, PG_DEB  16, 16                                  16, 16
DIODE           the body-diode drop, 140 (0.7 V)        140
ERR_SCALE       0x40 (4.0 reference codes)              0x40
KNEE_MARGIN     2 (±2 LSB of sense noise)               2
PERSIST         1                                       1
BASE_SHIFT      3, and 6 where a quarter of the lowest      as in the low range
                healthy slope is under two standard
                deviations of the early slope
BASE_BOUND      0x100 (samples of up to 10 bits),       as in the low range
                0x200 (11 bits), 0x400 (12 bits)
NEG_LIMIT       -2.5 A in sense codes (-100 at          as in the low range
                10 bits, -25 at 8 bits, -400 at 12)
==============  ======================================  ======================================

MIN_PHASES is half the built phases because the compensator sets are designed for the full phase count. With two phases of six the equivalent inductance is three times the design value, so the loop answers a load step slowly, and the phases that the nonlinear path brings back then all start at a command raised for two. For example, at 5 V in and PERIOD 112 the step from 3 A to 21 A overshot by 26 mV from two phases and by 14 mV from three (top-level test ``step_5v_4m``, ``make test``).

ERR_SCALE is the board's error LSB over its reference code, 2 mV over 0.5 mV on the reference board. KNEE_MARGIN follows the peak-mode rule of Mode. The reference board has ±2 LSB of current sense noise and its inductors at their INV_L, so the rule gives 2. A board whose inductors spread adds the spread term. ERR_SCALE is set only together with that KNEE_MARGIN, because under the error rule the fall that a cycle out of the window used to leave out no longer covers the noise.

The balance gains are those of 25 mA per current code and 5 mV per Vin code. At another sense scale both gains scale with the current LSB over the Vin LSB, and BAL_SHIFT takes up the part that does not fit in eight bits.

The timing fields follow the period and the power stage rather than the input. DT_LH and DT_HL are those of the power stage (4 on the reference board), MIN_ON is 4, MIN_OFF is 8 and MAX_ON equals PERIOD. BLANK is 12 at PERIOD 225 and above, and 4 below it, where a 12-clock blanking would cover most of the on-time. ADC_LAT is the current converter's own latency and belongs to the board. The test boards carry a 4-clock converter, and the ones at PERIOD 112 a 1-clock converter. The detection fields keep their reset values with six exceptions. PERSIST is 1, because the target asks for the knee within two samples and every further sample of persistence spends one of them (at PERSIST 2 a knee of 1.6 times the baseline is often confirmed a sample late). RATIO follows WINDOW, and SLOPE_MARGIN, FIT and BASE_SHIFT follow the sense scale, all four as given under Tests and confirmation. BASE_BOUND is at least a third of the board's largest E_p, which on the reference board gives the values of the table by sample width. GAIN, OFFSET, INV_L and KNEE_INIT are the board's own.

Every field not named here keeps its reset value. The reset values are safe to leave alone, with one exception. With the reset values of the loop and phase fields the rail regulates with either compensator set, only more slowly after a load step and with all phases on, and AW_SHIFT is reset to 3 for the reason given under Shortfall. The exception is a large load release, because RELEASE_TH resets to zero and leaves the brake off. Without it, a release of 7 A per phase at eight phases and PERIOD 1500 can reach the OVP threshold (see Load release). At a coarse sense scale the reset values of FIT, SLOPE_MARGIN and BASE_SHIFT are not a hazard, but they cost false truncations and detection until the scale's values are set.

NL_THRESH must lie above RELEASE_TH. A release whose peak stays below NL_THRESH is then handled by the brake alone, and the nonlinear path, which would drive the command to zero while the output comes down from the peak, does not engage.

Fixed latencies
---------------

==============  ======  ================================================================
name            clocks  from, to
==============  ======  ================================================================
TRUNC_LAT       5       confirming sample's valid at the ports, to ``hs_on`` low
LANE_LAT        3       sample valid at the ports, to the lane
EXP_SLOPE_LAT   4       Vin valid, ``vref_code`` change or activation, to expected slope (six clocks for ``vref_code`` and the settings under the error rule)
PREP_CLOCKS     32      commit copy, to earliest activation
VLOOP_LAT       6       accepted error valid, to the duty command
BAL_LAT         13      wrap clock of a frame evaluation, to the new trim of phase 0 (phase p follows p clocks later)
PHASE_AVG_LAT   7       N-th sample of a cycle on the lane, to the phase's average
PRECHECK_LAT    6       start, to the pre-check request
ERR_RULE_LAT    7       error valid at the ports, to E_p and the pre-check's R_p and F_p
PRELOAD_LAT     20      first clock of SOFT_START, to the preloaded loop history
==============  ======  ================================================================
