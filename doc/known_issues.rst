Known issues
============

This list holds every test that fails, every target that is missed, every
feature that is not built yet and every weakness found so far. Each entry
gives its reason and the make target that shows it. The tests named here
are listed in ``dv/known_failures.txt``, run in their targets and are
reported, but do not fail ``make test``.

Failing tests
-------------

Figures are from seed 1 at the small build, on the final tree unless the
entry says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``acq_qpsk``
     - Cold start at Es/N0 9 dB (``make -C dv/tb run``). Tracking after
       291,648 symbols with a BER of 3.6e-3, within its bound of 6.0e-3, but
       the mean LLR toward the sent bit is 59.7 against the 67.5 that the
       demapper chapter gives for the design's own ``dm_snr`` (11.5 % low,
       limit 10 %). The ``dm`` comparison finds no mismatch, so the shortfall
       lies in the noise estimate or the output power that the check assumes.
       MON_SNR reads 9.47 dB on the 9 dB channel, inside the limit of 9.5 dB.
   * - ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``
     - The 9 dB rung in three formats (``make -C dv/tb long``). ``ladder_g``
       tracks after 291,648 symbols with a BER of 3.7e-3 over six
       superframes, within its bound of 6.0e-3, and fails the LLR scale check
       as ``acq_qpsk`` does (57.7 against 65.5, 11.8 % low). It was run alone
       on the binary of ``make -C dv/tb run``, as were the QAM rungs.
       ``ladder_g_16qam`` does not reach tracking within 500,000 symbols, and
       ``ladder_g_64qam`` reaches it after 287,360 symbols and drops it
       within 150 clocks.
   * - ``track_observe``
     - DP-QPSK at 12 dB. Tracking after 364,576 symbols with a BER of
       1.1e-4, within its bound of 1.9e-4, but the mean \|LLR\| of
       superframes 89 and 90 is 69 and 92 against an average of 102. The DD
       error power stays at 12.1 dB through the dip, so its cause is after
       the equalizer and has not been found.
   * - ``rate_max``
     - The largest gains that the register rules allow with DD tracking and
       the rate term (MU = 7, MU_DD = 7, NU = 17). Tracking with no bit error,
       but the ``ea`` comparison differs from the model by up to 2 LSB in W
       once the rate term acts. The adaptation chapter does not state the
       rounding of the rate term exactly enough to decide which side is right.
   * - ``dd_loop``
     - The DD loop measures 77 clocks against the budget of 46 (see missed
       targets).
   * - ``ladder_a_64qam``, ``ladder_c_64qam``
     - Both track and decode with one bit error each (BER 4.3e-6 and 5.4e-6
       against a bound of 2.3e-10). In both the one error is the only LLR of
       exactly zero in the run.
   * - ``span_32``
     - DGD of 4 T on a 32-tap span. MON_DGD reads 3.81 T, 0.06 T outside the
       T/8 of the interface chapter. The ``ea_dgd`` comparison agrees with the
       design within 1 LSB, so the shortfall is in the taps: up to 29 % of a
       set's energy lies beyond 0.45 of the symbol rate, where adaptation
       leaves the taps free. ``span_8`` and ``span_16`` pass.
   * - ``sop_singular``
     - SOP rotation through the singular point at 12 dB
       (``make -C dv/tb corners``). The chain reaches tracking after 227,328
       symbols, then drops tracking and its lock flags during the rotation,
       with a BER of 3.4e-2 over the seven superframes decoded. The
       closed-loop model reaches tracking after 272,576 symbols with a BER of
       1.7e-2 (8.9e-4 at MU_DD = 7) against 1.9e-4, so DD does not follow the
       1 Mrad/s rotation at 12 dB.
   * - ``fo_edge``
     - Frequency offset of -2.5 GHz, the edge of the coarse range, at 10 dB
       (``make -C dv/tb corners``). Tracking after 308,800 symbols with a BER
       of 1.0e-3, but MON_SNR reads 10.73 dB, above the channel Es/N0 plus
       0.5 dB that the verification chapter allows. The mean LLR toward the
       sent bit is 71.4 against 79.2.
   * - ``mon_snr``, ``mon_ber``, ``mon_dgd``
     - Sweeps of ``make -C dv/tb corners`` in which the chain now tracks at
       every point. MON_SNR reads within 0.42 dB of the channel at 8, 11, 14,
       17 and 20 dB, and the pilot error ratio lies within its bound at 8 and
       10 dB before and after CTRL.MON_CLEAR, but at 8 dB both sweeps fail
       the LLR scale check, and ``mon_ber`` fails the pilot Es/N0 estimate at
       8 and 10 dB. MON_DGD reads 0.016 T at 0 and 0.977 T at 1 T, and
       1.801 T at 2 T, 51 T/256 short against the T/8 of the interface
       chapter. ``mon_fo``, ``mon_cd`` and ``mon_synth`` pass.
   * - ``cd_scan``, ``cd_scan_invert``
     - Blind scan with the tone summed over each candidate and a fit of the
       fine pass. MON_CD lands within 128 ps/nm at -9,000 and -2,600 ps/nm
       (52 and 32 ps/nm off), but 1,024 and 1,536 ps/nm off at the range ends
       (plus and minus 12,000), 512 off at 0 and 246 off at 4,400 ps/nm. At
       the range ends the fine window sees one side of the peak and the linear
       tone loss term falls short beyond 10,000 ps/nm. The run at 7,300 ps/nm
       did not reach tracking (it landed within 32 ps/nm in an earlier run on
       this round's design and then lost tracking).
   * - ``tracking_16qam``, ``tracking_16qam_dd``, ``tracking_16qam_rde``, ``awgn_qpsk``, ``awgn_16qam``, ``awgn_64qam``
     - Long runs (``make -C dv/tb long``), not run to the end in this round.
       The ``awgn_*`` runs compare the design with a NumPy receiver of the
       same algorithms on the same link (``dv/py/awgn_model.py``). Their last
       run failed on acquisition or on too few decoded superframes.
   * - ``large_qpsk``, ``large_qpsk_cd``
     - ``make -C dv/tb large`` does not build the large model within 10 GB
       (see weaknesses), so both stay listed. On the binary compiled by hand
       both pass. They reach tracking after 9,383 and 8,444 clocks
       (1,201,024 and 1,080,832 symbols) and decode three superframes with
       no bit error and no pilot error, and every unit comparison passes.
       MON_CD reads 5,000 ps/nm on the second. Their first run failed on the
       ``tr``, ``cd``, ``fft``, ``eq`` and ``ea`` comparisons from the first
       block after the forward transform, because the front-end comparison
       held the small-build latencies of ``kb_cd``, ``kb_eq``, the timing
       detector and the adaptation gradients. It now takes the large-build
       values of the unit chapters.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Fixed-point accuracy, at most 0.2 dB over the double-precision model at BER 1e-2
     - Not measured at the top level, because the ``awgn_*`` runs of ``make -C dv/tb long`` need a chain that holds tracking at low SNR. The back-end model alone is within 0.19 dB (QPSK and 16QAM) and 0.30 dB (64QAM) of theory (``make -C dv/tb model``, ``back_check``).
   * - Tracking at 1 Mrad/s SOP rotation and 500 kHz linewidth, DP-16QAM penalty at most 0.5 dB, no uncorrected slip in 4 million symbols
     - Not measured. ``tracking_16qam_dd`` and ``tracking_16qam_rde`` (``make -C dv/tb long``) run the target as stated, and did not reach tracking at any SNR point in their last run.
   * - DD equalizer loop within 46 clocks
     - Missed. Measured at 77 clocks at the small build by ``dd_loop`` (``make -C dv/tb run``): a decision return of 49 clocks from the back end (frame synchronizer 12, frequency recovery 9, phase search 28), the equalizer 15, and 13 clocks in the adaptation unit. A one-clock gradient does not fit the clock period. The large build is not measured. With the rate term off, DD at its largest step is stable at this delay (``gain_max``), and a register rule keeps the rate term where the root search finds it stable.
   * - Timing loop within 32 clocks at the large build
     - The small build measures 30 clocks (``tr_delay``, ``make -C dv/tb run``). The large build sums to 35 clocks from the unit latencies. The phase margin at the largest gain is 37 degrees there, against 44 degrees at the small build.
   * - 384 MHz at the large build
     - Not shown. ``make synth`` met 2,604 ps on ``kb_ctl``, ``kb_ic_dc``, ``kb_ic_sum``, ``kb_fr_fine`` and the pipelined ``kb_dm_snr`` (+949 ps, -3,049 ps before). ``kb_dm``, ``kb_ic``, ``kb_tr``, ``kb_fs``, ``kb_fr``, ``kb_fs_corr``, ``kb_cpr_window`` and ``kb_ea_pow`` reached the 8 GB memory limit, ``kb_fr_est`` the time limit, and the timing of ``kb_ea_sing`` did not finish. ``kb_cd``, ``kb_eq``, ``kb_ea`` and ``kb_cpr`` were not run as units. The physical design chapter lists a proposed fix for each.
   * - Unit tests within 90 seconds of build and run
     - Missed by several adaptation and phase-search tests, whose build is dominated by Verilator's C++ compile of the transform engines. ``ea_phase`` and ``cpr_slip`` reuse the compiled models of ``ea_cma`` and ``cpr_bps``. ``make unit-tests JOBS=4`` took 1,325 s on a loaded machine.
   * - CI within ten minutes for lint, elab and test
     - Missed. See the verification chapter for the last ``.ci/run`` time. ``make elab`` took 433 s with one unit at a time after the slice loops of ``kb_cpr_score``, ``kb_ea_coef`` and ``kb_ea_center`` became generate loops (``kb_ea`` 797 s down to 101 s). The same change nearly doubled Verilator's lint of the large build (759 s), which is now the slowest static step.
   * - Structural checks of the large build
     - ``make elab-large`` fails. ``kb_cd``, ``kb_ctl``, ``kb_eq``, ``kb_fr``, ``kb_fs``, ``kb_ic`` and ``kb_tr`` pass. ``kb_cpr`` and ``kb_ea`` abort in ``proc_dlatch`` and ``kb_dm`` runs out of memory in the slang frontend, each under the 10 GB limit of the run, at a peak resident set of 8.2, 7.1 and 7.5 GB. The connection run of the top passes when made by hand. The loop run needs every unit's skeleton and was not made. Times and memory are in the verification chapter (structural checks).

Features not built yet
----------------------

- A CMA convergence rule that refuses a poor blind solution. The settling
  rule raises ``ea_conv`` on a cost that has stopped falling, also where the
  equalizer output power is only 0.56 to 0.75, and the chain then fails in
  the frame or switch step. Before the reset values of EQ.MU and
  TR_GAIN.SYN_KI became 7 and 2, this was the common cause of the
  acquisition target, ``fo_edge``, ``sop_singular`` and the monitor points
  that did not acquire. For 16QAM and 64QAM the host must program
  MU = MU_DD = 8, because the reset steps settle too slowly for these
  formats.
- ``make pnr`` past the small blocks and the run of the synthesized netlist
  from X in Icarus.
- The coverage target. It joins CI once every unit runs at the top level.

Weaknesses
----------

- ``make -C dv/tb large`` does not build the large model within 10 GB.
  Verilator takes 12 minutes and 6.2 GB, and stays resident while its
  ``--build`` step compiles four combined files per class, of about 100 MB
  each. With ``JOBS=4`` the build reached 13.8 GB and Verilator was killed.
  Compiled one generated file per process, every file but one fits in
  about 1.2 GB. The one left is the sequential block function that holds the
  phase search scoring, the derotators and transform stages of ``kb_eq``
  and ``kb_ea``, and GCC 12.4 runs out of 10 GB on it at ``-O0`` and at
  ``-O1``. Clang 14 compiles it at ``-O1`` in 16 s and 0.5 GB. The large runs
  therefore used the Verilator output of ``make -C dv/tb large``, compiled
  file by file (most files at ``-O0``) and that one file with Clang. The
  Makefile has not been changed to do this, and a split of the large
  functions by Verilator (``--output-split-cfuncs``) has not been tried.
- The timing lock on noise alone is held off by a thin margin: the
  coherent ratio ends between -0.058 and 0.047 against the entry threshold
  of 1/16 (``timing_lock`` in ``make -C dv/tb model``). The 47-bit compare
  of the coherence test has not been synthesized.
- The DD error path of the adaptation unit has one clock from the frame
  synchronizer's flops through the RAM read and a 13-bit subtract to the
  first butterfly. It has not been synthesized.
- The span constraint drops time-domain differences of up to 7 LSB, so a tap
  outside the span can keep up to 7 LSB (``ea_cons``: 8.8e-4 against a
  bound of 9.8e-4).
- The equalizer keeps converging for about a million symbols after
  tracking starts. Before the band-limited W seed, the 12 dB link gained
  1.4 dB at the phase recovery output over that time.
- The settling rule holds ``ea_conv`` low for at least 2,048 blocks after a
  seed, and from a saddle start on a 30 dB link it rose only after 5,138
  blocks (``ea_phase``).
- The known training and pilot symbols of X average (0.0134, 0.0060), a
  line 36.7 dB below the signal that the conditioner's DC loop removes as an
  offset. This limits X at very high SNR (33.7 dB against 40.9 dB on Y at
  60 dB, ``snr_quiet``).
- With the rate term on, W rotates slowly in CMA and RDE (about 0.3 rad per
  1,000 blocks).
- A blind dispersion scan takes about 20,000 clocks (640,000 symbols) at the
  small build, so an acquisition with the scan cannot meet the
  500,000-symbol target.
- The register rule for DD with the rate term covers the small build at
  every MU_DD and the large build from MU_DD = 8. The large build at
  MU_DD = 7 with the rate term is outside the root search and is not
  refused.
- The dispersion sign trial keeps the programmed sign unless the negative
  tone is more than an eighth larger, so an inverted front end at small
  dispersion (below about 1,000 ps/nm at roll-off 0.1, small build) keeps
  the programmed sign and relies on the frame synchronizer's conjugate
  hypothesis. ``check_tracking_status`` expects CD_NEG whenever the front end
  is inverted and the dispersion is nonzero. No case reaches this today.
- The BER check of the 14 dB link (case ``traffic``) fails on one bit
  error, because its windows of 61,504 to 92,256 bits are shorter than the
  251,937 bits over which one error stays within the bound of 3.97e-6
  (theory at 13 dB). A receiver exactly at that bound would pass
  ``reset_reg`` in 40 % and ``underrun`` in 61 % of seeds. Over seeds 1 to 5
  of both tests (``make -C dv/tb run-list`` with ``SEED`` set), the reset
  values (MU = 7, SYN_KI = 2) failed 3 runs on one error, two of them on
  the shared cold start of seed 5. MU = 10 and SYN_KI = 3, given by two
  field lines added to the case, failed 2, both on the cold start of seed 4. The 17 distinct windows of
  each set, 1,214,704 bits, held 2 and 1 errors (1.6e-6 and 0.8e-6), both
  inside the bound, and every unit comparison of the failing ``reset_reg``
  run of seed 3 (``+compare``) found no mismatch. At these window lengths
  the count that the bound allows with 99 % confidence is 2 errors, which
  is the case's ``max_errors``. Seed 1 passes with either set.
- After the underrun of seed 2 (``underrun`` with ``+seed=2``) the sign
  trial of the re-acquisition took the negative sign on the upright
  1,000 ps/nm link. The chain tracked with no bit error, but STATUS.CD_NEG
  and MON_CD were wrong. The same seed kept the programmed sign with
  MU = 10 and SYN_KI = 3, but the two runs differ from the cold start on, so
  their trials see different noise. Whether the negative tone sum was an
  eighth larger or the programmed one missed TONE_MIN was not found.
- ``ladder_d`` (``make -C dv/tb corners``) passed at MU = 10 and SYN_KI = 3
  and fails at the reset values on one ``ea_dgd`` value of the ``ea``
  comparison, 491 T/256 in the design against 209 in the model at clock
  6,261. The other four values agree, and MON_DGD then reads 491 T/256
  (1.92 T) on the 2 T link. The model's value comes from the taps and the
  frame skew read at clock 6,003, 16 clocks before the frame lock, which the
  design may not use. Which side is wrong was not found. The run made one centring shift. It is not
  listed as a known failure, because it passed before the change.
- ``dd_loop`` locates the W step with the shift of MU_DD alone, but its
  3,000-clock window starts 134 to 268 clocks after the switch to DD and so
  covers most of the 2,048 blocks of the DD entry step. The W register is
  located in 0.425 of the blocks at the reset values and 0.444 with MU = 10
  and SYN_KI = 3, so the test also reports a stage that was not located.
- The sign trials and the scan sum the tone over the second half of the
  settle time, so the units must settle the tone within 32 x CD_SETTLE
  clocks of ``cd_ready``. This does not hold at CD_SETTLE = 1.
- ``kb_ea_pmd`` (MON_DGD) holds a copy of the 4,096 span taps and divides
  with a restoring divider one bit a clock. Its paths (a 62-bit compare and
  subtract a clock, a 14-bit square and compare in the root) have not been
  synthesized, nor have the fit of ``kb_ctl_scan`` (a 37-bit leading-one
  search and shift, a serial divider) and the 37-bit tone compare in
  ``kb_ctl_seq``.
- MON_DGD is formed only while the frame synchronizer holds lock. The
  ``ea_dgd`` comparison checks each change of the monitor, so a run whose
  monitor never changes makes no check. In a diagnostic run of span 8 at
  0.5 T it read 0.34 T.
- The ``ea_entry`` unit test runs on the channel of seed 5. On the channel
  of seed 3 the CMA at MU = 10 stays near 4.8 dB for 2,560 blocks in the
  model and the design alike, and neither DD step recovers it.
- The folds of ``kb_dm_snr`` (shared ``kb_add_tree``), ``kb_cpr_derotate``,
  ``kb_cpr_slip_buf`` (shared ``kb_cpr_turn``) and ``kb_cpr_anchor`` were
  proved equivalent to their former versions by a yosys matched-register
  flow with a four-step induction, which is not committed, so the proofs
  cannot be rerun from the repository. ``kb_cpr_anchor`` at 128 lanes did not
  finish. ``kb_add_tree`` is unsigned and resets its flops, so it does not
  replace ``kb_ic_sum`` without a latency and reset change.
- The frame tracker counts a training hit only where it is the peak of its
  word. In a diagnostic run with the equalizer at 2 to 3 dB it dropped frame
  lock once where the model held it.
- The closed-loop model is optimistic in DD tracking at 9 dB. Its BER is
  0.9e-3 below the design's on ``acq_qpsk`` and 1.2e-3 below on
  ``ladder_g``, outside the binomial intervals, while the entry into
  tracking and the LLR scale agree. The DD decisions are turned back to the
  equalizer output by a measured angle and the fine frequency loop of the
  model has no delay, and which of the two causes the difference was not
  found. The model's double-precision mode covers the butterfly and the
  adaptation only.
- The pilot Es/N0 estimate and the LLR scale take the equalizer output as
  unit symbol power, while CMA holds signal and noise together near unit
  power. At 9 dB with MU = 7 and SYN_KI = 2 the estimate reads 9.58 dB on
  a 9 dB channel, 0.08 dB beyond the check of ``check_tracking_status``.
- The closed-loop model applies a constraint pass at its first clock and
  sets ``cd_ready`` 158 clocks after a change, and the design's first
  dispersion trial lasts up to 142 clocks longer than the model's. Runs that
  depend on the block in which a lock rule is met (``fo_edge``) diverge from
  the design in detail.
- The FFT error bounds in the FFT chapter were set at about 1.3 times the
  first measured errors, not derived from a rounding-noise analysis.
- The fine frequency loop at its reset gains is stable but slow at K = 256.
  The tests use ``FINE_KI`` = 6.
- The back-end comparison allows 3 LSB on the DD decisions and does not
  probe ``cpr_pherr_num``. The LLR scale check assumes unit symbol power, so
  it reads a few percent low while the equalizer output power is low.
- No test reaches the saturation of the monitor counters, which needs
  about 2^30 clocks, and ``mon_ber`` still allows 16 reads for CTRL.MON_CLEAR
  although the interface chapter now states its delay.
- In the two 64QAM rungs at 30 dB the one bit error of each run is the one
  LLR of exactly zero.
- ``kb_ea_coef`` was rewritten with generate loops and checked by its unit
  tests, but not proved equivalent to the former version. ``kb_cpr_score``
  and ``kb_ea_center`` were.
- ``make synth`` leaves out paths launched at a reset before placement by
  matching the reset synchronizer's output name. The ``kb_ea_sing`` run
  writes one input delay for each of its 65,536 tap bits, which is the
  likely cause of its stalled timing.
- ``dv/mutants/prove.sh`` cannot read ``kb_cordic``'s real-valued
  localparam, so a mutant in a module that instantiates it cannot be proved.
- ``kb_cpr_unwrap`` samples ``enable`` only on clocks with ``advance``. When
  ``enable`` is low only in clocks where ``advance`` is low and is high again
  for the next word, that word is not a priming word, and its quadrants
  follow the carry of the words before the gap. In a counterexample of the
  unwrap proof the enable fell for one stalled clock and the next word
  gave quadrants 0x9aeaabef where a priming word gives 0. The carrier phase
  chapter says that the first word after ``seq_cpr_en`` rises only primes
  the carry. Whether ``kb_cpr`` can pass such a short pulse to the unwrap was
  not checked. At the top level ``seq_cpr_en`` stays low for a whole restart,
  far longer than a stall. The proof samples the enable with the words.
- ``kb_pulse_cdc`` drops an event raised between the release of the
  crossing reset (second source edge after both resets are released) and
  the link of its inner crossing coming up (fifth edge). The common blocks
  chapter says that no event is lost while the crossing is out of reset,
  and the control chapter allows only RESTART and MON_CLEAR to be dropped
  for a few cycles after a reset. The core keeps running through a
  register-side reset, so in ``kb_ctl`` a cause raised in the first five
  core clocks after both resets are released can be lost. The proof counts
  events from the fifth edge.
- A register-side reset can be followed by a promotion. In a counterexample
  of an early version of the configuration path proof, a committed set
  reached the shadow (``dst_valid``) in the same instant as ``presetn``
  asserted, ``fs_lock`` fell two core clocks later, and the set was promoted
  on the next clock, because the link of the configuration crossing is seen
  two clocks late. The core then holds the whole committed set, as the
  interface chapter allows, but the commit was not promoted before the reset
  and so should have been aborted by the reading that a commit in flight is
  aborted unless the core has already promoted it.
- The proofs are small. The NCO proof limits the frequency word to 8 signed
  bits, the APB proof is bounded at 8 clocks and follows one staging word,
  and the sequencer bound for the steps after dispersion is bounded at 210
  clocks with fixed timeouts. The crossings are proved alone. Their use in
  ``kb_ctl`` is checked by the same checkers bound to the four crossings of
  ``kb_ctl`` in the ``ctl`` test, and the configuration path proof through
  ``kb_ctl`` reaches only 28 steps and caught none of its planted faults,
  so it is not in ``make formal``. The exits proof of the
  sequencer caught one of 19 planted faults, and the unwrap proof does not
  check the known-symbol and step outputs of ``kb_cpr_unwrap``.
- The top-level ``fft`` comparison (``make -C dv/tb run`` with
  ``+compare``) still takes its limits from the earlier bound table of the
  transform chapter (1.0 LSB rms and 4 LSB with every stage halved, up to
  4.0 and 20 LSB with none halved at 512 points) and not from the derived
  bound that the ``fft`` and ``fft_large`` tests now use.
- The peak bound of the transform is 5.5 standard deviations of a Gaussian
  error, not a worst case. An input whose rounding errors line up on one bin
  can exceed it without a fault in the engine. The largest error of the
  tests reaches 0.68 of it (128-point inverse, no stage halved).
- ``kb_ea_coef`` has no equivalence proof against its version before the
  generate rewrite, because that version does not elaborate at 32 lanes
  within 6 GB (see the verification chapter, refactor equivalence).
  ``make equiv`` therefore fails.

Mutants
-------

The 53 rows of ``dv/mutants/mutants.tsv`` run in ``make mutants``. The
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
     - equivalent
     - A wider evaluation cut back to the same 20 bits. Proved equivalent on
       ``kb_cpr_score`` at the 32 lanes of the small build by the miter of
       ``dv/mutants/prove.sh`` (244 s).
   * - M23
     - equivalent
     - Proved equivalent on ``kb_fr`` at the small build by
       ``dv/mutants/prove.sh`` (264 s).
   * - M53
     - equivalent
     - A zero reset constant two bits short of ``ea_pow_excess``. Proved
       equivalent on ``kb_ea_pow`` at the small build by
       ``dv/mutants/prove.sh`` (52 s).

The whole table took 2,480 s at three jobs on the shared host. Its rows add
up to 7,299 s, about 1,220 s at six jobs, against the 8 minutes aimed at
for ``make mutants`` in CI. The five ``cpr`` rows (400 to 490 s each) and
the five ``cdeq_path`` rows (230 to 280 s each) take most of it, nearly all
in the Verilator compile, and no faster unit test reaches their modules.
The table was not run at six jobs.

The seed word of the first draw (M01 to M30) was not recorded, so that draw
cannot be repeated. The second draw can, from the commands in the table.

M20 now names the first adder of ``kb_add_tree``, the registered adder
tree shared by the demapper's pilot counts and error sum, so the fault
reaches all four trees. M17 of the frame synchronizer is
also named by the ``fs`` comparison in
``ladder_k16``, where pilots fall on lanes other than 0.
