Frame synchronizer
==================

``kb_fs`` finds the training sequence of each polarization in the two
equalizer outputs, works out which output carries which polarization and
whether it is conjugated, and aligns both superframes to lane 0 of the same
clock word. It then tags every symbol as training, pilot or payload, gives
the known QPSK value of every training and pilot symbol, and marks the word
on which the shadow configuration may be promoted. A second path maps the
carrier-recovery decisions back into equalizer order for the DD error.

Each equalizer output (stream A on ``eq_x``, stream B on ``eq_y``) has its
own correlator and tracker, because the two rows of the equalizer can
converge several symbols apart and with either polarization, plain or
conjugated. The data path waits for both trackers to lock and then applies
one swap, one conjugation per output and one lane rotation per output.

Ports
-----

The ports are those of ``u_fs`` in ``kb_rx``. Symbol buses carry S complex
symbols of ``SYM_W`` = 12 bits per part with 9 fraction bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``seq_fs_en``
     - in
     - Search and lock enable from the sequencer. Low holds both trackers in
       reset, so there is no lock and no output.
   * - ``ctl_epoch``
     - in
     - Configuration epoch, sampled into ``fs_epoch`` at the output stage
   * - ``cfg_pilot_k``, ``cfg_sf_words``, ``cfg_train_words``,
       ``cfg_fs_miss``, ``cfg_fs_hits``, ``cfg_fs_thresh``
     - in
     - Active configuration, used directly
   * - ``eq_valid``, ``eq_x``, ``eq_y``
     - in
     - Equalizer output words
   * - ``fs_valid``, ``fs_x``, ``fs_y``
     - out
     - Aligned words, X and Y in transmit order. ``fs_valid`` is high only
       while ``fs_lock`` is high, from a superframe start on.
   * - ``fs_sof``
     - out
     - First word of a superframe, qualified by ``fs_valid``
   * - ``fs_tag``, ``fs_ref_x``, ``fs_ref_y``
     - out
     - Per-lane tag (``TAG_TRAIN``, ``TAG_PILOT``, ``TAG_PAYLOAD``) and known
       QPSK value, zero on payload lanes
   * - ``fs_epoch``
     - out
     - ``ctl_epoch`` as sampled for the word
   * - ``fs_lock``
     - out
     - Both streams locked and consistent
   * - ``fs_train_word``
     - out
     - One-clock pulse two clocks ahead of the first word of each superframe
       while locked
   * - ``fs_swap``, ``fs_conj_x``, ``fs_conj_y``
     - out
     - ``fs_x`` comes from ``eq_y``, and each output was conjugated
   * - ``fs_skew``
     - out
     - Delay of the ``eq_x`` row less that of the ``eq_y`` row in symbols,
       signed, ``LOG2_S`` + 2 bits. Set when the lock is taken and 0 while
       ``fs_lock`` is low.
   * - ``cpr_dd_valid``, ``cpr_dd_x``, ``cpr_dd_y``
     - in
     - Decisions in output order
   * - ``fs_dd_valid``, ``fs_dd_x``, ``fs_dd_y``
     - out
     - Decisions in equalizer output order

Differential correlator
-----------------------

Every input symbol is multiplied by the conjugate of the symbol before it,
``d(n) = r(n) r*(n-1)``, in one ``kb_cmul`` per lane with ``SHIFT`` = 12, so
that a unit-power product is 64 and the 10-bit result saturates at eight
times that. The first lane of a word uses the last symbol of the previous
valid word. A frequency offset turns every product by the same angle, so the
magnitude of the correlation does not depend on it.

The correlation length is 32 differential products in both builds. For a
training start at symbol q, the correlator sums ``d(q+1)`` to ``d(q+32)``
against the differential training ``t(m) t*(m-1)``, m = 1 to 32, which is
always one of 1, j, -1 and -j. The window spans the word that holds q and the
next word, so a result for word w is formed when word w+1 arrives, for all S
start lanes of word w. The products are split by their training value into
two signed sums, A over the real values and B over the imaginary ones, in
groups of eight. The plain hypothesis is ``C = A - jB`` and the conjugate
hypothesis, in which the stream is the conjugate of the transmitted field, is
``C' = A + jB``. Each stream is tested against the X training and the Y
training, plain and conjugate, so four hypotheses are scored per start lane.
The hypothesis number is ``2 * training + conjugate`` with training 0 for X.

