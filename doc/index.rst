Kinabalu-DSP
============

Kinabalu-DSP is the receive DSP of a dual-polarization coherent optical
receiver for DP-QPSK, DP-16QAM and DP-64QAM. It takes four 8-bit ADC lanes at
two samples per symbol and delivers max-log soft bits to the FEC decoder.
Dispersion, polarization, timing, frequency and phase are recovered on chip.

The receiver is one synchronous pipeline in the core clock domain. It takes a
word of ADC samples every clock and produces LLR words at a fixed latency.
Nothing in the data path stalls. Each stage carries a valid bit beside its
data, and every feedback loop closes over a known number of clocks. The APB4
register file sits in its own clock domain and reaches the core through a
configuration bundle that crosses on a handshake.

Builds
------

One top module, ``kb_rx``, covers both products through the parameter
``SYMS_PER_CLK`` (S). Every other size derives from S.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small build
     - Large build
   * - S, symbols per clock per polarization
     - 32
     - 128
   * - Samples per clock per lane
     - 64
     - 256
   * - Overlap-save block N
     - 128
     - 512
   * - Symbol rate at 384 MHz
     - 12.288 GBd
     - 49.152 GBd
   * - Dispersion range at a 32-tap span
     - plus or minus 12,000 ps/nm
     - plus or minus 5,000 ps/nm

Data path
---------

.. code-block:: text

   ADC XI XQ YI YQ
     -> kb_ic   deskew, DC removal, AGC, Gram-Schmidt
     -> kb_tr   Farrow interpolator (common delay for X and Y)
     -> kb_cd   overlap-save block former, forward FFT (N), dispersion multiply
                   -> kb_tr Godard timing detector taps the spectrum here
     -> kb_eq   2x2 butterfly W(k), fold to N/2 bins, inverse FFT, middle S symbols
                   <- kb_ea adapts W(k) (CMA, RDE, DD)
     -> kb_fs   frame synchronizer: swap, conjugation, lane rotation, tags
     -> kb_fr   coarse and fine frequency recovery, parallel NCO derotation
     -> kb_cpr  blind phase search, unwrap, pilot anchoring, slip correction
     -> kb_dm   max-log LLRs, SNR scaling, payload packing -> LLR bus

Dispersion compensation and equalization share one forward and one inverse
transform per polarization. The equalizer folds the spectrum,
``Y(k) + Y(k + N/2)``, before an N/2-point inverse transform, which returns
one sample per symbol. Both responses are centred on lag 0, so the middle S
outputs of each block are kept, and the kept outputs of consecutive blocks
join without a gap.

Chapters
--------

.. toctree::
   :maxdepth: 1

   interface
   units/ctl
   units/common
   units/arith
   units/fft
   units/ic
   units/tr
   units/cd
   units/eq
   units/ea
   units/fs
   units/fr
   units/cpr
   units/dm
   verification
   physical
   design_review
   known_issues
