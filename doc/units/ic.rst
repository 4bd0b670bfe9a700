Input conditioner
=================

``kb_ic`` takes the four ADC lanes at 2S samples per clock and delivers two
complex streams, X and Y, at a normalized power. Each lane is first delayed
by its own integer and fractional skew, so that every cross-lane operation
sees time-aligned samples. A DC removal loop then runs per lane, an AGC loop
per polarization scales the field to unit power, and a Gram-Schmidt loop per
polarization removes I/Q phase imbalance and equalizes the I and Q powers.
All estimates are first-order loops updated once per clock from block sums,
and none of them divides.

.. list-table::
   :header-rows: 1

   * - File
     - Module
     - Contents
   * - ``rtl/units/ic/kb_ic.v``
     - ``kb_ic``
     - Unit top, input capture, underrun detection, valid pipeline
   * - ``rtl/units/ic/kb_ic_deskew.v``
     - ``kb_ic_deskew``
     - Integer and fractional delay of one lane
   * - ``rtl/units/ic/kb_ic_lagrange.v``
     - ``kb_ic_lagrange``
     - Cubic Lagrange weights from a fractional delay, also used by the timing interpolator
   * - ``rtl/units/ic/kb_ic_fir4.v``
     - ``kb_ic_fir4``
     - Four weighted taps of one sample, rounded and saturated, also used by the timing interpolator
   * - ``rtl/units/ic/kb_ic_dc.v``
     - ``kb_ic_dc``
     - DC removal loop of one lane
   * - ``rtl/units/ic/kb_ic_pol.v``
     - ``kb_ic_pol``
     - AGC and Gram-Schmidt loops of one polarization
   * - ``rtl/units/ic/kb_ic_pol_sample.v``
     - ``kb_ic_pol_sample``
     - AGC gain, Gram-Schmidt correction and power terms of one sample
   * - ``rtl/units/ic/kb_ic_sum.v``
     - ``kb_ic_sum``
     - Pipelined adder tree, four inputs per stage, also used by the timing detector

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``run``
     - in
     - 1
     - From the sequencer (``seq_run``). Words are taken only while it is high
   * - ``cfg_skew_int``
     - in
     - 16
     - Integer delay, 4 bits per lane: XI [3:0], XQ [7:4], YI [11:8], YQ [15:12]
   * - ``cfg_skew_frac``
     - in
     - 32
     - Fractional delay in 1/256 sample, 8 bits per lane in the same order
   * - ``cfg_dc_shift``, ``cfg_agc_shift``, ``cfg_gs_shift``
     - in
     - 4 each
     - Loop gains as 2^-shift
   * - ``adc_valid``, ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 1, 4 x 2S x 8
     - ADC word, two's complement, oldest sample in the low byte
   * - ``ic_valid``, ``ic_x``, ``ic_y``
     - out
     - 1, 2 x 2S x 24
     - Conditioned samples, {im, re} with SAMP_W = 12 bits and SAMP_FRAC = 9 fraction bits
   * - ``ic_underrun``
     - out
     - 1
     - One-clock pulse for every missing ADC word
   * - ``ic_sat``
     - out
     - 1
     - One-clock pulse when any rounding stage of the unit saturated
   * - ``ic_ready``
     - out
     - 1
     - Both AGC loops have left their acquisition gear (see AGC gear)

Input capture and underrun
--------------------------

A word is taken on a clock where ``adc_valid`` and ``run`` are both high.
Words presented while ``run`` is low or while ``rst_n`` is asserted are
discarded. The unit arms on the first word taken after ``run`` rises. While
armed and running, every clock without ``adc_valid`` is an input underrun.
``ic_underrun`` pulses one clock later, and no output word is produced for
that clock, so the output has a gap where the input had one. The data path
never stalls. ``run`` low disarms the unit, clears every word in flight and
holds all loops in their reset state.