The correlator takes words only while ``seq_fs_en`` is high. A start lane
needs no symbol before it, so the result for the first word after the
enable is formed when the second word arrives, and a training that starts
anywhere in that first word can give the first hit. The last word taken
before the enable fell is dropped, so no result spans the gap.

Each hypothesis sum is at most 16 bits. It is shifted right by 3 bits to 13
bits, so that an ideal peak at unit power is 256, and squared into a 27-bit
metric ``|C|^2``. The window power is the sum of ``|r|^2`` over the two words that
hold the window, shifted right by ``LOG2_S + 11`` so that unit power gives
``P`` = 256, and clamped to 10 bits. A start lane and hypothesis is a hit when

.. code-block:: text

   |C|^2 > floor((cfg_fs_thresh * P)^2 / 2^16)

which is ``|C| > (cfg_fs_thresh / 256) * P`` without a divider. The hit with
the largest metric in the word is passed to the tracker together with the
hit map of all start lanes and hypotheses. Ties go to the lower hypothesis
and then the lower lane.

The product and the power of each lane are formed in ``kb_fs_corr_lane``.
The 2S pairs of start lane and training are scored in eight blocks of
``kb_fs_corr_chunk``, each of which takes the slice of the two-word window
that its start lanes reach and carries its pairs from the group sums to the
metric. The power sum, the threshold and the choice of the strongest hit
stay in ``kb_fs_corr``. The blocks are separate instances, so the flow can
map one at a time (``SYNTH_HIERARCHICAL`` = 1).

The X training starts with a run of equal symbols, and its correlation has
sidelobes up to 0.70 of the peak inside the training. Picking the strongest
hit of each word, and letting a stronger hit replace an unconfirmed
candidate, keeps the tracker on the main peak. At Es/N0 = 7.3 dB the noise
raises P by a factor of 1.19 and spreads the sum, so the main peak is
expected at ``|C| / P`` of about 0.84 with a standard deviation of 0.07, and
``cfg_fs_thresh`` should stay at or below 160 there.

Tracker and lock
----------------

A word counter runs modulo ``cfg_sf_words`` on every valid input word and
travels with the word through the correlator, so a position is a word count
and a lane. Each tracker judges a correlator word when the next one
arrives, so that it sees the words on both sides. At the candidate's
position a hit counts only when it is the peak: the strongest hit of its
word, with no stronger hit of the same hypothesis in the two lanes across
the word edge, in the word before or the word after. Each tracker works as
follows:

1. Without a candidate, the strongest hit of a word becomes the candidate
   with one hit.
2. While the candidate has one hit, a stronger hit in another word replaces
   it.
3. When the word count comes round again, a peak hit at the candidate's
   lane and hypothesis counts one more hit. Otherwise the candidate is
   dropped, and the strongest hit of that word, if any, becomes the new
   one. When the stronger hit lies across the word edge, that hit becomes
   the new candidate.
4. The tracker locks when the hit count reaches ``cfg_fs_hits``.
5. While locked the position flywheels. Only the expected lane and
   hypothesis is checked, a peak hit clears the miss count, and
   ``cfg_fs_miss`` consecutive misses drop the lock and restart the search.

The peak rule matters because the X training has sidelobes of 0.57 of the
peak one symbol either side, above the reset threshold of 0.5. The
equalizer can move its output by one symbol between two trainings, with a
centring shift before frame lock or as the timing drifts. A tracker that
accepted any hit would then count the sidelobe at the old position, lock
there, and tag the X pilots one symbol off.

The word counter follows ``cfg_sf_words`` at once. A change of
``FRAME.SF_WORDS`` while locked is therefore not tracked, and this is the
specified behaviour, because the register side cannot know the superframe
on which the transmitter changes its length. The trackers miss the training
at the old position and drop the lock after ``cfg_fs_miss`` consecutive
misses, unless the mis-tagged pilots end tracking on phase errors first.
While timing holds its lock the sequencer then returns to its CMA step
(control chapter, Return to CMA). Until tracking ends the tags and known
values follow the old position, so the LLR words of that interval carry
wrong framing and must be discarded by the host. ``track_loss`` commits a
longer SF_WORDS in tracking, once with the default pilot phase bound and
once with the bound at its largest value.

The unit locks when both trackers are locked, the two streams matched
different trainings and their aligned start words (below) are equal or
adjacent. A pair that fails this restarts both trackers. The rows of the
equalizer may therefore be up to S symbols apart in either direction, across
a clock word or not. Swap, conjugation and rotation are set when the lock
is taken and held while it lasts.

