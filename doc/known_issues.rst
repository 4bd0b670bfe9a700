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
   * - ``acq_qpsk``, ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``
     - Cold start at Es/N0 9 dB. The timing step now locks (about 5,100
       clocks, ``make -C dv/tb run``), but the CMA step does not complete.
       Its level test compares the mean CMA error with CMA_CONV, and the
       error of QPSK at 9 dB is about 18,300 against the reset CMA_CONV of
       8192. A reset CMA_CONV of 24576 lets the 9 dB cases reach the switch
       step, where they restart, and makes the CMA step end before the
       equalizer has converged at 14 dB and on the SOP and DGD rungs, which
       then lose tracking in DD. A level threshold cannot serve both, so the
       CMA step needs a rule on the settling of the cost.
   * - ``track_observe``
     - DP-QPSK at 12 dB reaches tracking, with a BER of 9.4e-4 against a
       bound of 1.9e-4 (theory 3.4e-5 with the 1 dB allowance).
   * - ``reset_core``, ``reset_reg``, ``underrun``
     - The 14 dB link of ``traffic.case`` reaches tracking after a CMA step
       of about 4,800 clocks, but the first superframe has a BER of 9.8e-3
       and fewer than three superframes are decoded before the reset, because
       the equalizer is still converging when DD takes over. The same link
       at the start of this round reached tracking with a BER of 9.5e-4.
   * - ``rate_max``
     - The largest gains that the register rules allow with DD tracking and
       the rate term (MU = 7, MU_DD = 7, NU = 17). At the reset CMA_CONV the
       sequencer stays in the phase step with the ``ea`` comparison in
       agreement. In a run with CMA_CONV at 24576 the chain reached tracking
       with no bit error, and the ``ea`` comparison differed from the model
       by up to 2 LSB in W once the rate term acted. The adaptation chapter
       does not state the rounding of the rate term exactly enough to decide
       which side is right.
   * - ``dd_loop``
     - The DD loop measures 77 clocks against the budget of 46 (see missed
       targets).
   * - ``ladder_c``, ``ladder_d``, ``ladder_e``, ``ladder_f``, ``invert_y``, ``swap_xy``, ``invert_both``, ``swap_invert``, ``invert_nocd``, ``pilot_straddle``, ``fo_edge``, ``fo_edge_pos``
     - ``ladder_c``, ``ladder_e`` and ``ladder_f`` reach tracking and decode
       with no bit error, and fail only on the equalizer output power in DD,
       which dips to 0.70 on Y against the 0.75 floor of the check.
       ``ladder_d`` (20 ppm) stays in the phase step, with the X pilots 64 to
       76 degrees off while those of Y are within 11 degrees. The cause has
       not been found. ``invert_y`` and ``swap_xy`` (12 dB) reach tracking
       with a BER of 9.6e-4 against a bound of 1.9e-4, as ``track_observe``
       does. ``invert_both``, ``swap_invert``, ``invert_nocd``,
       ``pilot_straddle``, ``fo_edge`` and ``fo_edge_pos`` were not rerun on
       the final tree.
   * - ``ladder_a_16qam``, ``ladder_a_64qam``, ``ladder_c_16qam``, ``ladder_c_64qam``
     - The equalizer output reaches only 10 to 12 dB from its moments in
       16QAM and 64QAM on the 30 dB link, against about 19 dB in QPSK, which
       is below what these formats need (13.9 and 19.7 dB at BER 1e-2). The
       phase search then slips. The fs and fr comparisons agree with their
       models on these runs, so the loss is ahead of the back end.
   * - ``reset_core_acq``, ``reset_core_track``, ``reset_reg_acq``, ``reset_reg_track``, ``reset_both_acq``, ``reset_both_track``, ``restart``, ``format_change``, ``mon_fo``, ``mon_snr``, ``mon_ber``, ``mon_dgd``, ``mon_synth``, ``mon_slips``
     - These start from the 14 dB link of ``traffic.case`` or from links of
       8 to 20 dB and stop on the convergence after the DD switch (above),
       or on too few decoded superframes. ``mon_slips`` reaches tracking and
       corrects the injected slips, but a superframe after a correction still
       carries 31 bit errors.
   * - ``sop_singular``
     - SOP rotation through the singular point at 12 dB. The CMA error is
       above CMA_CONV, so the sequencer stays in the CMA step. ``ea_split``
       checks the re-seed closed loop at the unit level.
   * - ``span_8``, ``span_16``, ``span_32``
     - Each span reaches tracking. They fail on the MON_DGD accuracy (see
       weaknesses), ``span_8`` also on its BER bound (22 bit errors in
       61,504), and on the equalizer output power in DD (0.70 to 0.73
       against 0.75).
   * - ``cd_scan``, ``cd_scan_invert``
     - Blind dispersion scan at the top level. Not rerun in this round.
   * - ``ladder_g``, ``acq_target``, ``acq_k16``, ``acq_k256``, ``tracking_16qam``, ``tracking_16qam_dd``, ``tracking_16qam_rde``, ``awgn_qpsk``, ``awgn_16qam``, ``awgn_64qam``
     - Long runs (``make -C dv/tb long``). They need acquisition at 9 dB,
       which fails in the CMA step, and were not run to the end in this
       round. ``tracking_16qam`` checks one SNR point in DD only and is kept
       beside ``tracking_16qam_dd`` and ``tracking_16qam_rde``, which run the
       target as the requirements state it.
   * - ``large_qpsk``, ``large_qpsk_cd``
     - Not run (see features not built yet).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Fixed-point accuracy, at most 0.2 dB over the double-precision model at BER 1e-2
     - Not measured at the top level, because the ``awgn_*`` runs of ``make -C dv/tb long`` need a chain that acquires at low SNR. The back-end model alone is within 0.19 dB (QPSK and 16QAM) and 0.30 dB (64QAM) of theory (``make -C dv/tb model``, ``back_check``).
   * - Acquisition from cold start within 500,000 symbols (small build)
     - Not met. The 9 dB cases stop in the CMA step (above). ``acq_target`` was not rerun in this round. Its last run stopped in the timing step on all 16 seeds, before the tone average and the lock rule were changed.
   * - Tracking at 1 Mrad/s SOP rotation and 500 kHz linewidth, DP-16QAM penalty at most 0.5 dB, no uncorrected slip in 4 million symbols
     - Not measured. ``tracking_16qam_dd`` and ``tracking_16qam_rde`` (``make -C dv/tb long``) run the target as stated, and did not reach tracking at any SNR point in their first run.
   * - DD equalizer loop within 46 clocks
     - Missed. Measured at 77 clocks at the small build by ``dd_loop`` (``make -C dv/tb run``), down from 79: a decision return of 49 clocks from the back end (frame synchronizer 12, frequency recovery 9, phase search 28), the equalizer 15, and 13 clocks in the adaptation unit. A one-clock gradient does not fit the clock period. The large build is not measured. With the rate term off, DD at its largest step is stable at this delay (``gain_max``), and a register rule keeps the rate term where the root search finds it stable.
   * - Timing loop within 32 clocks at the large build
     - The small build measures 30 clocks (``tr_delay``, ``make -C dv/tb run``). The large build sums to 35 clocks from the unit latencies. The phase margin at the largest gain is 37 degrees there, against 44 degrees at the small build.
   * - Unit tests within 90 seconds of build and run
     - Missed by several adaptation and phase-search tests, whose build is dominated by Verilator's C++ compile of the transform engines. ``ea_phase`` and ``cpr_slip`` now reuse the compiled models of ``ea_cma`` and ``cpr_bps``.
   * - CI within ten minutes for lint, elab and test
     - Missed. The whole ``make ci`` took 25 minutes through ``.ci/run`` on a clean clone with an empty HOME. ``make elab`` now elaborates each unit on its own, three at a time, and takes as long as ``kb_ea`` alone (797 s in that run). ``make lint`` runs both builds at once (388 s for the large build in that run). The cost is in procedural loops that write about a thousand slices of one vector in ``kb_cpr_score``, ``kb_ea_coef`` and ``kb_ea_center``. Rewritten as generate loops, ``kb_cpr_score`` elaborated in a third of the time in a trial, which was not taken.

