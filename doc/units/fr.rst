Frequency recovery
==================

``kb_fr`` removes the carrier frequency offset from both polarizations with
one parallel NCO. Acquisition runs in two steps on the training: a lag-1
differential estimate that covers plus or minus half the symbol rate, then an
estimate at lag ``cfg_long_lag`` on the corrected symbols. A PI loop on the
phase difference of consecutive pilots then tracks the offset. The
estimates and the loop all work on the derotated output, so each one measures
what the previous ones left and adds it to the frequency word.

The data path has a fixed latency of 9 clocks. The frequency word, the
pilot loop and the lock flag are the only state.

Ports
-----

The ports are those of ``u_fr`` in ``kb_rx``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``seq_fr_en``
     - in
     - Enable from the sequencer. Low holds the NCO, the estimators and the
       loop in reset, ``fr_freq`` at 0 and ``fr_lock`` low. Data still
       passes, undisturbed by the NCO.
   * - ``cfg_fine_kp``, ``cfg_fine_ki``, ``cfg_coarse_avg``, ``cfg_long_lag``
     - in
     - Latched on the first valid word whose ``fs_epoch`` differs from the
       last one latched, and on the first valid word after reset
   * - ``fs_valid`` to ``fs_ref_y``
     - in
     - Aligned words from the frame synchronizer
   * - ``fs_conj_x``, ``fs_conj_y``
     - in
     - Conjugation applied by the frame synchronizer
   * - ``fr_valid``, ``fr_sof``, ``fr_epoch``, ``fr_tag``, ``fr_ref_x``,
       ``fr_ref_y``
     - out
     - Inputs delayed by 9 clocks
   * - ``fr_x``, ``fr_y``
     - out
     - Derotated symbols, 12 bits per part with 9 fraction bits
   * - ``fr_nco_x``, ``fr_nco_y``
     - out
     - Phase removed from each lane, 16 bits per lane in units of
       2^-16 turn: ``fr_x = fs_x * exp(-j 2 pi fr_nco_x / 2^16)``
   * - ``fr_lock``
     - out
     - Fine loop settled
   * - ``fr_freq``
     - out
     - Frequency word f, signed, 2^-32 turn per symbol

Frequency word and estimate units
---------------------------------

``fr_freq`` is the offset in units of 2^-32 turn per symbol. At the symbol
rate R (12.288 GBd on the small build, 49.152 GBd on the large build) the
offset in hertz is ``fr_freq * R / 2^32``. A positive word is a received
field that turns as ``exp(+j 2 pi f t)``. When the frame synchronizer
conjugated both polarizations behind a spectrally inverted front end, the
conjugation undoes the inversion, so the word carries the carrier offset of
the line signal with its own sign, the negation of the offset seen at the
ADC. When it conjugated one polarization only, the word carries the offset
of the plain polarization.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Unit
     - Small build
     - Large build
   * - ``fr_freq``, one LSB
     - 2^-32 turn per symbol
     - 2.861 Hz
     - 11.44 Hz
   * - Coarse estimate theta (L = 1), one LSB
     - 2^-24 turn per symbol
     - 732.4 Hz
     - 2.930 kHz
   * - Long-lag estimate theta at lag L, one LSB
     - 2^-24 / L turn per symbol
     - 732.4 / L Hz
     - 2.930 / L kHz
   * - Coarse range, plus or minus
     - 0.5 turn per symbol
     - 6.144 GHz
     - 24.576 GHz

The coarse estimate enters the word as ``theta * 2^8`` and the long-lag
estimate as ``theta * round(2^16 / L) / 2^8``. The word wraps at plus or
minus half a turn per symbol, so an offset beyond the coarse range aliases.

Parallel NCO
------------

The NCO holds one 32-bit accumulator. For a word that enters the NCO stage,
lane i gets the phase ``acc + i*f`` modulo 2^32, and the accumulator then
advances by ``S*f``. The lane offsets ``i*f`` are formed exactly from the
octal digits of i, as ``m0*f + 8*m1*f + 64*m2*f`` with ``m*f`` for m = 0 to
7 computed once per clock, so the phase is continuous across lanes and
clocks. A new value of ``fr_freq`` reaches the offsets and the accumulator
step together two clocks later and applies to whole words from then on. It
therefore takes effect at a clock boundary with no phase step.

Derotation
----------

