Carrier phase recovery
======================

``kb_cpr`` removes the residual carrier phase from both polarizations. Each
polarization has its own blind phase search, because the rows of a
CMA-converged equalizer carry independent phases. The search finds one phase
per symbol inside a quarter turn, the unwrap turns these into a continuous
phase across lanes and clock words, and the pilots fix the absolute quadrant.
A slip of the unwrap is detected from the mean pilot error and corrected from
the unwrap step that caused it, out of a slip buffer that delays the output.
The decision tap for the equalizer is taken from the search result, ahead of
the anchoring and the buffer.

The unit has three parts. The search front end stalls with ``fr_valid``. The
derotation, anchoring and slip buffer run on every clock and carry a valid
bit. The configuration travels with the data as described below.

Ports
-----

The ports are those of ``u_cpr`` in ``kb_rx``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``seq_cpr_en``
     - in
     - Enable from the sequencer. Low holds the unwrap carry, the anchor, the
       slip queue and the lock detector in reset. Symbols still pass,
       derotated by the search angle only, and ``cpr_lock`` is low.
   * - ``cfg_format``, ``cfg_angles``, ``cfg_bps_win``, ``cfg_slip_m``,
       ``cfg_pherr_bound``
     - in
     - Latched on the first valid word after reset and on every valid word
       whose ``fr_epoch`` differs from the last one latched, then carried
       with that word through the pipeline
   * - ``fr_valid`` to ``fr_ref_y``
     - in
     - Frequency-corrected words, lane 0 holding the first symbol of a
       superframe
   * - ``fr_nco_x``, ``fr_nco_y``
     - in
     - Phase removed by the NCO, ``fr_x = fs_x * exp(-j 2 pi fr_nco_x / 2^16)``
   * - ``cpr_valid``, ``cpr_sof``, ``cpr_epoch``, ``cpr_tag``, ``cpr_ref_x``,
       ``cpr_ref_y``
     - out
     - Input fields delayed to match ``cpr_x`` and ``cpr_y``
   * - ``cpr_x``, ``cpr_y``
     - out
     - Phase-corrected symbols, 12 bits per part with 9 fraction bits
   * - ``cpr_dd_valid``, ``cpr_dd_x``, ``cpr_dd_y``
     - out
     - Decision per symbol with the total carrier phase put back, in input
       lane order, same format as ``fr_x``
   * - ``cpr_lock``
     - out
     - Both polarizations anchored and their last lock block within bound
   * - ``cpr_slip_x``, ``cpr_slip_y``
     - out
     - One-clock pulse for each slip declared and corrected on that
       polarization. Both can pulse on the same clock.
   * - ``cpr_pherr_num[4:0]``
     - out
     - Number of pilots of both polarizations in the clock word whose phase
       error exceeds ``cfg_pherr_bound``

Register fields
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Use
   * - ``MODE.FORMAT``
     - 0 to 2
     - Slicer of the search and of the decision tap
   * - ``CPR.ANGLES`` (B)
     - 8 to 32
     - Number of test angles
   * - ``CPR.BPS_WIN`` (W)
     - 4 to 32
     - Symbols in the score window
   * - ``CPR.SLIP_M`` (M)
     - 1 to 8
     - Known symbols in the slip decision
   * - ``LOSS.PHERR_BOUND``
     - 0 to 65535
     - Phase error bound in units of 2^-16 turn

Blind phase search
------------------

Test angle b of B is ``phi_b = n_b * pi / (4B)`` with ``n_b = 2b - B`` for b
from 0 to B-1, so the angles span a quarter turn from -pi/4. The hardware has
32 angle slots. Slot 0 holds -pi/4, slot 16 holds angle 0 and is used only
for even B, and slots 16+p and 16-p hold plus and minus ``m_p * pi / (4B)``
with ``m_p = 2p`` for even B and ``m_p = 2p - 1`` for odd B. Pair p is used
when ``p <= (B - 1) / 2`` in integer division. The two members of a pair
share the four products of the symbol with the cosine and sine of ``m_p``.

The search works at 6 fraction bits. The arithmetic is as follows, where
rounding means adding half an LSB and shifting right arithmetically:

#. The input part r (12 bits, 9 fraction bits) becomes ``(r + 4) >> 3``,
   10 bits wide.
