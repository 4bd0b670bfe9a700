Demapper
========

``kb_dm`` turns the phase-corrected symbols into max-log LLRs and packs the
payload LLRs for the decoder. Each dimension of a Gray-mapped square
constellation is demapped on its own. The noise power is estimated from the
pilots and corrected for the gain of the equalizer. The parts are scaled back
to the levels of the constellation, and the LLRs are scaled by the inverse of
the noise through a table, so no divider is needed. Training and pilot symbols are dropped and
the payload is packed densely, in symbol order and X before Y, into words of
12S LLRs.

The data path runs on every clock. The noise estimate is the only loop.

Ports
-----

The ports are those of ``u_dm`` in ``kb_rx``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``seq_dm_en``
     - in
     - Enable from the sequencer. The packer starts at the next superframe
       start after it rises, and drops the partial superframe when it falls.
       Its rise also restarts the noise estimate.
   * - ``cfg_format``
     - in
     - Latched on the first valid word after reset and on every valid word
       whose ``cpr_epoch`` differs from the last one latched
   * - ``cpr_valid`` to ``cpr_ref_y``
     - in
     - Words from carrier phase recovery
   * - ``llr_valid``, ``llr_sof``, ``llr_data``
     - out
     - LLR bus as specified in the interface chapter
   * - ``dm_snr``
     - out
     - Noise estimate N relative to the signal power at the demapper input,
       unsigned with 16 fraction bits. Es/N0 is ``65536 / dm_snr``.
   * - ``dm_pilot_bits``
     - out
     - Pilot bits of one word, four per pilot lane (two per polarization),
       or 0 when ``seq_dm_en`` was low as that word arrived. The latency is
       given under Latency.
   * - ``dm_pilot_errs``
     - out
     - Hard-decision errors among those bits

Register fields
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Use
   * - ``MODE.FORMAT``
     - 0 to 2
     - Levels, bits per dimension and packing

LLR arithmetic
--------------

The LLR of a bit is positive for 0 and counts in units of 1/4 nat. For a
received part y (12 bits, 9 fraction bits) the arithmetic is as follows,
where rounding means adding half an LSB and shifting right arithmetically
and saturating means clipping to the range of the result:

#. The part is scaled to level units, in which the levels are the odd
   integers: ``T = round(y * K >> 11)``, 14 bits with 8 fraction bits. The
   level scale is ``K = K0 + round(K0 * N >> 16)`` for the noise estimate N.
   K0 is 1448, 3238 or 6636 for QPSK, 16QAM and 64QAM, which is 1/a with 10
   fraction bits for the level spacing a of 1/sqrt(2), 1/sqrt(10) and
   1/sqrt(42), and the factor 1 + N takes out the gain of the equalizer
   (see the noise estimate below).
#. The region is ``i = (T + 256 L) >> 9``, clipped to 0 to L-1, where L is 2,
   4 or 8 levels per dimension. Region i holds level ``2i - L + 1``.
#. The product ``u = T * G`` is formed with the gain G (below), which is
   ``a^2 / N`` with 8 fraction bits.
#. For bit j of the dimension, ``V = s * u + o * 512 * G`` with the slope s
   and offset o of the table below, and the LLR is ``V`` rounded by 12 bits
   and saturated to 8 bits.
#. An LLR that rounds to 0 is replaced by +1 when V is positive and by -1
   when V is negative. Where V is exactly 0 it becomes +1 for a positive
   slope s and -1 for a negative one.

For region i, let l0 be the nearest level whose bit j is 0 and l1 the
nearest level whose bit j is 1. Then ``s = (l0 - l1) / 2`` and
``o = (l1^2 - l0^2) / 8``, which makes ``4 (s t + 2 o)`` the max-log metric
in units of ``a^2`` for a part t in level units. The table lists (s, o) per
region from the most negative level upwards.

.. list-table::
   :header-rows: 1

   * - Format, bit
     - Regions 0 to L-1
   * - QPSK, bit 0
     - (1, 0) (1, 0)
   * - 16QAM, bit 0
     - (2, 1) (1, 0) (1, 0) (2, -1)
   * - 16QAM, bit 1
     - (-1, -1) (-1, -1) (1, -1) (1, -1)
   * - 64QAM, bit 0
     - (4, 6) (3, 3) (2, 1) (1, 0) (1, 0) (2, -1) (3, -3) (4, -6)
   * - 64QAM, bit 1
     - (-2, -5) (-1, -2) (-1, -2) (-2, -3) (2, -3) (1, -2) (1, -2) (2, -5)
   * - 64QAM, bit 2
     - (-1, -3) (-1, -3) (1, 1) (1, 1) (-1, 1) (-1, 1) (1, -3) (1, -3)