The derotation phase of a lane is the top 16 bits of its NCO phase. When the
frame synchronizer conjugated exactly one polarization, that polarization
carries the opposite offset: its phase is negated, its phasor is conjugated
and its estimates enter the sums conjugated. Both polarizations are then
recovered by one NCO. This holds for a polarization inverted at the
transmitter, ahead of the carrier offset. A polarization inverted alone at
the receiver front end carries the same offset as the other one after the
conjugation, and the pilot loop then settles at a frequency word of 0
because the pair errors of the two polarizations cancel. That case is not
supported. ``fr_nco_x`` and ``fr_nco_y`` give the phase with this
sign.

The phasor ``exp(-j 2 pi phi)`` for a 16-bit phase phi is formed in three
stages per lane (``kb_fr_phasor``). The top 8 bits address a 65-entry
quarter-wave sine table in units of 2^-12, folded by quadrant. The low 8
bits b give a first-order correction with the step ``b * 201 / 2^21``
(2 pi / 2^16 taken as 201 / 2^21) applied through two multiplies. Each
polarization is then multiplied by the phasor in ``kb_cmul`` with
``SHIFT`` = 12 and 12-bit saturating output. Against an exact rotation by
the reported phase, the output is within 1 LSB (measured over 133,614 words).

Training estimates
------------------

On every training and pilot lane the modulation is removed with sign changes
only, ``z = r * (a - j b)`` with ``a`` and ``b`` the signs of the known
value, which gives 13-bit values of magnitude ``sqrt(2) * 512``. The
estimator keeps the last ``128/S + 2`` words of z and of the training flag,
and forms ``z(n) z*(n-L)`` in ``kb_cmul`` (``SHIFT`` = 5, 18 bits) on every
lane where both symbols are training of the same superframe. The history
advances only on valid words, so after a loss of frame lock, or after reset,
it can hold training of an older superframe or nothing defined at all. The
first word of each superframe therefore takes no partner from the history
and clears its training flags as it enters. The products of both polarizations are
summed per word and accumulated in 48 bits over the training of
``cfg_coarse_avg`` superframes, starting at a superframe start. The
accumulated vector is shifted right until both parts fit in 14 bits, and the
vectoring ``kb_cordic`` (16 bits, 24-bit angle for a full turn) returns its
angle theta.

1. The coarse step uses L = 1 and adds ``theta * 2^8`` to the frequency word.
   Its range is plus or minus half a turn per symbol, which covers the
   2.5 GHz offset of target 2 at both builds (0.20 turn per symbol on the
   small build, 0.05 on the large build).
2. After 16 clocks, so that the new word reaches the estimator input, the
   estimator waits for the next superframe and measures again at
   L = ``cfg_long_lag``. It adds ``(theta * round(2^16 / L)) / 2^8``. The
   reciprocal is formed by a restoring division, one bit per clock, within
   18 clocks of a configuration change.
3. The pilot loop starts.

Hand-over rule and training length
----------------------------------

Each stage must leave an error whose four standard deviations fall inside
the unambiguous range of the next stage: plus or minus ``1/(2L)`` turn per
symbol for the lag-L estimate and plus or minus ``1/(2K)`` for the pilot
loop. For a lag-L estimate over a training of ``L_T`` symbols on both
polarizations, with ``N = L_T - L`` products per polarization, noise
variance ``s2 = 1/(Es/N0)`` per symbol and A superframes averaged, the
interior noise terms cancel in pairs and

.. code-block:: text

   var(angle) = (L * s2 / N^2 + s2^2 / (2 N)) / (2 A)
   sigma_f    = sqrt(var(angle)) / (2 pi L)        turn per symbol

A Monte Carlo run of the same estimator agrees with this within 2% for five
combinations of L_T = 64 or 256 and L from 1 to 64. The rule is

.. code-block:: text

   4 * sigma_f(L = 1) <= 1 / (2 L)      and      4 * sigma_f(L) <= 1 / (2 K)

The SNR is that of a pre-FEC BER of 1e-2: Es/N0 = 7.33 dB for QPSK,
13.9 dB for 16QAM and 19.7 dB for 64QAM. Training and pilots are QPSK in
every format, so the format only sets the SNR. The shortest training that
meets the rule with A = 1, and the lags that then satisfy it, are:

.. list-table::
   :header-rows: 1

   * - K
     - Format
     - Shortest L_T (symbols)
     - Lags at that length
     - sigma_f(L = 1) at that length
   * - 16
     - QPSK, 16QAM, 64QAM
     - 8
     - 2 to 5, 2 to 6, 2 to 7
     - 8.9e-3, 3.5e-3, 1.7e-3
   * - 64
     - QPSK
     - 17
     - 6 to 7
     - 4.8e-3
   * - 64
     - 16QAM, 64QAM
     - 10, 8
     - 3 to 4, 2 to 5
     - 2.8e-3, 1.7e-3
   * - 256
     - QPSK
     - 43
     - 14 to 18
     - 2.6e-3
   * - 256
     - 16QAM, 64QAM
     - 25, 16
     - 8 to 10, 5 to 6
     - 1.2e-3, 8.1e-4