A reset (``rst_n``) clears the valid pipeline, the underrun state and all
loop estimates, and words presented during it are discarded. The first word
presented on the clock after the reset ends is taken if ``run`` is high.

Deskew
------

Lane l is delayed by ``d = int + 1 + frac/256`` samples, where ``int`` and
``frac`` are its fields in ``cfg_skew_int`` and ``cfg_skew_frac``. The
constant sample is the same on every lane. Output sample n of the lane is

``y(n) = sum over i = 0..3 of c_i * x(n - int - i)``

with the cubic Lagrange weights for nodes at delays 0 to 3 evaluated at
``1 + mu``. The history comes from the previous valid word, which is enough
for the largest reach of 18 samples. The weights are computed in integers
from ``mu`` with ``M`` fraction bits (``M`` = 8 here, 14 in the timing
interpolator), where ``>>`` is an arithmetic shift right:

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - ``m2``
     - ``(mu * mu) >> M``
   * - ``m6``
     - ``(mu * 10923) >> 16``
   * - ``m36``
     - ``(m2 * m6) >> M``
   * - ``c_0``
     - ``(m2 >> 1) - m36 - 2 * m6``
   * - ``c_1``
     - ``3 * m36 - m2 - (mu >> 1) + 2^M``
   * - ``c_2``
     - ``(m2 >> 1) + mu - 3 * m36``
   * - ``c_3``
     - ``m36 - m6``

Each weight is then shifted left by ``14 - M`` to a 16-bit value with 14
fraction bits. A fraction of zero gives ``c_1 = 1`` and a pure integer delay.
The weighted sum is rounded half up by 10 bits and saturated to 13 bits with
4 fraction bits of an ADC step. The weights follow a static configuration
three clocks after it changes.

DC removal
----------

Each lane keeps an estimate ``dc`` of 29 bits with 20 fraction bits. The
output is ``v(n) = y(n) - dc[28:16]``, 14 bits with 4 fraction bits. Every
valid word adds the mean of its 2S outputs times ``2^-cfg_dc_shift``:

``dc += (sum(v) << 16) >>> (log2(2S) + cfg_dc_shift)``

The estimate saturates at its range. Its reset value is zero.

AGC and Gram-Schmidt
--------------------

Each polarization has three state variables: the AGC gain ``g`` (18 bits
unsigned, 16 fraction bits, reset 1/32), the Q gain ``q`` (18 bits signed, 15
fraction bits, reset 1.0, held between 0.25 and 4) and the orthogonalization
coefficient ``k`` (18 bits signed, 15 fraction bits, reset 0, held within
plus or minus 1). Each is the top 18 bits of a 30-bit loop register, whose
12 extra fraction bits take the updates. The data path is

.. list-table::
   :header-rows: 1

   * - Stage
     - Operation
   * - 1
     - ``a_i = rs(v_i * g, 8, 16)``, ``a_q = rs(v_q * g, 8, 16)``, 12 fraction bits
   * - 2
     - products ``q * a_q`` and ``k * a_i``
   * - 3
     - ``out_i = rs(a_i, 3, 12)``, ``out_q = rs(q * a_q - k * a_i, 18, 12)``

where ``rs(x, s, w)`` rounds half up by ``s`` bits and saturates to ``w``
bits. ``out_i`` is the real part and ``out_q`` the imaginary part of the
output sample. The loops measure the outputs. With ``P = 2^18`` for unit
complex power and sums over the 2S samples of a word:

.. list-table::
   :header-rows: 1

   * - Loop
     - Error, saturated to 22 bits
     - Update
   * - AGC
     - ``e_p = (2S * P - sum(out_i^2 + out_q^2)) >>> log2(2S)``
     - ``G += (g * e_p) >>> (7 + cfg_agc_shift)``
   * - I/Q power
     - ``e_b = sum(out_i^2 - out_q^2) >>> log2(2S)``
     - ``Q += (q * e_b) >>> (6 + cfg_gs_shift)``
   * - Orthogonality
     - ``e_c = sum(out_i * out_q) >>> log2(2S)``
     - ``K += (e_c * 2^12) >>> (2 + cfg_gs_shift)``

