Equalizer adaptation unit
=========================

``kb_ea`` adapts the frequency-domain coefficients W(k) that the MIMO
equalizer ``kb_eq`` applies to the dispersion-compensated spectrum. For every
block it computes an error for each equalizer output symbol, transforms the
error block of each polarization, correlates the error spectrum with the
equalizer input spectrum of the same block and adds the result to W. The
unit runs at one block per clock and never stalls.

Every CONS_PERIOD blocks a constraint pass takes W and V to the time
domain, cuts them to the programmed span and, before frame lock, centres the
taps. The same pass measures the tap centroid and the DGD, and a check of
det W re-seeds the Y row when both outputs have converged to the same
polarization.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kb_ea``
     - Mode register, block numbering, error source selection, saturation summary
   * - ``kb_ea_err``
     - CMA and RDE error of one symbol, instantiated 2S times
   * - ``kb_ea_dd``
     - Decision-directed error, with the equalizer outputs held until their decisions return
   * - ``kb_ea_etx``
     - Error blocks, the two N/2-point forward transforms and the queue of block numbers inside them
   * - ``kb_ea_xdly``
     - Input-spectrum delay, narrowed to 8 bits and held in ``kb_ram_1r1w``
   * - ``kb_ea_grad``
     - Gradient, 4N complex products on ``kb_cmul``
   * - ``kb_ea_coef``
     - W and V register files, update, seeding, Y-row re-seed, constraint
       differences, generation count
   * - ``kb_ea_cons``
     - Constraint pass on one time-shared ``kb_fft``, span cut and centring
       shift
   * - ``kb_ea_center``
     - Tap energy and centroid, centring decision, ``ea_center_fault``
   * - ``kb_ea_pmd``
     - DGD estimate from the row and cross moments of W aligned by
       ``fs_skew``, by serial division and square root
   * - ``kb_ea_sing``
     - det W against the norm over eight bins
   * - ``kb_ea_pow``
     - Smoothed error power and ``ea_conv``
   * - ``kb_ea_pow_sq``
     - Rounding and squares of the error of one symbol, instantiated 2S times
   * - ``kb_ea_pow_tree``
     - \|e\|^2 of every symbol and the sum over the block

Ports
-----

Widths use S for ``SYMS_PER_CLK`` and N = 4S.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Core clock and active-low asynchronous reset
   * - ``cfg_format``
     - in
     - 2
     - Modulation format, selects the CMA radius and the RDE rings
   * - ``cfg_eq_taps``
     - in
     - 6
     - Equalizer span in T/2 taps, values below 8 act as 8 and above 32 as 32
   * - ``cfg_mu``, ``cfg_mu_dd``, ``cfg_nu``
     - in
     - 5
     - Step size 2^-cfg_mu in CMA, RDE and hold, 2^-cfg_mu_dd in DD after
       the entry step, and rate gain 2^-cfg_nu in every mode (0 turns the
       rate term off)
   * - ``cfg_cma_conv``
     - in
     - 16
     - Convergence threshold on the smoothed error power, in units of 2^-16
   * - ``cfg_fft_err``
     - in
     - 9
     - Scale bits of the error transforms, the low log2(N/2) bits are used
   * - ``cfg_fft_cons``
     - in
     - 9
     - Scale bits of the time-to-frequency transform of the constraint pass,
       the low log2(N) bits are used
   * - ``cfg_cons_period``
     - in
     - 8
     - Blocks between constraint passes, 0 stops the passes
   * - ``cfg_sing_thresh``
     - in
     - 8
     - Singularity threshold, \|det W\| relative to half the squared norm in
       units of 1/256
   * - ``cfg_center_win``
     - in
     - 6
     - Half-width of the allowed centroid window in T/2 taps
   * - ``fs_lock``
     - in
     - 1
     - Frame lock, centring shifts are made only while it is low
   * - ``fs_skew``
     - in
     - log2(S) + 2
     - Delay of the X row less that of the Y row in symbols, signed, 0 while
       ``fs_lock`` is low
   * - ``seq_ea_mode``
     - in
     - 2
     - ``EA_MODE_HOLD``, ``EA_MODE_CMA``, ``EA_MODE_RDE`` or ``EA_MODE_DD``
   * - ``seq_ea_seed``
     - in
     - 1
     - One-clock request to seed W and V
   * - ``cd_valid``, ``cd_x``, ``cd_y``
     - in
     - 1, N x 32
     - Equalizer input spectrum, the same words that ``kb_eq`` receives
   * - ``eq_valid``, ``eq_x``, ``eq_y``
     - in
     - 1, S x 24
     - Equalizer output symbols
   * - ``fs_dd_valid``, ``fs_dd_x``, ``fs_dd_y``
     - in
     - 1, S x 24
     - Decisions in equalizer output order with the carrier phase put back
   * - ``ea_w``
     - out
     - 4N x 32
     - Coefficients in the common set and bin order, 13 fraction bits, straight from flops
   * - ``ea_conv``
     - out
     - 1
     - Error power settled below the ceiling ``cfg_cma_conv`` plus the floor (see Convergence flag)
   * - ``ea_singular``
     - out
     - 1
     - One-clock pulse per Y-row re-seed
   * - ``ea_center_fault``
     - out
     - 1
     - One-clock pulse per pass whose centroid lies outside the window while
       ``fs_lock`` is high
   * - ``ea_dgd``
     - out
     - 16
     - DGD estimate in units of T/256, unsigned
   * - ``ea_sat``
     - out
     - 1
     - One-clock pulse when any width reduction in the unit saturated

Register fields
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Reset
     - Use
   * - ``MODE.FORMAT``
     - 0 to 2
     - 0
     - CMA radius and RDE rings
   * - ``EQ.MU``
     - 7 to 24
     - 7
     - Step size 2^-MU
   * - ``EQ.MU_DD``
     - 7 to 24
     - 8
     - Step size 2^-MU_DD in DD mode after the entry step (DD entry step)
   * - ``EQ.NU``
     - 0, or MU + 6 to 24
     - 15 (small build), 16 (large build)
     - Rate gain 2^-NU, 0 for plain LMS
   * - ``EQ.TAPS``
     - 8 to 32
     - 16
     - Equalizer span in T/2 taps
   * - ``EQ_CONS.CONS_PERIOD``
     - 1 to 255
     - 16
     - Blocks between constraint passes
   * - ``EQ_CONS.CMA_CONV``
     - 0 to 65535
     - 32768
     - Ceiling of the smoothed error power for ``ea_conv``, above the CMA
       floor of the format, 32768 is a mean \|e\|^2 of 0.5
   * - ``EQ_ADAPT.SING_THRESH``
     - 1 to 255
     - 32
     - A pass re-seeds the Y row when the rms of \|det W\| is below
       SING_THRESH/256 of the rms of half the squared norm
   * - ``EQ_ADAPT.CENTER_WIN``
     - 1 to 16
     - 4
     - A centroid more than CENTER_WIN T/2 taps from tap 0 raises
       ``ea_center_fault`` while frame-locked
   * - ``FFT_SCALE1.ERR``
     - any
     - 0x055
     - Error transform scaling, three halvings at N/2 = 64 and four at 256
   * - ``FFT_SCALE1.CONS``
     - any
     - 0x0AA
     - Halvings of the time-to-frequency constraint transform, three at
       N = 128 and four at 512

The lower limit of ``EQ.MU`` and the rule for ``EQ.NU`` follow from the loop
analysis below. The rule holds for CMA and RDE. In DD mode the loop is
longer, and with DD tracking a second register rule asks for MU_DD of at
least 8 and NU of at least MU_DD + 7 at the small build and MU_DD + 8 at
the large build (Loop analysis). The unit itself accepts any value. A value
of ``cfg_mu`` or ``cfg_mu_dd`` below 6 acts as 6.

Error computation
-----------------

Every equalizer output word gives one error per symbol and polarization.
The error is formed with the sign of the descent direction, which is the
negative of the usual y (\|y\|^2 - R) and y - d, so the update adds the
gradient and the loop descends. For CMA and RDE the error is

   e = y (R - \|y\|^2)

and for DD it is e = d - y, where d is the decision. R is the CMA radius of
the format in CMA mode and in hold, and the squared radius of the nearest
ring in RDE mode.

The blind error takes four clocks and is exact integer arithmetic on the
12-bit symbol with 9 fraction bits.

#. Both components are squared exactly (18 fraction bits).
#. A coarse level L = floor(re^2 / 2^12) + floor(im^2 / 2^12), with 6
   fraction bits, selects the ring. The difference
   m = floor((R + 2^7 - re^2 - im^2) / 2^8) is kept in 16 bits with 10
   fraction bits. It cannot wrap because \|y\|^2 is below 32.
#. ``kb_cmul`` forms y m, rounds half up by 8 bits and saturates to 16 bits,
   which leaves the error with 11 fraction bits.

The radii are held in units of 2^-18. A ring is chosen when L is at least
its threshold, checked from the outermost ring inward. QPSK uses the CMA
radius in both modes.

.. list-table::
   :header-rows: 1

   * - Format
     - CMA R (2^-18)
     - RDE rings, R (2^-18) at L threshold
   * - QPSK
     - 262144
     - 262144
   * - 16QAM
     - 346030
     - 471859 at 90, 262144 at 38, 52429 below
   * - 64QAM
     - 362008
     - 611669 at 131, 461873 at 101, 362008 at 82, 312076 at 64, 212212 at 46,
       162280 at 34, 112347 at 21, 62415 at 9, 12483 below

The DD error is (d - y) shifted left by 2, which is exact in 16 bits with 11
fraction bits. A ``fs_dd_valid`` word carries the decisions of the equalizer
word that left the equalizer a fixed number of clocks earlier (the decision
return). The return is 39 clocks at the small build and 40 clocks at the
large build, the latter from the stage counts. The unit writes the equalizer
word and its block number into a 128-word RAM on every clock. The RAM is
read on every clock at the entry written one clock less than the return
before, so the equalizer word is at the read port on the clock its decision
arrives. The difference is formed there without a register and goes to the
error transform on the clock of ``fs_dd_valid``. The error is tagged with
the stored block number, so the gradient meets the input spectrum of the
same block. The return must be constant in clocks, and gaps in ``eq_valid``
do not disturb the pairing. Equalizer words whose decisions never arrive,
such as those before frame lock, are not used.

