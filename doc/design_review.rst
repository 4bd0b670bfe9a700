Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. Each finding below was worked as a
concrete case and the plan carries its fix. A second reading of the plan
added findings DR-11 to DR-15, and a reading of the acquisition and tracking
decisions added DR-16 to DR-20. The change of the dispersion sign trial to
the phase slope was reviewed the same way from the interface, control and
timing chapters and added DR-21 to DR-25. The last column names the test or
run that covers the finding, or says that it has not been run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Small build at 10,000 ps/nm. Keeping the last S outputs of the folded
       inverse transform uses wrapped input for the last six symbols of
       every block, and an error block of S zeros then S errors sits on the
       same wrong positions.
     - high
     - Keep the middle S outputs (symbols S/2 to 3S/2-1) and place the error
       block as S/2 zeros, S errors, S/2 zeros.
     - Unit test ``cdeq_path``: every output lane at 12,000 and 21,000 ps/nm against the model, and consecutive blocks join with no gap or overlap. At the top level the ``cd`` and ``eq`` unit comparisons of every ``+compare`` run (``ladder_b`` at 5,000 ps/nm). ``ladder_b`` reaches tracking, decodes with no bit error and passes every unit comparison
   * - DR-2
     - Summing ``X(k) X*(k+N/2)`` over all N bins keeps only the real part, so
       there is no early-late information. The sum of the two polarizations'
       tones vanishes at a DGD of 1.5 T for every SOP.
     - high
     - Sum over N/2 bins into a 2x2 tone matrix and drive the loop from its
       determinant, whose magnitude depends on neither DGD nor SOP.
     - Unit tests ``tr_det`` (open loop at DGD 0, T/2 and 1.5 T with random SOP, and the tone level at the scale of ``kb_cd``) and ``tr_loop`` (closed loop with a plant model). Top-level ``ladder_c`` (random SOP, DGD of a quarter span), which passes
   * - DR-3
     - A spectrally inverted front end delivers the conjugate field with
       dispersion of the opposite sign. Programmed compensation doubles it
       and the timing tone disappears.
     - high
     - The dispersion step tries the programmed value and its negative. Below
       SIGN_SLOPE_MAX_PSNM it keeps the sign whose tone phase slope is
       smaller by a margin of 0.2 rad, and at and above it the sign whose
       tone, summed over the second half of the settle time, is larger by
       an eighth. The frame synchronizer's conjugate hypothesis covers small
       dispersion.
     - Unit tests ``cd_coef`` and ``cdeq_path`` (sign trial, -12,000 ps/nm) and ``ctl`` (the sign rule, with tones at and above its margin and a noisy negative tone). Top-level ``invert_y``, ``swap_invert``, ``invert_both`` and ``invert_nocd`` (``make -C dv/tb corners``), which pass
   * - DR-4
     - Small build, 64 training symbols, K = 256, QPSK at Es/N0 7.3 dB. The
       lag-1 estimate has 78 MHz rms error against a pilot loop range of
       24 MHz, so most acquisitions settle on an alias 48 MHz away.
     - high
     - A second training estimate at a longer lag after the coarse
       correction, averaged over superframes where needed, with a stated
       hand-over rule and minimum training length.
     - Unit test ``fr_acq``: 66 QPSK and 20 16QAM trials at K = 16 and 256 up to the coarse range edge, no alias lock. Top-level ``acq_k16`` and ``acq_k256`` (``make -C dv/tb long``), 20 trials each, pass
   * - DR-5
     - After one commit both toggles are 1. A register-side reset alone
       clears the request toggle, and the core copies the default set into
       its active configuration while tracking.
     - high
     - Each crossing is reset as one unit, each side's reset is synchronized
       into the other, a reset never produces a transfer or an event, and an
       outstanding request is aborted.
     - Unit tests ``cdc`` and ``ctl``, top-level ``reset_dr5`` (both one-sided resets after one and two commits, during a transfer and with events pending), ``reset_ports``, ``apb_commit`` and ``apb_irq``. The resets in acquisition and in tracking (``reset_core_acq``, ``reset_core_track`` and the others, ``make -C dv/tb corners``) pass
   * - DR-6
     - QPSK at the BER 1e-2 point misdecides a pilot about 2% of the time.
       With K = 16 a slip decision from one pilot gives thousands of false
       slips in 4 million symbols.
     - high
     - Declare a slip from the mean pilot phase error over M consecutive
       pilots, with a slip buffer of M pilot intervals.
     - Unit test ``cpr_slip``: no slip over 95,520 symbols at Es/N0 7.3 dB, injected slips corrected on X, on Y and on both in one clock. Top-level ``slip_last_pilot`` injects a slip on X and passes. ``mon_slips`` counts and corrects slips on X, on Y and on both in one clock, and passes
   * - DR-7
     - Equalizer rows converged three symbols apart put the X training at
       lane 5 and the Y training at lane 8, so tags and pilot checks are
       wrong on one polarization.
     - medium
     - A lane rotator per polarization with a one-word carry, and its inverse
       on the DD error path.
     - Unit test ``fs_sync``: rows several symbols apart in both directions and across a clock word, and the DD inverse path. The ``fs`` unit comparison at the top level checks the lane alignment on every word
   * - DR-8
     - A 72-clock DD loop leaves about 0.11 rad of Jones error at 0.5 Mrad/s,
       about 1.6 dB for 16QAM.
     - high
     - DD loop budget of 46 clocks at both builds with the DD error taken
       ahead of pilot anchoring and the slip buffer. RDE is the fallback
       tracking mode.
     - Not met. Top-level ``dd_loop`` measures the DD loop at 67 clocks, of which the decision return from the back end is 39 (known issues). ``gain_max`` and ``stab_dd_rate`` show DD stable at its largest step and with the rate term inside the register rule. Top-level ``tracking_16qam_dd`` and ``tracking_16qam_rde`` (``make -C dv/tb long``) not passing
   * - DR-9
     - A constraint pass snapshots W, a restart seeds W ten blocks later, and
       the pass adds a full-size difference to the fresh seed.
     - medium
     - A generation count on W discards stale passes. V is projected in the
       same pass, and re-seeds and centring shifts apply to V too.
     - Unit test ``ea_cons``: a seed in the middle of a pass and one during its reads leave W and V exactly at the seed. At the top level the ``ea`` comparison follows every constraint pass on ``ladder_a`` and ``ladder_b`` with no mismatch. Re-seeds and centring shifts apply to V too (``ea_center``, ``ea_sing``)
   * - DR-10
     - W alone is about 24 kbit at the small build, read and written in full
       every clock, which no RAM macro can serve.
     - medium
     - The 4,096-bit rule applies to arrays accessed by address. W, V and the
       snapshot are flop register files listed with their sizes.
     - Not yet run. W and V are flop files (sizes in the adaptation chapter); no synthesis report yet
   * - DR-11
     - DP-16QAM with QPSK training. Sliced on the 16QAM grid, a training
       point rotated by 26.6 degrees lands exactly on a 16QAM point, so the
       phase search prefers a wrong angle through every training sequence
       and can unwrap into a 90-degree slip.
     - high
     - Training and pilot symbols are sliced against their known QPSK values
       in the phase search and in the DD error.
     - Unit test ``cpr_bps``: 16QAM with QPSK training keeps the phase through training, and the DD tap slices training and pilots on the QPSK grid. Top-level ``ladder_a_16qam`` and ``ladder_c_16qam`` (``make -C dv/tb corners``), which pass
   * - DR-12
     - If the Farrow delay follows the proportional path directly the loop
       has no damping. If it integrates, a sampling-clock offset leaves the
       delay offset for good, and at 20 ppm on the large build it saturates.
     - high
     - The detector error is integrated into the Farrow delay, and a second
       PI filter on that delay drives the synthesizer word, which returns the
       delay to its centre. Both loops are analysed together with the
       synthesizer lag.
     - Unit test ``tr_loop``: 20 and plus or minus 100 ppm, the synthesizer word settles and the mean delay returns below 0.002 sample. Top-level ``tr_gain_max`` holds lock at 50 ppm with the largest gains. ``ladder_d`` (20 ppm, ``make -C dv/tb corners``) passes
   * - DR-13
     - Y inverted at the transmitter, X normal, +1 GHz offset. After the
       frame synchronizer conjugates Y, X carries +1 GHz and Y -1 GHz, and
       one shared NCO phase cannot derotate both.
     - high
     - A polarization that the frame synchronizer conjugated gets negated
       frequency estimates and the negated NCO phase.
     - Unit test ``fr_acq``: X normal and Y conjugated at +1 GHz, and the reverse. Top-level ``invert_y``, which passes
   * - DR-14
     - K = 256, M = 4, 1,024 training symbols. A slip just after the last
       pilot of a superframe is decided only after the training, by which
       time the slipped payload has left the slip buffer.
     - high
     - Training symbols count as known pilots for slip detection, at a
       spacing of at most K, so M pilot intervals always bound the decision
       delay.
     - Unit test ``cpr_slip``: a slip two symbols after the last pilot of a superframe is found at the next training and corrected. Top-level ``slip_last_pilot_k256`` injects the same slip through the channel at K = 256 with 1,024 training symbols (pass), and ``slip_last_pilot`` at K = 32
   * - DR-15
     - At +2.5 GHz frequency offset the timing tone bins of the small build
       move by 13 bins, so a detector that sums only the band-edge bins sees
       noise, and so do the blind scan and the dispersion sign trial.
     - high
     - The tone sums run over every k from 0 to N/2-1.
     - Unit test ``tr_det``: tone and error sign at +2.5 GHz offset. Top-level ``fo_edge`` and ``fo_edge_pos``, which were not rerun on the final tree and failed before it
   * - DR-16
     - Small build at +2.5 GHz, which is 0.20 of the symbol rate. The band
       of a 0.1 roll-off then reaches 0.75 of the symbol rate, while the W
       seed passes only 0.5625, so 17 % of the band starts cut, and CMA runs
       before frequency recovery. A seed open to every bin instead folds
       about 3 dB more noise into each symbol at 9 dB.
     - high
     - The seed is centred on an offset estimate taken before CMA from the
       spectral centroid, or widened to a programmed largest offset, as the
       closed-loop model decides. The specification states the supported
       frequency range of each build.
     - The closed-loop model ruled the seed band out as a cause (verification chapter): a seed over every bin or centred on the offset acquires no more trials. ``acq_target`` with trials at plus and minus 2.5 GHz (``make -C dv/tb long``) and ``fo_edge_pos`` (``make -C dv/tb corners``) pass, ``fo_edge`` fails on its pilot Es/N0 estimate (known issues). The supported frequency range is not yet stated per build
   * - DR-17
     - The timing step ends at 2,600 clocks against a budget and timeout of
       2,500. The restart comes at clock 3,700, and even a perfect second
       pass ends beyond 15,625 clocks.
     - high
     - Timeouts are hang detectors well above the budgets. A failed step
       falls back to the earliest step whose lock was lost (a CMA re-seed
       while timing holds), not to the first step.
     - Timeouts are hang detectors (control chapter, Step budgets). A timeout, tap-centre fault or loss from CMA on returns to CMA with a fresh seed while ``tr_lock`` and the tone hold, at most twice before a restart from the dispersion trials (control chapter, Return to CMA). Checked by ``ctl`` (``make unit T=ctl``) and the ``ctl_seq`` proofs (``make formal``). The CMA quality gate runs only in the closed-loop model (known issues)
   * - DR-18
     - With each budget set at the worst of 16 model runs, a fresh run
       overruns some step with a probability of about 35 % over seven
       steps, while the 16 tuned seeds still pass.
     - high
     - Budgets and gate bounds are tuned on at least 64 seeds, at least 300
       other seeds run in the model with no failure, budgets sit at a stated
       percentile, and the RTL is judged on seeds not used for tuning.
     - The closed-loop model (``make -C dv/model run``) chose MU = 7 and SYN_KI = 2 on 64 trials. The step budgets of the control chapter sit at the 95th percentile of 256 tuning trials (seeds 301 to 316), and 635 of 640 other trials (seeds 401 to 440) acquire within the target, every failure a timing step past its budget (verification chapter, acquisition step budgets). With the timing acquisition gains that the model proposes, which are not in the RTL, 960 of 960 judging trials pass. ``acq_target`` passes 16 of 16 on the design (``make -C dv/tb long``), on trials not used for tuning
   * - DR-19
     - The DD loop of 77 clocks lags a Jones matrix turning 1.3 mrad a clock
       by about 0.13 rad at 45 degrees of phase margin, about 2 dB for
       16QAM, against 0.05 rad at 46 clocks.
     - high
     - The 46-clock budget stands at both builds. The DD error path is
       shortened, or RDE is the 16QAM tracking mode. The target is judged at
       the recommended gains and stability at the largest gain separately.
     - Partly met. ``dd_loop`` (``make -C dv/tb run``) measures 67 clocks against the budget of 46, after the decision return was shortened from 49 to 39 clocks, and a side path in the equalizer's lane order would still need about 22 clocks of return against the 18 that the budget leaves (adaptation chapter, Decision return). With the rate term that the register rule now allows, DD at the recommended MU_DD = 8 and NU = 15 meets the tracking target on the design with 0.335 +- 0.023 dB and no uncorrected slip in 4 million symbols (``make -C dv/tb tracking``). RDE holds no setting on both the static and the rotating link (``tracking_16qam_rde``, known issues), so DD is the recommended 16QAM tracking mode. Stability at the largest gains is given by the root search of the adaptation chapter
   * - DR-20
     - Frame lock needs two superframes. At a superframe of 750 words a
       budget of 1,000 clocks fails two times in three, and every failure
       restarts acquisition, so a long superframe never acquires.
     - high
     - Frame and frequency budgets and timeouts count superframes plus a
       clock allowance, and the specification states the longest superframe
       for which the target is claimed.
     - Partly met. The frame and frequency budgets of the control chapter count superframes plus a clock allowance, and the target is claimed up to SF_WORDS = 256. In the model 317 of 320 trials at SF_WORDS = 256 acquire (``make -C dv/model run CASES=acq_target_sf256``). The timeouts are still counted in units of 64 clocks, and ``acq_target`` at SF_WORDS = 256 has not been run on the design
   * - DR-21
     - Small build, upright front end, 1,000 ps/nm, 14 dB. The tones of the
       two trials differ by about a tenth while one trial window scatters
       by about a tenth, so the margin of an eighth takes the negative sign
       in about 1 trial in 20. At 100 LSB rms the clipping makes the wrong
       sign's tone 1.5 to 1.8 times the right one's.
     - high
     - Below SIGN_SLOPE_MAX_PSNM the trial compares the phase slopes of the
       per-bin tone determinant, which residual dispersion turns and the
       sampling phase, offsets, DGD, SOP, AGC gain and clipping do not.
     - Unit tests ``ctl_sign`` (1,000 decisions on the link's tone and slope model, none negative), ``ctl`` and ``ctl_large`` (the rule at its margin and limit), ``tr_slope`` and ``tr_slope_large`` (``kb_tr_slope`` against its integer reference). Top-level ``cd_sign``, ``cd_sign_invert``, ``cd_sign_restart`` and ``underrun`` (``make -C dv/tb run``) and ``cd_sign_sweep``, ``cd_sign_target``, ``cd_sign_target_invert``, ``cd_sign_levels`` and ``cd_sign_invert_edge`` (``make -C dv/tb corners``), which pass
   * - DR-22
     - Line at +1,000 ps/nm, CD_PSNM = +1,000, upright. A commit of -1,000
       in state 3 is promoted at once, both trials then compensate +1,000
       and show slopes near 0 rad, and the negative sign is used with
       CD_NEG low and a residual of 2,000 ps/nm.
     - medium
     - A change of the active CD_PSNM during the dispersion step restarts
       the trials in state 2, with a row in the table of concurrent
       requests.
     - Not built, because it changes ``kb_ctl`` after its layout (known issues)
   * - DR-23
     - Large build, inverted front end, CD_PSNM = 100 ps/nm. The programmed
       sign's angle is 0.19 rad, within the 0.2 rad margin, so it is kept
       and the residual of 200 ps/nm spreads over about 4 T.
     - medium
     - A margin per build, about 0.05 rad at the large build, checked
       against the large build's angle scatter.
     - Not built and not measured (known issues)
   * - DR-24
     - CD_SETTLE = 509 at the reset TO_CD of 1,024. The two trials need
       more than the shared step time, so the step times out and restarts
       without end.
     - low
     - A register rule that refuses 2 x CD_SETTLE + 16 > TO_CD.
     - Not built (known issues)
   * - DR-25
     - No signal, reset TONE_MIN of 256. The noise tone of about 1,800
       passes TONE_MIN, the folded slope angles are spread over 0 to pi,
       and the negative sign is taken in about 44 % of the trials.
     - low
     - A TONE_MIN above the noise reading in the recommended settings, or
       a coherence test of the slope sum.
     - Not built (known issues)