where G, Q and K are the loop registers and g, q and k their top 18 bits.
The extra bits are needed because a typical gain is only about 2,000 LSB of
``g``. Without them the smallest step of ``g`` is larger than the update at
any power error below 100 %, and the floor of the shift turns the AGC into a
ratchet that only lowers the gain, which left the output power near 0.75 and
could not raise it for lane levels below about 20 LSB rms.

AGC gear
^^^^^^^^

The first word taken after a reset or a rise of ``run`` makes no AGC
update, because its deskew history is not specified. The next 256 AGC
updates use a faster shift than ``cfg_agc_shift``: 4 for updates 0 to 191
and 6 for updates 192 to 255. A programmed shift below the gear's shift is
used instead, so the gear never slows the loop. From update 256 on the loop
runs at ``cfg_agc_shift``. The Gram-Schmidt and DC loops have no gear.

``ic_ready`` rises in the clock after the 256th update of both
polarizations and stays high until ``run`` falls or ``rst_n`` is asserted.
With no word missing it is first high 271 clocks (small build) or 272 clocks
(large build) after the clock in which the first word was taken. A missing
word delays it by one clock.

The gear exists for the dispersion sign trials and the blind scan, which
compare tones that go with the square of the output power. At the reset
shift of 10 the gain converges with a time constant of about 2,000 clocks
from its reset value, so two trials that started before the gain had
settled differed by more than their margin of an eighth at most ADC levels. The top
level therefore passes the sequencer ``cd_ready`` only while ``ic_ready`` is
high. Shift 4 alone takes a lane at 0.5 LSB rms to its gain within 192
updates. The last 64 updates at shift 6 lower the noise that shift 4 leaves
on the gain. On Gaussian lanes from 0.5 to 128 LSB rms the conditioner model
(``make -C dv/model agc``, eight seeds per level) gives these powers, as the
square of the gain against its settled mean, with the tone windows of
CD_SETTLE = 8:

.. list-table::
   :header-rows: 1

   * - Build
     - Where the gear ends
     - Over the first trial's tone window
     - Change of the product of the X and Y powers to the second window
   * - Small
     - within 6.2 %
     - within 4.7 %
     - at most 2.7 %
   * - Large
     - within 1.6 %
     - within 1.2 %
     - at most 0.7 %

Without the gear the same model gives errors up to 286 % where the gear
would end and a change of up to 269 % between the windows at the small
build.

At convergence the mean output power is one, the I and Q powers are equal
and uncorrelated, and I keeps its direction. The specified correction range
is 10 degrees of I/Q phase error and 3 dB of I/Q gain error, which is what
the tests cover. The coefficient limits leave room well beyond it. The gain ``g`` is held between
16 LSB and its maximum, so ADC levels from about 0.5 to 128 LSB rms per
dimension are covered.

Latency and loop analysis
-------------------------

From ``adc_valid`` to ``ic_valid`` the latency is 8 clocks at both builds:
the input register, 3 clocks of deskew, 1 of DC removal and 3 of AGC and
Gram-Schmidt.

Each loop is linear near its operating point with a loop gain of exactly
``2^-shift`` per clock. The AGC update is scaled by ``g`` because the
output power moves by twice the relative gain step, and the I/Q power update
is scaled by ``q`` for the same reason. A first-order loop with gain ``K``
and delay ``D`` has its crossover at ``K`` rad per clock and a phase margin of
``90 degrees - K D rad``.

.. list-table::
   :header-rows: 1

   * - Loop
     - Delay, small build
     - Delay, large build
     - Phase margin at shift 4
   * - DC
     - 5
     - 6
     - 72 degrees
   * - AGC
     - 10
     - 11
     - 54 degrees
   * - I/Q power and orthogonality
     - 9
     - 10
     - 58 degrees

