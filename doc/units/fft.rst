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
otherwise saturates to ``W`` bits. A halved result never saturates. Round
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

The error is measured against ``numpy.fft`` with the same scaling, on
every component of every bin, in output LSB. Blocks that are meant to
saturate are left out. The bounds below are checked by the unit tests. They
were set at about 1.3 times the first measured errors rather than derived
from a rounding-noise analysis.

.. list-table::
   :header-rows: 1

   * - NPTS
     - All stages halved (rms, max)
     - No stage halved (rms, max)
     - Alternate stages halved (rms, max)
   * - 64
     - 1.0, 4
     - 1.5, 6
     - 1.25, 6
   * - 128
     - 1.0, 4
     - 2.0, 10
     - 1.5, 8
   * - 256
     - 1.0, 4
     - 3.0, 14
     - 2.0, 12
   * - 512
     - 1.0, 4
     - 4.0, 20
     - 2.0, 16

The mean error of one component over all blocks of one scaling must also
stay within 0.1 LSB. Round half up gave a mean of about 0.4 LSB with every
stage halved, and round half to even gives at most 0.057 LSB on the engines
of the ``fft`` and ``fft_large`` tests.

The measured errors on the test stimulus are below.

.. list-table::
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
     - 0.35, 1.59
     - 0.72, 3.38
     - 0.62, 2.41
     - 0.52, 2.10
   * - 128 forward
     - 0.36, 1.47
     - 1.13, 6.37
     - 0.54, 2.42
     - 0.75, 4.09
   * - 128 inverse
     - 0.35, 1.29
     - 1.09, 6.96
     - 0.50, 2.59
     - 0.70, 3.09
   * - 256 inverse
     - 0.33, 1.43
     - 1.54, 9.03
     - 0.76, 3.78
     - 0.61, 2.76
   * - 512 forward
     - 0.36, 1.74
     - 2.23, 12.67
     - 0.60, 3.42
     - 0.85, 4.49

Verification
------------

Two tests drive the engine from ``gen.py`` stimulus and compare in
``check.py``. The ``fft`` test holds the small-build sizes, 64 and 128
points, each forward and inverse. The ``fft_large`` test holds the 256-point
inverse and the 512-point forward engine used by the large build. The 256
and 512-point engines in the other direction differ only in the port
exchange, which both sizes of the ``fft`` test cover.

Each engine gets 30 blocks in random order with idle clocks between them:
for each of the four scalings (all, none, even stages, odd stages), three
Gaussian blocks, two impulses and two tones, sized so that no stage
saturates, and two full-scale blocks with no scaling that must saturate.
The testbench checks the latency of every block, ``sat`` on every block,
no ``out_valid`` or ``sat`` outside a block, and a reset in mid-traffic
after which the blocks in flight are lost and a block is accepted on the
first clock after the reset.

A fifth engine of the ``fft`` test, 64 points forward with ``KEEP_FIRST`` =
16 and ``KEEP_COUNT`` = 32, gets the same 30 blocks and seven more. Each of
these is a tone of 0.75 full scale with every stage but the last halved, so
only the last stage overflows, and only in the tone's own bin. The block
must set ``sat`` exactly when that bin is kept, which holds for the tones
at bins 16, 32 and 47 and not for those at bins 3, 10, 48 and 60.

The checker ``kb_fft_checker`` is bound to every ``kb_fft`` instance in
both tests. It asserts that ``out_valid`` equals ``in_valid`` delayed by
``LATENCY`` clocks, that no output appears within ``LATENCY`` clocks of a
reset or during one, and that ``sat`` is only high with ``out_valid``.

.. list-table::
   :header-rows: 1

   * - Test
     - Engines
     - Build and run, host load average near 10
     - Build and run, host load average near 32
   * - ``fft``
     - 64 and 128, forward and inverse
     - 49 s
     - 106 s
   * - ``fft_large``
     - 256 inverse, 512 forward
     - 202 s
     - 227 s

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