Against a floating-point max-log demapper at the same noise power the result
differs by at most 1.65 LSB in the model of ``dm_pack``, mostly from the gain
table.

Zero LLRs
---------

A zero LLR carries no sign, and the decoder takes it as an erasure. The
packer uses zero LLRs only to pad the last word of a superframe, and step 5
keeps every payload LLR away from zero.

Without step 5, the LLR is zero for V from -2048 to 2047, which is when T
lies within ``N / (32 |s| a^2)`` level units of a decision
boundary of the bit. On a 30 dB 64QAM link this is a third of an LSB of T,
so only a T on the boundary itself gives a zero. The input grid puts parts
there often, because an LSB of y is 0.0127 level units in 64QAM. y = 0 lies
on the boundary of the first bit, and with K equal to K0, y = 158, 316 and
474 and their negatives round to T exactly on the other boundaries. The
sign of such a part is unknown within half an LSB, so its max-log LLR is
zero. The decoder of the testbench counts a zero LLR as a bit
error, and in ``ladder_a_64qam`` and ``ladder_c_64qam`` one and three of the
bit errors were such LLRs. In the unit model of a 64QAM link at 25 and 26 dB
they are 17 % and 26 % of the bits counted as wrong. Step 5 decides them as
the regions do, so a part on a boundary belongs to the region above it, as
it does for the pilot error count, which takes y = 0 as positive. Half of
these bits are then right, and a decoder sees a quarter nat where it would
have seen an erasure. The metrics that round to zero at low SNR, away from
a boundary, keep the sign of V.

Noise estimate and gain
-----------------------

In each group of 16 lanes the first pilot of each polarization is used. Its
squared error ``e = (y_re - p_re)^2 + (y_im - p_im)^2``, with the pilot at
plus or minus 362, is rounded by 2 bits to 16 fraction bits and clipped at
65535. Per word the errors are summed and counted. Two consecutive words are
added and update the 24-bit accumulator A, which holds P with 8 more
fraction bits:

``A = max(0, A + (((sum << 8) - count * A) >> 8))``

with an arithmetic shift. For each pilot this is the average
``P += (e - P) / 256`` of the pilot error power P, which is ``A >> 8``. A
resets to 4,194,304 (P = 0.25). The estimate runs whenever words arrive,
whatever ``seq_dm_en``.

A rise of ``seq_dm_en`` restarts the estimate, so that tracking does not
start with the errors of pilots taken before the phase anchor. The rise
belongs to the word position of the first clock on which the enable is
high, whether a word is valid there or not. The update whose pair holds that
position restarts the estimate when its count is nonzero, and otherwise the
next update with a nonzero count does. The restarting update uses 0 in
place of A on both sides of the update. Each update with a nonzero count
then sets ``c`` to the pilots counted since the restart, held at 256, and
uses the shift ``ceil(log2(c))`` in place of 8:

``A = max(0, B + (((sum << 8) - count * B) >> ceil(log2(c))))``

where B is 0 on the restarting update and A otherwise. Because c is never
below the count of the update, the estimate stays a weighted mean of the
pilots since the restart. A restarting count that is not a power of two
leaves it low by at most a factor of two, which fades as c grows, and after
256 pilots the update is the one above. Out of reset c is 256, so the
estimate runs with the shift of 8 until the first rise. An update with a count of 0
leaves A, c and a pending restart as they are. The words that enter
``kb_dm`` between the rise and the restarting update still take the gain of
the old estimate (Latency).

The squares, the clipped errors and the sum are pipelined, so the sum and
count of a word are complete six clocks after its ``cpr_valid``. The update
takes two clocks and runs every second clock, on the sums of the two clocks
before, which pairs the words by the parity of the clock count since reset.
The pilot counts of a word appear one clock before its sum is complete, and
both keep that distance at either build.
The pilot counts, the error sum and the error count are binary adder trees
(``kb_add_tree``), which spread a fixed number of register stages evenly
over their levels. The pilot counts take three stages and the error sum and
count take two, whatever the number of lanes.

The pilot bit counts are gated by ``seq_dm_en``, which the sequencer raises
only in tracking. Before the phase anchor is applied the symbols sit in an
arbitrary quadrant, so the pre-FEC error ratio that the host reads from
MON_PILOT_ERR and MON_PILOT_CNT would otherwise include the acquisition.

Without the restart the estimate entered tracking at the noise of the
acquisition and decayed with the time constant of 256 pilots, so the LLRs of
the first superframes were scaled low. In ``ladder_a_64qam`` (``make -C dv/tb
corners``) it read 7.8 dB as the enable rose on a 30 dB link, and the one bit
error of the run was a zero LLR. In ``track_observe`` the mean \|LLR\| of the
first two superframes was 69 and 92 against 102.

