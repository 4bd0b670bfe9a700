Control and monitor unit
========================

``kb_ctl`` holds the APB4 register file in the ``pclk`` domain and the
configuration, acquisition sequencer and monitors in the core domain. The
two halves meet only through the common crossing blocks described in the
common blocks chapter. The register map, the commit rules and the reset
behaviour seen by software are specified in the interface chapter. This
chapter describes how they are built.

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Contents
   * - ``kb_ctl``
     - both
     - Reset synchronizers, crossings, slicing of the active set into ``cfg_*`` ports
   * - ``kb_ctl_regs``
     - ``pclk``
     - APB decode, staging and committed sets, range checks, CTRL, cause bits, interrupt, snapshot copies
   * - ``kb_ctl_cfg``
     - ``clk``
     - Shadow-to-active promotion, ``ctl_epoch``, configuration-loaded flag
   * - ``kb_ctl_seq``
     - ``clk``
     - Acquisition sequencer, step timers, tracking loss detectors, sequencer events, dispersion value in use
   * - ``kb_ctl_scan``
     - ``clk``
     - Candidate search, tone sums and peak fit of the blind dispersion scan
   * - ``kb_ctl_mon``
     - ``clk``
     - Monitor counters and the status snapshot

Resets
------

``core_rst_n`` is ``rst_n`` through ``kb_rst_sync`` and resets every unit
and the core half of ``kb_ctl``. The register half uses ``presetn``
directly, because ``presetn`` is released synchronously to ``pclk``.
``pready`` comes from its own flop, which is cleared by ``presetn`` and set
on the first ``pclk`` edge after the release. The APB access term is gated
with it, so no register changes on an access that has not completed, and
``pready`` has no combinational path from ``presetn``. CTRL.ENABLE has
its own reset, ``presetn | core_rst_pclk_n``, where ``core_rst_pclk_n`` is
``rst_n`` synchronized into ``pclk``. It is therefore cleared only while both
domains are in reset.

Register file
-------------

The shadowed registers are kept as two arrays of 24 words, staging and
committed, indexed by ``paddr[7:2]`` in the 0x100 page. Each word has a
constant mask of implemented bits (``REG_*_MASK`` in the register include
file). A write merges ``pwdata`` with the old word under ``pstrb``, applies
the mask and checks every field of the result. A failed check asserts
``pslverr`` in the access phase and leaves the word unchanged. The
dispersion field is checked as an 18-bit signed value against the build's
``CD_MAX_PSNM``. ``prdata`` and ``pslverr`` are combinational from the
address and the register state during the access phase.

The loop rules are compares on the TR_GAIN, TR_ACQ, EQ and MODE words of
staging, and the offset of the DD rule is chosen by ``SYMS_PER_CLK``. Their
result refuses a commit in the same way as COMMIT_BUSY.
Because they read staging rather than the write data, a CTRL write never
has a rule path through ``pwdata``.

A commit copies all of staging into committed at the write edge and sets
``commit_pend_q``. A transfer of the committed set starts when the crossing
is idle and linked and either a commit is pending or the core reports no
configuration (CFG_VALID low). The second condition is the re-send after a
core reset. ``xfer_commit_q`` records which kind of transfer is in flight,
so that only a commit clears ``commit_pend_q`` and raises the COMMIT cause
when it completes. COMMIT_BUSY is ``commit_pend_q`` or the crossing busy.

The configuration-loaded flag reaches ``pclk`` through a two-flop
synchronizer, and the configuration crossing acknowledges through three
flops. CFG_VALID is therefore high before the completion of a re-send is
seen, and a second re-send never starts.

Configuration path
------------------

The shadow set is the destination register of the configuration crossing.
``kb_ctl_cfg`` sets its pending flag on the crossing's ``dst_valid`` and
clears it on a promotion or when the crossing link drops. The promotion is
``pend & link & (fs_train_word | ~fs_lock)``. On the promotion edge the
active set loads the shadow, ``ctl_epoch`` toggles and the loaded flag is
set, and the promotion is also the acknowledgment of the crossing. Only one
set is in flight at a time, so the shadow cannot change while a set is
pending.

.. list-table:: Configuration latencies as built
   :header-rows: 1

   * - Step
     - Clocks
   * - Commit write edge to request toggle
     - 1 ``pclk``
   * - Request toggle to ``dst_valid`` (shadow loaded two clocks earlier)
     - 4 to 5 ``clk``
   * - ``dst_valid`` to promotion while unlocked
     - 1 ``clk`` (active set and epoch change on the edge after)
   * - Promotion to COMMIT_BUSY low and COMMIT cause set
     - 5 to 6 ``pclk``
   * - COMMIT cause to ``irq``
     - 1 ``pclk``

While locked, the promotion waits for the first ``fs_train_word`` that comes
at least one clock after ``dst_valid``. The frame synchronizer must raise
``fs_train_word`` for exactly the clock whose word is the first all-training
word, and it sees ``ctl_epoch`` change on the next clock.

Acquisition sequencer
---------------------

The sequencer is one state register with the ``SEQ_*`` encodings. The
``seq_*`` outputs are decoded from it, so they change on the edge that
changes the state. A restart from the dispersion trials, CTRL.RESTART
included, therefore drops every unit enable on one edge, and a return to CMA
(below) drops those of the frame step and later. Besides the chosen sign, the
timers and the loss counters of the sequencer, a restart clears nothing in
``kb_ctl``. The demapper stops packing on that edge, so the superframe in
delivery ends there, as the LLR bus section of the interface chapter
describes.

.. list-table::
   :header-rows: 1

   * - State
     - ``seq_run``
     - ``seq_cd_neg``
     - ``tr_en``
     - ``ea_mode``
     - ``fs_en``
     - ``fr_en``
     - ``cpr_en``
     - ``dm_en``
   * - IDLE, WAIT_CFG
     - 0
     - 0
     - 0
     - HOLD
     - 0
     - 0
     - 0
     - 0
   * - CD_POS
     - 1
     - 0
     - 0
     - HOLD
     - 0
     - 0
     - 0
     - 0
   * - CD_NEG
     - 1
     - 1
     - 0
     - HOLD
     - 0
     - 0
     - 0
     - 0
   * - TIMING
     - 1
     - chosen
     - 1
     - HOLD
     - 0
     - 0
     - 0
     - 0
   * - CMA
     - 1
     - chosen
     - 1
     - CMA
     - 0
     - 0
     - 0
     - 0
   * - FRAME
     - 1
     - chosen
     - 1
     - CMA
     - 1
     - 0
     - 0
     - 0
   * - FREQ
     - 1
     - chosen
     - 1
     - CMA
     - 1
     - 1
     - 0
     - 0
   * - PHASE
     - 1
     - chosen
     - 1
     - CMA
     - 1
     - 1
     - 1
     - 0
   * - SWITCH
     - 1
     - chosen
     - 1
     - RDE or DD
     - 1
     - 1
     - 1
     - 0
   * - TRACK
     - 1
     - chosen
     - 1
     - RDE or DD
     - 1
     - 1
     - 1
     - 1

