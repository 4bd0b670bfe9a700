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
entry says otherwise. The corner list without the three sign tests, the
fixed-point sweep, the acquisition runs of the long list and the tracking
target were last run on the tree that has the AGC gear and the EQ reset of
MU = 7, MU_DD = 8 and NU = 15 but not the change of the sign trial, called
the tree before the sign trial change below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``
     - The 9 dB rung in three formats (``make -C dv/tb long``). ``ladder_g``
       tracks after 291,648 symbols with a BER of 3.7e-3 over six
       superframes, within its bound of 6.0e-3, and failed the LLR scale
       check (57.7 against 65.5, 11.8 % low) while ``dm_snr`` carried the
       pilot error power, which the MMSE gain of the equalizer keeps at
       ``N / (1 + N)``. ``acq_qpsk``, which failed the same way at 11.3 %,
       passes since the demapper takes that gain out (demapper chapter), and
       ``ladder_g`` was not run again. It was run alone on the binary of
       ``make -C dv/tb run``, as were the QAM rungs.
       ``ladder_g_16qam`` does not reach tracking within 500,000 symbols, and
       ``ladder_g_64qam`` reaches it after 287,360 symbols and drops it
       within 150 clocks.
   * - ``dd_loop``
     - The DD loop measures 67 clocks against the budget of 46 (see missed
       targets).
   * - ``cd_scan``
     - Blind scan at 12,000, -12,000, 0, 4,400 and -7,300 ps/nm
       (``make -C dv/tb corners``). Every value reaches tracking and decodes
       without bit error. On the tree before the sign trial change four
       values land within 61 ps/nm, and -12,000 ps/nm reads -11,857,
       143 ps/nm inside the range. At seed 2 four values land within
       98 ps/nm, and 12,000 ps/nm reads 11,826, 174 ps/nm inside the range.
       ``cd_scan_invert`` passes on the same tree at both seeds (0 to
       96 ps/nm off). On the tree before the AGC gear seed 1 read 153 ps/nm
       off at -12,000 ps/nm and seed 2 134 ps/nm off at 12,000 ps/nm.
   * - ``ctl_scan``
     - The scan unit test sweeps both range ends, 0 and points between at
       both signs at each build, with 20 % tone noise at CD_SETTLE = 64
       (``make unit T=ctl_scan``). Every result matches the bit-exact model.
       With noise at roll-off 0.1 the results scatter by 0.10F (small) and
       0.12F (large), so C/16 = 0.25F is missed by a few scans in a
       hundred. Seed 1 misses once at the large build (13 ps/nm against
       8 ps/nm), seed 2 once at each build (134 and 11 ps/nm), and seeds 3
       and 4 pass.
   * - ``tracking_16qam_rde``
     - RDE tracking of DP-16QAM at the best gains found (MU = 8, NU = 15),
       ``make -C dv/tb tracking``. On the tree before the sign trial change
       the rotating link crosses BER 1e-2 at 15.347 +- 0.015 dB and loses
       tracking at 12.9 and 13.4 dB, and the
       static link loses tracking at every point from 12.9 to 15.9 dB, with
       the sequencer back in CMA, so no penalty is found. The closed-loop
       model behaves the same way, and the interface chapter recommends DD
       for DP-16QAM.
   * - ``cd_scan_acc``
     - Ten blind scans at CD_SETTLE = 64 on the link of the monitor table
       of the interface chapter, with the dispersion drawn within
       +-9,000 ps/nm, each checked against C/16 (128 ps/nm), which is missed
       (see missed targets) (``make -C dv/tb corners``). On the tree before
       the sign trial change, with the present fit and link, one draw in
       ten fails: -6,590 ps/nm reads -6,760, 170 ps/nm off. The ten errors
       are -170, -11, +122, +19, -37, +1, +121, -50, -84 and -44 ps/nm
       (RMS 85 ps/nm). Every draw goes on to
       timing without a restart and tracks after 180,128 to 214,464
       symbols with MON_CD unchanged from the end of the scan.
   * - ``mon_cd_scan``
     - Blind scans on the link of the monitor table with the dispersion,
       front end and sampling phase drawn (``make -C dv/tb corners``, one
       simulation per draw with ``+draw``). Every draw of seeds 1 to 4 lies
       within 600 ps/nm of the dispersion at the ADC and reaches tracking.
       Seed 4 fails on draw 12 (+5,506 ps/nm at the ADC behind the inverted
       front end, phase 0.483 T, MON_CD 124 ps/nm off): its three
       superframes after tracking carry one bit error in 46,128 bits,
       where the BER bound of the link less 1 dB allows none. The cause has
       not been looked into. Seeds 1 to 3 pass.
   * - ``large_tr_gain_max``
     - The link of ``tr_gain_max`` (20 dB, 50 ppm, every TR_GAIN shift at 2)
       on the large build (``make -C dv/tb large``). There is no timing lock
       within 2,000,000 symbols (15,625 clocks). 50 ppm at the large build
       is the phase ramp of 200 ppm at the small build, past the 25 ppm
       that the large build pulls in (timing recovery chapter, Pull-in).
       The closed-loop model with ``--syms 128`` on the same case
       (``make -C dv/model run CASES=large_tr_gain_max SEEDS=1-4
       ARGS="--syms 128"``) drives the word away from the offset in 4 of
       4 seeds, to 87 to 88 ppm from it. The design fails the same way on
       the final tree with the 2-block tone window, and did so before with
       the 8-block window. The stability of the large build's loop at its
       largest gains is shown by ``large_tr_stable`` inside the pull-in
       range.
       ``tr_gain_max`` itself, run on the large binary, also ends without
       timing lock, after its 500,000 symbols (3,906 clocks at the large
       build).
   * - ``tracking_16qam``
     - DP-16QAM over 4 million symbols with the rotation and the phase
       noise, judged on an effective SNR (``make -C dv/tb long``). It was
       not run in this round. The tracking target itself is measured by
       ``make -C dv/tb tracking``.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Tracking at 1 Mrad/s SOP rotation and 500 kHz linewidth, DP-16QAM penalty at most 0.5 dB, no uncorrected slip in 4 million symbols
     - Met on the design at the small build in DD tracking at the recommended MU_DD = 8 and NU = 15, missed in RDE, and not shown at the large build. ``make -C dv/tb tracking`` (seed 1, verification chapter, Tracking target on the design) finds, on the tree before the sign trial change, the static link at 14.484 +- 0.016 dB and the rotating one at 14.778 +- 0.017 dB, a penalty of 0.294 +- 0.023 dB at 95 %, with every point tracking (0.335 +- 0.023 dB before the AGC gear, and 0.329 +- 0.024 dB with the DD loop of 77 clocks before the decision return was shortened). Its slip run at 14.81 dB decoded 4,001,792 symbols with no quarter turn of the decisions against the sent symbols, and MON_SLIPS counted one slip corrected before it reached the output. No slip was seen on the LLR bus, so MON_SLIPS was compared with seen slips only on six injected steps. In the model (``make -C dv/model run CASES=track_16qam_dd`` with ``--sweep``, verification chapter) DD at the recommended MU_DD = 8 and NU = 15 of the small build (interface chapter) needs 0.36 +- 0.06 dB more than the static link at the same gains, in fixed point at 77 clocks with seeds 1 to 8. Against the static link at MU_DD = 10 without the rate term it needs 0.68 +- 0.04 dB, because the strong rate term costs 0.33 dB on the static link. It is also the reset of the small build. It is the only setting of the small build that meets the target, its loop kept a phase margin of only 4.2 degrees at 77 clocks and keeps 5.9 degrees at the present 67 clocks (adaptation chapter, Loop analysis), and the large build's rule refuses it, so the large build has no tested tracking setting. RDE with the rate term holds tracking under the rotation and loses it on the static link at the same gains (MU = 8, NU = 15, every seed up to 15.4 dB), and without it loses tracking under the rotation, so no RDE setting meets the target.
   * - MON_CD within C/16 of the channel dispersion after a blind scan at CD_SETTLE = 64
     - Missed. The scan's result depends on the sampling phase of the ADC against the symbols (weaknesses below). ``mon_cd_scan`` (``make -C dv/tb corners``) draws the dispersion within +-12,000 ps/nm, the front end and the sampling phase on the link of the interface chapter's monitor table, and at seeds 1 to 4 lands within 497 ps/nm of the dispersion at the ADC, 29 of 80 draws beyond C/16. At a single phase ``cd_scan``, ``cd_scan_invert`` and ``cd_scan_acc`` land within 174 ps/nm, and the scan unit test misses 8 ps/nm at the large build with 13 ps/nm. The interface chapter therefore states 600 ps/nm for those links. On links with another tone floor the fit is biased further, because its loss term was fitted to the testbench's tones at 15 dB and one sampling phase (control chapter, Accuracy), and no accuracy is stated for them or for the large build.
   * - DD equalizer loop within 46 clocks
     - Missed. Measured at 67 clocks at the small build by ``dd_loop`` (``make -C dv/tb run``): a decision return of 39 clocks from the back end (frame synchronizer 10, frequency recovery 9, phase search 20), the equalizer 15, and 13 clocks in the adaptation unit. The large build is not measured, and its stage counts give 76 clocks (return 40, equalizer 19, adaptation 17). The budget leaves 18 clocks for the return at the small build and 10 at the large build, fewer than the phase search itself takes (adaptation chapter, Decision return). A one-clock gradient does not fit the clock period. In the closed-loop model the delay acts through the strongest rate term that it leaves stable: at MU_DD = 7 a 77-clock loop loses tracking at 1 Mrad/s with NU = 17, while at MU_DD = 8 and NU = 15 it tracks with 0.36 +- 0.06 dB against the static link at the same gains (see tracking). With the rate term off, DD at its largest step is stable at this delay (``gain_max``), and a register rule keeps the rate term where the root search finds it stable.
   * - Timing loop within 32 clocks at the large build
     - The small build measures 30 clocks (``tr_delay``, ``make -C dv/tb run``) and the large build 35 clocks (``tr_delay`` on the binary of ``make -C dv/tb large``). The phase margin at the largest gain is 41 degrees there, against 44 degrees at the small build.
   * - 384 MHz at the large build
     - Not shown, and ``make synth`` fails. Its one table run on the present RTL (``make synth SYN_JOBS=5``, made beside a ``.ci/run`` on a machine loaded at about twice its cores) finished 52 of its 82 entries with every slack met. ``kb_ic_pol`` (own logic) and ``kb_tr_slope_bank`` have a negative slack. ``kb_ea_center``, ``kb_fs_corr_chunk`` and the own logic of ``kb_fr_est`` stopped at the 30-minute limit of a synthesis, which they met alone in earlier runs (1,053, 1,515 and 1,338 s). The timing runs of ``kb_ea_xdly``, ``kb_ea_coef``, ``kb_ea_grad``, ``kb_tr_slope``, ``kb_cpr_coef`` and ``kb_dm_pack_merge`` stopped at the time limit. ``kb_ic_deskew``, ``kb_tr_farrow``, ``kb_tr_detector`` and the three ``kb_fft`` transforms failed in synthesis, and every parent of a failed entry, up to ``kb_rx``, stopped for lack of its boxes' models. The causes of the synthesis failures were not examined.
   * - Unit tests within 90 seconds of build and run
     - Missed by several adaptation and phase-search tests, whose build is dominated by Verilator's C++ compile of the transform engines. ``ea_phase`` and ``cpr_slip`` reuse the compiled models of ``ea_cma`` and ``cpr_bps``. ``make unit-tests JOBS=4`` took 1,325 s on a loaded machine.
   * - Every cover point of the test plan hit
     - Missed. ``make test`` hits 88 of the 96 functional bins (``make coverage``). Four more (16QAM, pilot spacings 16, 48 and 24) are hit by ``ladder_a_16qam``, ``ladder_k16``, ``ladder_k48`` and ``pilot_straddle`` of ``make -C dv/tb corners``, which CI does not run because each takes nearly a minute. No test hits the two singular bins, because ``sop_singular`` holds tracking at the reset gains without raising the SINGULAR cause. The 64QAM bin is hit by ``ladder_a_64qam`` of the same list, run with coverage on the tree before the sign trial change. The last is the diagnostic bin of a loss with no named cause, which stays empty.
   * - CI within ten minutes for lint, elab and test
     - Missed. Lint, elab and the unit and top-level tests ended 25 minutes into the ``.ci/run`` before this round's changes (verification chapter, Run times), 23 minutes in the run before it. ``make elab`` took 433 s with one unit at a time after the slice loops of ``kb_cpr_score``, ``kb_ea_coef`` and ``kb_ea_center`` became generate loops (``kb_ea`` 797 s down to 101 s). The same change nearly doubled Verilator's lint of the large build (759 s), which is now the slowest static step.
   * - ``make ci`` within half an hour with coverage, proofs and mutants
     - Missed. ``.ci/run`` on a clean clone of the present tree took 2,597 s (43 minutes) (verification chapter, Run times). The run of the previous round took 2,218 s, the one before it 1,980 s and the one before that 1,957 s, of which the mutants took the last 8 minutes. The run before the lane-multiplexer rewrites and the three 128-lane unit tests took 1,790 s, and earlier runs 2,216 s, and 2,263 s on a host shared with other simulations. Coverage adds about a third to the CPU time of the top-level build and doubles that of its simulations.
   * - Structural checks of the large build
     - ``make elab-large`` fails. ``kb_cd``, ``kb_ctl``, ``kb_eq``, ``kb_fr``, ``kb_fs``, ``kb_ic`` and ``kb_tr`` pass. ``kb_cpr`` and ``kb_ea`` abort in ``proc_dlatch`` under the 10 GB limit of the run, at a peak resident set of 8.2 and 7.1 GB. After the rewrites of this round ``kb_dm`` passes alone (1.68 GB) and ``kb_ea`` still aborts (8.3 GB). ``kb_cpr`` whole was not run again. The connection run of the top passes when made by hand. The loop run needs every unit's skeleton and was not made. Times and memory are in the verification chapter (structural checks).