Because the DD error has no register of its own, the path from the
``fs_dd_x`` flops through the RAM read port, the 13-bit subtraction, the
source multiplexer and the first butterfly of the error transform is one
clock. The convergence filter takes the error through a register of its
own, so it adds nothing to that path.

The mode register samples ``seq_ea_mode`` once per clock, and the source
multiplexer in front of the error transform follows that register, so it
changes source on the clock after ``seq_ea_mode`` changes. When the source
changes between the blind path and DD, the blocks of the old source that
have not reached the multiplexer are dropped, and so are decisions that
arrive while the register still holds a blind mode. A block that passed the
multiplexer before the change completes, and its gradient updates W and V
13 clocks after it passed, with the step of its update clock (Coefficient
update). Blind blocks therefore still update W and V for 13 clocks after DD
starts.

Error transform and gradient
----------------------------

Each polarization's S errors are placed in the middle of an N/2-point block,
[S/2 zeros, S errors, S/2 zeros], and transformed forward by ``kb_fft`` with
the scale bits of ``cfg_fft_err``. The N-bin error spectrum E(k) is the
N/2-point result repeated twice.

The gradient for set (a, b) and bin k is

   G_ab(k) = E_a(k mod N/2) conj(X_b(k))

where X_b is the equalizer input spectrum of the same block. Each of the 4N
products is a ``kb_cmul`` of the 16-bit error bin and the 9-bit conjugated
delayed bin, without shift, saturated to 24 bits. G therefore has 15
fraction bits.

Every block carries its number (six bits, counted on ``cd_valid`` and on
``eq_valid``) through the error path. A 32-entry queue holds the numbers of
the blocks inside the error transforms, and the head of the queue addresses
the input-spectrum RAM one clock before the block leaves the transform. The
gradient therefore always meets the spectrum of its own block, whatever the
transform latency and whichever error source is active.

Input-spectrum delay
--------------------

Each input bin is narrowed from 16 bits with 10 fraction bits to 8 bits
with 4 fraction bits (round half up, saturate) and written to a 128-word
``kb_ram_1r1w`` on every ``cd_valid``. At unit input power the in-band bins
have an rms magnitude of about 1.9, so 8 bits leave about 35 dB of signal to
quantization noise and clip only beyond four times the rms. The
stored spectrum only scales the gradient, whose noise is averaged over
about 2^MU blocks, so this loss is far below the error-driven gradient
noise. The CMA test converges to the same cost as the floating-point
model with this width.

Coefficient update
------------------

W holds one 24-bit word (WST_W) per real or imaginary part of every set
and bin, with 21 fraction bits. V holds one 28-bit word per part, with
V_FRAC = 4 more fraction bits (25). On every gradient block, unless the
mode is hold or a seed hold is running,

   W <- sat(W + round(G 2^-MU) + round(V))

   V <- sat(V + round(G 2^-NU))

where both use the old V and round(V) is V rounded to the LSB of W. Each
real or imaginary part is computed in integers of its own stored LSB
(2^-21 for W, 2^-25 for V) as follows, and nothing else rounds or
saturates on the way.

#. G is the 24-bit gradient part with 15 fraction bits (Error transform and
   gradient). The shifts are ``m = MU - 6`` and ``r = NU - 6``, for the MU
   of the mode (MU, MU_DD or the entry step) and NU.
#. The steps are rounded half up, ``g_mu = floor((G + 2^(m-1)) / 2^m)``
   and ``g_nu = floor((16 G + 2^(r-1)) / 2^r)``, with an arithmetic shift
   and the rounding bit (the bit below the shift) entering the adder as a
   carry. A tie therefore rounds towards plus infinity for either sign. The
   steps are not saturated, because they fit in 24 and 28 bits.
#. The new W is ``W + g_mu + floor((V + 8) / 16)``, summed in 27 bits and
   saturated once to 24 bits, to [-2^23, 2^23 - 1]. The rounding bit of V
   (its bit 3) enters the adder as a second carry. The new V is
   ``V + g_nu``, summed in 31 bits and saturated once to 28 bits, to
   [-2^27, 2^27 - 1]. A constraint difference that lands on the same clock
   (Span constraint) is added into the same sum before that one saturation.

V carries fraction bits below W because the rate term moves V by only a
few W LSB per block at the reset NU (15 at the small build). With V at the
LSB of W, the closed-loop model in fixed point has a BER 35 % above double
precision on ``awgn_64qam``. With V_FRAC = 4 it is within 2 % (about
0.03 dB), and V_FRAC = 8 gives no further gain. The
constraint pass must read V at the LSB of W as well (Span constraint). A
read two bits coarser leaves a rate outside the span under the dead zone of
the pass and a BER 6 % above double precision.

.. list-table:: BER of the closed-loop model on ``awgn_64qam``, seeds 1 to 8
   :header-rows: 1

   * - Model
     - 20.55 dB
     - 20.95 dB
   * - Double precision
     - 1.263e-2
     - 9.83e-3
   * - Fixed point, V at the LSB of W
     - 1.705e-2
     - 1.392e-2
   * - Fixed point, V_FRAC = 4
     - 1.264e-2
     - 1.001e-2
   * - Fixed point, V_FRAC = 8
     - 1.258e-2
     - 1.004e-2
   * - Fixed point, V_FRAC = 4, V read two bits coarser
     - 1.344e-2
     - 1.076e-2

The rows are ``make -C dv/model run CASES=awgn_64qam SEEDS=1-8 ARGS="--skip
16 --frames 16 --sweep 20.55,20.95"``, with ``--double`` for the first. The
row at the LSB of W is the model before V_FRAC was added, and the last two
rows change the model's V_FRAC or its read of V and nothing else. At one
point each, fixed point and double precision also agree on ``awgn_16qam``
(1.110e-2 and 1.105e-2 at 14.25 dB) and ``awgn_qpsk`` (1.092e-2 and
1.087e-2 at 7.6 dB).

The shifts and the rate-term flag are registered from the fields, so an
update uses the fields of the clock before it. The rate term is on while
that ``cfg_nu`` is not 0. While it is off, V is cleared on every clock and
the W update adds 0 in its place. This includes the first clock after NU
changes to 0, on which V still holds its last value.

W is stored half an ``ea_w`` LSB (2^-14) above its value, so ``ea_w`` is
simply the top 16 bits of each word and is already rounded half up and
saturated. ``ea_w`` therefore comes straight from the W flops and the
update takes effect at the butterfly on the clock after the gradient.

Seeding
-------

Out of reset and on every ``seq_ea_seed``, the direct sets of W are set to a
delay of half a sample, W_xx(k) = W_yy(k) = exp(-j pi k / N) with k signed
(bins N/2 and above negative) and rounded half up to the 13 fraction bits of
``ea_w``, for \|k\| up to 9N/32. The other bins of the direct sets, the
cross sets and V are set to 0.

The limit of 9N/32 bins is 0.5625/T, just above the band edge of a
roll-off of 0.1. Above it the narrowed input spectrum is 0 at high SNR
(Input-spectrum delay), so the gradient is 0 and W keeps its seed. A seed
of 1 there passed the channel noise of that band to the output, which cost
1.7 dB at span 32 and 1.8 dB at span 16 in the floating-point model of
``ea_noise`` (Coefficient noise). A signal with a larger roll-off has a
nonzero gradient above the limit, so those bins adapt from 0.

The seed is not the centre-tap identity because the timing loop can settle
with the symbol centres on either sample phase. On the odd phase the
identity takes every output midway between two symbols, which is a saddle
point of the CMA cost, and at MU = 10 the loop stays there for
thousands of blocks. The half-sample seed lies a quarter symbol from the
centres of either phase, so the loop moves to the nearer one.

A seed also advances a 4-bit generation count, which reset clears, and
blocks updates for the following 63 clocks. That hold is longer than the
loop delay at both builds, so no gradient computed with the old W reaches
the fresh seed. A seed restarts the convergence filter, and ``ea_conv`` is
low on the clock after it.

Span constraint
---------------

A pass starts when CONS_PERIOD blocks (counted on ``cd_valid``) have
arrived since the previous pass started, no pass is running and the mode is
not hold. A pass lasts 2L + 12 clocks, where L is the latency of an N-point
``kb_fft`` (13 clocks at S = 32, 17 at S = 128). A period shorter than the
pass therefore gives back-to-back passes. The span, the scale field and the
generation count are sampled when the pass starts, so a span written while
traffic runs takes effect at the next pass.

One N-point ``kb_fft`` inside ``kb_ea`` serves the whole pass.

#. On eight consecutive clocks the four W sets and then the four V sets are
   read and taken to the time domain. The inverse is the forward engine with
   the real and imaginary parts swapped at both ports, and every stage
   halves, so the taps have the 13 fraction bits of ``ea_w``. W is read as
   its top 16 bits. V is read at the LSB of W (bits 19 to 4, saturated).
#. Tap n, taken from -N/2 to N/2 - 1, is kept when it lies in
   [-floor(L/2), L - 1 - floor(L/2)] for the span L. The difference d(n)
   between the kept (and shifted, see below) tap and the original tap goes
   back through the same engine with the halvings of FFT_SCALE1.CONS. A
   real or imaginary part of d(n) of at most 7 LSB (2^-13 each) is set to
   0 first.
#. The resulting spectrum is shifted left by 8 + h bits for W and
   V_FRAC + h bits for V, where h is the number of halvings, and added to
   the live set on one clock per set.

The transforms round, so a tap that is 0 in W leaves the inverse as a few
LSB of rounding, and the forward transform of a difference adds its own.
Without the dead zone every pass adds this rounding to W. Outside the signal
band the gradient is 0 at high SNR, so nothing removes it there, and inside
the band the loop holds it at a level that grows as the step size falls
(Coefficient noise). With the dead zone a pass on a W that already fits the
span changes nothing, and a tap outside the span is left at up to 7 LSB.

Because only a difference is added, updates that reach W between the read
of a set and its difference are kept. Every difference carries the
generation count of its pass. A seed or a Y-row re-seed advances the count,
and a difference whose count no longer matches is dropped. Differences are
also dropped in hold and during the hold after a seed.