``seq_ea_seed`` is high in the first clock of CMA. The RDE or DD choice
follows the active TRACK_RDE at every clock, so a commit that changes it in
tracking switches the error source on promotion.

The CMA step ends on ``ea_conv`` only after the flag has been seen low at a
step timer of 8 or more. Without this, the flag of the previous solution,
which stays high until the seed reaches the adaptation unit, would end the
step in its first clock after a restart from a later step. The flag itself
is described in the adaptation chapter (Convergence flag). At the reset
MU of 7 the CMA step lasts about 2,500 to 4,600 clocks in the 16 trials of
``acq_target`` at 9 dB, and at MU = 10 it lasted about 3,700 to 8,300
clocks in the top-level runs listed under Verification.

A 22-bit step timer counts clocks from the first clock of a step and is
compared, in units of 64 clocks, with the step's timeout field. The step
expires when the timer is at or above the field, so a lowered timeout is not
missed. The two dispersion trials share one timer. A second 22-bit counter measures the
settle times. In a dispersion trial it counts clocks with ``cd_ready`` high
and restarts when ``cd_ready`` is low, and in the switch step it counts
every clock. The sums of the sign trial (below) restart with it.

The units must follow these rules for the sequencer to work:

- ``cd_ready`` is low from the clock after a change of ``seq_cd_neg`` or
  ``seq_cd_psnm`` until the coefficients for the new value are in use. The
  tone has settled within CD_SETTLE x 32 clocks of ``cd_ready`` rising,
  where the tone sums of a trial start, and the slope within SLOPE_SKIP
  clocks, where the slope sums start.
- ``tr_tone``, ``tr_slope_re`` and ``tr_slope_im`` are valid while
  ``seq_tr_en`` is low, because the dispersion trials and the scan run
  before the timing loop.
- ``ea_singular``, ``ea_center_fault``, ``cpr_slip_x``, ``cpr_slip_y`` and
  ``ic_underrun`` are single-clock pulses, at most one each per clock.

In tracking, the pilot phase error detector adds ``cpr_pherr_num`` to its
count, saturating at 255. A nonzero value more than
``(PILOT_K >> log2 S) + TRAIN_WORDS + 1`` clocks after the previous one
starts the count again from that value. The singularity
detector works the same way with a window of 65,536 clocks. Both counters
are cleared outside tracking. The loss of the tone compares ``tr_tone`` with
TONE_MIN in every clock of tracking, and ``tr_lock`` and ``fs_lock`` are
tested in every clock as well.

``ea_center_fault`` restarts the sequence in any running state and counts
as a loss in tracking. ``center_fault_q`` is set by it and cleared on the
edge that enters tracking, and drives STATUS.CENTER_FAULT.

``seq_cd_psnm`` is CD_PSNM outside the dispersion step and after a trial,
the scan candidate during a scan, and the scan result after a scan.
``scan_mode_q`` holds CD.SCAN from the first clock of the step, so a commit
in the middle of the step cannot change its mode. The mux is decoded from
registers only.

Sign trial
^^^^^^^^^^

The two dispersion trials run the programmed sign and then its negative, and
the second trial decides which one is kept. Below SIGN_SLOPE_MAX_PSNM the
decision is taken on the phase slope of the timing tone, and at and above it
on the tone magnitude. The phase slope is the angle of the vector
(``tr_slope_re``, ``tr_slope_im``) that the timing recovery unit forms from
the tone matrices of neighbouring bin pairs (timing recovery chapter). It is
near 0 at the right sign and grows with the residual dispersion, and it
depends little on the sampling phase, the clock offset, DGD, SOP, the
carrier offset, the AGC gain and ADC clipping. The tone magnitude does not separate the
signs at small dispersion, where the two tones differ by less than their
scatter over one trial, and ADC clipping biases it.

Each trial forms four sums, all cleared when the settle counter restarts.
The settle count C runs from 0 at the first clock with ``cd_ready`` high to
64 x CD_SETTLE at ``settle_done``.

.. list-table::
   :header-rows: 1

   * - Sum
     - Width
     - Adds in clocks with
   * - ``tr_tone``, TONE_MIN
     - 37 bits unsigned
     - 32 x CD_SETTLE <= C < 64 x CD_SETTLE
   * - ``tr_slope_re``, ``tr_slope_im``
     - SLOPE_SUM_W (48) bits signed, saturating at -2^47 and 2^47 - 1
     - SLOPE_SKIP <= C < 64 x CD_SETTLE - SLOPE_GUARD, with SLOPE_SKIP = 64 and SLOPE_GUARD = 8

The slope inputs are registered before the add. The slope window ends
SLOPE_GUARD clocks early, because the comparison below is a pipeline that
must have finished when the negative trial ends. At CD_SETTLE = 1 the
window is empty, both vectors are 0 and the programmed sign is kept, so the
slope rule needs CD_SETTLE of 2 or more. Full-scale inputs can saturate the
slope sums only at CD_SETTLE above 1,025. Summing TONE_MIN avoids a
multiplier for the threshold.

Each pair of slope sums (R, I) is reduced to SLOPE_NORM_W (18) bits. Both
are shifted right arithmetically by the smallest s for which R >> s and
I >> s lie in -2^17 to 2^17 - 1, giving r = R >> s and i = abs(I >> s), so
the vector is folded to the upper half plane and its angle lies in 0 to pi.
The first trial stores (r_p, i_p), its tone sum plus one eighth of it and
whether its tone sum reached the TONE_MIN sum. In the second trial the
negative vector is turned by plus the margin of 0.2 rad, with the
constants SIGN_SLOPE_COS = 64,230 and SIGN_SLOPE_SIN = 13,020 (unsigned
Q0.16) and shifts that round toward minus infinity:

.. code-block:: text

   x = (r_n * SIGN_SLOPE_COS - i_n * SIGN_SLOPE_SIN) >> 16
   y = (r_n * SIGN_SLOPE_SIN + i_n * SIGN_SLOPE_COS) >> 16
   slope_neg = (y >= 0) and (x * i_p - y * r_p > 0)