Alignment and tags
------------------

A stream whose training starts at word count W and lane l is delayed by
``rot = (S - l) mod S`` symbols, which moves the start to lane 0 of word
``W + (l != 0)``. Of the two streams, the one whose aligned start word comes
one word earlier is delayed by one more word. The delay per output is
therefore ``D = E * S + rot`` with E = 0 or 1, and a lane rotator with a
one-word carry applies it: output lane i is the symbol D places before lane
i of the current word, taken from the current and the two previous words.
The swap and conjugation are applied before the rotators, on the input word.

The rotator (``kb_fs_rot``) selects the source of each lane with one level
of symbol multiplexers per bit of its start offset, which is 2S minus its
delay, largest step first. A level keeps only the symbols that the smaller
steps can still move down to a lane, so the last level holds S symbols. A
lane whose source lies past the three words gets zero, which never happens
for a delay up to 2S.

Because both trainings are sent on the same symbol, the two delays also
measure how far apart the equalizer rows have converged. The ``eq_x`` row
lags the ``eq_y`` row by D_B - D_A symbols, where D_A and D_B are the delays
of streams A and B before the swap. This value leaves the unit as
``fs_skew`` for the DGD monitor of the adaptation unit.

Output starts with the first superframe start after the lock is taken, once
the rotators hold three words processed with the locked settings, because
the known values are only right from a superframe start on. It stops on the
clock after the lock is lost.

The superframe position of an output word is its word count minus the
common aligned start word, modulo ``cfg_sf_words``. Position 0 raises
``fs_sof``. Words below ``cfg_train_words`` are training on every lane.
After that, the payload symbol p of the superframe is a pilot when
``p mod cfg_pilot_k = 0``. A phase register keeps ``p mod K`` for lane 0 of
each word, and every lane compares its own offset against the multiples of K
up to ``(S/16 + 1) * K``, so no divider is needed and up to S/16 pilots fit
in one word.

The known values come from one LFSR per polarization with the polynomials of
the interface chapter, reloaded with all ones at position 0. Training words
take 2S bits per word. A payload word takes two bits per pilot, in lane
order, and the register steps by twice the pilot count. Both steps are
unrolled next-state logic (``kb_fs_lfsr``). A lane's reference is
``{bit 2k+1, bit 2k}`` of the word's bit sequence, with k the lane for
training and the pilot's order in the word for pilots.

Latency and epoch
-----------------

With a word every clock, a symbol on equalizer lane j leaves ``kb_fs``
``7 + floor((j + D) / S)`` clocks after it arrives, where D is the delay of
its output. ``fs_train_word`` is registered two clocks ahead of the output
stage, and ``fs_epoch`` is sampled from ``ctl_epoch`` in the output stage.
A promotion that ``kb_ctl`` makes on the clock after the pulse is therefore
carried by the training word itself and by every later word.

Decision path
-------------

``cpr_dd_x`` and ``cpr_dd_y`` are in output order. Each is conjugated where
its output was conjugated and swapped back, then rotated by ``2S - D``
symbols of its output with the same rotator, so ``fs_dd_x`` is in ``eq_x``
order. Conjugation and swap come first and share the rotator's clock,
because their settings are fixed while the unit is locked, so the path takes
1 clock. Because the forward and the inverse rotation add up to exactly 2S
symbols, a symbol returns on its own lane two words later than the pipeline
latency alone, whatever D is:

.. code-block:: text

   round trip eq_x -> fs_dd_x = 7 + 1 + 2 + (clocks from fs_valid to cpr_dd_valid)

The adaptation unit aligns the returned decisions with its stored equalizer
output by that constant. The rotator needs the two words before the one it
returns, so the first two words that come back after a lock are not flagged
by ``fs_dd_valid``, and ``fs_dd_valid`` is low while the unit is unlocked.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``FRAME.PILOT_K``
     - Pilot spacing K, 16 to 256
   * - ``FRAME.SF_WORDS``
     - Superframe length in clock words and modulus of the word counter
   * - ``TRAIN.TRAIN_WORDS``
     - Training length in clock words, at least 2
   * - ``TRAIN.FS_HITS``
     - Consecutive hits at one position for lock
   * - ``TRAIN.FS_MISS``
     - Consecutive misses that drop the lock
   * - ``TRAIN.FS_THRESH``
     - Detection threshold in units of 1/256 of the ideal peak