The shift fields therefore range from ``F_IC_SHIFT_MIN = 4`` to
``F_IC_SHIFT_MAX = 15`` with a reset value of 10, as in the register map.
The three loops of a polarization interact only weakly, and the ``ic_cond``
test runs all of them together at shift 4.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Fields used
   * - ``IC_SKEW_INT`` (0x110)
     - Integer delay per lane, 0 to 15 samples
   * - ``IC_SKEW_FRAC`` (0x114)
     - Fractional delay per lane, 0 to 255/256 sample
   * - ``IC_GAIN`` (0x118)
     - ``DC_SHIFT`` [3:0], ``AGC_SHIFT`` [11:8], ``GS_SHIFT`` [19:16]

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``ic_deskew``
     - Deskew output of every lane bit-exact against the integer model above, at integer delays 0 and 15, fractions 0, 1/256, 1/2 and 255/256, full-scale input and configuration changes
     - Passes
   * - ``ic_cond``
     - All loops at shift 4 with 10 degrees and 3 dB of I/Q imbalance (opposite signs on X and Y), DC offsets up to 6 LSB, lane skews at the range ends. After 1,500 words the output must match the ideal field within 3 % EVM, with DC below 0.01, power within 3 %, I/Q correlation below 0.01 and I/Q power balance within 3 %
     - Passes, EVM 1.6 % (X) and 2.1 % (Y)
   * - ``ic_agc``
     - All loops at the reset shift of 10, Gaussian lanes at 24 LSB rms on X and 6 LSB rms on Y, no imbalance. Over words 8,000 to 12,000 the output power must be within 3 % of one and the I/Q power ratio within 3 % of one on each polarization
     - Passes, power 1.000 (X) and 0.998 (Y), I/Q power ratio 1.002 and 0.998. The design without the extra loop bits gives power 0.735 and 0.064 and ratio 1.046 and 1.211
   * - ``ic_limits``
     - Every accumulator driven to each of its limits and held there, from lanes of known sign patterns with zero skew. With Q equal to I (X) or to minus I (Y) at shift 4, ``k`` must read +1 and -1 within 0.01 once the Gram-Schmidt loops are frozen at shift 15. With a Q lane 18 dB below I (X) or above it (Y), ``q`` must read 4 and 0.25 within 1 % at unit output power. Two samples of one ADC step must give the saturated output of the largest gain, and a step from them to full scale must show the output of a gain of 16 LSB for at least two words and never less. At DC shift 0 the DC estimate read back from the outputs must follow the DC removal equations word by word within 3 ADC steps, reach both ends of its range and never pass them
     - Passes, ``k`` 1.000 and -1.000, ``q`` 4.000 and 0.250, the smallest gain held 9 words, and 77 and 73 words at the upper and lower DC limits, all 224 readable words within the bound
   * - ``ic_gear``
     - Two starts from reset at the reset shifts, with Gaussian lanes at 0.5 LSB rms on X and 12 on Y, then 36 on X and 128 on Y. ``ic_ready`` must be low before each start, rise between output words 256 and 272 and stay high to the end of the run. The gain where ``ic_ready`` rises must give a power within 1/16 of the power of the mean gain from 1,024 words later to the end of the run
     - Passes, ``ic_ready`` with output word 263 in both runs, power 0.969, 1.004, 0.983 and 0.998. With the gear's shift replaced by ``cfg_agc_shift`` it fails with 0.146, 0.444, 1.724 and 3.326
   * - ``ic_ctrl``
     - Words before ``run`` and during reset discarded, no underrun before the first word, one underrun pulse per missing clock and a matching output gap, run dropped with words in flight, reset in mid-traffic with a word on the first clock after it, loop states back at their reset values
     - Passes

The checker ``kb_ic_chk`` is bound to ``kb_ic`` in these tests. It asserts
that every output word was taken while running, that underrun pulses follow
exactly the missing words, that the AGC gains never reach zero, and that
``ic_ready`` falls only with ``run``.