#. The pair coefficients are ``round(128 cos(m_p pi / 4B))`` and
   ``round(128 sin(m_p pi / 4B))``. Slot 0 uses 91 for both. The candidate
   ``a + jb`` rotated by ``-phi`` is ``(a c + b s) + j (b c - a s)`` for the
   positive member and ``(a c - b s) + j (b c + a s)`` for the negative one,
   ``((a - b) + j (a + b)) * 91`` for slot 0 and ``a + jb`` for slot 16. Each
   part is rounded by 7 bits to 10 bits, which never overflows.
#. Each part is sliced on its magnitude. Training and pilot symbols are
   always sliced on the QPSK level, whatever the format. Otherwise a QPSK
   training symbol lies exactly on a 16QAM point at the wrong angle and the
   search locks 26.6 degrees off.
#. The distance to the level is clipped at 31, and the score of the
   candidate is the sum of the two squared distances (11 bits).
#. Scores are summed over the window from ``n - L`` to ``n + R`` with
   ``L = floor(W/2)`` and ``R = W - L - 1``. The sums are kept modulo 2^16
   as differences of a running total, which is exact because a window sum
   is below 61,504.
#. The winner is the slot with the smallest sum. Unused slots are excluded,
   and a tie goes to the lower slot, which is the more negative angle.

.. list-table:: Slicer levels in units of 2^-6
   :header-rows: 1

   * - Format
     - Levels
     - A magnitude up to this value takes the inner level
   * - QPSK, and training and pilots in every format
     - 45
     -
   * - 16QAM
     - 20, 61
     - 40
   * - 64QAM
     - 10, 30, 49, 69
     - 20, 39, 59

The window reaches up to 15 symbols into the next word and 17 into the
previous one, so a word leaves the search only when the next valid word
arrives. The running totals of these symbols and of the current word are
held side by side, and each end of the window is taken from them in steps
of whole symbols (32 slots) by four multiplexer levels on a 4-bit offset,
R for the right end and ``16 - L`` for the entry before the left end. With ``fr_valid`` high on every clock this costs one clock. When
``fr_valid`` pauses, the last 15 words stay in the search until it resumes.

Unwrap
------