``slope_neg`` is the integer form of the rule that the programmed angle
exceeds the negative angle by more than the margin. The cross product orders two angles only
while both lie in the upper half plane, and the turned vector leaves it only
when the negative angle is within the margin of pi, where no programmed
angle can exceed it.

.. list-table:: Sign kept after the second trial
   :header-rows: 1

   * - Case
     - Sign
   * - CD_PSNM = 0
     - Programmed, because the negative of 0 is the same dispersion
   * - Neither tone sum reaches the TONE_MIN sum
     - None, both trials run again
   * - Only the programmed tone reaches TONE_MIN
     - Programmed
   * - Only the negative tone reaches TONE_MIN
     - Negative
   * - Both reach TONE_MIN, abs(CD_PSNM) < SIGN_SLOPE_MAX_PSNM
     - Negative when ``slope_neg``
   * - Both reach TONE_MIN, abs(CD_PSNM) >= SIGN_SLOPE_MAX_PSNM
     - Negative when the negative tone sum exceeds the programmed one by more than one eighth

SIGN_SLOPE_MAX_PSNM is 4,000 ps/nm at the small build and 2,000 ps/nm at
the large build, where the slope per bin is four times larger. There the
wrong sign's angle passes pi near 1,650 ps/nm and its folded angle falls
back to the margin near 3,200 ps/nm. The trials still run
after every restart, because a restart can follow a change of fiber or front
end.

The comparison runs in every clock on the sums as they stand, so it needs
no start or valid flag.

.. list-table:: Slope pipeline
   :header-rows: 1

   * - Stage
     - Contents
     - Width
   * - Input
     - ``tr_slope_re``, ``tr_slope_im`` registered
     - SLOPE_W (32) signed
   * - Sum
     - Saturating sums
     - 48 signed
   * - 1
     - Sums and the shift s from the highest bit of ``R ^ sign(R) | I ^ sign(I)``
     - 48 signed, 5
   * - 2
     - r and I >> s
     - 18 signed
   * - 3
     - abs(I >> s), and the four products with the constants
     - 19 signed, 35 signed
   * - 4
     - x and y, where the sign of I >> s picks the add or subtract
     - 19 signed
   * - 5
     - x * i_p, y * r_p and y >= 0
     - 38 signed
   * - 6
     - ``slope_neg``
     - 1

The last summed sample is taken in the clock with C = 64 x CD_SETTLE - 9,
reaches ``slope_neg`` eight clocks later and is used at ``settle_done`` one
clock after that. The first trial stores (r_p, i_p) from stage 3 at its own
``settle_done``.

Return to CMA
^^^^^^^^^^^^^

A failure in CMA or a later step goes back to CMA while the timing loop
holds its lock, because the dispersion and timing steps then have nothing to
redo. The return keeps the chosen sign, the scan result and the timing loop,
and re-seeds W with ``seq_ea_seed`` in the first clock of CMA, as an entry
from the timing step does. The step timer restarts, and the CMA step again
needs ``ea_conv`` low from its eighth clock before it can end.

.. list-table:: Target of a restart
   :header-rows: 1

   * - Cause
     - State
     - Goes to
   * - Timeout
     - CD_POS, CD_NEG, TIMING
     - CD_POS
   * - Timeout
     - CMA to SWITCH
     - CMA when a return is allowed, else CD_POS
   * - Tap-centre fault
     - CMA to TRACK
     - CMA when a return is allowed, else CD_POS
   * - Loss of ``fs_lock``, pilot phase errors, singular equalizer
     - TRACK
     - CMA when a return is allowed, else CD_POS
   * - Loss of ``tr_lock`` or of the tone
     - TRACK
     - CD_POS
   * - Underrun, CTRL.RESTART, failed scan
     - Any running state
     - CD_POS

A return is allowed when, in the clock of the decision, ``tr_lock`` is high,
``tr_tone`` is at least TONE_MIN, neither CTRL.RESTART nor an underrun is
present, the state is not the first clock of CMA and ``fallback_cnt_q`` is
below FALLBACK_MAX (2). The count is cleared by a restart to CD_POS and
outside the running states, and counts every return. It is not cleared on
entry into tracking, so a link that keeps losing lock in tracking runs the
dispersion trials again at every third failure. That covers a wrong sign or
a timing lock on a poor solution that lets the later steps lock without
holding. The rule on the first clock of CMA keeps ``seq_ea_seed`` a
single-clock pulse. Both kinds of restart raise the same causes and
``seq_ev_restart``, so MON_ACQ counts returns among its restarts.

The quality gate of the CMA step on the normalized fourth moment
``E|y|^4 / (E|y|^2)^2`` of each equalizer output is not built, because the
adaptation unit forms no such statistic. The closed-loop model runs it as
an option (``--cma-gate``). It takes the moments over the last 256 words of
the equalizer output when the settling rule would end the step, and a
refused solution fails the CMA step as in the table. The bound is 1.40 for
QPSK. Bounds for 16QAM and 64QAM are not set. The results are in the
verification chapter (Return to CMA and the CMA gate).

The sequencer events (lock, loss, timeout, underrun, negative dispersion,
tap-centre fault and restart) are registered, so each is high in the clock after the
decision. They feed the event crossing and the MON_ACQ counters.

Step budgets
------------

The acquisition target of 500,000 symbols is 15,625 clocks at the small
build. The budgets below divide it among the steps on the link of the
target (DP-QPSK at Es/N0 9 dB, 12,000 ps/nm programmed, DGD 2 T, random
SOP, 50 ppm, offsets up to 2.5 GHz) with every field at its reset value.
Each budget is the 95th percentile of the step's length in the closed-loop
model on the tuning trials of the verification chapter (Acquisition step
budgets), rounded up to a multiple of 64 clocks. The frame and frequency
steps wait for trainings, so their budgets count superframes of SF_WORDS
clocks plus an allowance for the latency of the chain, which covers their
99th percentile on the tuning trials. A step that runs again after a restart counts the clocks
of every attempt.

.. list-table::
   :header-rows: 1

   * - Step
     - Budget (clocks)
     - At SF_WORDS = 128
   * - Dispersion, both trials
     - 1,472
     - 1,472
   * - Timing
     - 7,488
     - 7,488
   * - CMA
     - 4,096
     - 4,096
   * - Frame
     - 2 x SF_WORDS + 64
     - 320
   * - Frequency
     - 2 x SF_WORDS + 128
     - 384
   * - Phase
     - 64
     - 64
   * - Switch
     - 256
     - 256
   * - Sum
     - 13,568 + 4 x SF_WORDS
     - 14,080