Features not built yet
----------------------

- A CMA convergence rule that works from 9 dB to 30 dB in every format
  (above).
- ``make synth`` finished at the large build for ``kb_ctl`` and for three
  reduction trees (``kb_ic_dc``, ``kb_ic_sum`` with 256 inputs,
  ``kb_fr_fine``), all meeting 2,604 ps before placement (physical design
  chapter). ``kb_dm``, ``kb_ic``, ``kb_tr`` and ``kb_fs`` ran out of memory
  within 10 GB, ``kb_fr_est`` and ``kb_ea_pow`` did not finish in 40
  minutes, and ``kb_cd``, ``kb_eq``, ``kb_ea`` and ``kb_cpr`` were not run.
  ``kb_fr`` was refused for two inferred memories over 4,096 bits, which
  are now flat vectors, and has not been run again. ``make pnr`` and the
  run of the synthesized netlist from X in Icarus have not been done.
- ``make elab-large`` has no verdict. ``kb_ctl``, ``kb_fr``, ``kb_fs`` and
  ``kb_eq`` pass, ``kb_ic``, ``kb_tr``, ``kb_cd`` and ``kb_dm`` ran out of
  memory at 5 GB per process, and ``kb_cpr`` and ``kb_ea`` were not run.
- The large-build top-level tests ``large_qpsk`` and ``large_qpsk_cd``
  (``make -C dv/tb large``) were not run. The build of the large model was
  killed for lack of memory while other builds ran.