With the reset scaling, a pass leaves every tap outside the span below
2^-10 and changes no tap inside it by more than 2^-10. The V taps are held
to 11 LSB of W (11 2^-21), which is the dead zone of 7 LSB in each part of
a complex tap and one LSB of rounding. A part of V above 2^-6 (2^15 LSB of
W) saturates the read.

Tap centring
------------

``kb_ea_center`` takes the 32 taps from -16 to 15 of the four W sets as
they leave the inverse transform. With the tap energy e(n) = \|w(n)\|^2 of each
set truncated to 2^-17, summed over the four sets and masked to the span,
it forms E = sum e(n) and M1 = sum n e(n). The centroid is M1/E.

While ``fs_lock`` is low, a centroid above 0.5 taps makes the next pass
move every tap of W and V one symbol (two taps) earlier, and a centroid
below -1.5 taps moves them one symbol later. The dead band is centred on
-0.5, the middle of an even span, so a shift never overshoots into the
opposite decision. A pass that shifts does not measure for the next one,
so shifts come at most every second pass. A seed or re-seed during a pass
cancels its decision.

While ``fs_lock`` is high no shift is made. This includes a shift that was
decided before the lock rose, which ``kb_ea_center`` drops when ``fs_lock``
is high on the clock its pass starts. Applied after the lock, it moved both outputs by
one symbol under the frame synchronizer, which lost the lock, and the
frequency loop then left its range (``stab_dd_rate``). A pass whose
centroid is more than CENTER_WIN taps from 0 (\|M1\| > CENTER_WIN E)
pulses ``ea_center_fault``.

DGD monitor
-----------

``kb_ea_pmd`` estimates the DGD from the four W sets of a constraint pass
and the skew of the frame synchronizer (``fs_skew``). For a channel with
DGD tau, each row of W holds the link's pulse response at the two
principal-state delays, which lie 2 tau taps apart (tau in symbols). The X
row (sets xx and xy) holds the two states in shares c and 1 - c, and the Y
row (sets yx and yy) in shares 1 - c and c. CMA also leaves the rows free
to differ by k whole symbols, which the frame synchronizer measures as
``fs_skew``.

Adaptation leaves the taps free where the signal has no energy and where
the two copies of the spectrum overlap after the symbol-rate decimation, so
a set can hold a large share of its energy beyond 0.45 R_s that carries no
DGD. Each set is therefore first limited to the signal band. With the taps
u(n) at positions n from -16 to 15, masked to the span and read as 0
outside the 32 positions, the filtered set is

   ``w(n) = sum over i from -2 to 2 of h_i u(n - i)``, with
   ``h = (1, 4, 6, 4, 1) / 16``

at the same 32 positions. Its gain against the gain at 0 is 0.82 at
0.2 R_s, 0.33 at 0.45 R_s, 0.18 at 0.55 R_s, 0.02 at 0.75 R_s and 0 at
R_s. It is common to every
set, so it drops out of the rule below like the pulse response. The unit
then forms the energy and first moment of each row and the cross moment of
the X row with the Y row moved by k symbols, where a filtered tap outside
the 32 positions counts as 0:

.. code-block:: text

   E_x = sum |w_xx(n)|^2 + |w_xy(n)|^2        M_x = sum n (|w_xx(n)|^2 + |w_xy(n)|^2)
   E_y = sum |w_yx(n)|^2 + |w_yy(n)|^2        M_y = sum n (|w_yx(n)|^2 + |w_yy(n)|^2)
   C   = sum n (w_xx(n) conj(w_yx(n - 2k)) + w_xy(n) conj(w_yy(n - 2k)))

   tau^2 = ((M_x / E_x - M_y / E_y - 2k) / 2)^2 + |C|^2 / (E_x E_y)

The bracket of the first term equals tau (1 - 2c) and the second term
equals 4 tau^2 c (1 - c), so their sum is tau^2 for any SOP. The pulse response, and any other response
common to the two rows, drops out of both terms, so the estimate does not
depend on the roll-off, the span or the timing phase, and it reads 0 at
zero DGD. The rule needs no constant for the matched filter. The span cut
alone still removes some of the tails and makes the estimate read low.

``MON_DGD`` is 256 tau, in T/256. The estimator works in these steps:

#. While it is idle, the four W sets of a pass are taken from the tap
   stream of ``kb_ea_cons`` into flops, 32 taps of 16 bits per part.
#. On ``moments_valid`` from ``kb_ea_center`` (a pass that does not shift
   and is not stale), the skew is sampled and the taps are read over 72
   clocks, one tap of one input column a clock, from two positions before
   the first tap to two past the last, into a delay line of five taps of
   each column per read port. The filter is formed from the delay line in
   two registered steps. The filtered tap is the sum of the five taps with
   the integer weights shifted down by 4 bits (rounded towards minus
   infinity), which keeps the 16 bits of a tap, and the sums run on the
   filtered taps. A tap that the skew moves outside the 32 positions counts
   as 0, before and after the filter.
#. Six restoring divisions give M_x/E_x, M_y/E_y and the two parts of C
   divided by E_x and by E_y, 24 clocks each with 16 fraction bits.
#. The three products are formed with 12 fraction bits, added and clamped
   at 0, and the square root is taken bit by bit to 8 fraction bits.

``dgd`` takes its new value 249 clocks after ``moments_valid``, and passes
that arrive meanwhile are not used. An estimator with either row energy at 0 keeps its last value.
While ``fs_lock`` is low the skew is 0, so the estimate is only right once
the frame is locked, or where the rows happen to have converged on the
same symbol. ``moments_valid`` is high 6 clocks plus the LATENCY of the
transform after the clock in which the last W set of the pass is read (19
clocks at the small build and 23 at the large build), and the skew is
sampled in that clock. A frame lock taken between the read and
``moments_valid`` therefore applies to the taps of the pass.

Results
~~~~~~~

The unit test ``ea_dgd`` drives ``kb_ea_pmd`` with tap sets from a NumPy
model: RRC pulses of roll-off 0.1 through a random SOP, the DGD, a skew of
up to 4 symbols and a random fractional delay, one case with noise on the
taps. Every estimate must lie within 2 T/256 of the rule in floating point
and within T/8 (32) of the DGD. The test also sends a pass that does not
count and a pass while the estimator is busy, and checks that neither
changes ``dgd``, and that every new value of ``dgd`` appears exactly 249
clocks after ``moments_valid``. A sweep of 0, T/4, T/2, 1 T, 2 T and a quarter of the span
on spans 8, 16 and 32 (skews 0, 1 and -2) adds to every set random content
from 0.45 R_s to R_s inside the span. It holds 29 % of the set's energy at
span 32, as seen at the top level, and the same energy per tap at the
shorter spans. The test passes, with every estimate within 1 T/256 of the
rule and the largest error against the DGD 23 T/256 (span 32, T/4, free
content). Without the band filter the same sweep reads up to 428 T/256 off
(span 32, 4 T).

At the top level the cases at a quarter of the span are ``span_8``,
``span_16`` and ``span_32`` (30 dB, random SOP, 5,000 ps/nm), and the
16-tap points of ``mon_dgd`` run at 15 dB, 2,000 ps/nm and 0.5 GHz
(``make -C dv/tb corners``, seed 1). The other points are the span cases
with ``dgd_symbols`` changed in copies of their case files
(``make -C dv/tb run-list CASES=<copies>``). The span cases ran with the
unit comparison, which paired every change of ``ea_dgd`` with the pass 249
clocks earlier and found it within 1.27 T/256 of the rule in floating
point on the taps of that pass. ``mon_dgd`` runs without it.

.. list-table::
   :header-rows: 1

   * - Case
     - Span (taps)
     - Channel DGD (T)
     - \|Skew\| (symbols)
     - ``MON_DGD`` (T)
   * - ``mon_dgd``
     - 16
     - 0
     - not logged
     - 0.004
   * - ``mon_dgd``
     - 16
     - 1
     - not logged
     - 1.000
   * - ``mon_dgd``
     - 16
     - 2
     - not logged
     - 1.969
   * - ``span_8``
     - 8
     - 0
     - 0
     - 0.000
   * - ``span_8``
     - 8
     - 0.25
     - 0
     - 0.242
   * - ``span_8``
     - 8
     - 0.5
     - 0
     - 0.488
   * - ``span_8``
     - 8
     - 1
     - 1
     - 0.996
   * - ``span_16``
     - 16
     - 0
     - 0
     - 0.000
   * - ``span_16``
     - 16
     - 0.25
     - 0
     - 0.234
   * - ``span_16``
     - 16
     - 0.5
     - 0
     - 0.473
   * - ``span_16``
     - 16
     - 1
     - 1
     - 0.996
   * - ``span_16``
     - 16
     - 2
     - 2
     - 1.988
   * - ``span_32``
     - 32
     - 0
     - 0
     - 0.000
   * - ``span_32``
     - 32
     - 0.25
     - 0
     - 0.207
   * - ``span_32``
     - 32
     - 0.5
     - 0
     - 0.422
   * - ``span_32``
     - 32
     - 1
     - 1
     - 0.992
   * - ``span_32``
     - 32
     - 2
     - 2
     - 1.988
   * - ``span_32``
     - 32
     - 4
     - 4
     - 3.977

Every point is within T/8, the largest error being 0.078 T (span 32,
T/2). A DGD of 2 T on span 8 lies beyond a quarter of the span and was not
run. Before the band filter a quarter of span 32 read 3.816 T and an
eighth of span 8 read 0.344 T.

Singular solution
-----------------

At the start of every pass ``kb_ea_sing`` reads W at the eight bins
(j - 4) N/32, j = 0 to 7, one bin a clock. It sums \|det W\|^2 and
(\|W\|_F^2 / 2)^2 over the bins and declares W singular when

   65536 sum \|det W\|^2 < SING_THRESH^2 sum (\|W\|_F^2 / 2)^2

For a unitary W both sides of the ratio are equal, and when both outputs
have converged to the same polarization det W is 0. The decision is made
before the pass ends.

A singular W is re-seeded unless a seed arrives on the same clock or the
mode is hold. The Y row is rebuilt in every bin from the X row as
W_yx = -conj(W_xy) and W_yy = conj(W_xx), the Y row of V is cleared, the
generation count advances and updates are held for 63 clocks, as after a
seed. ``ea_singular`` pulses once per re-seed.

Convergence flag
----------------

