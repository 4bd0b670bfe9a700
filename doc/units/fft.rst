Block FFT engine
================

``kb_fft`` is a fully parallel radix-2^2 transform that takes one block of
``NPTS`` complex samples per clock and returns one block of ``NPTS`` bins per
clock, both in natural order. The dispersion unit runs it forward at N
points on each polarization, the equalizer runs it inverse at N/2 points,
and the adaptation runs it forward at N/2 points on the error. Every data
word keeps the width ``W`` (16 in the receiver) from input to output, so each
radix-2 stage either halves its result or saturates it.

The transform is a decimation-in-frequency flow graph of ``log2(NPTS)``
radix-2 butterfly stages. Stages are taken in pairs from the input. The
first stage of a pair only needs the factor ``-j``, which is folded into the
adders of the second stage. A twiddle stage follows the second stage of a
pair while its span is 8 points or more. Where ``log2(NPTS)`` is odd, the
last stage is a single radix-2 stage without twiddles. The flow graph
leaves the bins in bit-reversed order, and the output port takes them back
to natural order by wiring.

The RTL keeps that flow graph in two levels. ``kb_fft_core`` is the plain
chain of ``kb_fft_butterfly`` and ``kb_fft_twiddle`` stages with its bins in
natural order. ``kb_fft`` holds the port exchange of the inverse and the
valid pipeline, and above 8 points it splits the chain after its first stage
pair. Points k, k + N/4, k + N/2 and k + 3N/4 of the first two stages form
a 4-point transform (``kb_fft_core`` at 4 points), the twiddle stage after
them is the first of the chain, and the four quarters of its output each go
through a ``kb_fft_core`` of N/4 points. Bin m of quarter q is bin
4m + r of the block, where r is q with its two bits exchanged. A delay line
of the first stages' saturation flag and of the upper ``scale`` bits keeps
both in step with the quarters, so the outputs, ``sat`` and the latency are
those of the single chain. The split needs ``KEEP_FIRST`` and
``KEEP_COUNT`` to be multiples of 4, because each quarter then keeps a
quarter of the range, and an engine with any other range is built as one
chain. The split lets synthesis take a 512-point engine as 128 identical
4-point kernels, one twiddle stage and four identical 128-point chains.

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Width
     - Description
   * - ``NPTS``
     - integer
     - Transform size, a power of two from 16 to 1024 (64, 128, 256 and 512
       are used and tested)
   * - ``W``
     - integer
     - Component width of every data word (16)
   * - ``INVERSE``
     - integer
     - 1 for the inverse transform
   * - ``KEEP_FIRST``, ``KEEP_COUNT``
     - integer
     - Outputs ``KEEP_FIRST`` to ``KEEP_FIRST + KEEP_COUNT - 1`` whose last
       stage is counted in ``sat`` (default all outputs)
   * - ``clk``, ``rst_n``
     - 1
     - Clock and active-low asynchronous reset of the valid pipeline
   * - ``in_valid``
     - 1
     - A block is present on ``in_data``
   * - ``scale``
     - log2(NPTS)
     - Bit s halves the output of butterfly stage s, counted from the input
   * - ``in_data``
     - NPTS x 2W
     - Samples, sample n at ``[2W*n +: 2W]`` as ``{im, re}``
   * - ``out_valid``
     - 1
     - A block of bins is present on ``out_data``
   * - ``out_data``
     - NPTS x 2W
     - Bins, bin k at ``[2W*k +: 2W]``, bin k for k of ``NPTS/2`` or more
       is the negative frequency k - NPTS
   * - ``sat``
     - 1
     - High with ``out_valid`` for a block in which any stage saturated

``scale`` is sampled with ``in_valid`` and travels with its block, so it may
change on every block. ``out_valid`` follows ``in_valid`` exactly
``LATENCY`` clocks later, and blocks may arrive on any pattern of clocks.
The data registers have no reset, and ``sat`` is forced low while
``out_valid`` is low.

Arithmetic
----------

For ``INVERSE = 0`` the engine computes, apart from rounding and saturation,

.. code-block:: text

   X(k) = 2^-m * sum over n of x(n) * exp(-j*2*pi*n*k/NPTS)

where m is the number of set bits in ``scale``. For ``INVERSE = 1`` the real
and imaginary parts are exchanged at the input and at the output. This
equals conjugation at both ports, so the result is ``NPTS`` times the
inverse DFT, scaled by ``2^-m``, and no negation is needed at the ports.

