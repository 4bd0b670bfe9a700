Known issues
============

This list holds every test that fails, every target that is missed, every
feature that is not built yet and every weakness found so far. Each entry
gives its reason. The make target that shows an entry is named with it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Reason
   * - ``acq_qpsk``
     - Cold start at Es/N0 9 dB with a 20 ppm clock offset. The timing lock
       test (the averaged real part of the tone determinant against a quarter
       of the tone average) still fails in most blocks at 9 dB, so the
       sequencer stays in the timing step. The tone read 65535 because the
       detector products were sized for bins four times smaller than
       ``kb_cd`` delivers, so the tone sums saturated. The product shift is
       now 12 and the timing unit tests use the scale of ``kb_cd``. With it
       the tone reads 15,000 to 19,000 at the top level, but at 9 dB the
       sequencer still stays in the timing step, with the delay near -0.08
       sample and the word about 10,000 LSB beyond the clock offset. On a
       30 dB link without impairments timing locks within 1,000 clocks and
       the sequencer reaches the switch step, then restarts acquisition.
   * - ``reset_core``, ``reset_reg``, ``underrun``, ``track_observe``
     - These start from a 14 dB link that now reaches tracking, but 148 of
       1,008 pilot bits are wrong and fewer than three superframes are
       decoded. On a 20 dB link the sequencer declares a loss from the pilot
       phase error count soon after tracking starts, the pilot hard decisions
       are 24 % wrong and ``MON_SNR`` reads 4.3 dB, and during the phase step
       ``MON_SNR`` falls while ``TR_LOCK`` and ``EA_CONV`` toggle. The cause
       has not been found. The suspects are the alignment of the known
       values through the phase search, the DD error alignment after the
       switch, and a disturbance of timing or the equalizer during the phase
       step. The packer and decoder path is therefore barely exercised at the
       top level.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Fixed-point accuracy, at most 0.2 dB over the double-precision model at BER 1e-2
     - Not measured. The ``awgn_*`` runs of ``make -C dv/tb long`` need a chain that reaches tracking.
   * - Acquisition from cold start within 500,000 symbols (small build)
     - Not met. The top-level ``acq_qpsk`` run does not reach tracking.
   * - Tracking at 1 Mrad/s SOP rotation and 500 kHz linewidth, DP-16QAM penalty at most 0.5 dB, no uncorrected slip in 4 million symbols
     - Not measured, for the same reason.
   * - DD equalizer loop within 46 clocks
     - Missed. As built it is about 79 clocks at the small build: the equalizer (15), the frame synchronizer and its inverse (12), frequency recovery (9), the phase search up to the DD tap (28) and the adaptation (15). The figure is summed from the unit latencies in the unit chapters and was not measured at the top level. The phase search alone spends 28 clocks, because its window needs the next clock word and the tap goes through a CORDIC.
   * - Unit tests within 90 seconds of build and run
     - Missed by ``cdeq_path``, ``fft_large``, ``ea_cma``, ``ea_ctl``, ``ea_dd``, ``ea_rde``, ``cpr_bps`` and ``cpr_slip``, which take 2 to 4.5 minutes on a loaded 8-core machine, nearly all of it Verilator's C++ compile of the FFT engines and multipliers.
   * - CI within ten minutes
     - Missed. ``make elab`` alone took 22 minutes under load, because the slang frontend spends most of it on the phase search and the adaptation unit. A full ``make ci`` took 33 minutes on the 8-core machine, with lint and elab running beside the tests.

Features not built yet
----------------------

- ``kb_ctl`` does not deliver ``FFT_SCALE1.CONS`` to ``kb_ea``. The top
  level ties ``cfg_fft_cons`` to the reset value 0x0AA, so a written value
  has no effect.
- The DGD estimate reads high when the principal states are not a whole
  number of T/2 taps apart (1.08 symbols high at a DGD of 1.5 symbols in a
  32-tap span).
- The DD loop delay of the adaptation unit has not been measured, and the
  stability of each mode at its largest step with the delay as built has
  not been shown. RDE stays the tracking mode for 16QAM.
- The blind dispersion scan. The dispersion step tries only the programmed
  value and its negative.
- Coverage and formal targets. They join CI once every unit runs at the top
  level, which is not the case yet.
- ``make synth`` and ``make pnr`` have not been run through. Synthesis and
  timing after floorplan of ``kb_cmul``, ``kb_cordic``, ``kb_ctl`` and a
  16-point ``kb_fft`` meet 2,604 ps at the slow corner with at least 560 ps
  to spare (``doc/physical.rst``). The layouts of ``kb_ctl`` and
  ``kb_cordic`` had not finished detailed route at the end of the session,
  and the 64-point FFT synthesis ran out of memory on a shared machine.
- ``kb_ram_1r1w`` instantiates only its behavioural model. Nothing maps the
  arrays over 4,096 bits to the platform's memory macros yet, so the flow
  would refuse ``kb_rx``, ``kb_ea`` and ``kb_cpr``.
- The synthesized netlist has not been run from X in Icarus.

Weaknesses
----------

- The FFT error bounds in the FFT chapter were set at about 1.3 times the
  first measured errors, not derived from a rounding-noise analysis.
- The Yosys checks on the large build (``make elab-large``) are not run in
  CI. It was started once in this session on a heavily loaded machine and stopped unfinished after 14 minutes.
- The large-build top-level run (``make -C dv/tb large``) and the large-build
  unit tests have not been run, apart from hand runs of the frame
  synchronizer, frequency recovery and coefficient tests.
- Software rules that the register file does not enforce: ``SYN_KP`` at
  least ``TR_KP - 4``, ``SYN_KI`` at least ``2*SYN_KP - 2``, and ``NU`` either
  0 or at least ``MU + 6``. The loop analyses assume them.
- The fine frequency loop at its reset gains is stable but slow at K = 256.
  The tests use ``FINE_KI`` = 6.
- A change of ``FRAME.SF_WORDS`` while locked makes the frame synchronizer
  lose lock and acquire again.
- The coarse frequency trials of ``fr_acq`` run QPSK only. The design review
  asks for 16QAM too.
- Nothing has been synthesized at full size, so timing at 384 MHz rests on
  the one-multiplier-or-one-add-per-stage rule and the per-unit estimates in
  the unit chapters.

Mutants
-------

The 30 rows of ``dv/mutants/mutants.tsv`` run in ``make mutants``. After the
tests added for them, 25 are killed. The other five are listed in
``dv/mutants/dispositions.txt``:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Mutant
     - Disposition
     - Reason
   * - M03
     - waived
     - The reset value of ``dm_cfg_epoch`` is never read, because
       ``dm_cfg_seen`` is reset with it and forces a latch on the first word.
   * - M19
     - waived
     - The reset value of ``est_in_train`` is overwritten in ``EST_ARMED``
       before ``EST_RUN`` can read it.
   * - M16
     - open
     - Equivalent by argument (a wider sign extension cut back to the same
       width) and by an exhaustive check of the expression, but the eqy proof
       in ``dv/mutants/prove.sh`` did not finish in this session.
   * - M23
     - open
     - Equivalent by argument (a zero constant of another width), but the eqy
       proof did not finish.
   * - M27
     - killed
     - Error-transform saturation in the adaptation unit is no longer
       reported. ``ea_ctl`` now saturates that transform, and with the
       mutant applied by hand it fails on ``a_etx_sat_reported``. The
       mutant has not been rerun through ``make mutants``.