The error that enters the error transform (CMA in hold and CMA mode, RDE or
DD otherwise) is rounded to 12 bits with 8 fraction bits and squared. The
mean p of \|e\|^2 over the 2S symbols of a block, in units of 2^-16, feeds
two measures:

- the level P, smoothed by P <- P + (p - P) 2^-6,
- the window sum W, the sum of p over 512 consecutive blocks.

Each symbol is rounded and squared in its own ``kb_ea_pow_sq``. The
magnitude of each component is squared by adding every cross product of two
bits once at twice its weight, which needs half the partial products of a
multiplier. ``kb_ea_pow_tree`` adds the two squares of each symbol and then
sums the 2S symbols in a binary tree with a register after every level, so
p is ready ``LOG2_S`` + 3 clocks after the error. Because the squares are
separate instances, the flow can map them one at a time
(``SYNTH_HIERARCHICAL`` = 1).

A seed, or the end of a core reset, sets P to 1.0 and starts a new series of
windows. The floor F of the format is the mean CMA error power of the
noiseless constellation, 0 for QPSK, 14261 (0.2176) for 16QAM and 20890
(0.3188) for 64QAM, in units of 2^-16, while the blind error is CMA (CMA
mode and hold). In RDE and DD mode F is 0.

The first window after a seed sets the lowest sum L. Each later window has
settled unless it falls below L by more than the bound

  max((L - 512 F) / 16, L / 32),

with each quotient rounded down and a negative L - 512 F taken as 0, and L
then follows the new window if it is lower. A window whose sum is less than
512 x 512 above 512 F (a mean within 2^-7 of the floor) has settled whatever
its fall, because on a noiseless link the cost falls by a constant ratio
down to the rounding floor. ``ea_conv`` rises when three
windows in a row have settled and P is below the ceiling
``cfg_cma_conv`` + F, 5 clocks after the last block of the third window is
added. From then until the next seed ``ea_conv`` is high while P is below
the ceiling, so the change of error at the DD switch does not clear it.
After a seed ``ea_conv`` stays low for at least 2,048 blocks, one window to
set L and three to settle.

The rule detects the end of the fall of the cost rather than a level,
because the level of a converged equalizer depends on the SNR, and it
ignores a rise, because under a turning SOP the cost swings by 20% or more
without converging further. The first term of the bound follows the part of
the cost above the floor, which in 16QAM and 64QAM is small beside the
floor. The second term keeps the noise of the whole sum, which near the
floor is larger than that part, from holding the step open. The ceiling
only rejects a solution that has settled without separating the
polarizations. Its reset value of 0.5 is the mean CMA error power of a
noiseless QPSK pair mixed at 45 degrees.

The constants were set from the smoothed level of the top-level runs below,
each with the impairments of the acquisition target (5000 ps/nm, random SOP,
DGD of 2 T, 2 GHz offset and 20 ppm) and the CMA step held for 10,240 clocks
by CMA_CONV = 0 (``make -C dv/tb run-list`` on the ``cma_*`` cases with
``EXTRA=+pow_trace``). The QPSK and 64QAM runs at 30 dB were repeated on
the final design with the same result. In QPSK at 9 dB W moves by 3 to 4% from window to
window once settled, below the bound of one sixteenth, and on the SOP and
DGD rungs CMA keeps making new lows by more than one sixteenth per window
until it has nearly converged. Applied to the recorded 30 dB QPSK trace, a
256-block window with a bound of one eighth would have ended the step
while P was still about 20 times its final value. The bound of one
sixteenth rather than one eighth lets CMA converge further at 12 and 14 dB,
where the DD switch needs it.

.. list-table::
   :header-rows: 1

   * - Format
     - Es/N0 (dB)
     - Settled after (clocks from the seed)
     - P when settled
     - Lowest W / 512 in the step
   * - QPSK
     - 9
     - 7,171
     - 0.1690
     - 0.1651
   * - QPSK
     - 12
     - 7,171
     - 0.1334
     - 0.1236
   * - QPSK
     - 14
     - 7,171
     - 0.1026
     - 0.0952
   * - QPSK
     - 30
     - 9,219
     - 0.0065
     - 0.0064
   * - 16QAM
     - 9
     - 6,147
     - 0.4845
     - 0.4127
   * - 16QAM
     - 12
     - 7,683
     - 0.3793
     - 0.3526
   * - 16QAM
     - 14
     - 7,171
     - 0.3362
     - 0.3183
   * - 16QAM
     - 30
     - 8,195
     - 0.2311
     - 0.2260
   * - 64QAM
     - 9
     - 3,587
     - 0.6096
     - 0.4936
   * - 64QAM
     - 12
     - 7,171
     - 0.4810
     - 0.4388
   * - 64QAM
     - 14
     - 7,171
     - 0.4426
     - 0.4090
   * - 64QAM
     - 30
     - 7,683
     - 0.3206
     - 0.3331

The 64QAM run at 30 dB left the step soon after it settled, when P fell
below the floor, which CMA_CONV = 0 leaves as the ceiling. The 64QAM run at 9 dB settles
after 3,587 clocks at a P well above its lowest window, because at that SNR
the noise of the whole sum sets the bound. That format needs 19.7 dB for a
BER of 1e-2, so the case is outside its range of use.

The table gives the top-level QPSK runs at MU = MU_DD = 10 and SYN_KI = 3,
the reset gains before the closed-loop model set MU to 7 and SYN_KI to 2,
on the small build (``make -C dv/tb run-list`` with the cases named). The CMA step is
counted from entry into the CMA state to entry into the frame state, and
the BER is that of the superframes decoded after the first entry into
tracking, against the bound of the test. These runs were made before the
DD entry step was added, and the runs with it are given under DD entry
step.

.. list-table::
   :header-rows: 1

   * - Test (case)
     - Es/N0 (dB)
     - CMA step (clocks)
     - Symbols to tracking
     - BER (bound)
     - Result
   * - ``reset_core`` (traffic)
     - 14
     - 8,712, then 6,568 after the core reset
     - 420,320, then 321,664
     - 0 (4.0e-6)
     - Pass
   * - ``track_observe`` (observe)
     - 12
     - 6,702
     - 364,576
     - 1.5e-4 (1.9e-4)
     - Fail, mean LLR magnitude of two superframes more than 10% below the average
   * - ``swap_invert`` (swap_invert)
     - 12
     - 4,691
     - 291,648
     - 3.5e-4 (1.9e-4)
     - Fail, BER
   * - ``acq_qpsk`` (acq_qpsk)
     - 9
     - 3,619
     - 300,224
     - 2.1e-2 (6.0e-3)
     - Fail, BER
   * - ``ladder_a`` (ladder_a)
     - 30
     - 6,031
     - 308,832
     - 0
     - Pass
   * - ``ladder_c`` (ladder_c)
     - 30
     - 7,640
     - 364,576
     - 0
     - Pass

DD no longer diverges at 14 dB. At 9 and 12 dB the step ends while the
equalizer is still far from its DD solution. A fall bound of one
thirty-second (``FALL_LOG2`` = 5) was run on the same six tests. It
lengthened the step to 6,165 clocks at 9 dB and 7,774 clocks at 12 dB and
brought the BER within bound in ``acq_qpsk`` (5.9e-3), ``swap_invert``
(1.0e-4) and ``track_observe`` (5.8e-5). It is not used, because
``reset_core`` then failed on an unmatched LLR word after the core reset,
and the other three tests still failed, each on a check of the synthesizer
word. The DD entry step below is used instead.

DD entry step
-------------

For the first 2,048 blocks of DD the step shift is MU_DD - 2, but not
below 8. A MU_DD of 8 or less is used as it is. The blocks are counted on
``cd_valid`` from the first clock of DD mode, and the count restarts
whenever the mode leaves DD. At MU_DD = 10 the entry step is 2^-8, and the
step falls to 2^-10 after 2,048 blocks. At the reset MU_DD = 8 the entry
step equals the DD step. The CMA step size,
the convergence flag and the sequencer are not changed.

At MU = MU_DD = 10 the CMA solution at 9 dB is short of the channel SNR
when the sequencer switches to DD, and DD at MU_DD = 10 needs more than
the first ten superframes of tracking to close the gap. The error power
of the DD windows (``+pow_trace``) gives the decision SNR at the
equalizer output directly, because in DD mode the floor is 0 and the
error is d - y. The runs below are ``acq_qpsk`` at 9 dB before the entry
step, with the fields named added to its case (``make -C dv/tb run-list``
with ``EXTRA=+pow_trace``). The first window is the one in which the
switch falls, and the others follow at 512 clocks.

.. list-table::
   :header-rows: 1

   * - Fields
     - Decision SNR, DD windows (dB)
     - BER (bound 6.0e-3)
   * - MU = MU_DD = 10
     - 7.0, 7.3, 8.0, 8.5
     - 2.1e-2
   * - MU_DD = 8
     - 7.3, 8.8, 9.2, 9.2
     - 6.5e-3
   * - MU_DD = 8, SWITCH_SETTLE = 16
     - 7.3, 8.8, 9.2, 9.2, 9.3
     - 4.1e-3
   * - MU = MU_DD = 8
     - 9.1, 9.4, 9.4, 9.4
     - 3.8e-3

A larger CMA step also helps at 9 dB, where it lowers the CMA cost at the
end of the step from 0.175 to 0.138. ``reset_core`` (14 dB) with
MU = MU_DD = 8 reached tracking after 270,208 symbols instead of 420,320,
and after the core reset it failed with a realignment of the LLR stream, 16
bit errors in 61,504 and ``MON_SYNTH`` far from the synthesizer word, which
was still settling. MU alone is 7 at reset, with SYN_KI at 2, and
``reset_core`` passes at these values (``make -C dv/tb run``).

The entry shift is never below 8, where the DD loop keeps 6.4 dB of gain
margin at the small build and 5.4 dB at the large build (Loop analysis).
The DD rule of the rate term leaves NU at least 7 above the entry shift
at the small build and 8 at the large build, and the root search of Loop
analysis includes the entry step.

The table gives the top-level runs with the entry step at MU = MU_DD = 10
and SYN_KI = 3 on the small build (``make -C dv/tb run-list`` with the cases named). The
CMA step is unchanged, so the symbols to tracking are those of the runs
without it. The ``ea`` comparison of the ladder runs covers the entry step
and found no mismatch.

