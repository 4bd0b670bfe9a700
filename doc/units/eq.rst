MIMO equalizer
==============

``kb_eq`` applies the 2x2 frequency-domain butterfly W(k) to the compensated
spectrum of both polarizations, folds each result onto N/2 bins, and returns
to the time domain with one N/2-point inverse transform per polarization. The
fold decimates to one sample per symbol, and the middle S outputs of each
block are the S symbols of the clock. The adaptation unit writes W(k) and
reads the output symbols.

.. list-table::
   :header-rows: 1

   * - File
     - Module
     - Contents
   * - ``rtl/units/eq/kb_eq.v``
     - ``kb_eq``
     - Unit top, valid pipeline of the butterfly and the fold, saturation flags
   * - ``rtl/units/eq/kb_eq_pair.v``
     - ``kb_eq_pair``
     - Bins k and k + N/2 and their fold onto bin k, N/2 instances
   * - ``rtl/units/eq/kb_eq_bfly.v``
     - ``kb_eq_bfly``
     - Four ``kb_cmul`` instances, the butterfly products of one bin
   * - ``rtl/units/eq/kb_eq_fold.v``
     - ``kb_eq_fold``
     - Butterfly sums, spectral fold, rounding to the transform width, one output bin
   * - ``rtl/units/eq/kb_eq_ifft.v``
     - ``kb_eq_ifft``
     - Inverse transform, output pruning and rounding, one per polarization

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_fft_inv``
     - in
     - 9
     - Inverse transform scale bits, the low log2(N/2) bits are used
   * - ``cd_valid``, ``cd_x``, ``cd_y``
     - in
     - 1, N x 32
     - Compensated spectrum from ``kb_cd``
   * - ``ea_w``
     - in
     - 4 x N x 32
     - W(k), sets xx, xy, yx, yy, WM_W = 16 bits with 13 fraction bits
   * - ``eq_valid``, ``eq_x``, ``eq_y``
     - out
     - 1, S x 24
     - Output symbols, SYM_W = 12 bits with 9 fraction bits, oldest in lane 0
   * - ``eq_sat``
     - out
     - 1
     - One-clock pulse when the fold, an inverse transform or the output rounding saturated

Arithmetic
----------

Each bin k of row a (X or Y) gives two products, W_ax(k) X(k) and
W_ay(k) Y(k), in ``kb_cmul #(16, 16, 21, 12)``. They keep one fraction bit
more than the spectrum and are wide enough that they never saturate. The
coefficients are sampled in the clock in which ``cd_valid`` presents the
block, so a block is filtered by the W of that clock.

The fold adds the four products that land on bin k of the N/2-bin spectrum
and rounds once:

.. math::

   Z_a(k) = \mathrm{sat}_{16}\left(\left\lfloor \tfrac{1}{2}
   \sum_{b} \left[P_{ab}(k) + P_{ab}(k + N/2)\right] + \tfrac{1}{2} \right\rfloor\right),
   \quad k = 0 \ldots N/2 - 1,

where P are the 21-bit products. The per-row sums and the fold are two
pipeline stages, each with one add across the bins. Saturation happens only
here, after the full sum, so the butterfly output itself is never clipped.

``kb_fft #(N/2, FFT_W, 1)`` with ``scale = cfg_fft_inv[log2(N/2)-1:0]``
returns N/2 times the inverse DFT of Z, scaled by the set stages, which is
the even samples of the filtered block. Outputs S/2 to 3S/2 - 1 are kept and
lane p is output S/2 + p. The other outputs are left unconnected for
synthesis to remove. The transform is instantiated with ``KEEP_FIRST`` = S/2
and ``KEEP_COUNT`` = S, so its ``sat`` counts the last stage of the kept
outputs only and the last adders of the dropped outputs have no load. Each
kept component is rounded half up by 2 bits and saturated to 12 bits.

The saving was measured on one ``kb_eq_ifft`` at the small build with
``yosys -p "read_slang -Irtl/include -GSYMS_PER_CLK=32 <files> --top
kb_eq_ifft; synth -top kb_eq_ifft -noabc -flatten; stat"``, where the files
are ``kb_eq_ifft``, the three ``kb_fft`` files, ``kb_cmul`` and
``kb_round_sat``. The same run on the whole ``kb_eq`` exceeded a 10 GB memory
limit and was not completed.

.. list-table::
   :header-rows: 1

   * - Saturation flag of the inverse transform
     - Cells of one ``kb_eq_ifft``
   * - OR over all N/2 outputs
     - 439,534
   * - OR over the kept S outputs
     - 433,934

``kb_eq`` holds two of these, so the change removes about 11,200 cells.

Scaling
-------

The path from ``tr_x`` to ``eq_x`` has a gain of

.. math::

   G = N \cdot 2^{-(n_f + n_i + 1)},