Butterfly stages
^^^^^^^^^^^^^^^^

Stage s (0 to log2(NPTS) - 1) works on spans of ``L = NPTS / 2^s`` points.
For each j from 0 to NPTS/2 - 1 it combines point ``t = (j div (L/2)) * L +
(j mod (L/2))`` with point ``b = t + L/2``:

.. code-block:: text

   out(t) = R(in(t) + v)
   out(b) = R(in(t) - v)

where ``v = in(b)``, except at odd s where ``j div (L/2)`` is odd, which is
the folded factor of the previous stage, and there ``v = -j * in(b)``, that
is ``(in(b).im, -in(b).re)``. The sums are formed at ``W + 1`` bits on each
component. R halves with round half to even when scale bit s is set, and
otherwise saturates to ``W`` bits. A halved result saturates only when the
sum is 65535 (32767 less -32768), which rounds to 32768 and is clamped to
32767 with its saturation flag. Round
half up would add a quarter LSB to every halved output on average. The
equalizer adaptation adds transform outputs into its coefficients on every
constraint pass, where such a bias builds up without limit, so the halving
rounds to even and its mean error is zero.

Twiddle stages
^^^^^^^^^^^^^^

A twiddle stage follows each odd stage s with ``M = NPTS / 2^(s-1)`` of 8 or
more. Point p is multiplied by ``W_NPTS^(e * 2^(s-1))`` with
``W_N = exp(-j*2*pi/N)`` and

.. code-block:: text

   q = p mod M
   h = q div (M/2)
   t = (q mod (M/2)) div (M/4)
   u = q mod (M/4)
   e = u * (h + 2*t)

A point with e = 0 is passed on. A point with e = M/4 is multiplied by
``-j`` as ``(im, -re)``, and ``-re`` saturates to ``2^(W-1) - 1`` when
``re`` is ``-2^(W-1)``. Every other point goes through ``kb_cmul`` with the
twiddle ``(round(cos(a) * 2^15), round(-sin(a) * 2^15))``,
``a = 2*pi*e*2^(s-1)/NPTS``, rounded half up at elaboration, with
``TW_W = 16`` and ``SHIFT = 15``. The product is rounded half up and
saturated to ``W`` bits. No twiddle of a general point reaches magnitude 1,
so every factor fits 16 bits without clipping. All three paths take 2
clocks.

Saturation
^^^^^^^^^^

A block sets ``sat`` when any butterfly output saturated, a ``-j`` negation
saturated, or ``kb_cmul`` flagged a product. In the last butterfly stage only
the outputs named by ``KEEP_FIRST`` and ``KEEP_COUNT`` count. A user that
leaves the other outputs unconnected then leaves their last adders without a
load, and synthesis removes them. The flag is carried with the
block to the output. Halving every stage (``scale`` all ones) keeps every
butterfly in range. Only the twiddle products can then saturate, which needs
a point with both parts near full scale.

Latency and size
----------------

The latency is one clock per butterfly stage and two per twiddle stage,
``LATENCY = log2(NPTS) + 2 * floor((log2(NPTS) - 1) / 2)``, published as a
localparam.

.. list-table::
   :header-rows: 1

   * - NPTS
     - Butterfly stages
     - Twiddle stages
     - LATENCY (clocks)
     - ``kb_cmul`` instances
     - ``-j`` points
   * - 64
     - 6
     - 2
     - 10
     - 76
     - 5
   * - 128
     - 7
     - 3
     - 13
     - 204
     - 21
   * - 256
     - 8
     - 3
     - 14
     - 492
     - 21
   * - 512
     - 9
     - 4
     - 17
     - 1196
     - 85

Each butterfly stage has one ``W + 1``-bit add per output component
followed by the halving or the saturation, and the OR of all saturation
flags of the stage. Each ``kb_cmul`` has one multiplier stage and one add
stage. The twiddles are constants, so synthesis reduces each multiplier to
a constant-coefficient adder tree.

A synthesis estimate was run with Yosys and the ABC speed script of the
layout flow on the ASAP7 RVT slow-corner libraries, without placement. A
128-point butterfly stage has 1.74 ns of slack at 384 MHz and ``kb_cmul``
has 1.33 ns. The engine has not been through placement and routing.