.. list-table::
   :header-rows: 1

   * - Test (case)
     - Es/N0 (dB)
     - Symbols to tracking
     - BER (bound)
     - Result
   * - ``acq_qpsk`` (acq_qpsk)
     - 9
     - 300,224
     - 6.6e-3 (6.0e-3)
     - Fail, BER. Also ``synth_word`` 2.0 ppm from the clock offset and
       the mean LLR 13% below the model
   * - ``ladder_g`` (ladder_g)
     - 9
     - 300,224
     - 8.3e-3 (6.0e-3)
     - Fail, BER over 6 superframes. Also the mean LLR 14% below the
       model, the output power of 0.63 to 0.69 in the CMA step (Output
       power) and the ``cpr`` comparison
   * - ``track_observe`` (observe)
     - 12
     - 364,576
     - 1.1e-4 (1.9e-4)
     - Fail, mean \|LLR\| of the last two superframes 68.9 and 91.9
       against an average of 102.2
   * - ``sop_singular`` (sop_singular)
     - 12
     - Not reached
     - Not measured
     - Fail. The chain reaches the switch step, where the DD windows show
       a decision SNR of only 4.7 to 5.7 dB, and the sequence restarts
       2,279 clocks after the switch
   * - ``reset_core`` (traffic)
     - 14
     - 420,320, then 321,664 after the core reset
     - 0 (4.0e-6)
     - Pass
   * - ``reset_reg`` (traffic)
     - 14
     - 420,320
     - 0 (4.0e-6)
     - Pass
   * - ``underrun`` (traffic)
     - 14
     - 420,320, then 321,696 after the underrun
     - 0 (4.0e-6)
     - Fail, ``synth_word`` more than 1 ppm from the clock offset after
       the underrun (-16,945 against -21,475)
   * - ``ladder_a`` (ladder_a)
     - 30
     - 308,832
     - 0
     - Pass
   * - ``ladder_b`` (ladder_b)
     - 30
     - 317,376
     - 0
     - Pass
   * - ``ladder_c`` (ladder_c)
     - 30
     - 364,576
     - 0
     - Pass
   * - ``ladder_e`` (ladder_e)
     - 30
     - 377,440
     - 0
     - Pass

At 9 dB the entry step brings the decision SNR to 9.2 dB within about
1,300 clocks of the switch, but the switch step lasts only 256 clocks, so
the first superframes of tracking are still converging and the BER stays
just above its bound. With SWITCH_SETTLE = 16 (1,024 clocks) added to the
case, ``acq_qpsk`` reached a BER of 4.0e-3 and ``ladder_g`` 4.3e-3.
``acq_qpsk`` then failed only on the mean LLR, 11.5% below the model, and
``ladder_g`` on the mean LLR and the output power of the CMA step. The
``ea`` comparison of that ``ladder_g`` run covers the return to MU_DD and
found no mismatch. ``reset_core`` with the same field failed on a
realignment of the LLR stream after the core reset, so the reset value of
SWITCH_SETTLE is left at 4. The ``track_observe`` superframes with a low
\|LLR\| fall where the DD error power stays at 12.1 dB, and the same
dip (69.6 and 92.7) appears with MU = MU_DD = 8, so its cause lies outside
the equalizer. It was the noise estimate of the demapper, which now
restarts at the start of tracking.

Saturation
----------

``ea_sat`` is the OR of the saturation of the blind error, the error
transforms, the input-spectrum narrowing, the gradient products and the W
and V adders, registered once.

Latency and loop delay
----------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks, S = 32
     - Clocks, S = 128
   * - ``kb_eq`` (butterfly, fold, N/2 inverse transform, output)
     - 15
     - 19
   * - Blind error
     - 4
     - 4
   * - Decision return, outside the unit
     - 39
     - 40
   * - DD error
     - 0
     - 0
   * - Error transform
     - 10
     - 14
   * - Gradient
     - 2
     - 2
   * - W register
     - 1
     - 1
   * - Loop delay, CMA and RDE
     - 32
     - 40
   * - Loop delay, DD
     - 67
     - 76

The loop delay is counted from the clock on which a block meets W at the
butterfly to the first block that meets the W updated by its gradient. The
adaptation share of the blind loop is 17 clocks at the small build and 21 at
the large build. The seeding test measures the blind delay at the small
build and checks it against the equalizer latency it measures plus 17. In
DD mode the error starts when the decision returns, so the share of the unit
is 13 and 17 clocks and the decision return is added.

The top-level test ``dd_loop`` measures the DD loop in tracking on a clean
link. Every stage from the equalizer output word to the W register is
located in the data that the probe ``kb_ea_probe`` sees, over 3,000 clocks:
the decision return by the correlation of the decisions with earlier
equalizer words, the DD error as d - y, the error transform by its DC bin,
the gradient as an exact product with an 8-bit Gaussian integer, and the W
step as the rounded and shifted gradient. The W step is taken at MU_DD or
at the entry step, because the measurement can start within the first
2,048 DD blocks. The equalizer latency is the figure of ``ea_ctl``. The
test fails while the loop is above the 46-clock budget.

.. list-table::
   :header-rows: 1

   * - Build of the design
     - Decision return
     - DD error
     - Error transform
     - Gradient
     - W register
     - Equalizer word to W update
     - DD loop
   * - DD error registered twice (before)
     - 49
     - 2
     - 10
     - 2
     - 1
     - 64
     - 79
   * - DD error on the return clock
     - 49
     - 0
     - 10
     - 2
     - 1
     - 62
     - 77
   * - Phase put back by a phasor product, return rotation in one clock
       (as built)
     - 39
     - 0
     - 10
     - 2
     - 1
     - 52
     - 67

Every stage was located in all of its blocks (``make -C dv/tb run-list
LIST=dd_loop:dd_loop:dd_loop`` at the small build). The correlation peak
of the decision return was 0.999 against 0.005 at any other lag. The DD
loop is 21 clocks over its budget. The large build has not run
``dd_loop``, and its figures come from the stage counts. A gradient in one
clock would save one more clock, but a 16 x 9 complex product and its
26-bit sum do not fit in the 2.604 ns period at the slow corner, so the
gradient keeps its two stages.

Decision return
~~~~~~~~~~~~~~~

The decision return runs from the equalizer output word through the frame
synchronizer, frequency recovery and the phase search, and back through
the frame synchronizer's inverse alignment to ``fs_dd_valid``. Each
register on that path is listed below. The large build differs only in the
lane scan of the search window, which has one more register stage. The
physical design chapter has no timed run of ``kb_fs``, ``kb_fr`` or
``kb_cpr`` at either build, because their synthesis did not finish within
the memory limit. The timing column therefore gives the routed ``kb_cmul``
(16 x 16 bits, at least 452 ps of slack at the slow corner) where a stage
is such a product, and otherwise the logic that the stage holds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register stage
     - Before, S = 32
     - As built, S = 32
     - As built, S = 128
     - Logic per clock
   * - ``kb_fs``
     - Input register, shared with the correlators
     - 1
     - 1
     - 1
     - None
   * - ``kb_fs``
     - Swap and conjugation
     - 1
     - 1
     - 1
     - 12-bit negation and a 2:1 multiplexer
   * - ``kb_fs``
     - Lane rotation (``kb_fs_rot``)
     - 1
     - 1
     - 1
     - Barrel shift over three words
   * - ``kb_fs``
     - Superframe position and tags
     - 1
     - 1
     - 1
     - None on the data
   * - ``kb_fs``
     - Epoch after the promotion on ``fs_train_word``
     - 2
     - 2
     - 2
     - None on the data
   * - ``kb_fs``
     - Output register
     - 1
     - 1
     - 1
     - None
   * - ``kb_fs``
     - Lane rotations there and back, together
     - 2
     - 2
     - 2
     - Two whole words
   * - ``kb_fr``
     - Wait for the NCO phasor
     - 7
     - 7
     - 7
     - None on the data
   * - ``kb_fr``
     - NCO derotation (``kb_cmul``, 12 x 14)
     - 2
     - 2
     - 2
     - Routed ``kb_cmul``
   * - ``kb_cpr``
     - Input register of the search
     - 1
     - 1
     - 1
     - None
   * - ``kb_cpr``
     - Test-angle products, candidates, distances, squares
       (``kb_cpr_score``)
     - 4
     - 4
     - 4
     - 10 x 9 products, then one add, compare or 5 x 5 square a stage
   * - ``kb_cpr``
     - Lane prefix sums (``kb_cpr_window``)
     - 2
     - 2
     - 3
     - Three 16-bit adds in series a stage
   * - ``kb_cpr``
     - Next word for the window, then the current word
     - 2
     - 2
     - 2
     - One 16-bit add
   * - ``kb_cpr``
     - Window edges, then the window sum
     - 2
     - 2
     - 2
     - Shift select, then one 16-bit subtraction
   * - ``kb_cpr``
     - Least window over 32 slots (``kb_cpr_winner``)
     - 3
     - 3
     - 3
     - Two 16-bit compares a stage
   * - ``kb_cpr``
     - Coefficient and phase of the winning slot
     - 1
     - 1
     - 1
     - 32:1 multiplexer and a 16-bit add
   * - ``kb_cpr``
     - Search derotation (``kb_cmul``, 12 x 12)
     - 2
     - 2
     - 2
     - Routed ``kb_cmul``
   * - ``kb_cpr``
     - Slicer
     - 1
     - 1
     - 1
     - Three 12-bit compares
   * - ``kb_cpr``
     - Carrier phase put back
     - 10 (``kb_cordic``)
     - 2 (``kb_cmul``, 12 x 14)
     - 2
     - Routed ``kb_cmul``
   * - ``kb_fs``
     - Inverse alignment (``kb_fs_inv``)
     - 3
     - 1
     - 1
     - 12-bit negation, 2:1 multiplexer and the barrel shift
   * -
     - Decision return
     - 49
     - 39
     - 40
     -

Two stages were taken out. The carrier phase is now put back by a complex
product with the phasor of the same phase from ``kb_fr_phasor``, whose
three clocks run beside the search derotation and the slicer. The
decision is held turned by -j and the phasor with its parts swapped, so the
product needs no negation. The inverse alignment undoes conjugation and
swap on the ``cpr_dd`` flops and rotates in the same clock, because the
settings are fixed while the frame is locked. Every other stage in the
table is shared with the main data path, which the other units and the
reference model depend on, or holds an operation that fills its clock.

