Timing recovery
===============

``kb_tr`` holds the sampling phase of both polarizations. A Farrow
interpolator applies one fractional delay to the conditioned samples of X
and Y before the block former. A Godard detector on the
dispersion-compensated spectrum measures the timing phase in a way that
depends on neither DGD nor SOP. The detector error is integrated into the
interpolator delay, and a second loop drives the synthesizer word from that
delay, so the synthesizer absorbs a sustained clock offset and the delay
returns to its centre.

.. list-table::
   :header-rows: 1

   * - File
     - Module
     - Contents
   * - ``rtl/units/tr/kb_tr.v``
     - ``kb_tr``
     - Unit top
   * - ``rtl/units/tr/kb_tr_farrow.v``
     - ``kb_tr_farrow``
     - Interpolator bank, 4 x 2S cubic interpolators sharing one set of weights
   * - ``rtl/units/tr/kb_tr_detector.v``
     - ``kb_tr_detector``
     - Tone matrix, determinant and normalized error
   * - ``rtl/units/tr/kb_tr_loop.v``
     - ``kb_tr_loop``
     - Tone average, both loop filters, synthesizer word, lock
   * - ``rtl/units/tr/kb_tr_slope.v``
     - ``kb_tr_slope``
     - Tone phase slope for the dispersion sign trial
   * - ``rtl/units/tr/kb_tr_slope_bank.v``
     - ``kb_tr_slope_bank``
     - 8-block sums and held copy of one tone pair
   * - ``rtl/units/tr/kb_tr_slope_lane.v``
     - ``kb_tr_slope_lane``
     - Determinant and neighbour product of one bin of a group

The unit also uses ``kb_ic_lagrange``, ``kb_ic_fir4`` and ``kb_ic_sum`` from the input
conditioner and ``kb_cmul`` and ``kb_round_sat`` from the common blocks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``seq_tr_en``
     - in
     - 1
     - Loop enable from the sequencer
   * - ``cfg_tr_kp``, ``cfg_tr_ki``, ``cfg_syn_kp``, ``cfg_syn_ki``
     - in
     - 5 each
     - Loop gains as 2^-shift
   * - ``cfg_tr_acq_en``, ``cfg_tr_kp_acq``, ``cfg_syn_kp_acq``, ``cfg_syn_ki_acq``
     - in
     - 1, 5 each
     - Enable and shifts of the acquisition gains
   * - ``cfg_tone_min``
     - in
     - 16
     - Lowest ``tr_tone`` accepted for lock
   * - ``ic_valid``, ``ic_x``, ``ic_y``
     - in
     - 1, 2 x 2S x 24
     - Conditioned samples
   * - ``tr_valid``, ``tr_x``, ``tr_y``
     - out
     - 1, 2 x 2S x 24
     - Interpolated samples, same format
   * - ``cd_valid``, ``cd_x``, ``cd_y``
     - in
     - 1, 2 x N x 32
     - Compensated spectrum from ``kb_cd``
   * - ``tr_tone``
     - out
     - 16
     - Averaged tone magnitude, scaling below
   * - ``tr_slope_re``, ``tr_slope_im``
     - out
     - 32 each
     - Tone phase slope, signed, scaling below
   * - ``tr_lock``
     - out
     - 1
     - Timing lock
   * - ``tr_farrow_mu``
     - out
     - 16
     - Interpolator delay, signed, 2^-14 sample per LSB, held within plus or minus 16384
   * - ``tr_farrow_sat``
     - out
     - 1
     - One-clock pulse when the delay reached a limit or the interpolator or detector saturated
   * - ``synth_word``, ``synth_valid``
     - out
     - 24, 1
     - Synthesizer word, 2^-32 relative frequency per LSB, and its update strobe

Interpolator
------------

The interpolator delays both polarizations by ``2 + tau`` samples, where
``tau`` is ``tr_farrow_mu / 16384``. The constant two samples keep the
interpolation nodes inside the current and the previous valid word. With
``d = tr_farrow_mu + 32768``, the integer part ``p = d >> 14`` is 1, 2 or 3
and ``mu = d & 16383``. Output sample n of each component is

``y(n) = rs(sum over i = 0..3 of c_i * x(n - p + 1 - i), 14, 12)``

with the cubic Lagrange weights ``c_i`` of the input conditioner chapter at
``M = 14``. The delay register and the data word presented on the same
clock meet at the output, 5 clocks later. A gap in ``ic_valid`` gives a
gap in ``tr_valid`` and does not disturb the history. The delay input is
only valid within plus or minus 16384, which the loop guarantees.

Detector
--------

Bin k of ``cd_x`` is X(k), and bins k >= N/2 are the negative frequencies.
For each of the pairs XX, XY, YX and YY the detector forms

``T_ab = sat18( sum over k = 0..N/2-1 of rs(A(k) conj(B(k + N/2)), 12, 24) )``

over every k, so the tone is found wherever a carrier offset of up to plus
or minus 2.5 GHz moves it (13 bins at the small build). The products use
``kb_cmul`` with the conjugate formed on 17 bits, and the sums are a
three-stage adder tree (four at the large build).

Each of the eight components of the tone matrix is then averaged over the
``W`` blocks that bring the last 512 new samples, the current block and
``W - 1`` before it. ``W`` is 8 at the small build and 2 at the large build
(``2^TR_WINDOW_SHIFT`` of the build include). A running sum on
``18 + log2(W)`` bits adds the newest term and subtracts the one that leaves
the window, and the mean is the sum shifted right by ``log2(W)``
(``M_ab = floor(sum / W)``). The window advances on valid blocks only. The
window and the sums are cleared by ``rst_n`` only, so after a reset the
first ``W - 1`` blocks average against zeros. The tone is coherent from
block to block while noise is not, so the average lowers the noise power in
``M_ab`` by about a factor of ``W`` and keeps most of the noise products out
of the determinant. A block of the large build sums four times as many
bins, so both builds reach the same noise power in ``M_ab``, and the
shorter window keeps 3 clocks of group delay out of the longer loop of the
large build (Pull-in below). The determinant is