The dispersion step takes the same time in every trial, because the
sequencer sees ``cd_ready`` only after the input conditioner has left its AGC
gear (input conditioner chapter, AGC gear), which ends after the
coefficients are first in place. It lasts 1,448 clocks in each of the 16
trials of ``make -C dv/model run CASES=acq_target``, and its budget is that
length rounded up. The tuning trials were not run again for it.

At the default superframe the budgets leave 1,545 clocks (9.9 %) of the
target. A margin of at least 1,000 clocks is kept, because the timing step
has a tail that the 95th percentile leaves out. The target is therefore
claimed for SF_WORDS up to 256, the largest multiple of 64 that keeps the
margin (14,592 clocks, 1,033 clocks below the target). The budgets hold for
FS_HITS = 2 and COARSE_AVG = 1. A larger COARSE_AVG lengthens the frequency
step by whole superframes, and the blind scan does not fit the target at
all (Duration).

Every reset timeout is 1024, which is 65,536 clocks. This is at least 8.7
times the budget of its step at the default superframe, and the frame and
frequency budgets at the largest SF_WORDS of 4095 (8,254 and 8,318 clocks)
stay below a seventh of it. The reset timeouts therefore act as hang
detectors only. A step that times out at its reset value has used four times
the whole target, so an acquisition that needs a timeout cannot meet it.

Blind dispersion scan
---------------------

The Godard tone is the correlation of the spectrum with itself shifted by
the symbol rate, which is nonzero only across the roll-off band. A residual
dispersion D turns the phase of that product linearly across the band, by
``2 pi D lambda^2 beta R_s^2 / c`` from one edge to the other at 1550 nm and
roll-off beta. With the product shaped as a half sine across the band, the
tone magnitude falls as ``|cos(pi u) / (1 - 4u^2)|`` with
``u = D lambda^2 beta R_s^2 / c``, whose first null is at u = 1.5, and the
``tr_tone`` determinant falls as its square. At the largest roll-off of 0.2,
u = 1 is 4,130 ps/nm at the small build and 258 ps/nm at the large build.
The coarse steps C of 2,048 and 128 ps/nm keep the nearest candidate within
u = 0.25 of the peak, where the determinant is still 0.89 of its peak and
far above the first side lobe (0.005), so the peak can never fall between
two coarse candidates.

The same curve is flat at its top. At roll-off 0.1, 256 ps/nm from the peak
costs 0.2% of the determinant at the small build, while a single
``tr_tone`` sample at the top level scatters by about 20% (one standard
deviation). The scan therefore sums the tone over many clocks and locates
the peak from the shape of the curve around it rather than from the largest
sample.

Tone sum
^^^^^^^^

``kb_ctl_scan`` counts the clocks with ``cd_ready`` high since the
candidate was presented. The candidate is sampled in the clock in which the
count reaches 64 x CD_SETTLE, as the interface chapter defines. The tone is
summed in the clocks in which the count lies between 32 x CD_SETTLE and
64 x CD_SETTLE - 1, which is the second half of the settle time, so every
candidate of a scan sums the same number of clocks. The first half is left
out because the tone average of the timing unit still carries the previous
candidate there. A clock with ``cd_ready`` low clears the count and the sum.
The sum is 37 bits wide and needs no divider, because only sums of equal
length are compared.

Every sum is converted to a corrected logarithm L (below), and each pass
keeps the candidate with the largest L (the first one of equal values).
``scan_best_tone`` is the ``tr_tone`` value in the sample clock of the fine
candidate with the largest L, and it is this value that the sequencer
compares with TONE_MIN.

Fine pass and fit
^^^^^^^^^^^^^^^^^

The fine pass measures 17 candidates ``c + j x F`` for j from -8 to 8, with
F = C/4 (512 and 32 ps/nm) and c the best coarse candidate. It spans two
coarse steps on each side, which at roll-off 0.1 and the small build reaches
u = 0.5 on each side. The window is not held inside the range: at a range
end its outer half lies up to 8F beyond CD_MAX_PSNM (16,096 and
5,256 ps/nm), so that the fit sees the peak from both sides there as well.
``kb_cd`` takes these values like any other, and only the result is limited
to the range.

Each sum is converted to a base-2 logarithm L_j with 8 fraction bits:
the integer part is the position of the leading one, the fraction m is the
8 bits below it, and ``floor(11 m (256 - m) / 2^13)`` is added to the
fraction. This approximates ``log2(1 + m)`` to within 0.012. The block loss
term of the candidate c_j (see the next section) is added.
The logarithm of the half-sine curve is close to a parabola across the main
lobe (its ratio to u^2 moves only from -1.87 to -2.2 between u = 0 and
u = 1), so a quadratic fit to L_j finds the vertex at either roll-off. With the weights
of a least-squares fit over j = -8 to 8,

- ``S1 = sum over j of j x L_j``
- ``S2 = sum over j of (j^2 - 24) x L_j``

and the vertex lies ``9.5 x S1 / -S2`` fine steps from c. The unit forms
``q = floor(19 x |S1| x F / 2 / -S2)`` with a restoring divider, one
quotient bit per clock, and the result is ``c + q`` with the sign of S1,
limited to plus or minus CD_MAX_PSNM.

The fit is used only when S2 is negative and q is at most 5F. The coarse
pass can keep the neighbour of the best coarse candidate where the tone
curve is flat, which puts the peak up to 4F from c, and at roll-off 0.1 the
fit is biased by at most 0.21F out to 5F. A vertex further out means that
the window misses the peak, and the fine candidate with the largest L_j
(the first of equal values), limited to the range, is kept instead.

Block loss
^^^^^^^^^^

The tone is measured on the compensated spectrum of each overlap-save
block. Compensating a dispersion c lowers the tone whatever the residual
dispersion, because the ends of the block are smeared over the impulse
response of the compensation. The loss grows a little faster than ``|c|``,
to about 2^-0.76 at 12,000 ps/nm and 2^-1.06 at 16,000 ps/nm at the small
build, and 2^-1.39 at 5,000 ps/nm at the large build
(``dv/py/scan_tone_loss.py``, roll-off 0.1, the mean of six link seeds).
On the flat top of the tone curve its slope moves the peak towards zero
dispersion. At roll-off 0.1 and the small build the peak of the measured
tone lies 700 to 1,000 ps/nm closer to zero than the channel value at
4,400 to 12,000 ps/nm (``cd_scan`` and ``cd_scan_invert`` without the
correction), and an error of 0.01 per 1,000 ps/nm in the slope of the
correction still moves the fitted peak by about 125 ps/nm.