The put-back path was synthesized at the large build as one lane of
``kb_cpr_derotate``, which holds ``kb_cpr_dd`` with its phasor and product
(``make synth SYNTH_UNITS=kb_cpr_derotate:LANES=1``). At the slow corner
every register of the phasor, the slicer and the product has at least
1,279 ps of setup slack. The worst path of the run (639.5 ps) ends in the
search derotation product and starts at the ``coef`` port with its full
input delay. ``kb_cpr_dd`` run alone (``make synth
SYNTH_UNITS=kb_cpr_dd:SYM_W=12,PH_W=16``) has its worst path from the
phasor register into the product, with 1,237.2 ps of setup slack. One lane of ``kb_cpr_score``, run with the area script
(``make synth SYNTH_UNITS=kb_cpr_score:LANES=1 ABC_AREA=1``), has 791.7 ps
of setup slack, on the path from the ``sym`` port into the test-angle
products.

The budget leaves 18 clocks for the decision return at the small build
(46 less 15 and 13) and 10 at the large build (46 less 19 and 17). The
phase search alone, from its input register to the decision, takes 20
clocks at the small build and 21 at the large build, so no return through
the present search can meet the budget. A side path in the equalizer's own
lane order would avoid every stage of ``kb_fs`` (12 clocks with the lane
rotations) and the wait for the NCO phasor, which can be computed ahead of
its word. With its own NCO derotation of 2 clocks it would still take 22
clocks at the small build and 23 at the large build. The rest must come
from a shorter search window and minimum search in that path, 4 clocks at
the small build and 13 at the large build.

Loop analysis
-------------

Near convergence the update of each coefficient direction behaves as
w(n+1) = w(n) - g w(n-D) with D the loop delay in blocks and g = mu lambda.
For the unit's scaling at unit input power per polarization (the level at
which the identity gives unit output power with the reset scale fields),
the floating-point model of the loop gives 1.25 < lambda < 2.5 for CMA,
from a stable run at mu = 2^-6 and a divergent one at mu = 2^-5 with
D = 36 and 40. The loop is stable for g < 2 sin(pi / (2 (2D + 1))), which
is 0.048 at D = 32, 0.039 at D = 40, 0.023 at D = 67 and 0.021 at D = 76.
At the top level the mean bin power of the equalizer input is 2.0 in every
mode (``ea_stable``), as in the stimulus of the unit tests, so lambda is the
same there.

At MU = 7 the gain is at most 0.0195, half the limit at D = 40, which leaves
6 dB of gain margin at the large build and 7.9 dB at the small build.
MU = 6 is close to the limit at D = 40 and rings in the model, so the
smallest allowed MU is 7 (``F_EQ_SHIFT_MIN`` = 7). In DD mode the same
MU_DD = 7 leaves 1.5 dB at D = 67 and 0.4 dB at D = 76. With the decision
return of 49 clocks the DD loop was 77 clocks at the small build and 86 at
the large build, where MU_DD = 7 left 0.3 dB and was beyond the limit for
lambda above 2.3.

With the rate term the loop is of second order. A root search of
(z - 1)^2 z^D + g(z - 1) + lambda nu = 0 for lambda from 0.1 to 2.5 in
steps of 0.1 (``dv/py/ea_margins.py``) finds every root inside the unit
circle for every NU from MU + 6 to 24 and MU from 7 to 18 at D = 32 and
40, which gives the register rule that NU is 0 or at least MU + 6.

The rule does not hold at the DD delays, 67 clocks at the small build and
76 at the large build. There the delay takes more phase than the
proportional term gives back at the crossover of the rate term. The DD loop
runs its first 2,048 blocks at the entry step (DD entry step), so the search
takes both shifts. It gives the smallest NU from which every larger NU is
stable as follows.

.. list-table::
   :header-rows: 1

   * - Build, DD delay
     - MU_DD = 7
     - MU_DD = 8
     - MU_DD = 9
     - MU_DD = 10 to 17
   * - Small, 67 clocks
     - 15
     - 15
     - 16
     - MU_DD + 7
   * - Large, 76 clocks
     - 17
     - 15
     - 16
     - MU_DD + 7

MU_DD = 7 has almost no margin even without the rate term (above), so a
commit with DD tracking and the rate term on is refused unless MU_DD is at least 8 and NU is at least MU_DD + 7
at the small build or MU_DD + 8 at the large build (interface chapter). The
rule was set at the delays of the 49-clock decision return, 77 and 86
clocks, where the search needs 17 and none at MU_DD = 7 and 16 at MU_DD = 8
of the large build. At the present delays it is one step more than the
search needs at the large build and exact at the small build. Every setting that the rules
allow is stable over the whole range of lambda at both builds, at the DD
step and at the entry step.

The margins are those of the open loop lambda z^-D (mu (z - 1) + nu) /
(z - 1)^2 at the largest gains that the rules allow and lambda = 2.5.

.. list-table::
   :header-rows: 1

   * - Loop
     - D
     - Shifts
     - Phase margin
     - Gain margin
     - Least phase margin, lambda 0.1 to 2.5
   * - Blind, small build
     - 32
     - MU = 7, NU = 13
     - 12.5 degrees
     - 4.5 dB
     - 6.1 degrees
   * - Blind, large build
     - 40
     - MU = 7, NU = 13
     - 1.8 degrees
     - 0.7 dB
     - 1.8 degrees
   * - DD, small build
     - 67
     - MU_DD = 8, NU = 15
     - 10.9 degrees
     - 3.9 dB
     - 5.9 degrees
   * - DD, large build
     - 76
     - MU_DD = 8, NU = 16
     - 23.8 degrees
     - 5.0 dB
     - 12.4 degrees

The DD rows are also the reset gains, which have the rate term on at the
smallest NU that the DD rule allows, because DD without it does not follow
SOP rotation at 1 Mrad/s (verification chapter, DP-QPSK under rotation at
the reset gains). The same reset in CMA and RDE, MU = 7 with NU = 15 at
the small build and 16 at the large build, keeps a phase margin of 41.9
and 38.8 degrees and a gain margin of 7.4 and 5.7 dB at lambda = 2.5, and
at least 21.7 and 31.7 degrees over lambda from 0.1 to 2.5. At the small
build NU = 16 would give the DD loop 29.1 degrees and 6.3 dB (at least 13.0
degrees), and it holds the rotating DP-QPSK link 0.17 dB less well.

At the 77 clocks of the earlier decision return the small build's DD
setting kept a phase margin of 4.2 degrees and a gain margin of 1.6 dB. It
was kept because it was the only one there with a rate gain of 2^-15, which
the 16QAM tracking target needs (verification chapter), while NU = 16 lost
1.7 dB. Away from the largest gains the phase margin is set
by the ratio of the two steps rather than by the delay. It falls as MU_DD
rises at NU = MU_DD + 7, to 4.2 degrees at MU_DD = 9 and lambda from 0.1 to
2.5 at the small build, and
the loop is then slow and rings but stays stable. The blind rule leaves
the large build at MU = 7 and NU = 13 with almost no margin. That rule
was not changed.

The top-level test ``ea_stable`` runs a cold start with every step of the
case at its largest gain and reports the equalizer output and the input
spectrum level every 512 clocks, then measures tracking as the ladder does.
The cases ``gain_max`` and ``rate_max`` run the ladder at the largest gains.
All of them are the clean 30 dB link of ``ladder_a``.

.. list-table::
   :header-rows: 1

   * - Test and case
     - Gains
     - Result
   * - ``stab_rde`` (``ea_stable``)
     - MU = 7, NU = 13, CMA then RDE, 24 superframes
     - Pass. CMA cost 0.086 at the end of CMA, 0.012 after the switch and
       0.0035 at the end, output power 1.00, no bit error in 369,024 bits,
       pilot SNR 25.4 dB
   * - ``rate_max`` (``ladder``), before the DD rate rule
     - MU = 7, MU_DD = 7, NU = 13, CMA then DD
     - Fail. Tracking is reached, then 8 bit errors in 61,504 and the
       tracking state is lost
   * - ``rate_max`` (``ea_stable``), before the DD rate rule
     - As above
     - Fail. CMA converges (cost 0.070). In DD \|W_xx(0)\| rises from 1.03
       to 1.39 and falls to 0.38 within 800 clocks, the CMA cost of the
       output rises to 0.37 and the tracking state is lost
   * - ``rate_max`` (``ladder``)
     - MU = 7, MU_DD = 8, NU = 15, CMA then DD
     - Pass. No bit error in 61,504, pilot SNR 27.0 dB, every unit
       comparison without a mismatch
   * - ``rate_max`` (``ea_stable``)
     - As above
     - Pass. CMA cost 0.003 at the end of CMA and at the end, output power
       1.01, no bit error in 61,504, pilot SNR 26.9 dB
   * - ``stab_dd_rate`` (``ea_stable``)
     - MU = 8, MU_DD = 8, NU = 15, CMA then DD, 24 superframes
     - Pass. CMA cost 0.003 at the end of CMA and 0.007 at the end, output
       power 1.02, \|W_xx(0)\| 1.001 to 1.005 in DD, no bit error in 369,024
       bits, pilot SNR 25.0 dB
   * - ``gain_max`` (``ladder``)
     - MU = 7, MU_DD = 7, NU = 0, CMA then DD
     - Pass. Tracking with no bit error in 61,504 and a pilot SNR of
       25.3 dB

The ``ea_stable`` run of ``rate_max`` is
``make -C dv/tb run-list LIST=rate_max:ea_stable:rate_max``. CMA and RDE at
their largest gains with the rate term are stable as built, and so is DD at
its largest step without the rate term. With the rate term, DD at the
largest gains that the rules allow at the small build, MU_DD = 8 and NU =
15, is stable, and DD at MU_DD = 7 with NU = 13 was unstable before the DD
rate rule was added. ``stab_dd_rate`` runs its CMA step at MU = 8 because
earlier cold starts at MU = 7 stayed in the phase step of the sequencer.
These runs are at the small build, so the large build's DD rule has run in
no closed loop.

Coefficient noise
-----------------

