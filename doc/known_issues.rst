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
   * - ``ea_qam`` (unit test)
     - DP-16QAM at 30 dB with MU = MU_DD = 8 (``make unit T=ea_qam``). The
       output reaches the model (decision MSE 0.00147 against 0.00162) and
       its power, but ``ea_conv`` is still low at the end of the 2,500
       blocks, because the settling rule of the CMA flag came after this
       test and needs at least 2,048 blocks and three settled windows. With
       600 more DD blocks the generator draws another channel, on which DD
       at MU 8 sticks at 11.7 dB in the model as in the design, so the
       stimulus was left as it is.
   * - ``acq_qpsk``
     - Cold start at Es/N0 9 dB (``make -C dv/tb run``). Timing locks, the
       CMA step ends on its settling rule and the chain reaches tracking after
       300,224 symbols, but with a BER of 2.1e-2 against a bound of 6.0e-3.
       The CMA step ends before the equalizer is good enough for DD at this
       SNR. A fall bound of 1/32 instead of 1/16 brought the BER to 5.9e-3
       and then failed on MON_SYNTH, and it broke ``reset_core``, so it was
       not kept.
   * - ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``
     - The 9 dB rung in three formats (``make -C dv/tb long``). Not rerun on
       the final tree. They share the cause of ``acq_qpsk``.
   * - ``track_observe``
     - DP-QPSK at 12 dB. Tracking after 364,576 symbols with a BER of
       1.5e-4, within its bound of 1.9e-4, but the mean \|LLR\| of the last
       two superframes is 68 and 90 against an average of 100, which the test
       flags. The cause has not been found.
   * - ``underrun``, ``swap_xy``
     - ``underrun`` re-acquires after the underrun and decodes with no bit
       error, and ``swap_xy`` tracks, but ``synth_word`` is more than 1 ppm
       from the clock offset when it is checked (-16,945 against -21,475, and
       -4,603 against 0). The synthesizer loop is still moving when tracking
       starts. Not confirmed.
   * - ``swap_invert``
     - 12 dB with swapped and inverted polarizations. With the 45 degree
       PHERR_BOUND reset it no longer loses tracking, but the BER is 3.5e-4
       against a bound of 1.9e-4.
   * - ``rate_max``
     - The largest gains that the register rules allow with DD tracking and
       the rate term (MU = 7, MU_DD = 7, NU = 17). Tracking with no bit error,
       but the ``ea`` comparison differs from the model by up to 2 LSB in W
       once the rate term acts. The adaptation chapter does not state the
       rounding of the rate term exactly enough to decide which side is right.
   * - ``dd_loop``
     - The DD loop measures 77 clocks against the budget of 46 (see missed
       targets).
   * - ``ladder_a_16qam``
     - Decodes with no bit error at MU = MU_DD = 8, which the adaptation
       chapter asks the host to program for 16QAM and 64QAM. It fails on one
       ``tr_lock`` mismatch: the design's timing lock rose more than 16 clocks
       away from the model's, at clock 2,670.
   * - ``ladder_a_64qam``, ``ladder_c_64qam``
     - Both reach tracking with BERs of 8.7e-6 and 5.4e-6 against a bound of
       2.3e-10, with the equalizer still settling. ``ladder_a_64qam`` also
       sets STATUS.CD_NEG on an upright front end.
   * - ``ladder_c_16qam``
     - Tracks, but ``fs_lock`` disagrees with the frame model for 32 words at
       clock 6,690 (design 1, model 0).
   * - ``span_8``, ``span_32``
     - Both track. MON_DGD reads 1.20 T for 1 T and 4.15 T for 4 T, outside
       the T/8 of the interface chapter. ``span_16`` passes.
   * - ``sop_singular``
     - SOP rotation through the singular point at 12 dB. The CMA step now
       ends, but the chain does not reach tracking within 500,000 symbols.
   * - ``invert_nocd``
     - 12 dB with Y inverted and no dispersion. Tracks with a BER of 3.1e-4
       against 1.9e-4, and ``synth_word`` is more than 1 ppm off when
       checked. ``invert_both`` now passes.
   * - ``pilot_straddle``
     - Tracks with a BER of 1.9e-2 against 1.9e-4 and sets STATUS.CD_NEG on
       an upright front end.
   * - ``fo_edge``, ``fo_edge_pos``
     - Frequency offset at the edge of the coarse range. ``fo_edge`` does not
       reach tracking within 500,000 symbols. ``fo_edge_pos`` reaches it and
       drops a lock flag, with fewer than four superframes decoded.
   * - ``reset_core_acq``, ``reset_reg_acq``, ``reset_both_acq``, ``reset_core_track``
     - Each re-acquires after its reset and decodes with no bit error, but
       the dispersion sign trial then sets STATUS.CD_NEG on the upright front
       end, and in ``reset_reg_acq`` and ``reset_both_acq`` ``synth_word`` is
       more than 1 ppm off when checked. ``reset_reg_track``,
       ``reset_both_track`` and ``format_change`` now pass.
   * - ``restart``
     - Re-acquires after CTRL.RESTART, then the LLR stream shows framing,
       padding or alignment errors.
   * - ``mon_fo``, ``mon_snr``, ``mon_ber``, ``mon_dgd``, ``mon_synth``
     - Each sweep checks its monitor against the accuracy of the interface
       chapter. The points that track pass (MON_FO within 0.4 MHz at -2.5
       and 0 GHz, MON_SNR within 0.7 dB at 17 and 20 dB, MON_SYNTH within
       0.8 ppm at plus and minus 50 ppm). The others lose tracking or never
       reach it (MON_FO at plus and minus 1.25 GHz and +2.5 GHz, MON_SNR at
       8, 11 and 14 dB, MON_BER at 8 and 10 dB, MON_SYNTH at 0 and plus and
       minus 20 ppm). MON_DGD reads 1.32 T at 0 and 1.50 T at 1 T. Run on a
       tree before the last adaptation and control changes.
   * - ``cd_scan``, ``cd_scan_invert``
     - The blind scan lands 0 to 4,100 ps/nm from the channel, against half
       a scan step. The tone of neighbouring candidates varies by 18 to 27 %
       (one standard deviation), so the 16-block tone average cannot resolve
       a 256 ps/nm step. Run on a tree before the last adaptation and control
       changes.
   * - ``acq_target``, ``acq_k16``, ``acq_k256``
     - The acquisition target (see missed targets). ``acq_k16`` and
       ``acq_k256`` were not rerun.
   * - ``tracking_16qam``, ``tracking_16qam_dd``, ``tracking_16qam_rde``, ``awgn_qpsk``, ``awgn_16qam``, ``awgn_64qam``
     - Long runs (``make -C dv/tb long``), not run to the end in this round.
       The ``awgn_*`` runs now compare the design with a NumPy receiver of the
       same algorithms on the same link (``dv/py/awgn_model.py``). Their last
       run failed on acquisition or on too few decoded superframes.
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
     - Not measured at the top level, because the ``awgn_*`` runs of ``make -C dv/tb long`` need a chain that holds tracking at low SNR. The back-end model alone is within 0.19 dB (QPSK and 16QAM) and 0.30 dB (64QAM) of theory (``make -C dv/tb model``, ``back_check``).
   * - Acquisition from cold start within 500,000 symbols (small build)
     - Missed after two redesigns (the timing lock rule and the CMA settling rule). ``acq_target`` acquired on 0 of 16 seeds, so the worst and median are "not acquired" (``make -C dv/tb long``, run on a tree before the last control changes). The budget is 15,625 clocks. The timing step alone takes 5,000 to 8,800 clocks, the CMA step 3,600 to 8,700, and the frame step was reached at 10,700 to 15,300 clocks. The best single figures are 300,224 symbols for ``acq_qpsk`` at 9 dB (with too many bit errors) and 364,576 to 377,440 symbols on the 30 dB rungs (c) to (f).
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

