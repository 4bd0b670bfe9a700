Dispersion unit
===============

``kb_cd`` turns the 2S new samples per polarization that timing recovery
delivers each clock into an N-point spectrum with chromatic dispersion
removed. It contains the overlap-save block former, one forward transform per
polarization, the coefficient generator with its two banks, and the per-bin
multiply. The compensated spectrum ``cd_x``, ``cd_y`` feeds the equalizer,
the timing detector and the adaptation unit.

.. list-table::
   :header-rows: 1

   * - File
     - Module
     - Contents
   * - ``rtl/units/cd/kb_cd.v``
     - ``kb_cd``
     - Unit top, forward transforms, saturation flag
   * - ``rtl/units/cd/kb_cd_block.v``
     - ``kb_cd_block``
     - Overlap-save block former
   * - ``rtl/units/cd/kb_cd_coef.v``
     - ``kb_cd_coef``
     - Phase accumulator, CORDIC, back and live coefficient banks
   * - ``rtl/units/cd/kb_cd_mult.v``
     - ``kb_cd_mult``
     - 2N ``kb_cmul`` instances, one per bin and polarization

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_cd_psnm``
     - in
     - 18
     - Programmed dispersion in ps/nm, two's complement
   * - ``cfg_fft_fwd``
     - in
     - 9
     - Forward transform scale bits, the low log2(N) bits are used
   * - ``seq_cd_neg``
     - in
     - 1
     - Sign trial from the sequencer, compensates ``-cfg_cd_psnm`` when high
   * - ``tr_valid``, ``tr_x``, ``tr_y``
     - in
     - 1, 2S x 24
     - New samples, SAMP_W = 12 bits with 9 fraction bits, oldest in element 0
   * - ``cd_valid``, ``cd_x``, ``cd_y``
     - out
     - 1, N x 32
     - Compensated spectrum, FFT_W = 16 bits per component, bin 0 in element 0
   * - ``cd_ready``
     - out
     - 1
     - The live bank was generated from the current ``cfg_cd_psnm`` and ``seq_cd_neg``
   * - ``cd_sat``
     - out
     - 1
     - One-clock pulse when a forward transform or a product saturated

Block former
------------

The former keeps the last word of each polarization. When ``tr_valid`` is
high it builds an N-sample block from the kept word in elements 0 to 2S-1
and the new word in elements 2S to 4S-1, so consecutive blocks overlap by
half. The block goes to the transforms in the same clock without a register.
The first word after reset only fills the kept register and produces no
block.

Each 12-bit sample component is sign extended into the 16-bit transform word
and shifted left by one bit, so the transform input carries 10 fraction bits
and spans plus or minus 32. The spare bit gives one more bit of precision in
the transforms, and the remaining headroom of the in-band bins at the
normalized level is about 27 dB.

Forward transform
-----------------

``kb_fft #(N, FFT_W, 0)`` runs on each polarization with
``scale = cfg_fft_fwd[log2(N)-1:0]``. With the reset value ``0x0AA`` the
transform halves in the second, fourth and sixth of its seven stages at the
small build and in the second, fourth, sixth and eighth of nine at the large
build, so a bin holds N / 2^3 or N / 2^4 times
the DFT of the block. White input at unit power then gives bins at power 2 at
both builds. Bins keep 10 fraction bits on the input scale.

Coefficients
------------

The coefficient of bin k is

.. math::

   H(k) = \exp(-j 2\pi\, \varphi(k)), \qquad
   \varphi(k) = D_{eff}\, \mathrm{CD\_BETA}\, k_s^2 \cdot 2^{-40}\ \text{turn},

where ``k_s`` is k for k below N/2 and k - N otherwise, and D_eff is
``cfg_cd_psnm``, negated while ``seq_cd_neg`` is high. CD_BETA = 162411 is
the phase of one bin squared for 1 ps/nm at 1550 nm and a bin spacing of
192 MHz, which both builds share. The channel emulator applies the opposite
phase, so H(k) removes a dispersion equal to D_eff.