``det = rs(M_xx M_yy, 4, 32) - rs(M_xy M_yx, 4, 32)``

on 33 bits. Its magnitude does not depend on DGD or SOP, and its angle is
``-2 pi tau_s`` where ``tau_s`` is the delay of the sampled signal in
samples. A half-symbol ambiguity remains, which the T/2-spaced equalizer
absorbs.

Tone and error
--------------

Each block gives ``m = max(|Re det|, |Im det|) + (min >> 2) + (min >> 3)``.
The tone average ``A`` follows ``m`` with a time constant of 16 blocks
(``acc += m - (acc >> 4)``, ``A = acc >> 4``), and

``tr_tone = min(65535, A >> 4)``

is valid whether or not the loop is enabled, for the dispersion sign trial,
the blind scan and loss-of-tone detection. At unit input power, roll-off
0.1 and the default forward-transform scaling, ``tr_tone`` is between about
12,000 and 18,000, and it falls to near zero when the tone is lost. Noise
alone at unit power reads about 1,800. The
12-bit product shift is set for the bins of ``kb_cd``, which carry 10
fraction bits at 2^-3 of the DFT (dispersion unit chapter, Forward
transform). A shift of 8 leaves the tone terms 16 times too large, so they
saturate and ``tr_tone`` reads 65535.

The error is the imaginary part of the determinant divided by the tone
average through a 16-entry reciprocal table. With ``A' = max(A, 2^14)`` and
``L`` the position of the leading one of ``A'``:

``f = (A' >> (L - 4)) & 15``

``r = floor(4096 / (17 + f))``

``e = sat16( (sat18(Im(det) >>> (L - 14)) * r) >>> 8 )``

Both shifts are arithmetic, so they round towards minus infinity. The table
holds unsigned 8-bit entries, from 240 at ``f = 0`` to 128 at ``f = 15``.
The clip to 18 bits changes no result, because any value it clips already
saturates the error through the smallest entry. ``kb_tr_loop`` registers
the shift and ``r`` from ``A``, and ``kb_tr_detector`` forms the shift, the
18 x 8 product and the saturation in its one normalization clock, so the
table adds no clock to the loop. Below 2^14 the error is only scaled by
240/256.

The scale applied to ``Im(det) / A`` lies between 15/16 and 1. Near lock
``e = -2^14 g sin(2 pi tau_s)``, with ``g`` equal to this scale times the
ratio of the mean determinant to ``A``. That ratio is at most 1 and falls
as noise inflates ``A``, so ``g`` lies between 0.94 and 1 on a clean link
and below that at low SNR. The closed-loop models report ``g`` as the mean
of ``Re(det)`` scaled as the error scales ``Im(det)``. In ``timing_lock``,
over the last 8,192 blocks of its runs, it is 0.93 to 0.94 at 30 dB, 0.86
to 0.87 at 14 dB, 0.60 to 0.66 at 9 dB and 0.42 to 0.52 at 7 dB. For
comparison the model also offers the leading one alone (``--tr-norm lead``,
``e = sat16(Im(det) >>> max(L - 14, 0))``, where ``g`` lies between 1 and 2
on a clean link) and a division in double precision (``--tr-norm exact``),
which the table follows to within 6.25 % and never exceeds.

Phase slope
-----------

Residual dispersion turns the timing tone of each bin pair in phase by an
amount that grows linearly across the band edge. Sampling phase, clock
offset, DGD, SOP, carrier offset, gain and clipping turn every bin pair
alike. The angle between the tone determinants of neighbouring bin pairs
therefore measures the residual dispersion, and the sign trial of the
sequencer compares it between the two signs (control chapter, Sign trial).

``kb_tr_slope`` takes the per-bin products ``a(k) conj(b(k + N/2))`` of the
detector (24 bits, pairs xx, xy, yx and yy) on the clock after ``kb_cmul``
leaves them, two clocks after ``cd_valid``. Per bin pair ``k`` of the
``N/2`` pairs it sums each product over 8 valid blocks and then forms

``T_ab(k) = sat27(sum over 8 blocks of p_ab(k))``, saturated on every add

``D(k) = rs(T_xx T_yy - T_xy T_yx, 6, 28)``

``P(k) = rs(D(k) conj(D(k - 1)), 24, 32)`` for ``k = 1 .. N/2 - 1``

``tr_slope = sat32(sum over k of P(k))``

where ``rs(v, s, w)`` adds half an LSB, shifts right by ``s`` and saturates
to ``w`` bits, as ``kb_round_sat`` does. The real and imaginary parts of
``P(k)`` are rounded separately. The 8-block sums are cleared after every
eighth valid block, which also loads a held copy of them, and the count of
valid blocks runs from reset without regard to ``seq_tr_en``. The 6-bit
shift of the determinant keeps it from saturating at 128 LSB rms input.
At unit input power a dump reads about 10^3 to 10^4, and the value grows
with the eighth power of the level.

The determinants are taken one eighth of the bin pairs a clock, 8 at the
small build and 32 at the large build, so the 8 clocks between two dumps
hold them all. The held copy moves down by one group a clock, so the
multipliers always read its first group. Each group passes registered
products, the rounded determinant, registered neighbour products, their
rounded values, a partial sum and the running sum. The last determinant of
a group is held for the first pair of the next one. ``tr_slope_re`` and
``tr_slope_im`` change 16 clocks after the ``cd_valid`` of the last block
of a dump (14 clocks after its products reach ``kb_tr_slope``), hold until
the next dump and reset to zero.

The unit holds two copies of ``4 x N/2`` complex 27-bit sums in flip-flops
(27,648 bits at the small build and 110,592 at the large build), and
``8 x N/16`` 27 x 27 and ``4 x N/16`` 28 x 28 multipliers. The synthesis and
timing of ``kb_tr_slope`` have not been run. The last stage of the large
build adds four partial sums to the running sum in one clock.

Loop filters
------------

The inner loop integrates the error into the delay. ``t`` has 23 bits with
21 fraction bits and saturates at plus or minus one sample:

``t += e >>> cfg_tr_kp``

``tr_farrow_mu = sat(t + (e >>> cfg_tr_ki)) >>> 7``

The second term is a proportional path. The inner loop is first order and
needs no damping, so the default ``cfg_tr_ki`` of 24 leaves the path below
one LSB of the delay. ``tr_farrow_sat`` pulses when either sum reaches the
limit.

The outer loop is a PI filter on the delay. One LSB of the word moves the
sampling phase by 2S x 2^-32 sample per clock, four times as much at the
large build as at the small build. Both paths into the word are therefore
shifted by ``b = log2(S / 32)`` more bits (``TR_SYN_SHIFT`` of the build
include, 0 at the small build and 2 at the large build), which gives both
builds the same loop in samples per clock for every register setting.
``w_i`` has 40 + b bits with 16 + b fraction bits, so its resolution in
samples per clock is also the same, and saturates at its range:

``w_i += (t << (16 + b)) >>> (cfg_syn_ki + 12 + b)``

``w = sat24( (t >>> (cfg_syn_kp + 2 + b)) + (w_i >>> (16 + b)) )``

``w`` is copied to ``synth_word`` every 16 clocks with a ``synth_valid``
pulse. A positive word raises the sampling rate, which shortens the signal
delay, so a delay held below its centre by a fast clock drives the word
negative. While ``seq_tr_en`` is low, ``t``, ``w_i`` and ``synth_word`` are
zero and ``tr_lock`` is low. A word that was not zero when the loop was
disabled is cleared with one ``synth_valid`` pulse.

A reset (``rst_n``) clears the valid pipelines, both loops, the tone
average and the lock, and ``synth_word`` returns to zero without a
``synth_valid`` pulse.

Acquisition gains
-----------------

While ``cfg_tr_acq_en`` is set, the loops use ``cfg_tr_kp_acq``,
``cfg_syn_kp_acq`` and ``cfg_syn_ki_acq`` in place of ``cfg_tr_kp``,
``cfg_syn_kp`` and ``cfg_syn_ki`` from the rise of ``seq_tr_en`` to the
first timing lock. The block taken on the clock on which ``tr_lock`` rises
still uses the acquisition gains, and the tracking gains hold from the next
clock until ``seq_tr_en`` falls, also if ``tr_lock`` falls in between.
``cfg_tr_ki`` is used throughout. This span is the timing step of the
sequencer (control chapter), which ends at the timing lock, but ``kb_tr``
takes it from its own enable and lock.

``t`` and ``w_i`` carry over unchanged. The proportional term of the word
changes with the shift, so on the first block whose ``cfg_syn_kp`` differs
from that of the block before, and while ``cfg_tr_acq_en`` is set,

``w_i += ((t >>> (kp_old + 2 + b)) - (t >>> (kp_new + 2 + b))) << (16 + b)``

and ``w`` keeps the old proportional term until that block, so
``synth_word`` has no step. A commit that changes ``SYN_KP`` while
``TR_ACQ_EN`` is set is handled in the same way. With ``TR_ACQ_EN`` clear
the TR_GAIN fields hold throughout.

Note that the closed-loop model forms its lock on the error as it leaves
the detector and applies its loop delay between the error and the
integrators. It therefore applies the tracking gains to the errors of the
last 30 blocks up to the lock block, where the design still applies the
acquisition gains to them. The front-end comparison of the top-level tests
follows the design.

Lock
----

``tr_lock`` rises after 1,024 consecutive blocks that meet all of these:

- ``tr_tone >= cfg_tone_min``
- the error averaged over 256 blocks is within plus or minus 4096, which is 0.02 to 0.04 sample
- the real part of the determinant averaged over 4096 blocks exceeds ``A / 16``
- the delay did not reach a limit on the previous block

Once high, ``tr_lock`` falls on the first block in which ``tr_tone`` is
below ``cfg_tone_min`` or the coherent mean is ``A / 32`` or less. Both
averages follow ``acc += x - (acc >> n)``, with ``n`` of 8 for the error and
12 for the determinant, and are cleared while ``seq_tr_en`` is low. The
tests read the registers as they stand before the block is added.

The rule takes a block on the clock that its error is formed (``cd_valid``
to error in Loop delay as built), and uses the ``seq_tr_en`` and
``cfg_tone_min`` of that clock. A block still in the detector when the
enable rises therefore counts towards lock. On that clock ``A`` holds the
blocks up to two before the current one and ``tr_tone`` those up to three
before it, because the magnitude and the tone output are registered. A limit
counts when the step of the previous block reached it. The model must follow
this timing, because at 30 dB the tone average moves by a few percent from
block to block and a lag of one block can move the start of the 1,024-block
run.

The coherence rule tells a determinant that the loop holds still from one
that turns through cycle slips or carries no tone. ``A`` averages the
magnitude of every block, which noise and the data pattern inflate, while
the coherent mean holds only the tone. At the end of the model runs below,
the ratio of the coherent mean to ``A`` is 0.29 to 0.55 at an Es/N0 of
7 dB and 0.47 to 1.03 at 9 dB, and on noise alone it lies between -0.069
and 0.054. The entry threshold of ``A / 16`` therefore sits just above the
noise, and the hold threshold of ``A / 32`` well below the 7 dB tone.

The lock rule is measured on a closed-loop model of the front end
(``make -C dv/tb model``, check ``timing_lock``). The model runs the
channel, the conditioner, the interpolator, the block former, the forward
transform and dispersion multiply, the detector and inner loop of the
integer model and an integer copy of the outer loop, with the reciprocal table, the default gains held throughout, the loop delay of the small build and the testbench
synthesizer lag, from a cold start with the tone average settled. Each
scenario runs 8 seeds of 32,768 blocks. A run is counted as tracking when
the synthesizer word ends within 2 ppm of the clock offset (mean of the
last 8,192 blocks) and as astray when it ends more than 10 ppm off or there
is no signal. The missed-lock rate is the share of the last 8,192 blocks of
a tracking run without lock, and the false-lock rate is the share of the
blocks of an astray run with lock.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Runs tracking
     - Runs locked
     - Blocks to lock, median and worst
     - Missed lock
     - False lock
     - Timing jitter (sample rms)
   * - 9 dB, 5,000 ps/nm, DGD 2 symbols, 2 GHz, 20 ppm
     - 8 of 8
     - 8 of 8
     - 2,332 and 3,440
     - 0
     - none
     - 0.043
   * - 14 dB, 1,000 ps/nm, DGD 0.5 symbol, 0.5 GHz, 5 ppm
     - 8 of 8
     - 8 of 8
     - 1,777 and 2,000
     - 0
     - none
     - 0.021
   * - 7 dB, otherwise as at 9 dB
     - 8 of 8
     - 8 of 8
     - 3,967 and 4,818
     - 0
     - none
     - 0.053
   * - 9 dB, 12,000 ps/nm, DGD 2 symbols, -2.5 GHz, 50 ppm
     - 8 of 8
     - 8 of 8
     - 9,885 and 11,344
     - 0
     - none
     - 0.045
   * - 30 dB, 12,000 ps/nm, no other impairment
     - 8 of 8
     - 8 of 8
     - 1,331 and 1,444
     - 0
     - none
     - 0.0095
   * - 12 dB, 2,000 ps/nm, DGD 1 symbol, 1 GHz, 10 ppm
     - 8 of 8
     - 8 of 8
     - 1,919 and 2,004
     - 0
     - none
     - 0.027
   * - Noise only
     - 0 of 8
     - 0 of 8
     - none
     - none
     - 0 (8 runs)
     -

The jitter is the spread of the sampling drift of the ADC clock less the
interpolator delay over the last 8,192 blocks, as an rms over the tracking
runs.

Every run that tracks is locked at the end and stays locked once locked,
and no run that has gone astray or carries no signal locks. The check
passes when the missed-lock rate is at most 1 % and no astray run locks.
Lock follows about 2,000 blocks after the synthesizer has settled.

Loop delay as built
-------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Small build
     - Large build
   * - Delay register to ``tr_valid`` (interpolator)
     - 5
     - 5
   * - ``tr_valid`` to ``cd_valid`` (block former, forward transform, dispersion multiply)
     - 15
     - 19
   * - ``cd_valid`` to error (products 2, adder tree, window sum 1, determinant 2, normalization 1)
     - 9
     - 10
   * - Error to delay register
     - 1
     - 1
   * - Timing loop
     - 30
     - 35

The ``tr_valid`` to ``cd_valid`` row is the ``kb_cd`` latency. The
conditioner adds 8 more clocks between the ADC and the interpolator, which
the outer loop sees.

The budget of the timing loop is 32 clocks. The small build is within it
with 2 clocks to spare. The large build exceeds it by 3 clocks because its
transforms are deeper, and its margins below are computed at its own
35 clocks. The window of the tone matrix is not part of these figures. It
adds a group delay of ``(W - 1) / 2`` clocks, 3.5 clocks at the small build
and 0.5 clock at the large build, which the margins below include. The
figures in the table are summed from the unit latencies.
The top-level test ``tr_delay`` measures the loop: two runs of
``traffic.case`` differ in one ADC word, negated 600 clocks after the loop
starts, and the loop delay is the time from the first interpolator input
that differs to the first delay register that differs. It measures
30 clocks at the small build and 35 clocks at the large build, the sums in
the table.

With the largest inner gain (a shift of 1 in ``TR_KP_ACQ`` at g = 1) the
inner crossover is 0.0245 rad per clock, so the phase margin is about
90 degrees less 0.0245 (D + (W - 1) / 2) rad. This is 44 degrees at
30 clocks and 41 degrees at the 32-clock budget with the 8-block window, and
40 degrees at the 35 clocks and 2-block window of the large build. The
``tr_loop`` test runs one scenario with every shift at 2 and the plant
delay lengthened by 2 clocks to the budget, and the loop settles there. At the top level,
``tr_gain_max`` holds lock with every shift at 2 and the delay as built
(Verification below).

Loop analysis
-------------

With ``e`` linear in the timing phase, the inner loop is an integrator with
gain ``K_i = 2 pi g 2^(-7 - cfg_tr_kp)`` per clock and delay ``D``. The
outer loop sees the delay through the inner loop, then the synthesizer lag
(time constant 64 clocks), then the clock phase, which moves by
``2S 2^-32 w`` samples per clock. The shift ``b`` of Loop filters cancels
the factor S / 32, so at both builds the proportional crossover is
``2^(-7 - cfg_syn_kp)`` rad per clock and the natural frequency
``2^((-17 - cfg_syn_ki) / 2)``, and the damping is
``2^(0.5 + cfg_syn_ki / 2 - cfg_syn_kp)``. The margins below come from the
open-loop responses of this linear model with the delays above (30 clocks
at the small build, 35 at the large build), the window of each build, the 8
clocks of the conditioner between the sampling clock and the interpolator
and the 16-clock hold of the synthesizer word. The outer loop is broken at
the synthesizer word with the inner loop closed. Each margin is given for
the small build and then the large build.

.. list-table::
   :header-rows: 1

   * - Setting (TR_KP or TR_KP_ACQ, TR_KI, SYN_KP, SYN_KI)
     - g
     - Inner crossover (rad/clock)
     - Inner phase margin
     - Inner gain margin
     - Outer crossover (rad/clock)
     - Outer phase margin
   * - Defaults (2, 24, 2, 2)
     - 0.94
     - 0.0115
     - 68 and 67 degrees
     - 12.4 and 11.8 dB
     - 0.0021
     - 45 and 45 degrees
   * - Defaults (2, 24, 2, 2)
     - 1
     - 0.0123
     - 67 and 65 degrees
     - 11.8 and 11.3 dB
     - 0.0021
     - 46 and 46 degrees
   * - Largest (2, 2, 2, 2)
     - 0.94
     - 0.0115
     - 69 and 68 degrees
     - 12.6 and 12.1 dB
     - 0.0021
     - 45 and 45 degrees
   * - Largest (2, 2, 2, 2)
     - 1
     - 0.0123
     - 68 and 66 degrees
     - 12.1 and 11.5 dB
     - 0.0021
     - 46 and 46 degrees
   * - Acquisition defaults (1, 24, 1, 4)
     - 0.94
     - 0.0230
     - 47 and 44 degrees
     - 6.4 and 5.8 dB
     - 0.0038
     - 62 and 62 degrees
   * - Acquisition defaults (1, 24, 1, 4)
     - 1
     - 0.0245
     - 44 and 41 degrees
     - 5.8 and 5.2 dB
     - 0.0038
     - 62 and 62 degrees
   * - Largest acquisition (1, 2, 1, 1)
     - 0.94
     - 0.0230
     - 47 and 45 degrees
     - 6.5 and 5.9 dB
     - 0.0039
     - 49 and 49 degrees
   * - Largest acquisition (1, 2, 1, 1)
     - 1
     - 0.0245
     - 44 and 41 degrees
     - 5.9 and 5.4 dB
     - 0.0039
     - 49 and 49 degrees

The largest gains are the smallest shifts that the register rules allow,
for TR_GAIN and for TR_ACQ with ``TR_KI`` at 2. Without the shift ``b`` the
outer loop of the large build would have four times the gain of the small
build. Its crossover would be 0.0070 rad per clock with 18 to 19 degrees
of margin at the defaults and 0.0132 rad per clock with 4 to 6 degrees at
the acquisition defaults, and the largest acquisition gains would be
unstable at g = 0.94 (``python3 dv/py/tr_margins.py --syms 128
--unscaled``).

The figures come from ``python3 dv/py/tr_margins.py`` (``--gains``,
``--syms`` and ``--delays`` for other points), which includes the
proportional path of ``TR_KI``. A shift of 1 doubles ``K_i``, and the inner loop at that shift
is stable up to g = 1.95 at the small build and 1.83 at the large build.
Because g stays at or below 1, the acquisition gains keep the 41 degrees
that the large build has at ``TR_KP`` = 2 and g = 2 with the leading one
alone.
Outer margins fall with g at low SNR. At g = 0.6, 0.45 and 0.3 the outer
margin is 39, 34 and 26 degrees at the defaults and at the largest gains,
56, 52 and 44 degrees with the acquisition defaults, and 43, 38 and 30
degrees at the largest acquisition gains, at both builds to within
0.5 degree.

The 16-clock update of ``synth_word`` costs about one degree of outer
margin, and the window of the tone matrix leaves the outer margins
unchanged to within 0.5 degree. All four shift fields of TR_GAIN therefore start at ``F_TR_SHIFT_MIN = 2``.
``TR_KI`` and ``SYN_KI`` end at ``F_TR_SHIFT_MAX = 24``, and ``TR_KP`` and
``SYN_KP`` end at 17 and 13 (``F_TR_KP_MAX`` and ``F_SYN_KP_MAX``), the
largest values that the rules below leave a legal ``SYN_KI`` for. The
three shifts of TR_ACQ start at ``F_TR_ACQ_SHIFT_MIN = 1`` and end at the
same values as their TR_GAIN fields. The defaults are:

.. list-table::
   :header-rows: 1

   * - Field
     - Default
   * - ``TR_KP``
     - 2
   * - ``TR_KI``
     - 24
   * - ``SYN_KP``
     - 2
   * - ``SYN_KI``
     - 2
   * - ``TR_ACQ_EN``
     - 1
   * - ``TR_KP_ACQ``
     - 1
   * - ``SYN_KP_ACQ``
     - 1
   * - ``SYN_KI_ACQ``
     - 4

The outer loop must stay slower than the inner loop. Software must keep
``cfg_syn_kp >= cfg_tr_kp - 4`` and, for a damping of at least 0.7,
``cfg_syn_ki >= 2 cfg_syn_kp - 2``. The same two rules apply to the three
shifts of TR_ACQ among themselves. The register file refuses a commit that
breaks any of the four (interface chapter, Registers).

Jitter
------

The inner loop is first order, so its noise bandwidth is
``K_i / (2 (2 - K_i))`` of the clock rate. At the default ``TR_KP`` this is
0.0029 at g = 0.94 and 0.0031 at g = 1, or 1.1 to 1.2 MHz at 384 MHz. The
detector noise grows as the SNR falls, and the jitter of the closed-loop
model grows with it, from 0.0095 sample rms at 30 dB to 0.027 sample at
12 dB and 0.053 sample at 7 dB (Lock above).

A timing error of ``sigma`` samples adds an error of about
``pi^2 sigma^2 / 12`` of the signal power, since the band is nearly flat
over one symbol rate. At every SNR of the Lock table the jitter therefore
stays about 18 dB below the noise, except at 30 dB and 12,000 ps/nm,
where it is 9 dB below. The loss is below 0.1 dB at 14 dB and below, and
about 0.5 dB against an ideal receiver at 30 dB. At the top level the
timing error is 0.031 sample on the 12 dB link of the observation case
and 0.007 sample on the 30 dB link without dispersion, and dividing the
timing gains by 16 moves the SNR after phase recovery by 0.2 dB or
less (verification chapter, SNR at the unit boundaries). The default gains
are therefore kept for tracking as well as for lock. Smaller gains after
lock would cut the jitter by about a factor of eight but would also narrow
the clock offset that the inner loop follows while the synthesizer
settles.

Synthesizer word
----------------

The proportional path of the outer loop carries the jitter of ``t`` into
``synth_word``. At the default ``SYN_KP`` a delay of 0.01 sample moves the
word by 1,311 LSB (0.31 ppm) at the small build and by 328 LSB (0.08 ppm)
at the large build, so single words of the small build spread by the
amounts in the table below. The synthesizer lag filters most of this spread, and the
integral path, which holds the clock offset, is far quieter. The accuracy of
``synth_word`` and MON_SYNTH is therefore stated for the mean of 256
consecutive updates (4,096 clocks) taken in tracking, which must lie within
1 ppm of the clock offset. A window that reaches back into acquisition can
be further off, because the outer loop may still be settling when the
timing step ends. Until 256 updates have been taken in tracking, the mean
of those taken so far is used, and at least 16 are needed. A single word
must not be compared with the offset. The
closed-loop model of the Lock section gives these figures over the last
8,192 blocks of its tracking runs (``make -C dv/tb model``, check
``timing_lock``, which fails when any 4,096-block mean is more than 1 ppm
off):

.. list-table::
   :header-rows: 1

   * - Scenario
     - Word spread (ppm rms)
     - Largest offset of a 4,096-block mean (ppm)
   * - 9 dB, 5,000 ps/nm, DGD 2 symbols, 2 GHz, 20 ppm
     - 1.37
     - 0.30
   * - 14 dB, 1,000 ps/nm, DGD 0.5 symbol, 0.5 GHz, 5 ppm
     - 0.68
     - 0.14
   * - 7 dB, otherwise as at 9 dB
     - 1.65
     - 0.50
   * - 9 dB, 12,000 ps/nm, DGD 2 symbols, -2.5 GHz, 50 ppm
     - 1.42
     - 0.42
   * - 30 dB, 12,000 ps/nm, no other impairment
     - 0.30
     - 0.06
   * - 12 dB, 2,000 ps/nm, DGD 1 symbol, 1 GHz, 10 ppm
     - 0.88
     - 0.20

The top-level checks take the mean of the last 256 words, and
``mon_synth`` takes the mean of 64 reads of MON_SYNTH spread over
4,096 clocks.

Pull-in
-------

While the synthesizer has not yet caught up, the inner loop follows a clock
offset without slipping up to ``g 2^(-7 - cfg_tr_kp) / (2S)``, which is
30 ppm at the default ``TR_KP`` and 61 ppm at ``TR_KP_ACQ`` = 1 with g = 1
at the small build, a quarter of that at the large build, and less where
noise lowers g. Beyond that the interpolator slips cycles, but the mean
pull of the slipping loop drives the delay towards the correct limit and the
outer integrator then moves the synthesizer. The pull-in range stated for the
testbench synthesizer model is plus or minus 100 ppm at the small build, the
largest offset that the ``tr_loop`` unit test (``make unit T=tr_loop``)
acquires, and plus or minus 25 ppm at the large build (``make unit
T=tr_pull_large``). An offset in ppm moves the phase four times as fast in
samples per clock at the large build, so both are the same phase ramp of
0.0064 sample per clock. The synthesizer word itself spans plus or minus
1953 ppm at both builds.

The mean pull keeps its sign only while the loop delay and the group delay
of the tone window stay below about a quarter of the slip period. Beyond
that it drives the delay to the wrong limit, and the word runs away from the
offset until the delay is about three quarters of the slip period. At
0.0064 sample per clock the interpolator slips a sample about every
156 clocks. The small build has 33.5 clocks of loop delay and window
there (77 degrees of the slip period) and the large build 35.5 clocks
(82 degrees). An 8-block window would give the large build 38.5 clocks
(89 degrees). Its word would then run away at 25 ppm, to +219,639 and
-220,747 against targets of -107,374 and +107,374, and the range would end
at 22 ppm. The margin is small at both builds. With the offsets of their
scenarios raised, the testbenches of ``tr_loop`` and ``tr_loop_large``
fail at +108 ppm at the small build and at +26 ppm at the large build, at
each of the four gain settings of the tests.

The error is normalized by ``A``. The window over the tone matrix keeps
most of the noise out of ``A``, which would otherwise lower the detector
gain at low SNR. The 2-block window of the large build lets more noise into
``A`` than 8 blocks would. In ``timing_lock 4 32768 --syms 128`` g is 0.53
to 0.54 at 9 dB and 0.38 to 0.40 at 7 dB, against 0.84 to 0.85 and 0.75 to
0.78 with 8 blocks and 0.60 to 0.66 and 0.42 to 0.52 at the small build.
Every run at 7, 9, 12 and 14 dB tracks and locks. Lock at 20 ppm takes a
median of 13,265 blocks at 9 dB and 16,786 at 7 dB, against 9,304 and
9,901 with 8 blocks. The two scenarios at 12,000 ps/nm lie outside the
dispersion range of the large build, and its 30 dB scenario tracks in 1 of
4 runs, against 4 of 4 with 8 blocks. At 25 ppm with the acquisition gains
held throughout (``timing_lock 4 32768 --syms 128 --kp 1 --syn-kp 1
--syn-ki 4 --sco 25``, and ``--sco -25``), 20 of the 32 runs within that
range track, against 13 with 8 blocks. No run that ends more than 2 ppm off
the offset locks, where 12 do with 8 blocks.

In the closed-loop model of the lock
figures above, every run settles and locks, including 7 dB with 20 ppm,
9 dB with 50 ppm at 12,000 ps/nm, and 30 dB at 12,000 ps/nm, the edge of
the small build's dispersion range.

Pull-in at plus and minus 100 ppm was run in ``timing_lock`` with four runs
of each scenario (``timing_lock 4 32768 --norm table --sco 100``, and
``--sco -100`` and ``--norm lead`` for the other runs). Within the
32,768 blocks, 39 of the 48 runs with a signal track with the table and 40
with the leading one. The others drive the word away from the offset, to
58 to 449 ppm, and do not lock. The check fails at +100 ppm with the table
and at -100 ppm with the leading one, because the tracking runs of the
50 ppm scenario missed lock in 1.8 % and 9.5 % of their last blocks. At
100 ppm, lock takes a median of 15,939 blocks at 9 dB and 10,899 at 30 dB
with the table, against 14,897 and 9,648 with the leading one. The pull-in
range of plus or minus 100 ppm stated above therefore rests on
the noise-free ``tr_loop`` test, and in the noisy model neither
normalization reaches it in every run.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Fields used
   * - ``TR_GAIN`` (0x11C)
     - ``TR_KP`` [4:0], ``TR_KI`` [12:8], ``SYN_KP`` [20:16], ``SYN_KI`` [28:24]
   * - ``TONE`` (0x134)
     - ``TONE_MIN`` [15:0]
   * - ``TR_ACQ`` (0x15C)
     - ``TR_KP_ACQ`` [4:0], ``TR_ACQ_EN`` [8], ``SYN_KP_ACQ`` [20:16], ``SYN_KI_ACQ`` [28:24]

``tr_tone``, ``synth_word`` and ``tr_farrow_mu`` are also read through the
monitor registers of the control unit.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``tr_farrow``
     - Interpolator output bit-exact against the integer model at delays -16384, -12000, -8192, -1, 0, 1, 4097, 8192, 16383 and 16384, a new random delay on every clock, an input gap, and saturation on a full-scale step
     - Passes
   * - ``tr_det``
     - Detector open loop: determinant and error bit-exact against the integer model for 54 cases of 16 blocks in one stream, with the shift and reciprocal of each block taken from a tone average of its own determinant magnitude scaled by a factor drawn per case between 2^-6 and 2^4 (random QPSK, roll-off 0.1, DGD 0, T/2 and 1.5 T, random SOP each, 16 timing phases, and +2.5 GHz carrier offset at T/2 and 1.5 T). The checks below skip the first 7 blocks of each case, whose window still holds the previous case. On the RTL output the mean determinant angle must lie within 0.08 turn of the timing phase, the error sign must oppose the phase between 0.1 and 0.4 sample, the tone magnitude at every DGD and offset must lie within a factor 1.5 of the value without DGD, and the tone level at DGD 0 must lie between 12,000 and 18,000. The stimulus has the scale of ``kb_cd`` at the default forward scaling. All 16 table entries, the unshifted range below 2^14 and both error limits must occur
     - Passes, 864 blocks bit-exact, magnitudes 0.88 to 1.09 of the value without DGD, tone level 16,500, every entry used, 403 unshifted blocks, 204 and 196 blocks at the upper and lower limits
   * - ``tr_slope``, ``tr_slope_large``
     - ``kb_tr_detector`` and ``kb_tr_slope`` open loop at the small and the large build. Every update of the slope must equal an integer reference in Python that forms the products, sums, determinants and neighbour products as Phase slope gives them, which is the integer path of the closed-loop model. The stimulus is 8 cases of 6 dumps of DP-QPSK with roll-off 0.1 and a random SOP each: 0 and plus and minus 2,000 ps/nm residual dispersion at DGD 0 and T and 1.2 to 2 times unit power, then 1,000 ps/nm at half and 0 ps/nm at four times unit power. An idle clock follows every seventh block and a 20-clock gap falls inside one dump. Every update must come within 16 clocks of the ``cd_valid`` of the last block of its dump, and the outputs must be zero after reset. Over the 6 dumps of each case the angle of the summed slope must be within 0.1 rad at 0 ps/nm and above 0.25 rad, with the sign of the residual, at plus and minus 2,000 ps/nm
     - Both pass, 48 updates bit-exact, latency 16 clocks. Small build: no saturation, angles +0.035 and +0.033 rad at 0 ps/nm, +0.403 and +0.327 rad at +2,000 ps/nm, -0.389 and -0.378 rad at -2,000 ps/nm, and -0.054 rad at four times unit power. Large build: angles -0.009 and -0.002 rad at 0 ps/nm, +1.819 and +1.838 rad at +2,000 ps/nm, -1.843 and -1.821 rad at -2,000 ps/nm, and +0.015 rad at four times unit power, where one of the 6 dumps saturates and still matches the reference
   * - ``tr_loop``
     - Closed loop at the default gains: the testbench turns stored spectra by the timing phase that a 64-clock synthesizer lag, the clock offset and the interpolator delay produce, with the loop delays above. Clock offsets of 20 ppm at DGD 0, T/2 and 1.5 T, 100 ppm at DGD 0 and T/2 and -100 ppm at 1.5 T, each with its own SOP and after a reset in mid-traffic, and 20 ppm at DGD T/2 with all four shifts at 2 and the plant delay 2 clocks longer, which is the 32-clock budget, all with the acquisition gains at their reset values, and -100 ppm at DGD T/2 without them. On every block the delay ``t`` and the outer integrator ``w_i`` must equal the model arithmetic of Loop filters and Acquisition gains, computed by the testbench from the error, the gains and the state before the block, and each scenario with the acquisition gains must switch gains exactly once. Over the last 4,000 of 24,000 clocks the word must be within 1 % of the offset, the mean absolute delay below 0.05 sample, and ``tr_lock`` high throughout. A silent input at the end must take ``tr_tone`` below ``cfg_tone_min`` and drop ``tr_lock`` within 200 clocks. In the 200 clocks before ``seq_tr_en`` rises in each scenario, ``synth_word`` and ``tr_farrow_mu`` must be zero and ``synth_valid``, ``tr_lock`` and ``tr_farrow_sat`` low
     - Passes, integrators exact on every block. With the acquisition gains, lock after 1,488 to 1,518 clocks at 20 ppm and 8,972 to 9,261 clocks at 100 ppm, with a mean absolute delay of 0.001 sample or less. At the largest gains and the budget delay, lock after 1,525 clocks, a mean absolute delay of 0.0003 sample and the word within 1 LSB of the offset. Without the acquisition gains at -100 ppm, lock after 12,808 clocks. The delay reaches its limit during pull-in at 100 ppm only. Tone and lock are lost 81 clocks after the input falls silent
   * - ``tr_loop_large``
     - The closed loop of ``tr_loop`` at the large build, with the plant delays of the large build and the word moving the plant's phase by 2S x 2^-32 sample per LSB per clock. No offset at DGD 0, 20 ppm at DGD T/2 and -20 ppm at DGD 1.5 T at the reset gains, 20 ppm at DGD T/2 with every tracking shift at 2, and the same with every acquisition shift at 1, each after a reset in mid-traffic. The checks of ``tr_loop`` apply
     - Passes, integrators exact on every block. Lock after 1,477 clocks without offset, 5,286 and 5,269 clocks at +20 and -20 ppm, 5,427 clocks at the largest tracking gains and 2,269 clocks at the largest acquisition gains, mean absolute delay 0.0003 sample or less, word within 1 LSB of the offset. The delay reaches its limit during pull-in at 20 ppm, which is beyond the 15 ppm that the inner loop follows at the acquisition gains. Tone and lock are lost 119 clocks after the input falls silent
   * - ``tr_pull_large``
     - As ``tr_loop_large`` at 25 ppm at DGD 0 and -25 ppm at DGD 1.5 T, the reset gains
     - Passes, integrators exact on every block. Lock after 11,329 and 10,463 clocks, mean absolute delay 0.0008 and 0.0004 sample, word within 8 LSB of the offset. The delay reaches its limit during pull-in. Tone and lock are lost 123 clocks after the input falls silent
   * - ``tr_noise``
     - The closed loop of ``tr_loop`` with white noise added to the stored spectra after the timing turn: 20 ppm at DGD 2 T and an Es/N0 of 9 dB, 5 ppm at DGD T/2 and 14 dB, and -20 ppm at DGD T/2 and 7.3 dB, with the acquisition gains. The checks of ``tr_loop`` apply, and no delay limit or saturation pulse may occur in the last 4,000 clocks. At the end the noise of the last scenario alone, scaled to unit power, runs for 24,000 clocks with the loop on, and ``tr_lock`` must stay low
     - Passes, integrators exact on every block. Lock after 1,443 to 1,686 clocks, mean absolute delay below 0.011 sample, word within 57 LSB of the offset. On noise alone ``tr_tone`` reads 1,823 and ``tr_lock`` stays low
   * - ``timing_lock`` (``make -C dv/tb model``)
     - The lock rule on the closed-loop front-end model (Lock above): every run that tracks is locked over its last 8,192 blocks to within 1 %, no run that has gone astray or carries no signal locks, and every 4,096-block mean of the synthesizer word of a tracking run is within 1 ppm of the offset
     - Passes, figures in the Lock and Synthesizer word sections
   * - ``tr_delay`` (top level, ``traffic.case``)
     - Timing loop delay from a negated ADC word in one of two otherwise identical runs, which must equal the 30 or 35 clocks of the latency table
     - Passes, 30 clocks at the small build and 35 clocks at the large build
   * - ``tr_gain_max`` (top level, ``tr_gain_max.case``)
     - All four shifts at 2, 20 dB, 50 ppm, with the sequencer held in its CMA step. From timing lock on, for 32,768 clocks, ``tr_lock`` must stay high with no delay limit or saturation pulse and ``seq_tr_en`` high, the mean absolute delay must stay below 0.05 sample, and the mean of the last 256 words of ``synth_word`` must end within 1 ppm of the offset
     - Passes. With the acquisition gains until lock, lock 3,376 clocks after the enable, mean absolute delay 0.0323 sample, peak 0.72 sample, mean word 0.03 ppm from the offset, against 5,248 clocks, 0.0137 sample and a peak of 0.053 sample with the leading one at the TR_GAIN shifts throughout. Where in the 32,768 clocks the peak falls was not traced. At the large build, as ``large_tr_gain_max`` with 2,000,000 symbols to lock, it ends without timing lock, because 50 ppm is past the 25 ppm that the large build pulls in (Pull-in above). That run was last made with an 8-block window at the large build

The ``tr_loop`` tests replace the interpolator, block former, transform and
dispersion multiply by a model that turns stored spectra, so the detector,
the loop filters and the synthesizer word run closed loop but the data path
of the interpolator is checked only by ``tr_farrow``. The stored spectra
repeat every 64 blocks and, in ``tr_loop`` and the two large-build tests,
carry no noise. The noise of ``tr_noise`` repeats every 61 blocks, so its
coherent mean over 4096 blocks falls more slowly than that of fresh noise,
which makes the noise-alone check harder to pass, not easier. The checker
``kb_tr_chk`` is bound to ``kb_tr`` in all four tests. It asserts the
interpolator latency, the delay range, a zero word with no lock while the
loop is off, and that the word changes only with its strobe.
``kb_tr_slope_chk`` is bound to ``kb_tr_slope`` in ``tr_slope`` and
``tr_slope_large``. It asserts that the slope outputs change only after the
last group of a dump and are zero when the reset is released.