Every case is shorter than the smallest training the framing allows (two
clock words), so ``TRAIN_WORDS`` = 2 is the minimum for every build, K and
format. The lags allowed at two training words are:

.. list-table::
   :header-rows: 1

   * - Build
     - L_T
     - K
     - QPSK
     - 16QAM
     - 64QAM
   * - S = 32
     - 64
     - 16
     - 2 to 62
     - 2 to 63
     - 2 to 63
   * - S = 32
     - 64
     - 64
     - 2 to 60
     - 2 to 62
     - 2 to 63
   * - S = 32
     - 64
     - 256
     - 6 to 49
     - 2 to 57
     - 2 to 60
   * - S = 128
     - 256
     - 16 to 256
     - 2 to 128
     - 2 to 128
     - 2 to 128

At the reset lag of 16, the worst case (small build, K = 256, QPSK) has
``sigma_f`` = 2.85e-4 turn per symbol against a pilot range of 1.95e-3, a
margin of 1.7 over the rule. ``cfg_coarse_avg`` divides the variance of
both steps by A where a lower SNR must be covered.

Pilot loop
----------

Up to S/16 pilots can fall in one word. Their z values are gathered in lane
order, and each is multiplied by the conjugate of the pilot before it, which
may be the last pilot of an earlier word (``kb_cmul``, ``SHIFT`` = 4, so a
unit-power pair gives 2^15). The first pilot after a training has no partner.
The imaginary parts of all pairs of both polarizations are summed, the
inverted polarization with its sign turned, into ``err`` (24 bits). For a
residual offset delta in turn per symbol each pair contributes
``2^15 sin(2 pi K delta)``, so the loop pulls in over plus or minus
``1/(2K)`` (24 MHz at K = 256 on the small build). On every word with at
least one pair

.. code-block:: text

   f_int  = f_int + (err * 2^8) >> cfg_fine_ki
   f_prop = (err * 2^8) >> cfg_fine_kp
   fr_freq = f_int + f_prop                      (one clock later)

where ``f_int`` starts from the acquired word.

The loop delay as built is 16 clocks from a change of ``fr_freq`` to the
change it causes: 2 clocks to the NCO offsets, 1 to the lane phases, 3 for
the phasor, 2 for the derotation, 1 for z, 2 to gather the pilots, 2 for the
pair products, 1 for the sum and 2 for the PI. The top-level test
``fr_loop_delay`` measures it from the ports of the unit (``make -C dv/tb
run``). The NCO phases of ``fr_valid`` follow ``fr_freq`` by 8 clocks, and
every one of the 972 loop updates of the run steps ``fr_freq`` 8 clocks
after the word that holds its pilot pairs, 16 clocks in all.

Loop analysis
-------------

In the linear region one pair of both polarizations changes the frequency
word by ``2 pi K 2^-(8+k)`` of the residual, with k the gain field. With
K at most S a word holds S/K pairs, which gives ``2 pi S 2^-(8+k)`` per word.
With K above S there is one pair every K/S words and the 16-clock delay is
less than two updates at K = 256. The loop was modelled clock by clock with
this delay, the pilot positions and continuous input, and a frequency step
was applied for every pair of gain fields. The smallest fields at which the
step response still settles are:

.. list-table::
   :header-rows: 1

   * - Build
     - K
     - Smallest ``cfg_fine_kp``
     - Smallest ``cfg_fine_ki`` at that kp, kp + 1, kp + 2
   * - S = 32
     - 16, 32
     - 1
     - 3, 3, 3
   * - S = 32
     - 64
     - 1
     - 4, 3, 3
   * - S = 32
     - 128
     - 2
     - 4, 4, 4
   * - S = 32
     - 256
     - 3
     - 5, 4, 4
   * - S = 128
     - 16 to 128
     - 2
     - 6, 5, 5
   * - S = 128
     - 256
     - 3
     - 6, 5, 5

The loop is therefore stable at every K and both builds for
``cfg_fine_kp`` >= 3 and ``cfg_fine_ki`` >= 6, and these are the lower
limits of the two fields. The top-level test ``fr_gain_max`` runs the small
build at these limits with K = 256, where the margin is least, on a 30 dB
link with a 0.3 GHz offset. The loop locks, every one of its 247 updates
matches the model, and over six superframes in tracking ``fr_freq`` stays
within 0.5 % of the offset with no bit error. The reset values (kp = 4, ki = 8) are stable, but
at K = 256 the integral path then removes only 2.5% of the residual per
pilot. ki = 6 (10% per pilot at K = 256) is used in the tests.