The generator walks the bins in the order k_s = -N/2 to N/2-1, so the phase
follows an exact second-order recurrence in 40-bit arithmetic (mod one turn):

.. list-table::
   :header-rows: 1

   * - Quantity
     - Start value
     - Update per bin
   * - Phase
     - D_eff CD_BETA 2^(2 log2 N - 2)
     - add the step
   * - Step
     - D_eff CD_BETA (1 - N)
     - add 2 D_eff CD_BETA

The product D_eff CD_BETA is formed once per generation by a constant
multiply in its own pipeline stage, and both recurrences are one 40-bit add
per clock. One bin per clock goes through ``kb_cordic #(18, 18, 0)``, which
rotates the point (2^16, 0) by

.. math::

   z = -\left\lfloor \varphi \cdot 2^{-22} + \tfrac{1}{2} \right\rfloor \bmod 2^{18}.

Each output component is rounded half up by 2 bits and saturated to 16 bits,
so H(k) has COEF_W = 16 bits with 14 fraction bits, and 1.0 is 16384. Every
component is within 2 LSB of the exact value 2^14 H(k), of which the phase
rounding contributes at most 0.2 LSB.

Banks and ready
---------------

Results leave the CORDIC in bin order and are written into the back bank at
address ``k_s mod N``. The clock after the last bin is written, the whole
back bank is copied into the live bank and ``cd_ready`` rises. The multiply
reads all N live coefficients in the clock in which a block enters it, and the
copy takes one clock edge, so every block is multiplied by one bank only. Both
banks are flop arrays of N x 2 x 16 bits (4,096 bits at the small build and
16,384 bits at the large build). They are read or copied in full every clock,
so they cannot be RAM macros.

A change of ``cfg_cd_psnm`` or ``seq_cd_neg`` is detected against the value
registered one clock earlier. It clears ``cd_ready`` on the next clock edge
and restarts the generation, whatever state the generator is in. A change in
the clock in which the copy would happen cancels the copy. After a restart the
generator waits two clocks for the product D_eff CD_BETA and until no
rotation of the abandoned generation is left in the CORDIC. Results that
arrive during this wait are dropped. The live bank keeps the previous
coefficients until the new bank is complete, so traffic runs on without a
gap.

From a change with an idle CORDIC to ``cd_ready`` takes N + L_c + 5 clocks,
where L_c = 13 is the CORDIC latency at W = 18, so 146 clocks at the small
build and 530 at the large build. A change in the middle of a generation can
add up to L_c clocks for the drain, and the test checks a bound of N + 40.

After reset the generator starts at once with the configured value. Until the
first bank is live the spectra are dropped, so ``cd_valid`` stays low for
about N + 20 clocks after reset.

Multiply
--------

Each bin of each polarization is multiplied by its coefficient in a
``kb_cmul #(16, 16, 16, 14)``, which rounds half up by 14 bits and saturates
to 16 bits. The product keeps the scale of the transform output. ``cd_sat``
is the OR of the two transforms' saturation pulses and of the product
saturation flags of valid blocks, registered once.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Small build
     - Large build
   * - Block former
     - 0
     - 0
   * - Forward transform, N points
     - 13
     - 17
   * - Multiply
     - 2
     - 2
   * - ``tr_valid`` to ``cd_valid``
     - 15
     - 19

The transform latencies are those of ``kb_fft`` as built. The unit has no
feedback loop of its own. It is part of the timing loop, which counts the
``tr_valid`` to ``cd_valid`` latency above.

Dispersion range
----------------

Overlap-save keeps the middle 2S samples of each N = 4S block, so the
combined impulse response of dispersion and equalizer must stay within S
samples on either side of lag 0, or 2S samples in all. Dispersion spreads a
signal of bandwidth (1 + roll-off) Rs over a time of
:math:`|D| \lambda^2 (1 + \beta) R_s / c` (β the roll-off), which is
0.0026621 samples per ps/nm at the small build and 0.042594 samples per
ps/nm at the large build (roll-off 0.1, 1550 nm, two samples per symbol).
An equalizer span of L taps takes L samples of the 2S, which gives the
ranges below.

