Arithmetic blocks
=================

Three arithmetic blocks in ``rtl/common`` are shared by every unit: the
rounding and saturation stage ``kb_round_sat``, the complex multiplier
``kb_cmul`` and the pipelined CORDIC ``kb_cordic``. All three are two's
complement throughout. They hold no control state except the valid pipeline
of ``kb_cordic``, so only that block has a reset.

Rounding and saturation
-----------------------

``kb_round_sat`` is combinational. It rounds ``din`` half up by ``SHIFT``
bits and saturates the result to ``OUT_W`` bits:

.. code-block:: text

   r    = floor((din + 2^(SHIFT-1)) / 2^SHIFT)       (r = din when SHIFT = 0)
   dout = min(max(r, -2^(OUT_W-1)), 2^(OUT_W-1) - 1)
   sat  = 1 when dout differs from r

The full two's complement range is kept, so ``-2^(OUT_W-1)`` is a legal
output. Ties round towards plus infinity, which adds a mean bias of
``2^-(SHIFT+1)`` LSB on inputs with uniformly distributed low bits. The
rounding add is made one bit wider than ``din``, so it never wraps.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Width
     - Description
   * - ``IN_W``, ``OUT_W``, ``SHIFT``
     - integer
     - Input width, output width and right shift (``SHIFT`` may be 0)
   * - ``din``
     - ``IN_W``
     - Signed input
   * - ``dout``
     - ``OUT_W``
     - Rounded and saturated output
   * - ``sat``
     - 1
     - The output was clamped

Complex multiplier
------------------

``kb_cmul`` forms the signed product of ``a`` and ``b`` in two pipeline
stages. The first registers the four partial products ``a_re*b_re``,
``a_im*b_im``, ``a_re*b_im`` and ``a_im*b_re`` at ``A_W + B_W`` bits. The
second forms

.. code-block:: text

   p_re = round_sat(a_re*b_re - a_im*b_im)
   p_im = round_sat(a_re*b_im + a_im*b_re)

at ``A_W + B_W + 1`` bits, passes each through ``kb_round_sat`` with
``SHIFT`` and ``P_W``, and registers the result. ``sat`` is registered with
the product and is high when either part saturated. The latency is 2 clocks
from the inputs to ``p_re``, ``p_im`` and ``sat``. The block has no valid
input, so the caller delays its own valid by 2.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Width
     - Description
   * - ``A_W``, ``B_W``, ``P_W``, ``SHIFT``
     - integer
     - Operand widths, product width and right shift of the exact product
   * - ``clk``
     - 1
     - Clock
   * - ``a_re``, ``a_im``
     - ``A_W``
     - First operand
   * - ``b_re``, ``b_im``
     - ``B_W``
     - Second operand
   * - ``p_re``, ``p_im``
     - ``P_W``
     - Product, 2 clocks after the operands
   * - ``sat``
     - 1
     - Either part of this product saturated

CORDIC
------

``kb_cordic`` is a pipelined CORDIC with one result per clock. Rotation mode
(``VECTORING = 0``) turns ``(x_in, y_in)`` by the angle ``z_in``, where
``2^PW`` is one full turn. Vectoring mode (``VECTORING = 1``) returns the
magnitude of ``(x_in, y_in)`` in ``x_out`` and adds its angle to ``z_in``
in ``z_out``. Both modes compensate the CORDIC gain.

.. list-table::
   :header-rows: 1

   * - Parameter or port
     - Width
     - Description
   * - ``W``
     - integer
     - Width of ``x`` and ``y``, 8 to 26
   * - ``PW``
     - integer
     - Width of ``z``, one full turn is ``2^PW``, at most 51
   * - ``VECTORING``
     - integer
     - 0 for rotation, 1 for vectoring
   * - ``clk``, ``rst_n``
     - 1
     - Clock and active-low asynchronous reset of the valid pipeline
   * - ``in_valid``, ``out_valid``
     - 1
     - Valid in, and valid out ``LATENCY`` clocks later
   * - ``x_in``, ``y_in``, ``x_out``, ``y_out``
     - ``W``
     - Signed vector in and out
   * - ``z_in``, ``z_out``
     - ``PW``
     - Angle in and out, unsigned or signed alike because it wraps