Accuracy
--------

The error is the difference between the engine output and ``numpy.fft`` of
the same integer input with the same scaling, on every component of every
bin, in output LSB. The inputs are integers, so the comparison holds no
input quantization. Three sources of error remain, and the others (a
butterfly that is not halved, a ``-j`` point and a point with e = 0) are
exact:

.. list-table::
   :header-rows: 1

   * - Source
     - Error per component
   * - Halving at stage s
     - The sum of two integers is halved. An even sum is exact and an odd
       one is off by plus or minus 1/2 with equal odds under round half to
       even, a variance of 1/8 and no mean.
   * - Product rounding at a ``kb_cmul`` point
     - 15 bits are discarded, a variance of 1/12 and a mean of 2^-16.
   * - Twiddle quantization at a ``kb_cmul`` point
     - Each factor component lies within 2^-16 of the exact value, so the
       error is the signal times the factor error.

Every later butterfly doubles the power of an error, a halved one then
divides it by four, and the twiddles keep it. Averaged over the bins, an
error that enters after stage s therefore reaches the output multiplied in
power by ``G(s)``, and the output error variance of one component is

.. code-block:: text

   sigma^2 = sum over halved stages s of G(s) / 8
           + sum over twiddle stages s of f(s) * G(s) / 12
           + D * P

   G(s) = product over the stages t after s of (1/2 if t is halved, else 2)

where f(s) is the share of points of twiddle stage s that go through
``kb_cmul``, P is the mean square of one output component and D is the sum
over the twiddle stages of the mean squared factor error, 2.43e-10,
3.34e-10, 3.39e-10 and 4.34e-10 at 64, 128, 256 and 512 points. The D * P
term stays below 0.016 LSB^2 up to an output rms of 6,000 LSB. Not every
point of a twiddle stage goes through ``kb_cmul``, so the variance differs
from bin to bin. The peak bound is 5.5 times the standard deviation of the
worst bin, which a Gaussian error exceeds with a probability of 3.8e-8 per
component. The bounds below are at P = 0, for the reset values of the
FFT_SCALE0 and FFT_SCALE1 fields, for all and no stages halved, and for the
worst of all 2^log2(NPTS) settings, which halves stage 0 alone.

.. list-table:: Error bound in output LSB (rms, peak)
   :header-rows: 1

   * - NPTS
     - All stages halved
     - No stage halved
     - Even stages halved (0x055)
     - Odd stages halved (0x0AA)
     - Stage 0 alone halved (0x001)
   * - 64
     - 0.510, 2.84
     - 1.041, 6.74
     - 0.921, 5.19
     - 0.688, 3.95
     - 2.255, 12.90
   * - 128
     - 0.517, 2.91
     - 1.541, 9.92
     - 0.753, 4.25
     - 1.008, 5.87
     - 3.221, 18.45
   * - 256
     - 0.514, 2.86
     - 2.236, 14.29
     - 1.077, 6.08
     - 0.812, 4.68
     - 4.583, 26.23
   * - 512
     - 0.518, 2.92
     - 3.208, 20.46
     - 0.850, 4.81
     - 1.179, 6.86
     - 6.503, 37.24

A field of FFT_SCALE0 or FFT_SCALE1 is cut to the low log2(NPTS) bits, so
0x055 halves stages 0, 2, 4 and so on, and 0x0AA halves stages 1, 3, 5 and
so on, at every size.

The tests compare the blocks of one engine and one scale setting that clamp
nowhere as a group of n components, against three limits:

- The rms is at most ``sigma * (1 + 4 / sqrt(2 n))``, with sigma from the
  mean of ``D * P`` over the blocks of the group. The factor allows four
  standard deviations of the estimate of an rms from n samples.
- The largest error is at most the peak bound at the largest P of the group.
- The mean error of one component is at most 0.1 LSB.

The adaptation adds transform outputs into its coefficients on every
constraint pass, where a bias builds up without limit, so the halving rounds
to even. Round half up gave a mean of about 0.4 LSB with every stage halved.

The measured errors on the stimulus of the ``fft`` and ``fft_large`` tests
are below. Each group holds three Gaussian blocks, two impulses and two
tones. The impulses and tones leave many sums even, so their errors are
below those of Gaussian blocks, and the groups stay under the bound.