Verification
------------

The unit test ``fs_sync`` drives kb_fs from a NumPy model of the framing
(training and pilot LFSRs, QPSK payload, a frequency offset and noise) and
checks every output word from the first one after lock, with each lane, tag
and known value against the model, as well as ``fs_skew`` at the lock and
while unlocked, ``fs_sof``, the lead of
``fs_train_word``, the epoch switch on the training word and the flags. Every
returned decision word must be the next equalizer word in order, and with a
word on every clock it must also arrive exactly 13 clocks after it (a
3-clock loop from ``fs_valid`` to ``cpr_dd_valid``). ``kb_fs_checker`` is
bound to the unit and checks that output and decisions only leave while
locked, that the pulse leads a superframe start, that the start word is
training, the decision path latency, and that the control outputs are never
unknown. The testbench also checks that ``fs_lock`` does not rise before both
streams have shown ``cfg_fs_hits`` consecutive trainings and the correlation
window of the last one has entered.

.. list-table::
   :header-rows: 1

   * - Case
     - Streams (source, conjugated, delay in symbols)
     - Other conditions
     - Result
   * - 0
     - X plain 0, Y plain 5
     - K = 16, offset 0.15 turn per symbol, 20 dB
     - pass
   * - 1
     - Y plain 29, X conjugated 35
     - K = 256, 3 training words, offset -0.2, an idle clock every 37
     - pass
   * - 2
     - Y conjugated 40, X conjugated 33
     - K = 31 (pilots on lanes 0 and 31), Es/N0 7.3 dB, threshold 150
     - pass
   * - 3
     - X plain 12, Y plain 3
     - Trainings destroyed in superframes 4, 5 and 7 to 9, lock held
       through two misses and lost on the third
     - pass
   * - 4
     - X conjugated 61, Y plain 70
     - K = 100, three hits to lock, reset in mid-traffic
     - pass
   * - 5
     - X plain 0, Y plain 0
     - ``seq_fs_en`` low, no lock and no output
     - pass
   * - 6
     - Y plain 17, X plain 2
     - K = 64, Es/N0 7.3 dB at the reset threshold of 128
     - pass
   * - 7
     - X plain 0, Y plain 0
     - Training on lane 0 of the first word, which is driven with
       ``eq_valid`` low while reset is held
     - pass
   * - 8
     - X plain 10, Y plain 3
     - Y training missing in the first superframe, so stream B locks one
       superframe after stream A
     - pass
   * - 9
     - X plain 12 then 11, Y plain 3
     - X moves one symbol earlier in the payload of the first superframe,
       inside a clock word
     - pass
   * - 10
     - X plain 4 then 3, Y plain 20
     - As case 9 after the second training and with three hits to lock,
       the peak moving to the last lane of the word before
     - pass
   * - 11
     - X plain 3 then 4, Y plain 20
     - X moves one symbol later in the payload of the first superframe,
       the peak moving to lane 0 of the word after
     - pass
   * - 12
     - X plain 12 then 11, Y plain 3
     - The move of case 9 in the payload of superframe 4, while locked. The
       lock must drop on the third training after it.
     - pass

Cases 9 to 12 fail on a tracker that counts any hit at the candidate's
position, which locks on the sidelobe at the old position or holds its
lock there.

No case drops ``seq_fs_en`` in mid-traffic, so the drop of the held word at
a low enable is not covered by this test.

The test runs at the small build. A copy with S = 128 was run once by hand
and passed the seven cases the suite had then (0 to 6), but it is not part
of the suite.

The lane rotator is also tested alone by ``fs_rot``, at 128 lanes with
``SHIFT_W`` = 9 and at 32 lanes with ``SHIFT_W`` = 7, the parameters that
``kb_fs`` and ``kb_fs_inv`` give it in the two builds. Every delay from 0 to
2S, which covers both the forward delay D and the return delay 2S - D, is
held for five consecutive words in two shuffled orders, with random symbols
and idle clocks between words. On the clock after each word, output lane i
must hold the symbol D places before lane i of that word in the stream of
valid words. A word is compared from the third word of its delay on, so
the delay may be taken a clock ahead of the data. The rotator has no reset,
and the first two words of the run are not compared.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``fs_rot``
     - Pass (``make unit T=fs_rot``), 1,551 words at 128 lanes and 399 at
       32 lanes, every delay compared