- Coverage and formal targets. They join CI once every unit runs at the
  top level.

Weaknesses
----------

- The timing lock on noise alone is held off by a thin margin: the
  coherent ratio ends between -0.058 and 0.047 against the entry threshold
  of 1/16 (``timing_lock`` in ``make -C dv/tb model``). The 47-bit compare
  of the coherence test has not been synthesized.
- The DD error path of the adaptation unit now has one clock from the frame
  synchronizer's flops through the RAM read and a 13-bit subtract to the
  first butterfly. It has not been synthesized.
- The span constraint drops time-domain differences of up to 7 LSB, so a tap
  outside the span can keep up to 7 LSB (``ea_cons``: 8.8e-4 against a
  bound of 9.8e-4).
- The equalizer output on the clean 30 dB link settles at about 21.5 dB
  (``snr_floor``, ``make -C dv/tb run-list LIST=snr_floor:snr_floor:snr_a``),
  limited by the 16-tap reset span, the seed's out-of-band noise and the
  constraint pass. The pilot SNR read right after tracking starts is lower
  because the equalizer is still converging.
- With the rate term on, W rotates slowly in CMA and RDE (about 0.3 rad per
  1,000 blocks).
- The DGD estimate reads high (1.27, 1.82 and 3.07 symbols for 1, 2 and 4
  symbols in ``span_8``, ``span_16`` and ``span_32``) and reads the matched
  filter's spread as DGD (336 T/256 at zero DGD).
- The interface chapter gives units but no accuracy for ``MON_FO``,
  ``MON_SNR`` and ``MON_DGD``. The monitor tests use 10 MHz, 1 dB and 1/8
  symbol.
- A blind dispersion scan takes about 20,000 clocks (640,000 symbols) at the
  small build, so an acquisition with the scan cannot meet the
  500,000-symbol target.
- The register rule for DD with the rate term covers the small build at
  every MU_DD and the large build from MU_DD = 8. The large build at
  MU_DD = 7 with the rate term is outside the root search and is not
  refused.
- The STATUS.CD_NEG trial chose the negative sign on an upright link at 0
  and 1,000 ps/nm with K = 256, where the two tones are nearly equal.
- The FFT error bounds in the FFT chapter were set at about 1.3 times the
  first measured errors, not derived from a rounding-noise analysis.
- The fine frequency loop at its reset gains is stable but slow at K = 256.
  The tests use ``FINE_KI`` = 6.
- The back-end comparison allows 3 LSB on the DD decisions and does not
  probe ``cpr_pherr_num``. The LLR scale check assumes unit symbol power, so
  it reads a few percent low while the equalizer output power is low.
- ``make synth`` leaves out paths launched at a reset before placement by
  matching the reset synchronizer's output name.

Mutants
-------

The 30 rows of ``dv/mutants/mutants.tsv`` run in ``make mutants``. The
survivors are listed in ``dv/mutants/dispositions.txt``:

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
     - Equivalent by argument (a wider evaluation cut back to the same 20
       bits). ``dv/mutants/prove.sh`` proves the module equivalent at 1 and
       2 lanes, but the proof at the 32 lanes of the small build did not
       finish.
   * - M23
     - equivalent
     - Proved equivalent on ``kb_fr`` at the small build by
       ``dv/mutants/prove.sh`` (264 s).

M17 of the frame synchronizer is now also named by the ``fs`` comparison in
``ladder_k16``, where pilots fall on lanes other than 0.