.. list-table:: Measured error in output LSB (rms, largest)
   :header-rows: 1

   * - Engine
     - All halved
     - None halved
     - Even stages halved
     - Odd stages halved
   * - 64 forward
     - 0.38, 1.42
     - 0.74, 2.99
     - 0.65, 3.01
     - 0.46, 1.99
   * - 64 inverse
     - 0.38, 1.52
     - 0.75, 4.17
     - 0.66, 3.15
     - 0.53, 2.34
   * - 64 inverse, kept outputs 16 to 47
     - 0.38, 1.36
     - 0.80, 3.39
     - 0.64, 2.92
     - 0.49, 2.25
   * - 128 forward
     - 0.35, 1.51
     - 1.13, 5.83
     - 0.56, 2.72
     - 0.71, 3.93
   * - 128 inverse
     - 0.35, 1.49
     - 1.12, 7.02
     - 0.57, 2.62
     - 0.73, 3.59
   * - 256 inverse
     - 0.33, 1.43
     - 1.54, 9.03
     - 0.76, 3.78
     - 0.61, 2.76
   * - 512 forward
     - 0.36, 1.60
     - 2.21, 12.96
     - 0.58, 2.93
     - 0.85, 4.49

Every output of every block, those that saturate included, also equals
bit for bit a model of the arithmetic of this chapter
(``dv/unit/fft/fft_model.py``).

Verification
------------

Two tests drive the engine from ``gen.py`` stimulus and compare in
``check.py``. The ``fft`` test holds the small-build sizes, 64 and 128
points, each forward and inverse, and the 64-point inverse of the small-build
equalizer with ``KEEP_FIRST`` = 16 and ``KEEP_COUNT`` = 32. The
``fft_large`` test holds the 256-point inverse and the 512-point forward
engine used by the large build. The 256 and 512-point engines in the other
direction differ only in the port exchange, which both sizes of the ``fft``
test cover.

Each engine gets its blocks in random order with idle clocks between them.
For each of the four scalings (all, none, even stages, odd stages) there are
three Gaussian blocks, two impulses and two tones, sized so that no stage
saturates, and two full-scale blocks with no scaling that must saturate.
Tones and worked-back blocks then reach each saturation point alone:

- For each butterfly stage, a tone with only that stage not halved, at the
  last amplitude that does not saturate and the first that does.
- For each twiddle stage, a tone clipped to full scale with every stage
  halved that saturates one ``kb_cmul`` product and nothing else.
- For each twiddle stage, a block worked back from a stage output whose only
  large point is a ``-j`` point with a real part of -32768.
- For the engine with kept outputs, a tone that saturates the last stage
  only in dropped bins, for which ``sat`` must stay low.

``sat`` is expected high exactly where the model of this chapter clamps a
value, and the check fails if a saturation point is not reached alone by
some block. The testbench checks the latency of every block, ``sat`` on
every block, no ``out_valid`` or ``sat`` outside a block, and a reset in
mid-traffic after which the blocks in flight are lost and a block is
accepted on the first clock after the reset. The ``fft_halving`` and
``fft_large_halving`` tests run the models of the two tests on one block per
engine whose first-stage difference is 65535, every stage halved.

The checker ``kb_fft_checker`` is bound to every ``kb_fft`` instance in
both tests. It asserts that ``out_valid`` equals ``in_valid`` delayed by
``LATENCY`` clocks, that no output appears within ``LATENCY`` clocks of a
reset or during one, and that ``sat`` is only high with ``out_valid``.

.. list-table::
   :header-rows: 1

   * - Test
     - Engines
     - Build and run, host load average near 30
   * - ``fft``
     - 64 and 128, forward and inverse, 64 inverse with kept outputs
     - 83 s
   * - ``fft_large``
     - 256 inverse, 512 forward
     - 340 s

The host has 8 cores shared with other jobs. Nearly all of the time is
the C++ compile of the Verilator model, and the simulation itself runs in
under a second. The ``fft_large`` test does not meet the 90 s budget of a
unit test.

Register fields
---------------

The engine has no registers of its own. The ``scale`` input of each
instance comes from one field of FFT_SCALE0 or FFT_SCALE1 (FFT_FWD,
FFT_INV, FFT_ERR and FFT_CONS), truncated to ``log2(NPTS)`` bits by the
unit that owns the instance.
