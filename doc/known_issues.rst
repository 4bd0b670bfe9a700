Known issues
============

This list holds every test that fails, every target that is missed, every
feature that is not built yet and every weakness found so far. Each entry
gives its reason and the make target that shows it. The tests named here
are listed in ``dv/known_failures.txt``, run in their targets and are
reported, but do not fail ``make test``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``acq_qpsk``
     - Cold start at Es/N0 9 dB. The sequencer stays in the timing step. The
       detector and the lock rule match the timing model bit for bit, and the
       model of the rule does not lock either: its coherence test holds in
       10.5 % of the blocks, with a mean ratio of 0.16 where the timing
       chapter gives 0.56 (0.39 against 0.76 at 14 dB). The lock rule was set
       from floating-point figures that the fixed-point detector does not
       reach on real traffic.
   * - ``ladder_a``, ``ladder_b``
     - Both rungs reach tracking in DD mode and decode every superframe with
       no bit error and no pilot error (``ladder_a``: 5 superframes, 76,880
       bits). They fail only on the ``ea`` and ``fr`` unit comparisons of
       ``+compare`` (see below).
   * - ``reset_core``, ``reset_reg``, ``underrun``
     - The 14 dB link of ``traffic.case`` reaches tracking, but the BER
       before the reset is 9.5e-4 against a bound of 4.0e-6 (theory 2.7e-7
       with the 1 dB allowance), which is a penalty of about 4 dB. The same
       chain reads 17.4 dB of pilot SNR on a 30 dB link. The cause of this
       floor has not been found.
   * - ``track_observe``
     - DP-QPSK at 12 dB does not reach tracking within 500,000 symbols.
   * - ``ladder_c``, ``ladder_d``, ``ladder_e``, ``ladder_f``
     - Each rung reaches tracking in DD mode and decodes four or five
       superframes with at most one bit error (``make -C dv/tb corners``).
       They fail on the LLR scale check (the mean LLR toward the sent bit is
       more than 10 % off the model), on the ``tr`` unit comparison
       (``ladder_d`` to ``ladder_f``), and ``ladder_c`` also on its BER bound
       (one bit error in 61,504).
   * - ``ladder_a_16qam``, ``ladder_a_64qam``, ``ladder_c_16qam``, ``ladder_c_64qam``
     - In ``ladder_a_16qam`` and ``ladder_a_64qam`` tracking is reached and
       then lost, with a BER of 6.5e-2 and 2.1e-1 at 30 dB. The rungs with
       SOP and DGD fail as well. The cause has not been looked for.
   * - ``reset_core_acq``, ``reset_core_track``, ``reset_reg_acq``, ``reset_reg_track``, ``reset_both_acq``, ``reset_both_track``, ``restart``, ``format_change``, ``mon_fo``, ``mon_ber``
     - These start from the 14 dB link of ``traffic.case`` and stop on its
       BER floor (above) before the reset, restart or change, or on too few
       decoded superframes.
   * - ``swap_xy``, ``invert_y``, ``invert_both``, ``swap_invert``, ``invert_nocd``, ``sop_singular``, ``pilot_straddle``, ``fo_edge``, ``fo_edge_pos``, ``mon_snr``, ``mon_dgd``, ``cd_scan``, ``cd_scan_invert``
     - No tracking within the budget (swapped or inverted polarizations,
       SOP rotation, 8 and 11 dB links), or lost before the measured
       superframes. ``cd_scan`` and ``cd_scan_invert`` were not rerun after
       the DD pairing fix.
   * - ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``, ``acq_target``, ``acq_k16``, ``acq_k256``, ``tracking_16qam``, ``awgn_qpsk``, ``awgn_16qam``, ``awgn_64qam``
     - Long runs (``make -C dv/tb long``). They failed before the DD pairing
       fix and have not been run since. ``acq_target`` then reached tracking
       in none of its 16 seeds, so its worst and median counts were both the
       500,000-symbol budget. ``acq_qpsk``, on the 9 dB channel of
       ``ladder_g``, still stops in the timing step.
   * - ``large_qpsk``, ``large_qpsk_cd``
     - Not run. The large-build top-level model (``make -C dv/tb large``)
       was not built in this round.

Unit comparison at the top level
--------------------------------

With ``+compare`` the ``ic``, ``tr``, ``cd``, ``fft``, ``eq``, ``fs``,
``cpr`` and ``dm`` comparisons agree with their models on ``ladder_a``. Two
disagree:

- ``ea`` from the first constraint pass on. The front-end model of the
  adaptation unit does not yet contain the constraint pass, centring and
  re-seed, so it diverges from the design as soon as a pass applies its
  difference. Its DD pairing also still follows the former rule (the k-th
  decision word with the k-th equalizer word), not the 49-clock return.