Features not built yet
----------------------

- The CMA quality gate. The settling rule raises ``ea_conv`` on a cost
  that has stopped falling, also where the equalizer output power is only
  0.56 to 0.75, and the chain then fails in the frame or switch step. Before
  the reset values of EQ.MU and TR_GAIN.SYN_KI became 7 and 2, this was the
  common cause of the acquisition target, ``fo_edge``, ``sop_singular`` and
  the monitor points that did not acquire. The gate on the normalized fourth
  moment runs only in the closed-loop model (``--cma-gate 1.4``, QPSK),
  because the adaptation unit forms no fourth-moment statistic. With the
  return to CMA it refuses 1 of 256 tuning trials of ``acq_target_mu7`` and
  none of the 320 judging trials (seeds 441 to 460), and changes no pass
  (verification chapter, Return to CMA and the CMA gate). At MU = 10 and
  SYN_KI = 3 the same bound refuses solutions that would track and passes
  6 of 64 trials of ``acq_target`` against 16 without it, so a fixed bound
  does not suit every MU. Bounds for 16QAM and 64QAM are not set.
- ``make pnr`` fails. Of the blocks of ``syn/layout_small.txt``, only
  ``kb_ctl``, ``kb_cordic``, the 16 x 16-bit ``kb_cmul`` and ``kb_ram_1r1w``
  with one register file macro (earlier runs on the present RTL, not run
  again after the flow's tables and power grid), and ``kb_ea_err``,
  ``kb_ea_center_tap``, ``kb_ea_pow_sq``, the 16 x 9-bit ``kb_cmul``,
  ``kb_tr_loop``, ``kb_ic_dc`` and ``kb_cpr_winner`` are routed, each with
  every net routed, no DRC or antenna violation and every slack met. The
  ``ea_pow`` test on the ``kb_ea_pow_sq`` netlist did not end within its
  hour, and ``kb_cpr_winner`` fails the reset check on its data output,
  which has no reset. No block with a box has been routed, the own-logic
  blocks of ``kb_ea`` still hold boxes that hold boxes, which the power
  grid script stops, and several blocks are past what one layout run can
  route. The figures below for ``kb_fr_fine`` and ``kb_dm_llr`` predate
  their splits.
- ``kb_fr_fine`` (30,568 nets) passes global route but has no routed
  layout. By the memory per net of the routed blocks, its detailed route
  needs 10 to 11 GB, past the 8 GB of one layout run on the shared machine,
  and it stopped out of memory at 90 % of the first iteration (7.8 GB
  resident). ``kb_ctl``, of the same size, was routed under 13 GB at a
  peak of 9.5 GB, and ``kb_fr_fine`` was not run again at that limit. Its
  netlist after global route leaves reset from X with every output known.
  ``kb_fr_fine`` has no unit test of its own.
- The ``ctl`` unit test reads signals inside ``kb_ctl``, so the routed
  ``kb_ctl`` runs the ``regmap`` test instead, which reaches the block
  through its ports only.
- ``kb_dm_llr`` has no routed layout. One lane (25,997 cells) stands for
  the block as its replicated slice. It passes global route (25,078 nets),
  and its netlists after synthesis and after global route pass the
  ``dm_llr`` unit test on four of the 32 lanes. Its detailed route was not run, because at 25,078 nets it
  needs 8 to 9 GB. The 32-lane block (about 830,000 cells) has neither a
  layout nor a synthesis figure.

Weaknesses
----------

- The APB completer of ``kb_ctl`` forms ``pslverr`` and ``prdata``
  combinationally from ``paddr`` and ``pwdata`` in the access phase. That
  path limits ``pclk`` to 333 MHz (interface chapter, physical design
  chapter, Constraints), with 46.6 ps to spare at global route at the slow
  corner. At 500 MHz the synthesized block misses setup by 194.9 ps
  (``make synth SYNTH_UNITS=kb_ctl:SYMS_PER_CLK=32`` with the SDC at a
  ``pclk`` period of 2,000 ps). The top-level tests ``apb_commit_fast`` and
  ``apb_irq_fast`` run ``pclk`` at 1,999 ps, above the stated rate, which
  the simulation does not check.

- The fixed-point accuracy target is measured against the closed-loop model
  with ``--double``, which holds only the butterfly and the adaptation in
  double precision (``make -C dv/tb awgn``, verification chapter). The dispersion
  multiply, the back end and the demapper keep their fixed-point widths in
  both modes of the model, so their share of the design's loss is seen only
  against theory and the NumPy receiver. At the reset gains the model needs
  0.38, 0.50 and 1.21 dB more than theory in QPSK, 16QAM and 64QAM, where
  the NumPy receiver of the design's algorithms needs 0.15, 0.45 and
  0.68 dB.
- The constraint pass reads V at the LSB of W through a 16-bit window, so a
  part of V above 2^-6 saturates the read (adaptation chapter, Span
  constraint). The old read, 16 times coarser, saturated at 2^-2. No run
  has shown V near that limit, and the read saturation does not reach
  ``ea_sat``.
- The return to CMA of ``kb_ctl_seq`` is checked by ``ctl`` against a
  clock-by-clock model that was written together with the RTL change, and
  by the ``ctl_seq`` proofs. No closed-loop trial of ``acq_target_mu7``,
  ``fo_edge``, ``sop_singular`` or ``ladder_g`` times out or loses lock while
  timing holds, so in the model the return acted only after the one refused
  CMA solution. At the top level ``track_loss`` (after its pilot-error,
  pilot-tag and frame losses), ``center_loss`` and ``phase_timeout`` make
  returns, and ``phase_timeout`` also checks that the timeout after two
  returns restarts in dispersion. ``seq_timeout`` makes returns from its CMA,
  frequency and switch timeouts but does not check where the sequencer goes.
  ``kb_ctl_seq`` was not run through ``make synth`` after the change.
- The DC limits of ``kb_ic_dc`` are reached in ``ic_limits`` only at a DC
  shift of 0 on the unit ports, which the register file refuses. Their
  lines count as covered, but no legal setting of the receiver reaches
  them.
- ``make -C dv/tb large`` needs ``clang++-14`` and stops with a message
  where it is missing. GCC 12.4 runs out of 10 GB at ``-O0`` and at ``-O1``
  on the generated file that holds the sequential block function of the
  phase search scoring, the derotators and the transform stages of
  ``kb_eq`` and ``kb_ea``. The model is compiled at ``-O0``, because Clang at
  ``-O1`` needs minutes for each of the largest generated files. A split of
  the large functions by Verilator (``--output-split-cfuncs``) has not been
  tried.
- Noise lowers the timing detector gain g below the range of 0.94 to 1
  that the loop analysis of the timing recovery chapter takes. With the
  reciprocal table and the acquisition gains, g over the last 256 blocks
  of the timing step of ``acq_target_mu7`` (9 dB) spans 0.29 to 0.88 in the
  model. At the reset gains and at the largest gains the outer phase margin is 39 degrees at
  g = 0.6, 34 degrees at g = 0.45 and 26 degrees at g = 0.3
  (``python3 dv/py/tr_margins.py --gains 0.6 0.45 0.3``).
- The pull-in range of plus or minus 100 ppm of the timing recovery chapter
  is met only by the noise-free ``tr_loop`` test. In ``timing_lock`` with
  noise and the reciprocal table as built, 39 of 48 runs at plus and minus
  100 ppm track within 32,768 blocks, the others drive the word away from
  the offset, and the check fails at +100 ppm on missed lock (timing
  recovery chapter, Pull-in). These runs used the default gains throughout,
  without the acquisition gains.
- The pull-in ranges of the timing recovery chapter have little margin on
  the noise-free plant, and the large build has less than the small build
  because its loop is 2 clocks longer with the window included. In the
  noisy front-end model the large build does not reach its range in every
  run either (timing recovery chapter, Pull-in).
- The ``tr_loop_large`` testbench with its offset raised to plus and minus
  26 ppm at the largest acquisition gains drives the word away from the
  offset, and ``tr_lock`` is high for 3,674 and 2,394 of the last
  4,000 clocks. The cause was not traced.
- The 2-block tone window of the large build lowers g at low SNR below that
  of the small build (timing recovery chapter, Pull-in).
- At the large build the tone sums four times as many bins, and
  ``tr_tone`` saturates at 65535 on a clean link (``tr_loop_large``, the
  closed-loop model with ``--syms 128`` on ``large_reset``, and MON_TONE
  in ``large_reset``). The front-end comparison of ``make -C dv/tb large``
  reports a mean unclipped tone of 81,440 to 221,099 while the loop runs. The
  error normalization uses the unclipped average and
  is not affected, but TONE_MIN, the dispersion sign trial and the blind
  scan see a clipped tone at the large build.
- The timing lock on noise alone is held off by a thin margin: the
  coherent ratio ends between -0.069 and 0.054 against the entry threshold
  of 1/16 (``timing_lock`` in ``make -C dv/tb model``).
- The DD error path of the adaptation unit has one clock from the frame
  synchronizer's flops through the RAM read and a 13-bit subtract to the
  first butterfly. At the large build it meets the clock before placement
  when timed across the ``make synth`` runs of ``kb_ea_dd`` and the first
  butterfly, but the joined netlist has not been timed and has no layout.
- ``kb_ea_dd`` meets the clock before placement at the large build
  (``make synth``) with one pair of address counters per group of eight or
  nine macros, but each address net still reaches its macros unbuffered, and
  no placement of the block has finished to time them buffered.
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
- At the largest DD gains that the rules allow at the small build
  (MU_DD = 8, NU = 15) the loop keeps a phase margin of 4.2 degrees and a
  gain margin of 1.6 dB at lambda = 2.5, and the blind rule leaves the large
  build at MU = 7 and NU = 13 with 1.8 degrees and 0.7 dB (adaptation
  chapter, Loop analysis). DD at MU_DD = 7 without the rate term is still
  allowed at the large build, where the root search finds it beyond its
  limit for lambda above 2.3.
- Below SIGN_SLOPE_MAX_PSNM the sign trial compares the phase slopes of
  the two trials with a margin of 0.2 rad. In the closed-loop model
  (``make -C dv/model run`` with ``--sign-stop 1`` and the ``--cd``,
  ``--adc-rms`` and ``--invert`` options of the verification chapter,
  Dispersion sign trial in the model) two classes still go wrong. On an
  upright front end at 0.5 LSB rms and 100 to 600 ps/nm the negative sign
  is taken in 2 of 192 runs on the 20 dB link and 3 of 144 on the 9 dB
  target link. At that level the ADC is nearly a three-level quantizer
  whose distortion favours the negative sign, and the tone rule does worse
  there (53 and 18 wrong). Behind an inverted front end at 1,000 ps/nm,
  2 of 32 runs keep the programmed sign, and at 1,200 ps/nm none do. A
  margin of 0.25 rad would take 3 of 96 and 3 of 96 wrong at 0.5 LSB rms
  against 3 and 9 at 0.2 rad, and was not taken because ``kb_ctl`` had been
  laid out with 0.2 rad.
- The tone magnitudes of two trial windows differ by less than their
  scatter below about 2,000 ps/nm (standard deviation 0.096 of the ratio
  at zero dispersion on the 14 dB ``traffic`` link, from the data pattern
  and the noise in the tone estimate), and ADC clipping at 100 to
  128 LSB rms makes the wrong sign's tone 1.5 to 1.8 times the right one's.
  This is why the slope decides below SIGN_SLOPE_MAX_PSNM. At and above it
  the tone rule decided every run of the model right.
- A commit of a new CD_PSNM between the two trials gives the wrong sign.
  With the line at +1,000 ps/nm, CD_PSNM = +1,000 and an upright front end,
  a commit of -1,000 during state 3 is promoted at once (the frame is not
  locked), so the negative trial compensates +1,000 again and both slopes
  lie near 0 rad. The negative sign is then used, CD_NEG stays 0 and the
  residual is 2,000 ps/nm. The tone rule had the same fault, and the
  interface chapter's table of concurrent requests has no row for it. The
  proposed fix, a restart to state 2 when the active CD_PSNM changes during
  the dispersion step, changes ``kb_ctl`` and is not built.
- At the large build the margin of 0.2 rad covers 105 ps/nm, so behind an
  inverted front end below that the programmed sign is kept and the
  residual of up to 210 ps/nm spreads over about 4 T, more than an
  equalizer span of 8 taps takes with DGD beside it. At the small build the
  margin covers 421 ps/nm and a residual of about 1 T. A smaller margin for
  the large build (0.05 rad) was proposed and not checked against the large
  build's angle scatter, and no large-build sign test exists.
- The two trials share the step timer of TO_CD x 64 clocks and need about
  CD_SETTLE x 128 + 431 clocks, so at the reset TO_CD a CD_SETTLE of 509 or
  more times out and restarts without end. No register rule ties the two
  fields.
- On noise alone ``tr_tone`` reads about 1,800, above the reset TONE_MIN of
  256, so both trials pass the tone check and the folded slope angles are
  spread over 0 to pi. The negative sign is then used in about 44 % of the
  trials, and STATUS.CD_NEG and the CD_NEG cause are raised on a dark link.
  A TONE_MIN above the noise reading avoids this.
- ``kb_tr_slope`` has not been synthesized or timed. It holds 27,648
  flip-flop bits at the small build and 110,592 at the large build, and
  at the large build its last stage adds four partial sums and the running
  sum in one clock.
- The model's slope window starts from the conditioner's ready and
  ``cd_ready`` and its 8-block grouping is not aligned with the design's,
  so the top-level tests compare sign decisions and not slope sums.
- The fine frequency loop can lock on an alias at twice R_s / K when the
  coarse estimate lies at the edge of the hand-over rule (frequency
  recovery chapter). Before the AGC gear, trial 6 of ``acq_k256`` (7.33 dB,
  K = 256, channel seed 6001) locked about 97 MHz from the offset and stayed
  in the phase step until the 500,000 symbols were spent, because the reset
  TO_PHASE of 65,536 clocks is a hang detector. It passed from two other
  random initial states, so one alias lock was seen in 60 trials. On the
  tree before the sign trial change all 20 trials of ``acq_k256``, of
  ``acq_k16`` and of ``acq_target`` acquire (``make -C dv/tb run-list``
  with ``EXTRA=+trials=20``, verification chapter, Timing acquisition
  gains). Before the reciprocal table and the TR_ACQ gains the model missed
  in 5 of 640 trials of ``acq_target_mu7`` (seeds 401 to 440) and in 3 of
  320 at SF_WORDS = 256, each in the timing step, and those seeds were not
  run again.
- With the AGC gear, ``make -C dv/model run CASES=acq_target`` acquires
  within the target in 16 of 16 trials (median 262,976 and worst 353,088
  symbols) but fails trial 2001 on its BER of 6.02e-3 against the bound of
  6.00e-3 over two frames. The design passes the same 16 trials (README,
  acquisition target).
- The Gram-Schmidt and DC loops of the input conditioner have no
  acquisition gear, so with I/Q imbalance or a DC offset the output power
  can still move during the sign trials. This was not measured on a link
  with imbalance or offset.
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
- ``dd_loop`` locates the W step with the shift of MU_DD alone, but its
  3,000-clock window starts 134 to 268 clocks after the switch to DD and so
  covers most of the 2,048 blocks of the DD entry step. The W register is
  located in 0.425 of the blocks at the reset values and 0.444 with MU = 10
  and SYN_KI = 3, so the test also reports a stage that was not located.
- The sign trials and the scan sum the tone over the second half of the
  settle time, so the units must settle the tone within 32 x CD_SETTLE
  clocks of ``cd_ready``. This does not hold at CD_SETTLE = 1.
- ``kb_ea_pmd`` (MON_DGD) holds a copy of the 4,096 span taps and divides
  with a restoring divider one bit a clock.
- The scan measures the timing tone while the Farrow delay and the
  synthesizer word are held, so at whatever sampling phase the ADC clock
  has, and on a link without clock offset that phase stays put through the
  scan. The block loss of the tone moves with that phase (control chapter,
  Block loss), and so does the result, by up to about 390 ps/nm at the
  small build in ``dv/py/scan_tone_loss.py --floor`` and up to 497 ps/nm
  off the channel in ``mon_cd_scan``. This is the main part of the scan's
  error at the small build, and the stated accuracy carries it. Averaging
  the tone over the sampling phase during each candidate, for example with
  a fixed offset of the synthesizer word through the dispersion step, is
  expected to take it out, because the term turns once per symbol of
  phase. This is neither modelled nor built. The sign trial also
  measures the tone while the timing loop is held, and whether its
  decisions move with the sampling phase has not been measured.
- The scan's loss term is 0.89 of the block loss of the loss script, a
  scale fitted to the logged fine-pass tones of ``cd_scan`` and
  ``cd_scan_invert`` at 15 dB on the small build (0.81 to 0.99 over the
  eight points away from zero), all at one sampling phase. The tone floor
  that sets it changes with the SNR, and the large build uses the same
  scale without a measurement. A change of 0.06 in the scale moves a
  result at the range end by about 70 ps/nm.
- The free content that ``ea_dgd`` adds to the tap sets (random from
  0.45 R_s to R_s, 29 % of the energy at span 32 and the same energy per tap
  at the shorter spans) is a model of what the top level showed, not a
  measurement of its shape. Over 16 seeds of that model the band-limited
  rule in floating point ends up to 40 T/256 from the DGD, beyond T/8,
  against 23 T/256 at the seed of the test.
- MON_DGD is right only once the frame synchronizer holds lock, because
  the skew is 0 before. The ``ea_dgd`` comparison checks each change of the
  monitor, so a run whose monitor never changes makes no check.
- The ``ea_dgd`` comparison pairs each change of the monitor with the pass
  whose ``moments_valid`` came 249 clocks earlier, with ``moments_valid``
  placed at L + 6 clocks after the last W read. Both figures were measured
  at the small build (the ``ea_dgd`` unit test and the span cases). At the
  large build the same pairing holds in the three runs of
  ``make -C dv/tb large``, within 1.09 T/256 of the model.
- The ``ea_entry`` unit test runs on the channel of seed 5. On the channel
  of seed 3 the CMA at MU = 10 stays near 4.8 dB for 2,560 blocks in the
  model and the design alike, and neither DD step recovers it.
- The adaptation chapter gives no clock for ``moments_valid``, on which
  ``kb_ea_pmd`` samples ``fs_skew``. The ``ea_dgd`` comparison therefore
  accepts the skew of any clock from the inverse transform of the last W
  set to the end of the pass, so a unit that samples the skew anywhere in
  that window passes.
- The ``dm`` comparison accepts ``dm_snr`` within 5 % or 16 LSB of the
  model estimate of any of the last twenty clocks, because a restart moves
  the estimate far within the latency of the unit (14 or 15 clocks). A
  ``dm_snr`` that lags by up to twenty clocks therefore passes, and the
  check is made only every 1,024 words.
- ``kb_add_tree`` is unsigned and resets its flops, so it does not replace
  ``kb_ic_sum`` without a latency and reset change.
- The restart of the noise estimate on a rise of ``seq_dm_en`` changed the
  function of ``kb_dm_snr`` after its fold. ``make equiv`` proves the present
  module against the one before the fold, so it cannot pass for
  ``kb_dm_snr`` any more, and the results of the refactor equivalence table
  in the verification chapter were taken before the restart. ``make equiv``
  was not rerun on this tree.
- The frame tracker counts a training hit only where it is the peak of its
  word. In a diagnostic run with the equalizer at 2 to 3 dB it dropped frame
  lock once where the model held it.
- The EQ reset has the rate term on at the smallest NU of the DD rule
  (MU_DD = 8, NU = 15 at the small build and 16 at the large build), so the
  small build's DD loop keeps a phase margin of at least 5.9 degrees over
  the range of lambda at reset (adaptation chapter, Loop analysis). NU = 16
  would keep 13.0 degrees and holds ``sop_singular`` in the model with a
  loss of 0.58 dB against 0.41 dB.
- The rate term of the reset costs 0.13 dB on the static DP-QPSK link in the
  closed-loop model (``awgn_qpsk``, verification chapter, DP-QPSK under
  rotation at the reset gains). On the design the fixed-point sweep, the
  acquisition target, ``acq_k16``, ``acq_k256``, the monitors and the
  corner list less its three sign tests were run again at the present
  reset, at seed 1 on the tree before the sign trial change, and the README
  and the verification chapter give those figures. The design crosses BER
  1e-2 0.17, 0.18 and about 0.71 dB later than at MU_DD = 10 without the
  rate term in QPSK, 16QAM and 64QAM. The large build has run no closed
  loop at its reset NU = 16.
- The closed-loop model is optimistic in DD tracking at 9 dB. Its BER is
  0.9e-3 below the design's on ``acq_qpsk`` and 1.2e-3 below on
  ``ladder_g``, outside the binomial intervals, while the entry into
  tracking and the LLR scale agree. The DD decisions are turned back to the
  equalizer output by a measured angle and the fine frequency loop of the
  model has no delay, and which of the two causes the difference was not
  found. The model's double-precision mode covers the butterfly and the
  adaptation only.
- The noise estimate and the level scale of the demapper take out the gain
  ``1 / (1 + N)`` of an MMSE equalizer, which is the gain of DD tracking.
  Under RDE tracking (TRACK_RDE) the output power is held near one and the
  gain is ``1 / sqrt(1 + N)``, so at 9 dB the estimate reads 0.14 dB low
  and the parts are scaled up 6.5 % too much. ``track_rde`` runs at 30 dB,
  where both errors are below 0.1 %, and no test measures this at low SNR.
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
- The words that enter the demapper between the rise of ``seq_dm_en`` and
  the first update of the noise estimate with pilots take the gain of the
  old estimate. The restart reaches the gain about 16 clocks after the
  first pilot word, so if the enable rises within that time of a
  superframe start, or in its training words, the first payload words of
  that superframe are scaled low. In the runs above the enable rose 88
  clocks before a superframe start, and no test places it closer.
- ``make synth`` leaves out paths launched at a reset before placement by
  matching the reset synchronizer's output name.
- The divider and root of ``kb_ea_pmd``, the fit of ``kb_ctl_scan``, the
  tone compare of ``kb_ctl_seq``, the determinant and norm of
  ``kb_ea_sing`` and the coherence compare of the timing lock rule are timed
  at the large build before placement only, with ideal clocks and no wire
  load (``make synth``). None of these modules has a layout.
- ``ctl_scan`` fails when it is built with coverage. The scan at
  3,439 ps/nm (roll-off 0.1, noise 0.2) lands 140 ps/nm off against a bound
  of 128, and 94 ps/nm off without coverage, because the instrumented model
  draws its random initial state in another order. The test therefore runs
  without coverage (``dv/unit/coverage_off.txt``). Its margin at that point
  depends on the initial state.
- The loss causes in the coverage report are inferred by the checker from
  the conditions seen in the last four clocks of tracking, not read from the
  sequencer. A loss with two conditions in those clocks is counted once,
  for the first in the checker's order.
- The COMMIT bin of ``cg_cause`` is counted from a model of the commit
  transfer on the handshake of the configuration crossing in
  ``kb_ctl_regs``, not from IRQ_STATUS. A register file that raised COMMIT
  on another edge, or not at all, would still be counted. ``apb_commit``
  checks the COMMIT cause itself.
- ``seq_timeout`` leaves out the phase step, which on its 30 dB link ends
  about 30 clocks after it starts, before the shortest timeout of 65
  clocks. ``phase_timeout`` times it out at PILOT_K 256, where the step was
  seen for 69 clocks between status polls, and takes 85 clocks in the
  closed-loop model. A faster phase search at that spacing would make the
  test fail, not pass wrongly.
- ``center_loss`` relies on the taps of its link settling with their
  centroid more than one tap from tap 0, so that a commit of CENTER_WIN 1
  gives a fault. The centroid is -1.31 taps in the closed-loop model at
  seed 1, and the design's centroid is not read. At another seed, or after
  a change of the centring rule, the test may see no fault.
- ``timing_loss`` holds the timing loops with their smallest gains before
  the clock step, so it shows the coherence rule of ``tr_lock`` and the loss
  that follows, not a loss at the reset gains, where the loops follow a
  clock step within their range. In the closed-loop model a step of 10 ppm
  or more with the loops held ends tracking on pilot phase errors first,
  because the equalizer does not follow the timing drift fast enough.
- The instrumented top-level model needs up to 4.0 GB for one C++ compile
  job with four jobs, and 4.5 GB with two, because Verilator puts the C++
  into one file per job. On the shared machine two compiles with four jobs
  were stopped by the kernel for lack of memory, and one unit test build
  (``ea_cma``) too. The build then ran with two jobs. CI builds the top
  level with as many jobs as there are cores, and its peak memory at eight
  jobs has not been measured.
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
- Two entries of one slip queue can start in the same word when the pilot
  spacing is three words or more (K of 96 or more at the small build) and
  the second correction starts at an unwrap step after the newest known
  symbol of the first. The second entry then takes effect from the next
  word, as the carrier phase recovery chapter states, and
  ``correction_in_time_x`` or ``correction_in_time_y`` of
  ``kb_cpr_slip_checker`` would fire, because it treats any entry applied
  after its start word as late. No test or proof drives that input, and the
  correction check is not part of the ``cpr_slip`` proof.
- The slip queue bound takes the framing's known symbol at least every 256
  symbols as given (carrier phase recovery chapter, Slip queue). If the
  frame synchronizer passed no known symbol for more than half the position
  range (1,024 words at the small build) while ``seq_cpr_en`` stays high, an
  unwrap step from before the gap would look ahead of the buffer output and
  hold its entry. No test drives such a gap.
- ``make equiv`` was not run after the slip queue was made deeper. It
  cannot pass for ``kb_cpr_slip_buf``, because its row in
  ``dv/equiv/folds.txt`` compares the module with its version before an
  earlier refactor, which had the queue of eight entries.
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
- ``kb_ea_coef`` was rewritten with generate loops and checked by its unit
  tests, but has no equivalence proof against its version before the
  rewrite, because that version does not elaborate at 32 lanes within 6 GB
  (see the verification chapter, refactor equivalence). ``make equiv``
  therefore fails. Since the rewrite the unit also stops adding V on the
  first clock after NU changes to 0, so a proof against the former version
  would now have to allow that difference. ``kb_cpr_score`` and
  ``kb_ea_center`` were proved equivalent after their rewrites.
- Every ``Equivalent`` result of the refactor equivalence table was taken
  with the ``sat`` strategy of eqy first, which passes a partition that holds
  a register of the former version without checking it (see the
  verification chapter, refactor equivalence). The configurations no longer
  use it, and those rows have not been run again.
- Of the equivalence proofs for the large-build splits, only ``kb_fr_fine``,
  ``kb_ea_sing`` and ``kb_ea_center`` have passed. ``kb_ic_deskew`` finds 14
  bits of ``dsk_s1_taps`` that differ from the former version, which is not
  yet explained. ``kb_dm_llr_lanes`` was not decided in 15 minutes,
  ``kb_tr_farrow`` ran out of memory at 3 GB, and the other nine have no
  result (see the verification chapter, refactor equivalence).
- The window ends of the rewritten ``kb_cpr_window`` have no completed
  equivalence proof against the former wide shifts. Every other partition
  of the module was proved, and the window ends matched the former version
  in a Verilator comparison at 32 and 128 lanes (see the verification
  chapter, refactor equivalence). ``make equiv`` therefore fails for it.
- ``kb_fs_corr``, ``kb_dm_pack`` and ``kb_dm_llr`` were rewritten without a
  proof against their former versions (``make equiv`` was not run for them),
  and ``kb_ea_coef``, ``kb_ea_cons`` and ``kb_cpr_score`` have no proof row.
  They rest on their unit tests, the new 128-lane tests and the top-level
  tests.
- Of 23 one-line faults planted by hand in copies of the rewritten
  ``kb_fs_rot``, ``kb_dm_pack`` and ``kb_cpr_window``, two survived both the
  new and the former unit tests: one in the reset branch of the packer's
  third-stage flags and one in the zero extension of the window's score
  input. Neither has been examined for equivalence.
- With the lane multiplexers the Verilator models of these modules grew
  5 to 12 times (the ``cpr_window`` test from 20 to 160 s on a loaded
  machine), so the unit and top-level builds take longer.
- The one-lane synthesis runs of ``kb_cpr_score``, ``kb_cpr_derotate`` and
  ``kb_dm_llr`` leave out the buffer trees that carry the test angles, the
  phase, the format and the gain to all 128 lanes.
- The acquisition step budgets are set at the 95th percentile of the
  model's step lengths, because the 99th percentiles of the tuning trials
  sum to 15,967 clocks at the default superframe, above the 15,625 of the
  target. The timing step alone overruns its budget in 6.1 % of the judging
  trials and the CMA step in 0.8 %.
- Every reset timeout is 65,536 clocks, more than four times the whole
  acquisition target. The reset values are therefore hang detectors only,
  and an acquisition that needs a timeout cannot meet the target. In the
  closed-loop model, timeouts at 1.5 times the step budgets expire on none
  of the 320 judging trials of ``acq_target_mu7``, with and without the
  return to CMA. They were not run on the design.
- The phase search derotates by the angle of its winning slot, so its
  phase error reaches half a step, 2.8 degrees at 16 angles. On DP-64QAM at
  30 dB this costs about 0.5 dB over the four superframes of rungs (a) and
  (c) in the closed-loop model, and up to 3 dB in a superframe whose phase
  lies between two slots. Without noise the phase search output reads
  29.8 dB against 32.0 dB at the equalizer output (verification chapter,
  SNR loss of DP-64QAM at 30 dB). The 64QAM rungs at 30 dB therefore
  program 32 angles and SWITCH_SETTLE = 32, and with that switch step the
  step budgets of the control chapter sum to 119 clocks more than the
  acquisition target. An angle refined between the winning slot and its
  neighbours is built in neither the model nor the design.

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