Features not built yet
----------------------

- A CMA convergence rule that leaves the equalizer good enough for DD from
  9 dB up. The settling rule works at 14 and 30 dB. At 9 and 12 dB the
  step ends too early (above). For 16QAM and 64QAM the host must program
  MU = MU_DD = 8, because the reset steps settle too slowly for these
  formats.
- A DGD monitor within T/8. The tap moments cannot tell DGD from a
  whole-symbol delay difference between the two outputs, which CMA leaves
  free, and the matched filter's spread reads as DGD. The frame
  synchronizer's X to Y delay difference on a new port would resolve it.
- ``make elab-large`` has no verdict. ``kb_ctl``, ``kb_fr``, ``kb_fs``,
  ``kb_ic`` and ``kb_tr`` pass. ``kb_cpr`` and ``kb_ea`` stopped at the
  frontend's unroll limit (now raised in ``syn/elab.sh`` and not rerun),
  ``kb_dm`` ran out of memory in the frontend before its counters became
  trees, and ``kb_cd`` and ``kb_eq`` did not finish.
- The large-build top-level tests ``large_qpsk`` and ``large_qpsk_cd``
  (``make -C dv/tb large``) were not run, because the large model needs
  about 10 GB to build.
- ``make pnr`` past the small blocks and the run of the synthesized netlist
  from X in Icarus.