The tone also carries a floor from the noise and the data, about a sixth
of its peak in the logs of ``cd_scan`` (2,500 to 3,200 against 15,800 at
zero dispersion), which the compensation smears less than the signal. The
loss of the measured tone is therefore the net of the two. The mean
tones logged for the fine candidates of the eight points away from zero in
one run of ``cd_scan`` and ``cd_scan_invert`` (seed 1) were fitted like the
sums, with the term scaled until each vertex lay on the channel value. The
scale came out at 0.81 to 0.99 of the block loss alone, 0.89 on average. The loss does not depend on
the roll-off, so a term of 0.89 of the block loss is added to L_j before any
compare and before the fit. With v = ``|c_j|``,

   ``loss(v) = floor((A x v + B x floor(v^2 / 2^12)) / 2^16)``

with A = 841 and B = 34 at the small build, and A = 3,205 and B = 774 at
the large build. These are 0.89 of the least-squares fit of a linear and a
square term to the loss table of the script, in units of 1/256, and the
table lies within 0.022 of the unscaled term from 0 to 17,000 ps/nm (small)
and 0 to 5,500 ps/nm (large), which covers every candidate. The scale was
measured on one link (15 dB, roll-off 0.1, DGD of one symbol, 0.5 GHz) at
the small build. The floor, and with it the net slope, changes with the
SNR, and the large build uses the same scale without a measurement of its
own.

The loss of the measured tone also depends on the sampling phase of the ADC
against the symbols, with a period of one symbol. Part of the tone of a
compensated block does not turn with the sampling phase, so it adds to the
tone at some phases and takes from it at others, and the more so the larger
the compensated dispersion. The scan runs while the Farrow delay and the
synthesizer word are held, so the phase is that of the ADC clock, and
without a clock offset it stays the same through the whole scan. The scale
above was fitted on tones taken at a single phase.
``dv/py/scan_tone_loss.py --floor`` models the tone of the monitor link at
four phases (six link seeds each). At the small build the vertex of the fit
moves by up to +372 ps/nm at T/4 and -388 ps/nm at 3T/4, against -121 to
-9 ps/nm at phases 0 and T/2. At the large build, whose tone curve is 256
times as sharp, it stays within 7 ps/nm at every phase. The scan does not
remove this dependence.

Implementation
^^^^^^^^^^^^^^

Each sum passes through a pipeline of registers after its sample clock:
the sum with its candidate, tone and loss term, then the leading-one
position and fraction, then L_j. The candidate with the largest L of the
pass is kept at the output of the pipeline. For the fine pass two weighted
terms follow, which are added into S1 and S2. The weights come from the
candidate index, and each term is a product of the 14-bit L_j with a weight
of at most 7 bits. S1 and S2 are cleared in the turn clock.

The loss term is formed from ``scan_psnm`` in four registered steps that
run every clock: the magnitude, then its square and the product with A,
then the product of the square with B, then the sum and shift. A candidate
is held for at least 64 clocks before its sample, so the term has settled
long before it is taken with the sum, and the square stays off the sample
path.

After the last coarse sample the unit waits three clocks for its L, and the
turn clock (``turn_q``) follows. It centres the fine pass on the registered
best coarse candidate, so that the compare and the first fine candidate are
not one path. After the last fine sample the unit
waits five clocks for the pipeline, loads the divider in one clock, runs it
for QUOT_W = log2(F) + 4 clocks (13 and 9), and writes the result, limited
to the range, into
``scan_best_psnm`` in the next clock, in which ``scan_done`` is registered.
``scan_done`` is therefore high 8 + QUOT_W clocks after the last fine sample
(21 and 17 clocks).

The candidate arithmetic is written in 32 bits with the upper bits unused,
so synthesis keeps 19-bit adders. ``scan_psnm`` is registered limited to
plus or minus CD_MAX_PSNM in the coarse pass and as it stands in the fine
pass. ``scan_next`` marks each sample that presents a
candidate and the turn clock, and restarts the step timer in
``kb_ctl_seq``. While ``scan_run`` is low the search holds its first
candidate, and the result is kept for use after the step.

Duration
^^^^^^^^

The interface chapter gives the duration of a scan at each build, from
the time R_i that ``kb_cd`` takes to raise ``cd_ready`` after a change
(146 to 158 clocks at the small build and 530 to 542 at the large build).
The step timer restarts with every candidate, and the longest candidate
takes ``542 + 64 x CD_SETTLE + 1`` clocks, so the default TO_CD of 1024
(65,536 clocks) covers every candidate up to CD_SETTLE = 1015.

Accuracy
^^^^^^^^

CD_SETTLE sets the length of the tone sum and so the accuracy. At the top
level a ``tr_tone`` sample scatters by 17 to 27% (one standard deviation),
and the scatter stays correlated over about 45 clocks, so the sum over
2,048 clocks at CD_SETTLE = 64 scatters by about 3%. ``ctl_scan`` models
this noise as white noise through a first-order low-pass of 16 clocks.

.. list-table::
   :header-rows: 1

   * - Dispersion
     - Tone noise
     - Required
     - Largest error seen (small, large)
   * - Sweep of the range, and random values
     - None, roll-off 0.1 and 0.2
     - C/16 (128, 8 ps/nm)
     - 42, 2 ps/nm
   * - Sweep of the range, and random values
     - 20%, CD_SETTLE = 64, roll-off 0.1 and 0.2
     - C/16
     - 134, 13 ps/nm (missed at both builds)

The sweep holds 0, both range ends and the values 1,000, 2,600, 4,400,
7,300, 9,000 and 10,500 ps/nm at the small build, or 700, 1,600, 2,600,
3,500, 4,400 and 4,800 ps/nm at the large build, each at both signs. The
negative value of each pair is what the scan sees behind an inverted front
end. Each seed also scans random values. The tone model contains 0.89 of
the block loss of ``dv/py/scan_tone_loss.py``, and every result must match
the design exactly. The figures are from ``make unit T=ctl_scan`` at seeds
1 to 4 (``SEED=1`` to ``SEED=4``). Every result matched the model.

With noise the errors scatter by 0.10F (one standard deviation) at the
small build and 0.12F at the large build at roll-off 0.1, and by 0.06F and
0.05F at roll-off 0.2, over the 68 noisy scans of each build and roll-off.
C/16 = 0.25F therefore lies only 2 to 2.5 standard deviations out at
roll-off 0.1, and a few scans in a hundred miss it. Seed 1 fails on one
large-build scan (13 ps/nm at -2,600 ps/nm), and seed 2 on one scan of
each build (134 ps/nm at 7,300 ps/nm and 11 ps/nm at -4,800 ps/nm). Seeds 3
and 4 pass. A longer sum narrows the scatter as the square root of
CD_SETTLE. The noise model at the large build is the one measured at the
small build.