Lock
----

``fr_lock`` is evaluated in the tracking state only. The per-word sums of
the pair products are averaged with weight 1/16, real and imaginary parts
apart. The flag is set once at least 64 words with pairs have been seen and
the averaged imaginary part is at most one eighth of the averaged real part
(7.1 degrees per pilot interval). It is cleared when the imaginary part
exceeds half the real part (26.6 degrees). An alias, where consecutive
pilots differ by a whole turn, passes this test, which is why the hand-over
rule above must hold.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``FR.FINE_KP``
     - Proportional gain 2^-kp, 3 to 24
   * - ``FR.FINE_KI``
     - Integral gain 2^-ki, 6 to 24
   * - ``FR.COARSE_AVG``
     - Superframes averaged by each training estimate, 1 to 15
   * - ``FR.LONG_LAG``
     - Lag of the second estimate, 2 to 128, within the table above

Verification
------------

``fr_nco`` drives ``kb_fr_nco`` with 3,000 clocks of random frequency words
(full range, small steps, extremes, updates on consecutive clocks), words
with gaps, a synchronous clear and an asynchronous reset in traffic. Every
lane phase of all 2,528 words matches the NumPy model bit for bit.

``fr_acq`` drives ``kb_fr`` with framed QPSK words from a NumPy model at
Es/N0 = 7.33 dB, two training words and 64-word superframes. Each trial
passes when ``fr_lock`` is set and ``fr_freq`` is within ``1/(4K)`` turn of
the offset at the end of 16 superframes. An alias lock would be ``1/K`` away.
The first lag-1 angle of each trial is compared with the angle of the
NumPy sum of the same products over the training of the first whole
superframe, in which lane 0 of a word pairs with lane S-1 of the word before.
It must agree within 512 in units of 2^-24 turn (3.1e-5 turn per symbol).
Four trials start their stream on a superframe start after three training
words of large amplitude and a pause, as the frame synchronizer leaves the
history after a loss of lock.
The testbench also checks every derotated lane against an exact rotation by
``fr_nco_x`` or ``fr_nco_y``, and the delay of the side information. On
every word it checks that the phase step between neighbouring lanes is the
same on all lanes and across the boundary from the previous word, within
the 1 LSB of truncation to 16 bits.
``kb_fr_checker`` is bound to the unit and checks the 9-clock latency of
``fr_valid`` and ``fr_sof``, the reset state while disabled, and that
``fr_lock`` is only set in the tracking state.

.. list-table::
   :header-rows: 1

   * - Trials
     - Conditions
     - Result
   * - 1
     - K = 256, offset +0.45 turn per symbol
     - pass
   * - 1
     - K = 16, offset -0.45
     - pass
   * - 1
     - X plain, Y conjugated, +1 GHz (0.0814), K = 64
     - pass
   * - 1
     - X conjugated, Y plain, -1 GHz, K = 32, two superframes averaged, and
       a new ``cfg_fine_ki`` presented 200 words ahead of its epoch, taken
       exactly on the word whose ``fs_epoch`` changes
     - pass
   * - 1
     - ``seq_fr_en`` low
     - pass
   * - 1
     - K = 256, offset -0.2, reset in mid-traffic
     - pass
   * - 60
     - K = 256 and 16 alternately, offsets uniform in plus or minus 0.48
     - 60 pass, no alias
   * - 20
     - The same with 16QAM payload at Es/N0 = 13.9 dB
     - 20 pass, no alias
   * - 6
     - Offsets uniform in plus or minus 0.48 with an idle clock after every
       second, third or fourth word, during which the tags read training
     - 6 pass, no alias
   * - 4
     - K = 256 and 16 alternately, the stream starting on a superframe
       start after stale training words and a pause
     - 4 pass, no alias

The lag-1 angle was checked in 94 trials (those with one superframe
averaged and a whole superframe in the run), with a largest difference of
321. Without the clearing of the history the four stale trials miss it by
up to 119,091. Over the 75 enabled QPSK trials the largest final error was
2.8e-4 turn per symbol at K = 256 and 2.9e-4 at K = 16. The 16QAM trials
ended within 8.7e-5 and locked after 683 to 745 words at K = 256 and 185 to 234 words at
K = 16. The phase continuity check passed on all 194,566 words. Lock came
683 to 983 words after the start at K = 256, and 171 to 234 words at K = 16.

Both tests run at the small build. Copies with S = 128 (``fr_nco`` in full,
``fr_acq`` with 16 trials) were run once by hand and passed, but they are
not part of the suite.