In tracking the equalizer is adapted by DD LMS, whose solution is the MMSE
filter. For a link with noise N relative to unit symbols it passes the
symbols with the gain ``g = 1 / (1 + N)``, so the pilot error power is
``(1 - g)^2 + g^2 N = N / (1 + N)`` and ``g = 1 - P``. ``dm_snr`` therefore
carries ``N = P / (1 - P)``, formed as ``P (1 + P) (1 + P^2) (1 + P^4)``
in six register stages, each product rounded by 16 bits (adding 32768 and
shifting right):

#. ``S = round(P * (65536 + P))`` and ``P2 = round(P * P)``
#. ``Q = round(S * (65536 + P2))`` and ``P4 = round(P2 * P2)``
#. ``N = min(65535, round(Q * (65536 + P4)))``

Each line takes two stages, one for the product and one for the rounding.
The stages reset to the values for P = 0.25, so ``dm_snr`` leaves reset at
21,845. The series is short of ``P / (1 - P)`` by a factor ``1 - P^8``,
which is below 10^-4 for P under 0.3, a link above 3.7 dB. The level scale of step 1
multiplies the parts by ``1 + N = 1 / g``, and the gain is ``a^2 / N``. For
QPSK the two together give the LLRs that ``a^2 / P`` gave on the parts as
received, which is the exact max-log LLR of a part with gain g. For 16QAM
and 64QAM the regions and offsets now lie at the levels of the scaled
constellation. ``65536 / dm_snr`` is the Es/N0 of the link rather than
``1 + Es/N0``.

The correction assumes the MMSE gain. Under CMA or RDE, which hold the
output power near one, g is ``1 / sqrt(1 + N)``. At 9 dB the estimate then
reads 0.14 dB low and the parts are scaled up by 6.5 % too much.

When ``dm_snr`` was P itself, ``acq_qpsk`` on a 9 dB link read 9.47 dB on
MON_SNR and a mean LLR toward the sent bit 11.3 % below the ``8 / P`` of a
unit symbol (``make -C dv/tb run``). The MMSE gain predicts 0.51 dB and,
for the P that was read, 11.3 %.

The gain follows from N in three clocks. With N at least 1, let p be the
position of its leading one and m the five bits below it. Then

``G = min(65535, round(A2 * R[m] >> (7 + p)))``

with ``R[m] = round(2^21 / (65 + 2m))``, the reciprocal at the middle of the
mantissa bin with 15 fraction bits, and A2 equal to 32768, 6554 or 1560,
which is ``a^2`` with 16 fraction bits. All three gains are formed every
clock and each word takes the one of its own format. The level scales
follow from N in two clocks, because they are used one pipeline stage
before the gain. A word uses the gain and level scale derived from the
``dm_snr`` value of the clock before it entered ``kb_dm``.

Packing
-------

The payload symbols of a word are moved to the front in lane order. Symbol
j then takes LLRs ``4mj`` to ``4mj + 4m - 1``, with m bits per dimension, in
the order of the interface chapter (X I bits, X Q bits, Y I bits, Y Q bits).
The new LLRs follow those held from earlier words, and when 12S or more are
held the first 12S leave as a word. A word of input brings at most 12S new
LLRs and fewer than 12S are held, so at most one word leaves per clock and
the holding register is one word wide.

A payload symbol moves down by the number of pilot and training symbols in
the lanes below it. These counts come from a prefix tree that saturates at
S/16 + 1, and a move of more than S/16 lanes is never made. Pilots at least
16 symbols apart and training in whole words keep every move within that
bound. The new LLRs are placed after the held ones in units of four LLRs,
by a shifter with one level per bit of the fill.

The first word of a superframe (``cpr_sof``) is training and brings no LLRs.
On that word the packer flushes what it holds from the previous superframe
as a word padded with zero LLRs. The first word of each superframe's payload
carries ``llr_sof``, including a flushed word that is also the first. The
packer only runs between superframe starts seen with ``seq_dm_en`` high, so
when the enable rises it waits for the next ``cpr_sof`` and when it falls the
held LLRs are dropped without a flush.

Bound assertions in ``kb_dm_pack_checker`` check that the fill stays below a
word, that a flush and a full word never meet on one clock, that a flush
word brings no payload, that ``llr_sof`` comes only with ``llr_valid`` and
that nothing leaves after the enable has been low for three clocks.

Latency
-------

Latencies are counted in clocks from the ``cpr_valid`` of a word.

.. list-table::
   :header-rows: 1

   * - Output
     - Clocks
   * - Last LLRs of the word on ``llr_data``, when they complete a word
     - 8
   * - Flush word after a ``cpr_sof``
     - 8
   * - ``dm_pilot_bits`` and ``dm_pilot_errs``
     - 5
   * - First change of ``dm_snr``
     - 14 or 15