The loss term of the fit is 0.89 of the block loss of the signal, a scale
fitted to the fine-pass tones of the top-level testbench at 15 dB, 24 LSB
rms and one sampling phase, where it stands for the part of the tone that
the compensation does not lower. That part changes with the Es/N0, the ADC
level and the sampling phase (Block loss), so the fit is biased on other
links and at other phases, and the 17-point fit around a coarse candidate
up to C/2 from the peak adds to the bias. A fit that took the smallest
coarse sum off every fine sum as the floor moved the top-level results at
the range ends further from the channel (up to 430 ps/nm), because
``tr_tone`` is a magnitude whose floor shrinks as the signal grows. The
interface chapter states the accuracy only on the links of its monitor
table, as ``mon_cd_scan`` measures it over random dispersion, front end
and sampling phase (Top-level results).

Top-level results
^^^^^^^^^^^^^^^^^

``cd_scan`` and ``cd_scan_invert`` run a cold start in scan mode for each
value of their sweep, QPSK at Es/N0 15 dB, roll-off 0.1, DGD of one symbol,
0.5 GHz frequency offset and CD_SETTLE = 64. The check is MON_CD within
128 ps/nm of the channel value (negated behind the inverted front end) on
entering tracking, and the BER of the decoded frames. The table gives one
run of each on the small build at seed 1
(``make -C dv/tb run-list LIST="cd_scan:cd_scan:cd_scan cd_scan_invert:cd_scan:cd_scan_invert"``).

.. list-table::
   :header-rows: 1

   * - Case
     - Expected MON_CD (ps/nm)
     - MON_CD (ps/nm)
     - Error (ps/nm)
     - Tracking reached
   * - ``cd_scan``
     - 12,000
     - 11,973
     - -27
     - Yes
   * - ``cd_scan``
     - -12,000
     - -11,847
     - 153
     - Yes
   * - ``cd_scan``
     - 0
     - 0
     - 0
     - Yes
   * - ``cd_scan``
     - 4,400
     - 4,445
     - 45
     - Yes
   * - ``cd_scan``
     - -7,300
     - -7,353
     - -53
     - Yes
   * - ``cd_scan_invert``
     - -12,000
     - -12,000
     - 0
     - Yes
   * - ``cd_scan_invert``
     - 12,000
     - 12,000
     - 0
     - Yes
   * - ``cd_scan_invert``
     - 0
     - 82
     - 82
     - Yes
   * - ``cd_scan_invert``
     - 4,400
     - 4,372
     - -28
     - Yes
   * - ``cd_scan_invert``
     - -7,300
     - -7,416
     - -116
     - Yes

Nine of the ten values meet the bound, both range ends behind the inverted
front end exactly, because the fit lies past the end and the result is
limited to it. At -12,000 ps/nm the result is 153 ps/nm inside the range.
Every value decodes its three superframes without bit error. The loss term
was scaled on the logged tones of the same link and seeds, so these runs
are not an independent check of its scale, and a change of 0.06 in the
scale moves a result at the range end by about 70 ps/nm. A scan at
CD_SETTLE = 64 takes 127,315 clocks, so each value runs 4.26 to 4.35 million
symbols before tracking.

A second run at seed 2 (``SEED=2``), on other links, is independent of the
scale of the loss term. ``cd_scan`` read 11,866 ps/nm at 12,000 (134 off),
-12,000 exactly, 43 at 0, 4,439 at 4,400 and -7,250 at -7,300.
``cd_scan_invert`` read both range ends exactly, -38 at 0, 4,336 at 4,400
(64 off) and -7,292 at -7,300. Every value reached tracking in 4.25 to 4.30
million symbols and decoded without bit error. The two misses lie 134
and 153 ps/nm inside a range end. The other six range-end results are
within 27 ps/nm, five of them on the limit.

``mon_cd_scan`` measures the accuracy that the interface chapter states,
on the same link with the line dispersion drawn within +-12,000 ps/nm, the
front end drawn and the ADC sampling phase drawn within one symbol. None of
its draws was used to fit the loss term. The table gives the 80 draws of
seeds 1 to 4 on the small build, one simulation per draw
(``make -C dv/tb run-list LIST="mon_cd_scan:mon_cd_scan:mon_cd_scan" SEED=N EXTRA=+draw=M``).

.. list-table::
   :header-rows: 1

   * - Front end
     - Draws
     - Largest error (ps/nm)
     - RMS error (ps/nm)
     - Beyond 200 ps/nm
   * - Upright
     - 39
     - 416
     - 155
     - 7
   * - Inverted
     - 41
     - 497
     - 172
     - 9