The noise that the gradient leaves in W was checked at MU_DD = 10 without
the rate term on a 30 dB link. The unit test ``ea_noise`` runs the DD test
of ``ea_dd`` on its channel with AWGN at Es/N0 = 30 dB, 1,000 blocks of CMA
at MU = 7 and 3,000 blocks of DD at MU_DD = 10 with the 32-tap span. The first
2,048 DD blocks run at the entry step (DD entry step), so the last 952 run
at 2^-10. Its ``gen.py`` runs the floating-point loop on the same blocks.

.. list-table::
   :header-rows: 1

   * - Loop
     - Decision SNR over the last 256 blocks
   * - RTL, DD at MU_DD = 10 after the entry step
     - 28.54 dB
   * - Model, DD at MU_DD = 10 after the entry step
     - 28.31 dB
   * - Model, DD at MU_DD = 10 without the entry step
     - 27.97 dB
   * - Model, DD at MU_DD = 12 without the entry step
     - 27.62 dB
   * - Model, CMA alone at MU = 10 after 12,000 blocks
     - 28.21 dB
   * - Model, DD at MU_DD = 10 after the entry step with the span cut to 16 taps
     - 27.04 dB

Without the entry step DD at 2^-10 and 2^-12 has not finished converging
after 3,000 blocks, so these runs no longer bound the misadjustment. An
earlier run of the same test with 2,000 blocks of each mode and no entry
step gave 28.36 dB at MU_DD = 10 and 28.26 dB at MU_DD = 12 in the model,
so the misadjustment at MU_DD = 10 is below 0.1 dB. At the reset MU_DD =
8 with the rate term it was not measured in this test. In the closed-loop
model the reset gains cross BER 1e-2 in DP-QPSK 0.13 dB later than MU_DD =
10 without the rate term (verification chapter, DP-QPSK under rotation at
the reset gains). The RTL is
0.23 dB better than the floating-point loop, which applies the constraint
exactly, so the widths of W and the gradient and the rounding of the
update add no noise of their own. The test passes when the RTL decision
MSE is at most 0.5 dB above the model's (RTL 0.00140, model 0.00148).
While the halvings of ``kb_fft`` rounded half up and the span constraint
had no dead zone, the RTL reached only 23.52 dB, because every pass added
the rounding offset of the constraint transforms to W. Before the seed was
cut to the signal band the RTL reached 26.80 dB and the model 26.63 dB,
and 25.32 dB at span 16.

The span limits the matched filter that the equalizer must form, because
the dispersion unit applies none. At the reset span of 16 taps the model
reaches 27.04 dB.

At the top level the equalizer is far from settled when the sequencer
enters tracking, because the convergence flag ends the CMA step long before
CMA at MU = 10 has converged, and DD at MU_DD = 10 continues
slowly. On the 30 dB link of ``track_rde`` the pilot SNR estimate
(``MON_SNR``) reads 19.1 dB after 4 superframes of tracking at MU = 10
and SYN_KI = 3, and ``settle_a``, the same link in DD tracked for 96 superframes,
reads 26.2 dB. With the largest gains, ``stab_rde`` reads 25.4 dB after 24
superframes. Before the seed was cut to the signal band these runs read
18.3, 23.0 and 25.4 dB.

Settling of DP-16QAM and DP-64QAM
---------------------------------

At MU = MU_DD = 10 the equalizer settles too slowly
for DP-16QAM and DP-64QAM to be decoded in the first superframes of
tracking. On the 30 dB link of ``ladder_a`` the sequencer reaches tracking
about 1,000 blocks after the seed, and the ladder measures from there. QPSK
is decoded from an equalizer output of about 10 dB, but DP-16QAM and
DP-64QAM need 13.9 and 19.7 dB at a BER of 1e-2. At these steps the
equalizer output of ``ladder_a_16qam`` is still rising through the
measurement, from 12.3 to 18.5 dB (from its moments, ``+compare``).

The loss is not in the arithmetic. In the same run the ``ea`` comparison
found W equal to the front-end model in every word, and the floating-point
loop of ``ea_qam`` shows the same settling. On 16QAM blocks at 30 dB with a
random SOP and two symbols of DGD it reaches 11.7 dB after 1,000 blocks of
CMA and 3,000 of DD at MU = MU_DD = 10 (the first 2,048 at the DD entry
step), and 28.3 dB at MU = MU_DD = 8.
From an output of about 11 dB the 16QAM decisions are often wrong, and DD
settles at a low output power instead of moving on. Only the step
differs between the two runs, and the RTL of ``ea_qam`` is 0.4 dB better
than the model at MU = MU_DD = 8, so the CMA radius and the widths of W and
the gradient lose nothing measurable in 16QAM.

The step sizes are therefore set per format by the host. For DP-16QAM and
DP-64QAM, MU = MU_DD = 8 settles within the acquisition and leaves a loop
gain margin of 13.9 dB in CMA and 7.5 dB in DD at the small build, and
12.0 and 6.4 dB at the large build (Loop analysis). The QAM cases of
``ladder_a`` and ``ladder_c`` program these values.

.. list-table::
   :header-rows: 1

   * - Case (``make -C dv/tb corners``)
     - Steps
     - Result
   * - ``ladder_a_16qam``
     - MU = MU_DD = 10
     - 2,838 bit errors in 123,008 (BER 2.3e-2), ``MON_SNR`` 14.1 dB at
       the end
   * - ``ladder_a_16qam``
     - MU = MU_DD = 8
     - No bit error in 123,008, ``MON_SNR`` 25.2 dB. The test fails on one
       ``tr_lock`` mismatch of the ``tr`` comparison
   * - ``ladder_a_64qam``
     - MU = MU_DD = 8
     - BER 1.7e-3 against a bound of 2.3e-10, ``MON_SNR`` 23.4 dB and
       still rising at the end. STATUS.CD_NEG is also set
   * - ``ladder_c_16qam``
     - MU = MU_DD = 8
     - The frame synchronizer drops its lock in the frequency step while
       its model keeps it, and the phase step never locks, so tracking is
       not reached
   * - ``ladder_c_64qam``
     - MU = MU_DD = 8
     - The sequencer stays in the phase step, so tracking is not reached

DP-64QAM needs an output near 27 dB to meet the ladder bound with no bit
error in four superframes, which is about 3 dB below the link. At span 16
the floating-point loop of ``ea_noise`` reaches 27.1 dB in QPSK, so the
span and the steps leave little margin for the phase search and the
front end.

Output power
------------

In CMA the output power settles where E(\|y\|^2 - R)^2 is least for the
disturbance that W has not yet removed. For QPSK with a disturbance of
power s^2 relative to the signal, Gaussian or made of other QPSK symbols,
the gain that minimizes the cost gives the output power

   P = (1 + s^2)^2 / (1 + 4 s^2 + 2 s^4)

which is 0.80 at an output Es/N0 of 8 dB, 0.74 at 6 dB and 0.70 at 5 dB.
In DD the output settles at the least-squares gain, P = 1 / (1 + s^2),
which is above 0.86 for an output of 8 dB or more.

``ea_conv`` does not bound the gain. A constant-modulus output of power P
has a CMA error power of P (1 - P)^2, which is 0.063 at P = 0.70 and
reaches the reset threshold of 0.125 only at P = 0.5. The flag can
therefore rise while CMA is still far from its fixed point, and the output
power keeps rising after it.

This is the dip of the Y power on the SOP and DGD rungs (``ladder_c``,
``span_8``, ``span_16`` and ``span_32``). Every window below 0.75 lies in
the CMA step, after ``ea_conv`` has risen and before the DD switch. The
output is then at 7.5 to 10 dB from its moments, and its power over both
polarizations (0.72 to 0.79) is still rising toward the fixed point of
that output (0.78 to 0.85). The Y polarization settles last, and its
lowest windows are 0.676 in ``span_8``, 0.707 in ``span_16`` and
``ladder_c`` and 0.718 in ``span_32``. From the DD switch on, the power
rises from 0.80 to about 0.90 over the measured superframes. The design
follows the fixed point above, so a lower bound of 0.75 holds in DD and
in CMA only for outputs of 6 dB or more that have settled.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Store
     - Kind
     - Size, S = 32
     - Size, S = 128
   * - W
     - Flops, 8N words of 24 bits
     - 24,576 bits
     - 98,304 bits
   * - V
     - Flops, 8N words of 28 bits
     - 28,672 bits
     - 114,688 bits
   * - Input-spectrum delay
     - ``kb_ram_1r1w``, 128 words of 4N x 8 bits
     - 128 x 4,096 bits
     - 128 x 16,384 bits
   * - Equalizer outputs for DD
     - ``kb_ram_1r1w``, 128 words of 4S x 12 + 7 bits
     - 128 x 1,543 bits
     - 128 x 6,151 bits
   * - Block number queue
     - Flops, 32 x 7 bits
     - 224 bits
     - 224 bits
   * - Constraint engine
     - ``kb_fft`` of N points with 16-bit words, and one N-word difference
       register
     - 4,096 bits
     - 16,384 bits

W and V are read and written in full on every clock, so they are flops.

Verification
------------