The path from ``dm_snr`` to the LLRs does not depend on these figures. A
word always uses the gain and level scale derived from the ``dm_snr`` value
of the clock before it entered ``kb_dm``.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``dm_pack``
     - 1,280 input words in QPSK, 16QAM and 64QAM with K of 16, 32, 37, 100 and
       256, format changes on the epoch tag with the new ``cfg_format``
       presented 30 clocks ahead of the word that carries its epoch, idle
       clocks, the enable rising and
       falling inside superframes, and a reset in mid-traffic. Every LLR
       word, the padding and ``llr_sof`` are compared with the NumPy model,
       and ``dm_snr``, ``dm_pilot_bits`` and ``dm_pilot_errs`` on every
       clock, including the pilots that arrive with the enable low. Two
       starts of tracking (64QAM at 30 dB, QPSK at 12 dB) follow two
       superframes of pilots a quarter turn from their reference, with the
       enable rising 16 words before a superframe start. From 24 clocks
       after the rise ``dm_snr`` must lie within 3 dB of the link, no 64QAM
       LLR of the next two superframes may be zero, and the mean \|LLR\|
       of the first of them must lie within 10 % of the second.
     - Pass, 496 words bit-exact, no assertion fired. ``dm_snr`` within
       0.84 dB (64QAM) and 0.72 dB (QPSK) of the link, no zero LLR in
       43,440, mean \|LLR\| 127.5 and 127.5 (64QAM), 116.6 and 113.7
       (QPSK). The design without the restart fails with 26.8 dB, 17 zero
       LLRs and 20.0 against 29.3.
   * - ``dm_llr``
     - On the model of ``dm_pack``, 2,880 input words. 64QAM, 16QAM and QPSK
       at 30 dB with the in-phase part of every fourth payload symbol
       within 3 LSB of a decision boundary, then QPSK at 9 and 8 dB, 16QAM
       at 15 dB and 64QAM at 21 dB with every symbol scaled by the MMSE
       gain ``1 / (1 + N)``. The enable drops for four words at the start
       of each link. Every LLR word and ``dm_snr`` on every clock are
       compared with the model, which must count at least 100 metrics of
       exactly zero and 100 others that round to zero. No payload LLR may
       be zero. Over all but the first superframe of each QPSK link the
       mean ``dm_snr`` must lie within 0.25 dB of the link, and the mean
       LLR toward the sent bit within 5 % of the mean for unit symbols with
       the noise ``dm_snr``, as the decoder of the testbench computes it.
       ``kb_dm_llr_checker`` asserts that a used LLR is never zero.
     - Pass, 1,145 words bit-exact, no assertion fired. 548 metrics of
       exactly zero and 909 others rounded to zero, no zero payload LLR.
       ``dm_snr`` reads 9.20 and 8.00 dB on the 9 and 8 dB links, and the
       mean LLR toward the sent bit is 66.4 against 66.7 and 50.6 against
       50.6. The design with ``dm_snr = P`` and no rule for zeros fails
       with 934 zero payload LLRs, 9.69 and 8.64 dB, and 66.4 against 74.5
       and 50.6 against 58.6, and the checker fires.
   * - ``dm_pack_large``
     - ``kb_dm_pack`` alone at 128 and at 32 lanes against a packer model in
       the testbench. Payload masks range from every lane down to S/16 pilot
       lanes. Sixty random superframes are steered towards fill levels not
       yet reached, and then, for each level still missing, a superframe
       whose payload ends on that level is added. Superframes whose payload is shorter than one
       word or ends exactly on a word, the enable low for one to six clocks
       inside the payload and rising inside a superframe, and a reset in
       mid-traffic during which a start and payload words are offered.
       Every word and ``llr_sof`` are compared, and every word must leave
       the same number of clocks after the input word that completes it.
       Words that are in flight when the enable falls or the reset comes may
       be lost.
     - Pass (``make unit T=dm_pack_large``), 1,033 words at 128 lanes and
       410 at 32 lanes, each 3 clocks after its input word. Every fill level
       is reached, 384, 192 and 128 for QPSK, 16QAM and 64QAM at 128 lanes
       and 96, 48 and 32 at 32 lanes.

The packer test takes the LLRs of lane l from slots 12l to 12l + 4m - 1 of
``in_llr``, in the order of the interface chapter, and drives the other
slots of the lane with zero, as ``kb_dm_llr`` delivers them.

The packer relies on the frame for the sparsest payload word. A copy of the
test with up to S/16 + 1 pilot lanes in a payload word fails at both lane
counts, because ``kb_dm_pack`` leaves out payload LLRs of such a word
(payload on lanes 0 and 7 of a 32-lane word gives the LLRs of lane 0 only).
A pilot spacing of at least 16 keeps every payload word within S/16 pilot
lanes, and training words have no payload lane.