where n_f and n_i are the numbers of scale bits set in the used parts of
``cfg_fft_fwd`` and ``cfg_fft_inv``. The factor 2^-1 is the 2-bit output
rounding, less the one fraction bit that the symbol word has fewer than the
transform word. The guard bit of the products is removed again by the
fold. With the reset values (``0x0AA`` forward and ``0x055`` inverse)
n_f = n_i = 3 at the small build and 4 at the large build, so G = 1 at both
builds. An input at the normalized level of the input conditioner (unit
complex power per sample) with dispersion removed and W equal to the
identity therefore comes out at unit average power per symbol, and the reset
values need no change.

The symbol word spans plus or minus 4.0, 11 dB above the largest 64QAM
component. The transform words span plus or minus 32 on the input scale,
about 27 dB above the rms of the in-band bins at the normalized level, so
even a coefficient at the full range of W (plus or minus 4) leaves about
15 dB before the fold saturates.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Stage
     - Small build
     - Large build
   * - Butterfly products
     - 2
     - 2
   * - Row sums
     - 1
     - 1
   * - Fold and rounding
     - 1
     - 1
   * - Inverse transform, N/2 points
     - 10
     - 14
   * - Output rounding
     - 1
     - 1
   * - ``cd_valid`` to ``eq_valid``
     - 15
     - 19

The transform latency is that of ``kb_fft`` as built. A change of ``ea_w``
first reaches ``eq_x`` after the same number of clocks, which is the
equalizer's share of the update loop delay counted in the adaptation
chapter. The unit has no loop of its own.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Use
   * - ``FFT_SCALE0``
     - ``FFT_INV``
     - ``cfg_fft_inv``

Verification
------------

The test ``cdeq_path`` drives ``kb_cd`` and ``kb_eq`` together with W(k)
from the testbench. ``gen.py`` makes RRC-shaped DP-QPSK at two samples per
symbol (roll-off 0.1) as a periodic record, applies dispersion with the
channel emulator's phase, quantizes to the conditioner's format, and writes
W(k). ``check.py`` compares every output lane of every block with two
references: the ideal output (the undispersed signal through the time-domain
taps of W) and a double-precision model of the same overlap-save path on the
same quantized input. The error of a lane is its mean squared error over all
blocks and both polarizations, relative to the reference power.

.. list-table::
   :header-rows: 1

   * - Run
     - Channel and W
     - Bound, worst lane against ideal
   * - ``zero``
     - 0 ps/nm, identity
     - -45 dB
   * - ``cdmax``
     - CD_MAX_PSNM, identity
     - -28 dB (-22 dB at the large build)
   * - ``mimo``
     - CD_MAX_PSNM, 32-tap W (matched RRC, polarization rotation, two samples of DGD)
     - -45 dB
   * - ``mimo_neg``
     - -CD_MAX_PSNM through the sign trial, same W, reset in mid-traffic first
     - -45 dB
   * - ``mimo_zero``
     - 0 ps/nm, same W
     - -45 dB
   * - ``span8``
     - 21,000 ps/nm (5,800 at the large build), 8-tap W built like the 32-tap one
     - -30 dB (-26 dB at the large build)
   * - ``switch``
     - CD_MAX_PSNM starting on the wrong sign, ``seq_cd_neg`` flipped in mid-traffic
     - As ``cdmax``, after the swap

Every run must also be within -45 dB of the double-precision model on every
lane, which bounds the fixed-point error alone. In the ``switch`` run every
block must match either the old or the new bank within -45 dB, old blocks
must all come before new ones, and the first new block must follow the
change and come no later than 64 blocks after ``cd_ready`` rises. The
``span8`` value lies beyond the register limit and is driven directly. The
testbench also checks the number of blocks out, a constant latency, no
saturation pulse on any clock out of reset, because every run is at the
nominal level, and quiet outputs in and right after reset.
The checker ``kb_cdeq_pipe_chk`` is bound to ``kb_eq`` and ``kb_cd_mult``
and asserts that no block leaves without having entered.

.. list-table::
   :header-rows: 1

   * - Run (small build, seed 1)
     - Worst lane against ideal
     - Worst lane against model
     - Output power
   * - ``zero``
     - -56.8 dB
     - -58.2 dB
     - 1.061
   * - ``cdmax``
     - -31.8 dB
     - -57.0 dB
     - 1.067
   * - ``mimo``
     - -49.0 dB
     - -56.6 dB
     - 0.964
   * - ``mimo_neg``
     - -49.4 dB
     - -57.0 dB
     - 0.967
   * - ``mimo_zero``
     - -56.2 dB
     - -57.1 dB
     - 0.953
   * - ``span8``
     - -33.3 dB
     - -57.1 dB
     - 1.043
   * - ``switch``
     - -31.8 dB
     - -56.8 dB
     - 1.066

In the ``switch`` run the new bank took effect 17 blocks after ``cd_ready``
rose, which is the multiply and equalizer depth, and no block mixed the two
banks. The measured latencies were 15 clocks for ``kb_cd`` and 15 clocks for
``kb_eq``. In every run with dispersion the worst lane is lane 0, at the block
edge where the leakage lands.

The path test has been run at the small build only. At the large build the
units pass lint and elaboration, and ``cd_coef`` passes, but ``cdeq_path``
has not been run.