- Coverage and formal targets. They join CI once every unit runs at the
  top level.

Weaknesses
----------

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
- The STATUS.CD_NEG trial chose the negative sign on an upright link at 0
  and 1,000 ps/nm with K = 256, on ``ladder_a_64qam``, ``pilot_straddle``
  and after several resets on the 14 dB link.
- The frame tracker counts a training hit only where it is the peak of its
  word. In a diagnostic run with the equalizer at 2 to 3 dB it dropped frame
  lock once where the model held it.
- The FFT error bounds in the FFT chapter were set at about 1.3 times the
  first measured errors, not derived from a rounding-noise analysis.
- The fine frequency loop at its reset gains is stable but slow at K = 256.
  The tests use ``FINE_KI`` = 6.
- The back-end comparison allows 3 LSB on the DD decisions and does not
  probe ``cpr_pherr_num``. The LLR scale check assumes unit symbol power, so
  it reads a few percent low while the equalizer output power is low.
- The interface chapter does not state how soon CTRL.MON_CLEAR takes effect
  (``mon_ber`` allows 16 reads), and no test reaches the saturation of the
  monitor counters, which needs about 2^30 clocks.
- ``kb_ea_coef`` was rewritten with generate loops and checked by its unit
  tests, but not proved equivalent to the former version. ``kb_cpr_score``
  and ``kb_ea_center`` were.
- ``make synth`` leaves out paths launched at a reset before placement by
  matching the reset synchronizer's output name. The ``kb_ea_sing`` run
  writes one input delay for each of its 65,536 tap bits, which is the
  likely cause of its stalled timing.
- ``dv/mutants/prove.sh`` cannot read ``kb_cordic``'s real-valued
  localparam, so a mutant in a module that instantiates it cannot be proved.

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
     - equivalent
     - A wider evaluation cut back to the same 20 bits. Proved equivalent on
       ``kb_cpr_score`` at the 32 lanes of the small build by the miter of
       ``dv/mutants/prove.sh`` (244 s).
   * - M23
     - equivalent
     - Proved equivalent on ``kb_fr`` at the small build by
       ``dv/mutants/prove.sh`` (264 s).

M20 now names the first adder of ``kb_add_tree``, the registered adder
tree shared by the demapper's pilot counts and error sum, so the fault
reaches all four trees. M17 of the frame synchronizer is
also named by the ``fs`` comparison in
``ladder_k16``, where pilots fall on lanes other than 0.