The eq and ea tests run ``kb_eq`` and ``kb_ea`` together on equalizer input
spectra from the test's ``gen.py``: RRC-shaped QPSK or 16QAM (roll-off 0.1, two
samples per symbol, unit power) through a random SOP and a DGD of two
symbols, a quarter of the reset span, cut into overlap-save blocks and
transformed with the reset forward scaling. Each ``gen.py`` also runs a
floating-point model of the loop on the same blocks, and the testbench prints
the model figures beside the measured ones. All tests run at the small build
with MU = 7 and NU = 0 unless stated, and with the constraint pass at
CONS_PERIOD 16, which the floating-point models apply too. The span is 16
in ea_cma, ea_ctl and ea_entry and 32 in ea_dd, ea_qam and ea_rde. At span 16 the truncated
response of this channel leaves an RDE ring cost of 0.026 in both the model
and the RTL, above the bound of that test. The ea_cons,
ea_center and ea_sing tests run the store and the pass modules alone at
S = 8 (N = 32) so that they build in under a minute, and check the dumped
stores in the test's ``check.py``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``ea_err``
     - Blind error of every format in CMA and RDE mode against a bit-exact
       model, on 3,600 noisy constellation points, random words and corner words,
       including saturated errors
     - Pass, no mismatch
   * - ``ea_cma``
     - Mean CMA cost (\|y\|^2 - 1)^2 over the last 256 of 2,400 blocks below
       0.02, output power within 5% of 1, ``ea_conv`` low for the first 64
       blocks and high at the end
     - Pass, cost 0.0008 (model 0.0013), with the half-sample seed and the
       span constraint
   * - ``ea_pow``
     - The convergence flag of ``kb_ea_pow`` against a block-by-block model
       of the rule, on Gaussian errors with random gaps in ``in_valid``: a
       cost that settles, one that keeps falling by about 9% per window, a
       noiseless one that falls by a constant ratio, one settled above the
       ceiling, the same level under the 16QAM floor, a
       16QAM cost that falls by less than 1/16 of the whole but more than
       1/16 of the part above the floor, a cost just above the 16QAM floor,
       a cost that swings by 20%, steps below and above the ceiling after
       convergence, and restarts in a settled run and at a steady level. The
       first clock of ``ea_conv`` must be within 16 clocks after the model's
       block, and its value at the end must match
     - Pass (``make unit T=ea_pow``)
   * - ``ea_phase``
     - Raised-cosine QPSK at 30 dB with the symbol centres on the odd samples,
       identity SOP and no DGD, at MU = 10. The same bounds
       as ``ea_cma`` over the last 256 of 3,200 blocks
     - Pass, cost 0.0108 (model 0.0111), power 0.980. Before the dead zone
       of the span constraint the cost was 0.0185, and before the seed was
       cut to the signal band 0.0141
   * - ``ea_dd``
     - 2,000 blocks of CMA, then DD with decisions returned 39 clocks after
       each equalizer word. From the switch on, the decision phase is held at
       the last CMA phase plus 0.2 rad, which CMA cannot follow. Decision MSE
       over the last 256 blocks below 0.01, phase left of the step below
       0.05 rad on both polarizations, power within 5% of 1, ``ea_conv`` high
     - Pass, MSE 0.00017 (model 0.00028), phase left -0.0005 and -0.0001
       rad (model -0.0003 and 0.0000)
   * - ``ea_rde``
     - 16QAM, 3,000 blocks of CMA and 1,000 of RDE. Mean (\|y\|^2 - r^2)^2
       to the nearest ring r over the last 256 blocks below 0.01, power
       within 5% of 1, ``ea_conv`` high at the end of CMA with CMA_CONV
       at 8192 and at the end. The model leaves 0.0046
       after the CMA part, which RDE must bring down
     - Pass, 0.00030 (model 0.00054) from 0.0078 at the end of CMA,
       ``ea_conv`` high at the end of CMA
   * - ``ea_qam``
     - The DD test of ``ea_dd`` in 16QAM with AWGN at Es/N0 = 30 dB,
       1,000 blocks of CMA and 3,000 of DD at MU = MU_DD = 8. Decision MSE
       over the last 256 blocks at most 0.5 dB above the floating-point
       loop and below 0.01, power within 5% of 1, phase left below 0.05 rad,
       ``ea_conv`` high at the end. The DD part is long enough for the
       settling rule, because the switch makes a new lowest window and
       three DD windows must then settle
     - Pass, MSE 0.00135 (model 0.00147), power 1.002. At MU = MU_DD = 10
       the model leaves a decision SNR of 11.7 dB on the same blocks
   * - ``ea_entry``
     - QPSK at Es/N0 = 9 dB at MU = MU_DD = 10 and span 16, 2,560 blocks of
       CMA, the earliest end that the settling rule allows, then 1,536 of
       DD. Decision SNR over the last 256 blocks at least 8.0 dB
       (Es/N0 less 1 dB) and at most 0.5 dB below the floating-point loop
     - Pass, 9.33 dB (model 9.31 dB) from 5.71 dB at the end of CMA.
       Without the entry step the model reaches 6.31 dB, so the test fails
       on a design that keeps 2^-10 from the switch
   * - ``ea_ctl``
     - Loop delay out of reset and after a reset in mid-traffic with traffic on
       the first clock after it, W frozen in hold, seeding in hold and while
       adapting (seed value, generation count, exactly 63 clocks without update),
       the rate term set and cleared, status outputs low in reset. With the
       input doubled and no error-transform halvings, every saturation of
       the error transform must appear on ``ea_sat``
     - Pass, loop delay 32 clocks (equalizer 15), the transform saturated
       on 100 clocks and ``ea_sat`` pulsed on 127
   * - ``ea_rate``
     - ``kb_ea_coef`` alone at S = 8, 400 gradient blocks at MU = 7 with
       NU = 17, 13, 0 and 7, at MU = 9 and at MU = NU = 24, with gradients
       whose dropped bits are exactly one half at every shift, and blocks
       of full-scale gradients of either sign. Then 120 blocks of a slow
       rate at MU = 24 and NU = 15, one fixed gradient per word of 16 to
       255 (below one W LSB per update). W and V are compared on every
       clock with the arithmetic of Coefficient update, and V after the
       slow rate must match the exact sum of G 2^-9 to within 2^-5 W LSB
       per update
     - Pass, no word differs, and V is within 3.75 W LSB of an exact rate
       of up to 59.8 W LSB (bound 3.75). The design that added the old V to
       W on the first clock after NU changed to 0 failed with 244 word
       mismatches, and the design with V at the LSB of W held V at 0 and
       missed the rate by 59.8 W LSB
   * - ``ea_cons``
     - A pass on a W and V with taps across the whole block at span 16,
       a pass at span 8 with a gradient block landing between the reads
       and the differences, a seed in the middle of a pass and one during
       the reads, and 19 back-to-back passes while the span changes to 12
       and 20. Taps outside the span below 2^-10 (V 11 2^-21), taps inside
       within 2^-10 of the numpy projection plus the kept update, W and V
       exactly at the seed after a restart, no saturation. Each of the two
       single passes must add a difference to each of the eight sets once
       and hand four W tap sets to ``kb_ea_center``, and nothing may be
       added or handed on before the first pass
     - Pass, largest tap outside 8.8e-4 (V 4.5e-6), largest error inside
       1.7e-4. The
       margin outside is small, because the dead zone leaves up to 7 LSB
       (8.5e-4)
   * - ``ea_center``
     - Both rows delayed to the edge of span 16 with frame lock low must end
       with a centroid in [-1.5, 0.5] taps and unchanged tap energy. A
       centroid of 0 with DGD of 0, 1.5, 2 and 4 symbols at span 32 must
       give no fault. Centroids of 0, 3 and 6 taps with lock high and
       CENTER_WIN 4 give a fault only at 6, and no shift. The edge case
       again with the lock raised after the first centring decision must
       make no shift
     - Pass, centroid 7 to -1 in 4 shifts, no fault in the DGD cases. With
       the late lock no shift and the centroid left at 7. Without the lock
       rule of the pass the late case shifted once and failed
   * - ``ea_sing``
     - Unitary W, rows equal, W with ratio 0.2 and 0.08, and a zero Y row at
       SING_THRESH 32. The model decides from the stored taps, and after a
       re-seed the Y row of W must equal -conj(W_xy), conj(W_xx) bit for
       bit with the Y row of V cleared and the X rows untouched
     - Pass, re-seeds exactly for the three singular cases

The checker ``kb_ea_checker`` is bound to every ``kb_ea`` in these tests and
asserts that the block number queue never overflows or underflows, that W is
the seed in reset and for 64 clocks after a seed, that W is stable in
hold, that error-transform saturation reaches ``ea_sat``, and that
``ea_singular`` is a one-clock pulse, never in hold, that advances the
generation count.

The closed-loop singularity test ``ea_split`` runs ``kb_eq`` and ``kb_ea``
at the small build on the CMA test's channel with the singularity check off
(SING_THRESH = 0). After 1,500 blocks of CMA the testbench overwrites the Y
row of W for one clock with the X row plus a quarter of the row that would
complete it to a unitary W. CMA then takes both outputs to the X
polarization. From block 2,500 the check runs at SING_THRESH = 32.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``ea_split``
     - Mean correlation of the two outputs per block at least 0.9 over the
       last 256 blocks of the merge and below 0.3 over the last 256 blocks,
       at least one re-seed and none while the check is off, CMA cost below
       0.02 and output power within 5% of 1 at the end
     - Pass, correlation 1.0000 merged (model 1.0000) and 0.1435 after the
       split (model 0.1434, 0.16 is expected of independent QPSK blocks of
       32 symbols), one re-seed (model one), cost 0.0010 (model 0.0015),
       power 1.0007
   * - ``ea_noise``
     - Decision MSE of the RTL in DD at MU_DD = 10 on a 30 dB link at most
       0.5 dB above the floating-point loop (see Coefficient noise)
     - Pass, MSE 0.00140 (model 0.00148, bound 0.00166), output power 0.9996

At the top level the DD loop is measured by ``dd_loop``, the largest gains
by ``gain_max``, ``rate_max``, ``stab_dd_rate`` and ``stab_rde`` (Loop
analysis) and the spans by ``span_8``, ``span_16`` and ``span_32``.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``dd_loop``
     - Fail, DD loop 67 clocks against the budget of 46
   * - ``stab_rde``
     - Pass
   * - ``gain_max``
     - Pass, no bit error in 76,880, ``MON_SNR`` 25.4 dB
   * - ``rate_max``
     - Pass. No bit error, every unit comparison agrees across the switch
       to DD
   * - ``stab_dd_rate``
     - Pass, ``MON_SNR`` 25.8 dB after 24 superframes
   * - ``span_8``
     - Pass. ``MON_DGD`` 0.996 T against 1 T
   * - ``span_16``
     - Pass. ``MON_DGD`` 1.988 T against 2 T
   * - ``span_32``
     - Pass. ``MON_DGD`` 3.977 T against 4 T
   * - ``settle_a``
     - Pass. No bit error in 1,476,096, ``MON_SNR`` 26.2 dB after 96
       superframes (see Coefficient noise)
   * - ``sop_singular``
     - Fail. The CMA step ends after about 4,200 clocks, and the chain does
       not reach tracking, stopping after the frame step

The span cases run with ``+compare``, and their ``ea`` comparison shows no
mismatch, with every ``ea_dgd`` value within 1 T/256 of the model. The
top-level testbench has not run the constraint pass under a change of span
while traffic runs, and the large build has not run any of these tests.