The winning slot gives ``n`` for each symbol. Between a symbol and the one
before it (the previous word's last lane for lane 0), the step ``d`` of ``n``
gives a quadrant jump of -1 when ``d >= B``, +1 when ``d < -B`` and 0
otherwise. The quadrant q of a lane is the carry plus the prefix sum of the
jumps up to that lane, modulo 4, and the carry of the next word is the
quadrant of lane S-1. The prefix sum is a parallel scan over the lanes.

The first word after reset or after ``seq_cpr_en`` rises only primes the
carry, because its windows reach into words that were never seen. Its
quadrants are 0 and its jumps are not recorded.

Derotation
----------

The symbol is multiplied by ``cos(phi) - j sin(phi)`` of the winning slot
in ``kb_cmul``, with coefficients of 12 bits and 10 fraction bits
(``round(1024 cos)``, ``round(1024 sin)``), a shift of 10 and a 12-bit
result. It is then turned by ``(-j)^q``. The negation in that turn
saturates -2048 to 2047. This gives the symbol before anchoring. The output
is that symbol turned by ``(-j)^A``, where A is the anchor quadrant that
applies at its position (see below).

Decision tap
------------

The derotated symbol before the quadrant turn is sliced per part, and
training and pilots again on the QPSK level. The decision is rotated back by
the phase ``round(8192 n / B) + fr_nco`` in units of 2^-16 turn, modulo a
full turn. The phasor of that phase comes from ``kb_fr_phasor`` (14 bits, 12
fraction bits), which starts with the search derotation and is ready with
the slicer. The decision turned by -j is multiplied by the phasor with its
parts swapped in ``kb_cmul`` (shift of 12, 12-bit result), which gives the
decision times ``exp(j phase)`` without a negation. The quadrant is left out
because a decision on a square grid turned by a quarter turn and turned back
by the same quarter turn is unchanged.

.. list-table:: Decision levels in units of 2^-9
   :header-rows: 1

   * - Format
     - Levels
     - A magnitude below this value takes the inner level
   * - QPSK, training and pilots
     - 362
     -
   * - 16QAM
     - 162, 486
     - 324
   * - 64QAM
     - 79, 237, 395, 553
     - 158, 316, 474

Pilot anchoring and slip detection
----------------------------------

The known symbols are the pilots and every 16th training symbol (lane 0 and
lane 16 of a training word). Since the pilot spacing K is at least 16, this
keeps the known symbols at most K apart across the boundaries between
training and payload, and each group of 16 lanes holds at most one of them.
For each known symbol the design forms the exact product
``w = z * conj(p) * sqrt(2)`` of the symbol before anchoring and the known
value, and turns it by ``(-j)^A`` with the current anchor quadrant A.

The quadrant of a vector ``(x, y)`` is 0 when ``x >= |y|``, else 1 when
``y > 0`` and ``y >= |x|``, else 3 when ``y < 0`` and ``|y| >= |x|``, and
otherwise 2. A history holds the last nine known symbols of each
polarization with their quadrant and position. Each clock the sum of the
last M values of w is formed. Once at least M known symbols have entered
since the last event, or since ``seq_cpr_en`` rose, the quadrant k of that
sum is the decision on every clock, so the window slides by one known
symbol at a time. A nonzero k is an event: A advances by k, the history is
emptied, and the known symbols of the two words that are in flight at that
moment are dropped. One noisy pilot therefore cannot declare a slip, and at
the QPSK BER 1e-2 point with M = 4 the mean stays inside 45 degrees.

The first decision after ``seq_cpr_en`` rises sets the initial quadrant and
is not counted. Every later event is a slip and gives one pulse on
``cpr_slip_x`` or ``cpr_slip_y``. Slips of both polarizations on the same
clock pulse both.

Slip correction
---------------

An event with k = 1 comes from an unwrap step of -1, and one with k = 3
from a step of +1. The correction starts at the oldest known symbol among
the last M whose own quadrant is k. If the unwrap took a step of the
matching sign between the known symbol before it and that symbol itself,
the correction starts at the latest such step. Otherwise, and for k = 2, it
starts at that known symbol. If no known symbol in the window has quadrant
k, it starts at the newest one.

A quarter-turn step of the carrier itself leaves no unwrap step, because
the search works modulo a quarter turn. Its correction starts at the first
known symbol after the step, or at an unwrap step that the noise around the
step causes before that symbol, and the symbols up to that point keep the
quarter turn. A step just after a pilot therefore turns up to K - 1 symbols
of its polarization, which is what ``mon_slips`` allows in the superframe
that holds the step.

The symbols before anchoring pass through a slip buffer of
``D = 2048/S + 8`` words in ``kb_ram_1r1w``. This covers eight pilot
intervals of 256 symbols and the detection pipeline. Each event enters a
queue of its polarization with its start position and k. At the buffer
output the head entry is applied to the word that holds its start position,
from that lane on, and to every later word. At most one entry is applied per
word, so an entry whose start falls in a word that already applied one takes
effect from the next word.

Slip queue
----------

The queue of each polarization never holds more than
``Q = ceil((D - 5) / 3)`` entries, and it is built with the next power of
two above Q, so it is never full when an event arrives.

.. list-table::
   :header-rows: 1

   * - Build
     - D (clocks)
     - Q
     - Queue entries
   * - Small (S = 32)
     - 72
     - 23
     - 32
   * - Large (S = 128)
     - 24
     - 7
     - 8

The bound holds for every phase-search output, every value of the known
symbols, every pattern of ``fr_valid`` and every register setting, because
it rests only on the timing of the anchor and the buffer:

#. An event clears the count of known symbols, and the known symbols of the
   two words in flight are dropped. The next window therefore takes known
   symbols only from words that enter the buffer at least three clocks after
   the newest word of the last window, so two events of one polarization are
   at least three clocks apart.
#. An entry starts at or before the newest known symbol of its window, and
   each entry starts after the newest known symbol of the entry before it.
   The entry is written at least five clocks after that newest word entered
   the buffer.
#. The newest word leaves the buffer D clocks after it entered. The newest
   words of successive entries are different words, so the rule of one entry
   per word still applies every entry no later than the clock on which its
   newest word leaves.

An entry therefore waits at most D - 5 clocks, and entries arrive at least
three clocks apart. Pauses in ``fr_valid`` do not change this, because the
buffer advances on every clock. Q can be reached, for example with M = 1
and a known symbol in every word when every decision is an event. With M = 4 and K = 16 at
the small build, a stretch of random carrier phase in ``cpr_slip`` keeps up
to 17 events within 72 words.

Bound assertions in ``kb_cpr_slip_checker`` check in the unit tests that no
entry reaches the output after its start has left the buffer, that the
queue has room for every event and that it holds at most Q entries.

The SymbiYosys proof ``cpr_slip`` (``make formal``) checks the last two on
``kb_cpr_anchor`` driving ``kb_cpr_slip_buf`` at 16 lanes. Every input is
free from the first clock after reset, except for what the framing and the
unwrap guarantee: a known symbol at least every 256 symbols, known positions
that count valid words, and unwrap steps less than 256 symbols before their
known symbol. ``seq_cpr_en`` and the M of every word are free. The symbol
parts are 1 bit wide, which still lets every decision be an event. The
vectoring CORDIC of the anchor is replaced by free outputs because it feeds
only the lock and the error count, and one anchor drives the events of both
polarizations. To keep the buffer small, the proof shortens the reach of
2048 symbols, which sets D. A cover task of each size shows that the queue
reaches Q.

.. list-table:: Slip queue proofs, ``make formal``
   :header-rows: 1

   * - Task
     - Reach (symbols)
     - D
     - Q
     - Bounded check (abc bmc3)
     - Q reached (cover)
   * - ``cpr_slip_r64``
     - 64
     - 12
     - 3
     - Pass to 26 clocks
     - At clock 14
   * - ``cpr_slip_r128``
     - 128
     - 16
     - 4
     - Pass to 29 clocks
     - At clock 17
   * - ``cpr_slip_r256``
     - 256
     - 24 (as at the large build)
     - 7
     - Pass to 37 clocks
     - At clock 26

The checks are bounded. They reach 1.5 to 2.2 buffer lengths after reset,
and beyond that the bound rests on the argument above. Each further clock takes several
times as long as the one before (step 30 of the 128-symbol task alone took
more than three minutes), and ``abc pdr`` on the same harness gave no
result within ten minutes. A copy of the anchor
that keeps its count of known symbols across an event fails
``cpr_slip_r128`` at clock 16. The proof does not cover the full reach of
the builds, the correction at the buffer output or ``correction_in_time``.

Lock and phase error
--------------------

The angle of each anchored w is measured with ``kb_cordic`` (vectoring mode,
14 bits, 16-bit angle). ``cpr_pherr_num`` gives, for each word, the number
of pilots of both polarizations whose angle magnitude is above
``cfg_pherr_bound``. Known training symbols are not counted, and neither
are the pilots dropped at an anchor event. With K = 16 a word holds up to
S/16 pilots per polarization, so the count reaches S/8. For lock,
each polarization sums the angle magnitudes of its known symbols in blocks
of at least 16 and compares the sum with the block count times the bound at
the end of every block.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Small build (S = 32)
     - Large build (S = 128)
   * - ``fr_valid`` to ``cpr_dd_valid``
     - 20 clocks, measured
     - 21 clocks, from the stage count
   * - ``fr_valid`` to ``cpr_valid``
     - 91 clocks, measured
     - 44 clocks, from the stage count
   * - Search front end, stalled by ``fr_valid``
     - 14 words
     - 15 words
   * - Slip buffer
     - 72 clocks
     - 24 clocks

The front end holds one prefix register stage for every three levels of the
lane scan, which is the one difference between the builds. The only loops
are the unwrap carry (one word), the window running total (one word) and the
anchor decision, which is made two clocks after its known symbols enter the
history and turns the known symbols of the following word.

Verification
------------

The tests compare every output word bit for bit with a NumPy model of the
arithmetic above, after a reset in mid-traffic. They also compare the
decision tap with a floating-point rotation and check the corrected symbols
against the transmitted ones. ``cpr_bps`` checks that the search phase with
its unwrapped quadrant moves by less than an eighth of a turn between every
pair of neighbouring symbols, on every lane boundary and every word
boundary. The largest step seen was 1/32 turn, one test angle at B = 8.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``cpr_bps``
     - QPSK with B = 32 and W = 16, QPSK with B = 8 and W = 32, 16QAM with
       QPSK training and B = 24, 64QAM with B = 31 and W = 32, each with a
       phase ramp and phase noise, and pauses in ``fr_valid`` in two of them,
       and QPSK at 12 dB with a phase error bound below the noise, where
       ``cpr_lock`` must stay low
     - Pass. Every word matches, the decision tap is within 0.84 LSB, and at
       most 0.02% of the symbols are off by more than 45 degrees.
   * - ``cpr_bps``, format switch
     - QPSK to 16QAM at Es/N0 20 dB on the first training word of a
       superframe, with the epoch switching on that word and the new
       ``cfg_format`` presented 40 words earlier, and pauses in ``fr_valid``
     - Pass. Every word matches the model, which takes the format of each
       word from its epoch, and the payload of the 16 words around the switch
       has no symbol error.
   * - ``cpr_bps``, pilot count
     - Cases without pauses: the per-word ``cpr_pherr_num`` against the
       model angles of every pilot, at a bound of 4096 and of 512
     - Pass. Every compared word matches. Words with a pilot within 24 LSB
       of the bound are not compared.
   * - ``cpr_slip``
     - 95,520 symbols per polarization of QPSK at Es/N0 7.3 dB with no phase
       noise and W = 32, a 48 degree phase jump in the payload, and the same
       jump two symbols after the last pilot of a superframe
     - Pass. No slip in the long run. Each jump gives one slip, corrected
       from the unwrap step that caused it. The second is found from the
       next training.
   * - ``cpr_slip``, per polarization
     - The payload jump on X alone, on Y alone, and on identical X and Y
       streams
     - Pass. Exactly one ``cpr_slip_x`` pulse, one ``cpr_slip_y`` pulse, and
       one clock with both, each corrected from the symbol after the jump.
   * - ``cpr_slip``, random carrier phase
     - 120 words of uniformly random carrier phase on both polarizations
       with K = 16 and M = 4, where nearly every decision is an event
     - Pass. 28 events on X and 27 on Y, up to 17 within 72 words, every
       output word equal to the model, whose queue has no limit, and no
       bound assertion fired.
   * - ``cpr_window``
     - ``kb_cpr_window`` alone at 128 and at 32 lanes against window sums
       formed in the testbench. Random scores up to 1,922 with some words of
       all 1,922 and all 0, every window length W from 4 to 32 held for 14
       words, upwards and then shuffled, so every lane meets every clamped
       reach into the word before and the word after. Pauses in ``advance``
       and a reset in mid-traffic. Every lane and slot of the window output is
       compared on every clock with the sum from ``n - L`` to ``n + R``
       modulo 2^16.
     - Pass (``make unit T=cpr_window``), 571 clocks at 128 lanes and 586
       at 32 lanes, every window length compared. The window of a word is on
       ``window`` 7 advances after it at 128 lanes and 6 at 32 lanes, and
       holds through the pauses.

``cpr_window`` expects the window of a word to leave as many advances after
it as the lane prefix, next-word and window-edge stages hold in the
decision return table of the adaptation chapter (7 at 128 lanes, 6 at 32
lanes). It takes ``score`` and ``window`` lane by lane, 32 slots to a lane,
which is how ``kb_cpr_winner`` reads the window. The sums hold only for the
register range of W. A copy of the test that starts at W = 1 fails at
W = 1, which the module never sees, because the register file refuses a
BPS_WIN below 4.

Two bound checkers run in ``cpr_bps`` and ``cpr_slip``.
``kb_cpr_lock_checker`` rebuilds the 16-symbol lock blocks from the
measured angles and checks that ``cpr_lock`` changes only at the end of a
block and follows the bound.
``kb_cpr_slip_checker`` checks, among others, that every word entering the
slip buffer carries the count of valid words since reset.

With W = 16 at Es/N0 7.3 dB the search itself slips about once in 15,000
symbols. Each such slip is detected and corrected, so the reset value of
``CPR.BPS_WIN`` is 32, the better setting at that SNR.

At the top level the SNR trace of ``track_observe`` (Es/N0 12 dB, the
reset ``CPR.ANGLES`` and ``CPR.BPS_WIN``, ``make -C dv/tb run-list
LIST=track_observe:track_observe:observe EXTRA=+snr_trace``) measures the
following over eight superframes of tracking. The block figure fits one
phase and gain to every 64 symbols, and the held figure one gain to 4,096
symbols.

.. list-table::
   :header-rows: 1

   * - Boundary
     - X block (dB)
     - Y block (dB)
     - X held (dB)
     - Y held (dB)
   * - ``fr_x``, ``fr_y``
     - 10.16
     - 10.02
     - 8.87
     - 6.43
   * - ``cpr_x``, ``cpr_y``
     - 10.16
     - 10.03
     - 10.11
     - 9.98

The phase search therefore leaves at most 0.05 dB against a phase fitted
per block. The link has lost about 1.9 dB against its 12 dB before it
reaches the carrier phase recovery.