The eight largest errors (312 to 497 ps/nm) lie at 1,635 to 4,222 ps/nm in
magnitude at the ADC, where the model puts the largest phase bias. The same draws at a
single phase (the channel's former fixed start) landed within 192 ps/nm,
RMS 75 ps/nm. Every draw reached tracking 167,264 to 223,040 symbols after
the scan with MON_CD held, and one draw of seed 4 failed the BER check
(known issues).

Monitors
--------

The pilot counters add ``dm_pilot_errs`` and ``dm_pilot_bits`` every clock
into 32-bit registers through one 33-bit add each, and stop together when
either sum carries out. MON_SLIPS adds ``cpr_slip_x + cpr_slip_y`` in one
add, and MON_SLIPS_X and MON_SLIPS_Y count their own pulses. MON_SAT
counts clocks in which any of ``ic_sat``, ``cd_sat``, ``tr_farrow_sat``,
``eq_sat`` and ``ea_sat`` is high, and the two 16-bit halves of MON_ACQ
count sequencer lock and restart events. These counters stop at all ones.
MON_CLEAR clears all of them in the clock in which its pulse arrives, and
an event in that clock is not counted.

The snapshot is the STATUS image and the fourteen MON words, 480 bits. The
snapshot crossing starts a new transfer whenever it is idle, and
``kb_ctl_regs`` copies a delivered snapshot into its own registers on the
clock after delivery. The MON_CD word is ``seq_cd_psnm`` negated when
``seq_cd_neg`` is high, and MON_DGD is ``ea_dgd``. MON_FO multiplies
``fr_freq`` by 3000 as ``(f << 11) + (f << 10) - (f << 6) - (f << 3)`` on
44 bits over two register stages, and shifts the product right by
``25 - log2 S``, because one unit of ``fr_freq`` is
``3000 x 2^(log2 S - 25)`` kHz at a symbol rate of S x 384 MHz.

Events and controls
-------------------

.. list-table:: Crossings in kb_ctl
   :header-rows: 1

   * - Crossing
     - Block
     - Direction
     - Width
     - Latency
   * - Configuration
     - ``kb_bundle_cdc``, request 2 and acknowledgment 3 flops
     - ``pclk`` to ``clk``
     - 768
     - as above
   * - Status snapshot
     - ``kb_bundle_cdc``
     - ``clk`` to ``pclk``
     - 480
     - 4 to 5 ``pclk`` from the sample
   * - Events
     - ``kb_pulse_cdc``
     - ``clk`` to ``pclk``
     - 11
     - 2 ``clk`` and 4 to 5 ``pclk`` to the cause bit
   * - RESTART and MON_CLEAR
     - ``kb_pulse_cdc``
     - ``pclk`` to ``clk``
     - 2
     - 2 ``pclk`` and 4 to 5 ``clk``
   * - ENABLE
     - ``kb_bit_sync``
     - ``pclk`` to ``clk``
     - 1
     - 2 to 3 ``clk``
   * - Configuration loaded
     - ``kb_bit_sync``
     - ``clk`` to ``pclk``
     - 1
     - 2 to 3 ``pclk``

The event vector uses the ``CAUSE_*`` bit positions. The COMMIT bit is
raised on the register side and is always zero in the crossing.

Register fields used
--------------------

Besides the ``cfg_*`` ports, ``kb_ctl`` itself uses TONE_MIN, CD_SETTLE,
SWITCH_SETTLE, the seven timeouts, PHERR_COUNT, SING_COUNT, PILOT_K,
TRAIN_WORDS, TRACK_RDE, CD_PSNM and SCAN. CD_PSNM leaves only through
``seq_cd_psnm``. SING_THRESH and CENTER_WIN are stored and delivered as
``cfg_sing_thresh`` and ``cfg_center_win`` without use in ``kb_ctl``. FFT_CONS is stored and committed but
has no port on ``kb_ctl`` yet.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``ctl``
     - Every access type and ``pslverr`` case, every field at and beyond its range ends, ``pstrb``, each loop rule one step past its edge and at it (with ENABLE unchanged by a refused write, and the DD rule also at MU_DD = 7), commits unlocked and locked, a training word in the arrival clock, a second commit in flight, staging writes during a promotion, W1C meeting events, the sequencer against a clock-by-clock model with the unit locks from the testbench (both dispersion signs, a negative tone at the margin of one eighth and one above it, a negative tone that alone reaches TONE_MIN, neither tone reaching it, which starts the trials again, zero dispersion with a larger negative tone, a negative tone that swings by 400 around its mean on alternate clocks, judged on the mean, all at CD_PSNM = SIGN_SLOPE_MAX_PSNM where the tones decide, and below it the right sign near angle 0 in 30 % noise against tones that favour the other sign, each sign just under and just over the slope margin at angles near 0, 0.5 and 3 rad, a programmed angle below the margin against a negative angle near pi, both signs of CD_PSNM at SIGN_SLOPE_MAX_PSNM and one below it, the TONE_MIN cases, full-scale slopes into saturated sums with the imaginary part at -2^47, a slope replaced in the SLOPE_GUARD clocks at the end of either trial and in the clock before them, the empty slope window at CD_SETTLE = 1, and the slope sums against the model at the end of every trial, every loss, pilot errors counted per pilot, tap-centre faults in tracking and during acquisition, loss of timing lock, timeouts, restarts meeting timeouts (the RESTART write swept across the clock on which the timing step expires), returns to CMA after pilot errors, frame timeouts and a tap-centre fault with the timing lock held, the restart after two returns, a frame timeout with the tone below TONE_MIN, underruns, RDE tracking, and the CMA step ending only on a flag seen low from its eighth clock, which the returns exercise with the flag of the previous solution still high in the first clock of the step), blind scans against a tone model at both range ends, zero and random values, a failed scan and a stalled candidate, the monitors (MON_FO at both ends of its range, and the delay of MON_CLEAR from the write to the clearing edge when the crossing is quiet), resets of each domain alone in mid-traffic and during transfers after one and two commits, APB writes that start with the release of ``presetn``, have their access phase in the first cycle after it, span it, or see ``presetn`` assert in their access phase, a read in the first ``pclk`` cycle after a core reset and after both resets, and a commit during a core reset without wait states. It runs with ``pclk`` at 100 MHz against ``clk`` at 384 MHz and then with ``pclk`` at 250 MHz against ``clk`` at 150 MHz.
   * - ``ctl_large``
     - The ``ctl`` testbench on the large build (BUILD, the CD range of plus or minus 5,000 ps/nm, the scan grid with a tone model scaled to 49.152 GBd, MON_FO scaling).
   * - ``ctl_scan``
     - ``kb_ctl_scan`` at both builds against a clock-by-clock model of the candidate grid, the sample rule, the tone sums, the logarithm and the fit, with a dispersion-unit model that drops ``cd_ready`` for 146 to 158 (small) or 530 to 542 (large) clocks after each change and a tone that is garbage while not ready and for 32 clocks after. The tone model contains the block loss of ``dv/py/scan_tone_loss.py``. The result and ``scan_best_tone`` must match the model exactly. A sweep of both range ends, zero and points between at both signs, and random dispersion, at roll-off 0.1 and 0.2, without noise and with 20% low-pass tone noise at CD_SETTLE = 64, scans dropped part way, and the scan duration at CD_SETTLE = 8. Every result must lie within C/16 of the channel value.
   * - ``ctl_sign``
     - ``kb_ctl_seq`` with every field at its reset value and CD_PSNM = 1,000 ps/nm runs 1,000 sign decisions, each followed by CTRL.RESTART, on a tone and slope model of the ``traffic`` link. The tone of the programmed sign averages 15,000 and the wrong sign's 0.916 of it, with a first-order low-pass noise of 16 blocks and 0.235 standard deviation per sample, which gives the scatter of the closed-loop model between two trial windows (0.107). The slope changes every 8 clocks, at -0.031 rad for the programmed sign and 0.448 rad for the negative one, with complex noise of 0.22 of its magnitude per part, which gives the 0.03 rad scatter over a window of the closed-loop model on that link. ``cd_ready`` falls for 158 clocks after every change. The negative sign must never be taken. The tone rule alone took it 42 times
   * - ``regmap``
     - Every localparam of the register include file, and the sequencer states, equalizer modes, formats and cause bits of the enumeration include file, against the C header, and the reset value and implemented bits of every shadowed register read over APB against the C header.

The top-level runs below show the CMA step at MU = 10 and SYN_KI = 3, the
reset values before the change that the verification chapter gives, all on one
build through ``make -C dv/tb run-list``, with ``EXTRA=+pow_trace`` except
``acq_target``, which ran in a list of its own. The CMA step is counted from the seed to the first status poll that shows the
frame step, so it is exact to about 150 clocks.

.. list-table::
   :header-rows: 1

   * - Test
     - Link
     - CMA step (clocks)
     - Symbols to tracking
     - Result
   * - ``ladder_a``
     - QPSK, 30 dB, static
     - 6,200
     - 308,832
     - Pass
   * - ``ladder_b``
     - QPSK, 30 dB, 5000 ps/nm
     - 6,300
     - 317,376
     - Pass
   * - ``ladder_c``
     - QPSK, 30 dB, random SOP, DGD 2 T
     - 8,300
     - 381,728
     - Pass
   * - ``rate_max``
     - QPSK, 30 dB, largest gains
     - 2,700
     - 197,312
     - Fail, no bit error, the ``ea`` comparison differs by 2 LSB in W
   * - ``format_change``
     - QPSK then 16QAM, 20 dB
     - 7,300
     - 347,424
     - Fail, 20 to 26 bit errors per 16QAM superframe after the change
   * - ``track_observe``
     - QPSK, 12 dB
     - 5,700
     - 330,272
     - Fail, BER 2.1e-3 against a bound of 1.9e-4
   * - ``reset_core``, ``reset_reg``, ``underrun``, ``restart``
     - QPSK, 14 dB (``traffic.case``)
     - 4,100
     - 274,496
     - Fail, no superframe decoded in DD before the reset, restart or underrun
   * - ``sop_singular``
     - QPSK, 12 dB, SOP at 1 Mrad/s
     - 4,200
     - None
     - Fail, stops after the frame step
   * - ``ladder_a_16qam``
     - 16QAM, 30 dB, static
     - 3,700
     - 231,584
     - Fail, no bit error, the ``tr``, ``ea`` and ``fs`` comparisons differ
       (W from the frame step on)
   * - ``ladder_c_16qam``
     - 16QAM, 30 dB, random SOP, DGD 2 T
     - 7,300
     - 347,424
     - Pass
   * - ``ladder_d``, ``ladder_e``, ``ladder_f``
     - QPSK, 30 dB, SOP and DGD rungs with 20 ppm, 2 GHz offset, skew and I/Q imbalance
     - 8,200 to 8,900
     - 390,304 to 411,744
     - Pass
   * - ``acq_qpsk``, ``ladder_g``
     - QPSK, 9 dB, acquisition target
     - 4,700
     - None
     - Fail, restart from the switch step, then the budget runs out
   * - ``acq_target``
     - 16 trials, QPSK, 9 dB, 12000 ps/nm, DGD 2 T, 50 ppm, offsets up to 2.5 GHz
     - 3,500 to 6,200
     - None
     - Fail, the timing step takes 5,000 to 8,800 clocks and the frame step
       is reached after 10,700 to 15,300 clocks of the 15,625 that the
       500,000-symbol budget allows. Worst and median count as 500,000

On the same build ``settle_a`` and ``track_rde`` pass. ``ladder_c_64qam``
reaches tracking with a BER of 9.3e-4. At 12 dB ``invert_y`` and
``invert_both`` reach tracking with a BER of 1.7e-3 and 2.5e-3, while
``swap_xy`` does not, nor does ``fo_edge_pos`` at 10 dB.

The runs below test the summed sign trial. They were made with
``make -C dv/tb run-list`` on the small build at seed 1. In every run on an
upright front end the trials kept the programmed sign, and no run reported
a STATUS.CD_NEG error. A
superframe cut by a restart or a core reset in tracking is counted as a
framing or matching error by the decoder of the testbench, which keeps it
until the next ``llr_sof``. The runs that name the decoder change below were
repeated with a local change that discards that superframe when the test
calls for a new alignment. The change is not part of the testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``reset_core_acq``, ``reset_reg_acq``, ``reset_reg_track``, ``format_change``
     - Pass
   * - ``ladder_a``, ``ladder_b``, ``ladder_c``, ``invert_y``, ``invert_both``
     - Pass, ``invert_both`` (5,000 ps/nm) with the negative sign
   * - ``swap_invert``
     - Fail on its BER, with the negative sign (10,000 ps/nm)
   * - ``reset_both_acq``
     - Fail, no bit error, ``synth_word`` -11,270 against -21,475 (more than 1 ppm)
   * - ``reset_core_track``
     - Fail, the cut superframe is counted as unmatched. Passes with the decoder change
   * - ``reset_both_track``
     - Fail, the cut superframe is counted and ``synth_word`` is -26,616 against -21,475. With the decoder change only ``synth_word`` fails
   * - ``restart``
     - Fail, the cut superframe is counted (784 missing bits). Passes with the decoder change, as does ``reset_core``
   * - ``pilot_straddle``
     - Fail, BER 1.3e-4 within its bound of 1.9e-4, ``synth_word`` -7,666 against 0
   * - ``ladder_a_64qam``
     - Fail, BER 4.3e-6 against a bound of 2.3e-10

On the 14 dB link the DD switch works when CMA runs longer. In a
``reset_core`` run with CMA_CONV = 7000 added to the case, on the build
before the last change to the rule, the ceiling held the step until P fell
below 0.107. The step lasted 7,640 clocks, tracking was reached after
390,304 symbols, and the first three superframes carried a BER of 2.2e-4.

The four tests pass (``make unit T=ctl``, ``make unit T=ctl_large``,
``make unit T=ctl_scan`` and ``make unit T=regmap``), and so does ``ctl_sign``
(``make unit T=ctl_sign``, no negative sign in 1,000 decisions). The ``ctl`` testbench models the register file,
the promotion rule and the sequencer from the interface chapter. It takes
the arrival of a set at the shadow and the crossing link from the design,
because the crossing is verified on its own, and for the same reason it
takes the end of a scan, its best value and tone and the candidate steps
from the design, because ``ctl_scan`` verifies them. The bound checkers
check the APB protocol (including ``pready`` low in reset and high from the
second cycle after it), the crossing handshakes, the promotion rule and the
ordering of the sequencer enables. The saturation of the 32-bit monitor
counters is not simulated, and the tone model of the scan tests is the
half-sine model above, not the timing recovery unit.