Datapath
^^^^^^^^

The vector is widened to ``W + 7`` bits: two integer bits for the CORDIC
gain of 1.647 on a vector of up to ``sqrt(2) * 2^(W-1)``, and five fraction
bits to hold the truncation of the shifted terms. The angle is widened to
``PW + 4`` bits. The arctangent table holds ``atan(2^-i) / (2*pi)`` scaled
to that width and rounded, and is computed at elaboration.

The first stage turns the vector by a multiple of a quarter turn. In
rotation mode the multiple is the nearest one to ``z_in``, which leaves at
most an eighth of a turn for the iterations. In vectoring mode a vector with
negative ``x_in`` is turned by a half turn, and a half turn is added to the
angle. ``W + 2`` iterations follow, two per pipeline stage. The final
vector is multiplied by ``round(0.6072529350088813 * 2^(W+4))`` in its own
stage, then rounded half up and saturated to ``W`` bits in the last stage.
``z_out`` is the final angle rounded half up to ``PW`` bits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value at W = 16
   * - Iterations
     - W + 2 = 18
   * - Pipeline stages, the latency ``LATENCY``
     - 1 + ceil((W + 2) / 2) + 2 = 12
   * - Widest add in an iteration stage
     - two chained adds of W + 7 = 23 bits

A synthesis estimate (Yosys with the ABC speed script of the layout flow,
ASAP7 RVT slow corner, no placement) at ``W = PW = 16`` leaves 0.91 ns of
slack at 384 MHz in vectoring mode and 1.03 ns in rotation mode, and
``kb_cmul`` at 16 by 16 bits leaves 1.33 ns.

The outputs that carry no result are left as computed: ``z_out`` in rotation
mode is the residual angle, close to ``z_in`` minus the turn applied, and
``y_out`` in vectoring mode is the residual, close to 0. Neither should be
used. The magnitude saturates at ``2^(W-1) - 1`` without a flag, which
happens when the input vector or its rotated image leaves the ``W``-bit
range. The angle of ``(0, 0)`` is undefined.

Accuracy
^^^^^^^^

The bounds below hold at ``W = PW = 16`` and are checked by the cordic unit
test against NumPy on 20,000 vectors per mode over the whole circle. The
reference is the exact rotation, or the exact magnitude and ``atan2``,
clamped to the output range. Errors are in output LSB, and angles in LSB of
the ``PW``-bit turn.

.. list-table::
   :header-rows: 1

   * - Result
     - Bound
     - Measured
   * - Rotation, each of ``x_out`` and ``y_out``
     - 1.25 max, 0.4 rms
     - 1.19 max, 0.33 rms
   * - Vectoring magnitude
     - 1.0 max
     - 0.70 max
   * - Vectoring angle, magnitude 4096 or more
     - 1.0 max
     - 0.79 max, 0.31 rms
   * - Vectoring angle, magnitude r below 4096
     - 4096 / r max
     - within the bound

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``round_sat``
     - Five parameter sets exhaustively (including ``SHIFT = 0`` and a
       widening case) and a 33-to-16-bit case on 200,000 draws aimed at
       the saturation edges, against a SystemVerilog model
   * - ``cmul``
     - Three parameter sets on every combination of the corner values
       (most negative, most negative plus one, -1, 0, 1, most positive)
       and 100,000 random operands, with the 2-clock latency, against a
       SystemVerilog model
   * - ``cordic``
     - Both modes against NumPy with the bounds above, on phases at and
       next to every octant boundary, random phases and vectors, small
       vectors and the axes, with idle cycles, two resets in mid-traffic
       and a valid word in the first cycle after each reset