.. list-table::
   :header-rows: 1

   * - Equalizer span
     - Small build (2S = 64)
     - Worst lane at the limit
     - Large build (2S = 256)
     - Worst lane at the limit
   * - 8 taps
     - plus or minus 21,035 ps/nm
     - -37.1 dB
     - plus or minus 5,822 ps/nm
     - -32.6 dB
   * - 16 taps
     - plus or minus 18,030 ps/nm
     - -40.4 dB
     - plus or minus 5,634 ps/nm
     - -43.0 dB
   * - 32 taps
     - plus or minus 12,020 ps/nm
     - -53.6 dB
     - plus or minus 5,258 ps/nm
     - -48.2 dB

The worst-lane figures come from the double-precision model of the
overlap-save path on RRC-shaped QPSK, with W set to a root-raised-cosine
matched filter truncated to the span and a polarization rotation. They give
the error that the overlap alone adds on the worst output lane, relative to
the signal, close to the limit (at 21,000, 18,000, 12,000, 5,800, 5,600 and
5,250 ps/nm). A short span band-limits the response poorly, so its tails
reach further than the rule assumes. ``dv/unit/cdeq_path/cd_range.py``
recomputes the limits and these figures.

``CD_MAX_PSNM`` in ``kb_build.vh`` (12,000 and 5,000 ps/nm at a 32-tap
span) is within these limits. The small build value is the limit rounded
down, and the large build value is 5% below it. The register file limits
``CD_PSNM`` to plus or minus ``CD_MAX_PSNM``, so the wider ranges of the
shorter spans cannot be programmed. ``kb_cd`` itself takes any 18-bit
value.

At ``CD_MAX_PSNM`` with a 32-tap W the model gives -53.6 dB (small build,
12,000 ps/nm) and -54.7 dB (large build, 5,000 ps/nm). With W equal to the
identity the coefficients cover the whole sampled band of 2 Rs, whose delay
spread is 1 / 0.55 times that of the signal. Its tails then reach the
discarded samples, and the worst lane is at -31.7 dB at 12,000 ps/nm (small)
and -25.5 dB at 5,000 ps/nm (large), with the lanes at the block edges worst.
This matters only before the equalizer has converged.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Use
   * - ``CD``
     - ``CD_PSNM``
     - ``cfg_cd_psnm``
   * - ``FFT_SCALE0``
     - ``FFT_FWD``
     - ``cfg_fft_fwd``

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cd_coef``
     - ``kb_cd_coef`` against the model of the formula above at 28 steps:
       0, 1, -1, plus and minus CD_MAX_PSNM, both ends of the 18-bit range,
       random values, the sign trial on one value, changes 1 to N + 20 clocks
       apart so that generations are cut at every phase, and reset during a
       generation and while idle. Every new live bank must be complete and
       within 2 LSB of the value in force, ``cd_ready`` must fall on the clock
       after each change, may be high only with a matching bank, and must rise
       within N + 40 clocks of a change that is held.
   * - ``cdeq_path``
     - ``kb_cd`` with ``kb_eq`` on RRC-shaped DP-QPSK, described in the
       equalizer chapter, including a sign trial flipped in mid-traffic.

The checker ``kb_cd_chk`` is bound to ``kb_cd_coef``. It asserts that the
live bank changes only on a copy, that ``cd_ready`` rises only with a copy
and falls after a change, and that every CORDIC result belongs to an issued
bin.

.. list-table::
   :header-rows: 1

   * - Result of ``cd_coef``, seed 1
     - Small build
     - Large build
   * - Worst coefficient error
     - 0.81 LSB
     - 0.84 LSB
   * - Change to ``cd_ready``
     - 146 to 158 clocks
     - at most 542 clocks
   * - Bank copies, all complete
     - 16
     - 16
   * - Verdict
     - pass
     - pass

The large build was run by hand with ``SYMS_PER_CLK`` set to 128 and
``KB_SYMS=128`` for the scripts. The unit tests in CI run the small build.