- ``fr`` on the steps of ``fr_freq``, which the comparison cannot assign to
  a training estimate or a pilot loop update on ``ladder_a``. On the 14 dB
  link the first coarse step was 149,707,008 against a lag-1 estimate of
  169,240,624 from the model. Pairing lane 0 with lane 31 of its own word,
  instead of the previous word, reproduces the design's value, so the
  lane-0 neighbour of the lag-1 product is the suspect. The lag-16 step
  hides the error on that link.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Fixed-point accuracy, at most 0.2 dB over the double-precision model at BER 1e-2
     - Not measured at the top level, because the ``awgn_*`` runs of ``make -C dv/tb long`` need a chain that holds tracking. The back-end model alone is within 0.19 dB (QPSK and 16QAM) and 0.30 dB (64QAM) of theory, and within 0.07 dB of the NumPy receiver on the same symbols (``make -C dv/tb model``, ``back_check``).
   * - Acquisition from cold start within 500,000 symbols (small build)
     - Not met. ``acq_target`` reaches tracking in none of 16 seeds.
   * - Tracking at 1 Mrad/s SOP rotation and 500 kHz linewidth, DP-16QAM penalty at most 0.5 dB, no uncorrected slip in 4 million symbols
     - Not measured, for the same reason.
   * - DD equalizer loop within 46 clocks
     - Missed. As built it is about 79 clocks at the small build, summed from the unit latencies, and the decision return alone is 49 clocks (50 at the large build, from the latency tables, not measured). It has not been shortened. At MU_DD = 7 the loop gain (0.0195) is just under the first-order limit for that delay (about 0.0198).
   * - Timing loop within 32 clocks at the large build
     - The large build sums to 34 clocks. The phase margin at the largest gain is 42 degrees there, against 49 degrees at the 29 clocks of the small build.
   * - Unit tests within 90 seconds of build and run
     - Missed by the adaptation and phase-search tests, whose build is dominated by Verilator's C++ compile of the transform engines.
   * - CI within ten minutes for lint, elab and test
     - Missed. ``make test`` takes about 13 minutes on the 8-core machine and ``make elab`` over 20, because slang spends most of its time on the phase search and the adaptation unit. The whole ``make ci``, with the mutants, took 28 minutes through ``.ci/run`` on a clean clone.

Features not built yet
----------------------

- The DD loop has not been measured at the top level or shortened, and the
  stability of each adaptation mode at its largest step with the delay as
  built has not been shown. RDE stays the tracking mode for 16QAM.
- A closed-loop singularity test, in which both outputs converge to one
  polarization and are separated again. ``ea_sing`` checks the decision and
  the re-seed open loop.
- Coverage and formal targets. They join CI once every unit runs at the top
  level, which is not the case yet.
- ``make synth`` and ``make pnr`` have not been run through. ``make synth``
  now takes the large build unit by unit, and the arrays over 4,096 bits are
  mapped to the ASAP7 register file macros, but no unit of the large build
  has finished synthesis. The earlier figures for ``kb_cmul``, ``kb_cordic``,
  ``kb_ctl`` and a 16-point ``kb_fft`` are in the physical design chapter.
- The synthesized netlist has not been run from X in Icarus.

Weaknesses
----------

- The conditioner's AGC settles at an output power of about 0.78 instead of
  1.0 at the reset ``AGC_SHIFT``. The gain step is below one LSB for most
  words and the arithmetic shift rounds it down, which the model of the
  chapter reproduces (0.75).
- On the 30 dB link of ``track_rde`` the pilot SNR estimate reads 17.4 dB,
  so the chain as a whole leaves about 12 dB of the channel's SNR unused at
  high SNR. The cause has not been looked for.
- ``ea_phase`` passes with little margin: a CMA cost of 0.0185 against its
  bound of 0.02.
- ``dm_pilot_errs`` counts pilot errors before the phase anchor has been
  applied, so the pre-FEC BER monitor includes the acquisition.
- The DGD estimate reads high when the principal states are not a whole
  number of T/2 taps apart (660 against 384 T/256 at 1.5 symbols), and the
  half-sample seed reads as a spread of taps (352 T/256 at zero DGD on
  ``ladder_a``).
- The interface chapter gives units but no accuracy for ``MON_FO``,
  ``MON_SNR`` and ``MON_DGD``. The monitor tests use 10 MHz, 1 dB and 1/8
  symbol.
- A blind dispersion scan takes about 20,000 clocks (640,000 symbols) at the
  small build, so an acquisition with the scan cannot meet the
  500,000-symbol target. The scan step comes from an analytic model of the
  tone and has not been run at the top level.
- The loop-gain rules make every ``TR_KP`` of 18 or more impossible to
  commit, although the field's range is 2 to 24.
- The new adaptation modules have not been synthesized. The four-input W and
  V adder in ``kb_ea_coef``, the moment sums of ``kb_ea_center`` and the
  determinant stage of ``kb_ea_sing`` are likely long paths at 384 MHz, and
  the constraint pass adds an N-point transform engine to ``kb_ea``.
- The FFT error bounds in the FFT chapter were set at about 1.3 times the
  first measured errors, not derived from a rounding-noise analysis.
- ``make elab-large`` has never run to its verdict and is not part of CI.
- The large-build top-level runs and most large-build unit tests have not
  been run.
- The fine frequency loop at its reset gains is stable but slow at K = 256.
  The tests use ``FINE_KI`` = 6.
- The back-end comparison does not check the decision return path, the
  slip pulses and correction, ``cpr_lock`` and ``fr_lock`` exactly. The fs
  mutant M17 is not caught by it, because with K = S every pilot sits on
  lane 0.

Mutants
-------

The 30 rows of ``dv/mutants/mutants.tsv`` run in ``make mutants``, and 26
are killed. The four survivors are listed in ``dv/mutants/dispositions.txt``:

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
       in ``dv/mutants/prove.sh`` has not finished.
   * - M23
     - open
     - Equivalent by argument (a zero constant of another width), but the eqy
       proof has not finished.
