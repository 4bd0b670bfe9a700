Verification
============

The receiver is verified at its ports by a C++ testbench built around the
Verilator model of ``kb_rx``. The testbench and the reference models are
written from the interface chapter, the register map and the unit chapters,
without reference to the RTL. Where the two disagree, the specification
decides which is fixed.

Testbench
---------

The testbench drives both clock domains from one event loop in picoseconds.
``clk`` has a period of 2,604 ps. ``pclk`` has a period of 9,973 ps by
default, asynchronous to ``clk`` and starting 331 ps after it, and any other
period can be given with ``+pclk_ps``. Inputs are driven just after the
rising edge of their clock and outputs are sampled just before it. With
``+trace=N`` a test logs STATUS, IRQ_STATUS and the timing, frequency and
SNR monitors every N clocks while it waits for tracking.

.. list-table::
   :header-rows: 1

   * - Component
     - Source
     - Behaviour
   * - Transmitter
     - ``dv/tb/channel.cpp``
     - Random data bits, the superframe of the interface chapter with the
       training and pilot LFSRs, Gray mapping, root-raised-cosine shaping
       with roll-off 0.1 over 64 symbols at four samples per symbol. The
       frame configuration can change at a chosen superframe.
   * - Channel
     - ``dv/tb/channel.cpp``
     - Dispersion, DGD between two random SOPs, SOP rotation, laser phase
       noise and frequency offset, applied in that order. Swapped
       polarizations and a spectrally inverted front end are options.
   * - ADC
     - ``dv/tb/channel.cpp``
     - Four lanes sampled by a 32-tap Kaiser-windowed sinc interpolator at
       times set by the clock offset and the synthesizer, a delay per lane,
       white Gaussian noise per lane, and rounding to 8 bits with clipping.
   * - Synthesizer
     - ``dv/tb/sim.cpp``
     - Takes ``synth_word`` on ``synth_valid`` and follows it with a
       first-order lag of 64 clocks.
   * - APB requester
     - ``dv/tb/sim.cpp``
     - One APB4 transfer at a time in the ``pclk`` domain, with random
       ``pprot`` in the register tests. A transfer that is not complete
       after 64 ``pclk`` cycles is an error.
   * - Decoder
     - ``dv/tb/decoder.cpp``
     - Collects the words of each superframe from ``llr_sof``, finds the
       transmitted superframe by its bits, and counts bit errors, framing
       errors, non-zero padding and per-lane errors.
   * - Watchdog
     - ``dv/tb/sim.cpp``
     - A cycle limit per test, set from its acquisition and measurement
       budget. Reaching it fails the test.

The channel uses these conventions, which the unit chapters must match:

- Dispersion multiplies the field by ``exp(+j*pi*lambda^2*D*f^2/c)`` at
  1550 nm, so a positive ps/nm value is compensated by the programmed value
  of the same sign.
- The noise on each lane has variance ``1/(Es/N0)`` against a signal of
  variance 0.5 per lane, which gives the stated Es/N0 in the band of the
  symbols. The ADC gain puts the lane rms at 24 LSB.
- A lane skew delays that lane. The testbench programs IC_SKEW_INT so that
  the receiver delays each lane by the largest skew less its own.
  Fractional skew is left at zero in every top-level run, because a
  residual skew between I and Q is not something a 2x2 equalizer can
  remove.
- The clock offset makes the ADC sample faster than twice the symbol rate
  by the stated ppm, so the timing loop must drive ``synth_word`` negative.

The following checks are made on every clock of every top-level test.

.. list-table::
   :header-rows: 1

   * - Check
     - Reference
   * - ``llr_valid`` low while ``rst_n`` is low
     - Interface chapter, LLR bus and resets
   * - ``llr_sof`` only with ``llr_valid``
     - Interface chapter, LLR bus
   * - ``synth_word`` zero while ``rst_n`` is low, and changed only with ``synth_valid``
     - Interface chapter, sampling-clock control word
   * - Every APB transfer completes with no wait state
     - Register file
   * - No assertion fails and no ``$stop`` is reached
     - Bound checkers

Reference models
----------------

The transaction-level C++ model in ``dv/model`` holds the framing, both
LFSRs, the Gray mapping, the max-log LLRs, the LLR packer and the register
file with its field ranges. The double-precision NumPy and SciPy model in
``dv/py/kbmodel.py`` implements the same framing and channel, and an ideal
receiver with the algorithms of the design: dispersion compensation, a 2x2
T/2 equalizer adapted by CMA and RDE and then decision-directed with the
carrier phase put back, differential frame synchronization, frequency
recovery from the training and the pilots, blind phase search with pilot
anchoring over four pilots, and nearest-point decisions. A variant of that
receiver adds a root-raised-cosine matched filter to the dispersion
compensation, 64 test angles and a longer window, and serves as the check
against theory.

The models are checked by two runs of the ``run`` target. Both run in about
a minute and a half in total.

.. list-table::
   :header-rows: 1

   * - Run
     - Check
     - Bound
     - Measured
   * - ``model_check``
     - C++ superframes (all formats) against the NumPy framing and mapping
     - exact
     - exact
   * - ``model_check``
     - C++ packer against the NumPy packer, words and ``llr_sof``
     - exact
     - exact
   * - ``model_check``
     - Register model resets and implemented bits against the register map
     - exact
     - exact
   * - ``model_check``
     - Noiseless C++ ADC samples (4,000 ps/nm, 1.5 T DGD, 2 Mrad/s SOP
       rotation, 1.1 GHz offset, 80 ppm clock offset, lane skew) against
       the NumPy channel
     - below -45 dB
     - -68 dB
   * - ``model_check``
     - DP-QPSK through the noisy C++ channel at the BER 1e-2 point, NumPy
       receiver, SNR penalty against theory
     - -0.25 to 0.5 dB
     - 0.11 dB
   * - ``py_ber``
     - Symbol-level AWGN for each format at BER 1e-2 and 1e-3
     - 4 standard deviations
     - within
   * - ``py_ber``
     - Whole NumPy chain with the matched filter at the BER 1e-2 point,
       penalty for DP-QPSK, DP-16QAM, DP-64QAM
     - 0.3, 0.6, 0.6 dB
     - 0.04, 0.49, 0.43 dB
   * - ``py_ber``
     - Whole NumPy chain with the algorithms of the design, DP-QPSK
     - 0.7 dB
     - 0.14 dB

``check_ber.py --long`` also runs the design's algorithms for DP-16QAM and
DP-64QAM. Their penalties are the reference for the fixed-point accuracy
target and are not yet reliable, because the blind equalizer of the model
does not always converge on DP-64QAM in a record of ten superframes.

Top-level tests
---------------

Each test runs from a random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with seed 1, assertions on, and writes
``<name> PASS`` or ``<name> FAIL`` to ``results.txt``. A test whose binary
is missing, that crashes or that reaches its watchdog fails. Channel and
register settings come from ``dv/tests/cases/<case>.case``. Every traffic
case sets FR.FINE_KI to 6, the value that the frequency recovery chapter
tests with, and leaves the other fields at their reset values. Bounds on the
BER are the theoretical BER at the channel Es/N0 less a penalty.

.. list-table:: Tests of the ``run`` target at the small build
   :header-rows: 1
   :widths: 12 40 26 22

   * - Test
     - Checks and stimulus
     - Pass bound
     - Covers
   * - ``model_check``, ``py_ber``
     - The model checks above
     - As above
     - Reference model
   * - ``apb_reset``
     - Every register after both resets, an access in the first ``pclk``
       cycle after ``presetn`` and after ``rst_n`` end, STATUS idle, a
       register reset alone returning staging and IRQ_ENABLE to defaults
     - Exact values, no PSLVERR, no wait state
     - Register map, resets
   * - ``apb_rw``
     - Random in-range writes with reserved bits set, every field at both
       limits and one step outside, all 16 strobe patterns, writes to
       read-only registers, unmapped and misaligned addresses
     - Exact against the register model
     - Register map, PSLVERR, PSTRB
   * - ``apb_commit``
     - Two back-to-back commits (the second with ENABLE), COMMIT_BUSY, the
       COMMIT cause, CFG_VALID, a staging write during a commit, a commit
       during a core reset
     - Second commit refused and its whole CTRL write discarded, busy
       clears within 400 reads, the commit in reset completes
     - Commit, DR-5
   * - ``apb_irq``
     - IRQ_ENABLE, a cause behind its enable, W1C with zero data and with
       byte 0 not strobed, ``irq`` as a level, a core reset alone
     - Exact, ``irq`` within 4 ``pclk``, no cause from the reset
     - W1C, interrupt, DR-5
   * - ``apb_commit_fast``, ``apb_irq_fast``
     - The two tests above with ``pclk`` at 1,999 ps, faster than ``clk``
     - As above
     - Clock ratio
   * - ``acq_qpsk``
     - Cold start in DP-QPSK at Es/N0 9 dB, 5,000 ps/nm, 2 T DGD (a
       quarter of the 16-tap span), random SOP, 2.0 GHz offset, 20 ppm
       clock offset, integer lane skew, then ten superframes of BER, and
       the tracking status below
     - Tracking within 500,000 symbols, BER at most 6.0e-3 (theory
       2.4e-3, 1.0 dB), clean LLR framing, LOCK raised
     - Target 2 (one trial), DR-1, DR-2, end-to-end BER
   * - ``reset_core``
     - ``rst_n`` alone for 16 clocks off the clock edge in mid-superframe,
       an access in the first cycle after it, staging kept, no cause bit
       set, re-acquisition without any register write, MON_ACQ cleared
     - Tracking again within 500,000 symbols, at most 2 bit errors in 3
       superframes at 14 dB
     - Core reset, DR-5
   * - ``reset_reg``
     - ``presetn`` alone for 6 ``pclk`` in tracking, an access in the first
       cycle after it, staging back to defaults, then the same set
       re-committed
     - No superframe lost or mis-decoded, tracking kept, no cause raised
     - Register reset, DR-5
   * - ``underrun``
     - ``adc_valid`` low for one clock in tracking
     - UNDERRUN and LOSS causes, ``irq``, one more restart in MON_ACQ,
       tracking left within 512 clocks, no LLR word until tracking again,
       re-acquisition
     - Underrun
   * - ``track_observe``
     - DP-QPSK at 12 dB for eight superframes, monitors read and logged
     - Per-lane bit errors within 5 standard deviations of the mean, mean
       LLR magnitude of each superframe within 10 % of the average, no
       superframe skipped, no SLIP, LOSS or TIMEOUT cause, MON_SLIPS zero,
       MON_CLEAR clearing MON_PILOT_CNT without disturbing tracking
     - Phase continuity, output power, slips

Every test that reaches tracking also checks the status and monitors
against the channel: every lock flag set, CD_NEG and both FS_CONJ flags
equal to the inversion of the front end, EA_MODE at DD (or RDE where the
case sets TRACK_RDE), MON_CD equal to the dispersion with the chosen sign,
``synth_word`` and MON_SYNTH within 1 ppm of the word that cancels the clock
offset, at least one entry into tracking in MON_ACQ, and the pilot error
ratio MON_PILOT_ERR / MON_PILOT_CNT within the QPSK bound plus four
standard deviations. The pilot Es/N0 estimate ``65536 / MON_SNR`` must lie
between the channel Es/N0 plus 0.5 dB and the channel Es/N0 less the
penalty and 1 dB. In DP-QPSK the mean LLR taken toward the sent bit must be
within 10 % of the mean that the demapper chapter gives for the noise in
MON_SNR, ``8/N`` quarter nats per unit of the received part, saturated to 8
bits. It also checks that no LLR word came more than 528
clocks before STATUS first showed tracking, which is the polling interval
and the snapshot delay.

The end-to-end BER bound of ``acq_qpsk`` is 1.0 dB, which holds the 0.2 dB
fixed-point target, the 0.14 dB of the double-precision model, and the
equalizer and phase noise of a receiver that has only just converged. The
fixed-point target itself is measured by the ``awgn_*`` runs.

.. list-table:: Corner runs, ``make -C dv/tb corners``
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Stimulus
     - Covers
   * - ``swap_invert``
     - Swapped polarizations and an inverted front end at 10,000 ps/nm
     - Swap and inversion, DR-3, DR-7
   * - ``invert_nocd``
     - Inverted front end with no dispersion
     - DR-3
   * - ``fo_edge``
     - -2.5 GHz offset, 1.5 T DGD, -20 ppm clock offset
     - Offset at the edge of the range, DR-2
   * - ``sop_singular``
     - SOP rotation at 1 Mrad/s with 1 T DGD
     - Rotation through the singular point, DR-9
   * - ``pilot_straddle``
     - Pilot spacing 24 in a 96-word superframe, so pilots fall on every
       lane and across block boundaries
     - Pilot across the overlap-save boundary
   * - ``format_change``
     - DP-QPSK to DP-16QAM committed half way through a superframe, the
       transmitter switching at the next one
     - Format change with traffic
   * - ``restart``
     - CTRL.RESTART in tracking and again during re-acquisition
     - DR-9

Every corner run uses the BER bound and LLR framing checks of ``acq_qpsk``.

.. list-table:: Long runs, ``make -C dv/tb long``
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Measures
     - Bound
   * - ``acq_target``
     - Twenty cold starts at 12,000 ps/nm, 2 T DGD, random SOP, an offset
       drawn in plus or minus 2.5 GHz and 50 ppm clock offset
     - Every trial tracking within 500,000 symbols (target 2)
   * - ``acq_k16``, ``acq_k256``
     - Twenty cold starts at the QPSK BER 1e-2 point with pilot spacing 16
       and 256
     - No trial locked on an alias (DR-4)
   * - ``tracking_16qam``
     - DP-16QAM at 16.54 dB over 4 million symbols with 1 Mrad/s SOP
       rotation and 500 kHz linewidth, against the same link static
     - Penalty at most 0.5 dB, no superframe above 10 % errors (target 3,
       DR-6, DR-8)
   * - ``awgn_qpsk``, ``awgn_16qam``, ``awgn_64qam``
     - AWGN only at the theoretical BER 1e-2 point, twenty superframes
     - Penalty at most 0.4, 0.6 and 0.8 dB, the model penalty plus 0.2 dB
       (target 1)

``make -C dv/tb large`` builds the large build and runs ``large_qpsk``, a
cold start in DP-QPSK at 12 dB with 2,000 ps/nm, 1 T DGD and 1 GHz offset,
with the bounds of ``acq_qpsk``.

Internal properties
-------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Seen at the ports
     - Needs an internal probe for
   * - Equalizer output power
     - Mean LLR magnitude per superframe in ``track_observe``
     - The normalized level itself
   * - NCO and phase-search continuity
     - Per-lane bit errors in ``track_observe``, which show a step of more
       than about 20 degrees at a lane or block boundary
     - Smaller steps, and the NCO phase of each lane
   * - Pilot phase error
     - No LOSS or SLIP cause, no burst of errors in a superframe
     - The error against its bound

Unit comparison
---------------

With ``+compare`` the testbench checks the front-end units at their
boundaries inside ``kb_rx``. The checker ``kb_rx_probe_front`` is bound into
``kb_rx`` and exposes the boundary wires and the active configuration. On
every rising edge of ``clk`` the models in ``dv/model/rx_front.cpp`` take the
words and fields that the RTL took, and their outputs are compared with the
RTL outputs. Every unit is compared open loop: where a loop closes through
other units, the model takes the loop input that the RTL observed, so one
faulty unit does not make the units after it disagree. A mismatch prints the
unit, the clock, the word, the lane and both values, and the test fails. The
back-end comparison is called from the same hook.

.. list-table::
   :header-rows: 1
   :widths: 10 30 16 26 18

   * - Unit
     - Model input, as observed
     - Compared
     - Model and tolerance
     - Delay used
   * - ``ic``
     - ADC word taken with ``seq_run``, IC fields
     - ``ic_x``, ``ic_y``
     - Integer model of the chapter with its own loops, 3 LSB per component
     - 8 clocks from ``adc_valid``
   * - ``tr``
     - ``ic_x``, ``ic_y``, ``tr_farrow_mu`` of the same clock
     - ``tr_x``, ``tr_y``
     - Bit-exact
     - 5 clocks
   * - ``tr``
     - ``cd_x``, ``cd_y``, ``seq_tr_en``, TR_KP, TR_KI
     - ``tr_farrow_mu``
     - Bit-exact
     - Error applied 9 clocks after ``cd_valid``
   * - ``tr``
     - As above, TONE_MIN
     - ``tr_tone``, ``tr_lock``
     - Exact value within 2 clocks, lock within 16 clocks
     -
   * - ``cd``
     - ``tr_x``, ``tr_y``, FFT_FWD, the bank live since the last rise of ``cd_ready``
     - ``cd_x``, ``cd_y``
     - Bit-exact transform and multiply, coefficient from the rounded CORDIC angle, 1 LSB plus ``|X| 2 sqrt(2) / 16384``
     - 15 clocks
   * - ``fft``
     - The same blocks through a double-precision DFT and the exact coefficient
     - ``cd_x``, ``cd_y``
     - Accuracy bound of the block FFT chapter for the scaling in use, plus 0.5 LSB and ``|X| 2 sqrt(2) / 16384`` for the coefficient, rms bound plus 0.5 LSB per block
     - 15 clocks
   * - ``eq``
     - ``cd_x``, ``cd_y``, ``ea_w`` of the same clock, FFT_INV
     - ``eq_x``, ``eq_y``
     - Bit-exact
     - 15 clocks
   * - ``eq power``
     - ``eq_x``, ``eq_y`` while ``ea_conv`` is high
     - Mean power per polarization over 256 words
     - 0.75 to 1.25
     -
   * - ``ea``
     - ``eq_x``, ``eq_y``, the spectrum of the same block, ``fs_dd`` words, ``seq_ea_mode``, ``seq_ea_seed``, EQ and FFT_ERR fields
     - ``ea_w``
     - 24-bit W and V words of the chapter, top 16 bits within 1 LSB
     - Blind gradient 17 clocks after ``eq_valid``, DD gradient 15 clocks after ``fs_dd_valid``

The output power bound covers the CMA fixed point of DP-QPSK down to an
Es/N0 of 8 dB (0.80) and decision-directed operation up to 20 dB. After a
change between hold, the blind errors and DD, the ``ea`` model restarts from
``ea_w`` 24 clocks later, because the blocks dropped in flight depend on the
pipeline position. The ``ea`` comparison also checks that every ``fs_dd``
word has its equalizer word still held, which is the pairing rule of the
adaptation chapter.

The models are checked against NumPy and SciPy by ``front_check`` in the
``model`` target (``dv/model/front_vectors.cpp`` and
``dv/py/check_front.py``). The block transform meets the accuracy table of
the block FFT chapter at both sizes of each build, the dispersion
coefficients are within 0.63 LSB of the exact phase, the interpolator is
within 0.57 LSB of cubic Lagrange interpolation, and the butterfly, the blind
errors and a W update agree with double precision within 1 LSB. The
conditioner reaches 2.0 % EVM after 1,500 words at shift 4.

A ``+compare`` run of ``reset_core`` takes about 11 s against 7 s without it.

Mutants seen by the comparison
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each mutant was applied to a copy of the RTL outside the repository and
``reset_core`` was run with ``+compare``. The ``tr``, ``cd``, ``eq`` and
``fft`` rows were drawn for this check with the filters and operators of
``draw.sh`` from the data lines of one unit, and they are not rows of the
mutant table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Mutant
     - Result
   * - ``ic``
     - M11 (``kb_ic.v`` line 67)
     - Named by ``ic`` at clock 306 (a word one clock early, then every word), no other unit beyond the unmutated run
   * - ``ea``
     - M27 (``kb_ea_etx.v`` line 84)
     - Not run, the build did not finish in the session
   * - ``tr``
     - ``kb_tr_loop.v`` line 170
     - Not run
   * - ``cd``
     - ``kb_cd_coef.v`` line 131
     - Not run
   * - ``eq``
     - ``kb_eq_fold.v`` line 70
     - Not run
   * - ``fft``
     - ``kb_fft_butterfly.v`` line 126
     - Not run

Results on the current design
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Small build, seed 1, ``+compare``.

.. list-table::
   :header-rows: 1

   * - Comparison
     - ``reset_core`` (14 dB)
     - ``acq_qpsk`` (9 dB)
   * - ``ic``, ``cd``, ``eq``
     - No mismatch, ``ic`` within 2 LSB
     - No mismatch, ``ic`` within 2 LSB
   * - ``fft``
     - 7,174 blocks within the bound, rms 0.99 LSB
     - 15,651 blocks within the bound, rms 0.98 LSB
   * - ``tr``
     - Interpolator, delay and tone exact. ``tr_lock`` rises up to 200 clocks before the model. The coherence rule holds in 86 % of blocks, mean coherent ratio 0.39
     - Interpolator, delay and tone exact. Neither lock rises. The coherence rule holds in 10.5 % of blocks, mean coherent ratio 0.16
   * - ``ea``
     - W exact in CMA and DD. The first ``fs_dd`` word arrives after 5,450 equalizer words, and its decisions belong to the word 48 words back
     - W exact, no DD phase reached
   * - ``eq power``
     - 0.80 to 0.82 in CMA, 0.35 after the DD switch
     - No window, ``ea_conv`` never high

The coherent ratio is the 256-block mean of the real part of the
determinant over the tone average. The timing chapter gives 0.76 at 14 dB
and 0.56 at 9 dB for a floating-point detector, and the lock needs 0.25.

The conditioner output power settles at 0.78 (0.73 in ``acq_qpsk``) rather
than 1.0 at the reset AGC_SHIFT of 10, in the model as in the RTL. The AGC update
``(g * e_p) >>> (19 + cfg_agc_shift)`` is below one LSB of ``g`` for
most words, and the arithmetic shift rounds every such step down. The
unsaturated tone average of the detector is about 3.4 million, so
``tr_tone`` stays at 65,535 in both runs and cannot tell the two dispersion
signs apart or show a loss of tone.

Cover points
------------

The tests log, and the coverage run is to collect, these cover points:
every sequencer state in STATUS, both values of STATUS.CD_NEG, FS_SWAP,
FS_CONJ_X and FS_CONJ_Y, each of the ten cause bits raised, every shadowed
field written at both limits and refused one step outside, every PSTRB
pattern, each reset alone in tracking, an access in the first cycle after
each reset, and DP-QPSK, DP-16QAM and DP-64QAM decoded at the top level.

Checks that rest on assumptions
-------------------------------

The interface chapter does not state these behaviours, and the tests
assume them until it does.

.. list-table::
   :header-rows: 1

   * - Behaviour assumed
     - Test
   * - LLR output stops within 512 clocks of an underrun
     - ``underrun``
   * - The deskew and interpolator history of the first word after reset or
       after ``run`` rises is left unchecked
     - Unit comparison, ``ic`` and ``tr``
   * - The timing error of a block is normalized by the tone average as it
       stood four blocks earlier
     - Unit comparison, ``tr``
   * - The inner timing loop applies an error when ``seq_tr_en`` was high on
       the clock before the update, whatever the enable when its block arrived
     - Unit comparison, ``tr``
   * - A seed blocks the gradients that reach W up to 64 clocks after the
       ``seq_ea_seed`` clock
     - Unit comparison, ``ea``
   * - The k-th ``fs_dd`` word is paired with the equalizer word held in
       entry k mod 64, which is the k-th word only while at most 64 words are
       outstanding
     - Unit comparison, ``ea``
   * - The conditioner loops close 5, 10 and 9 words after the word they
       measure, as in the loop delay table
     - Unit comparison, ``ic`` (within its tolerance)
   * - ``kb_cd`` takes ``cfg_cd_psnm``. The probe must follow when the scan
       value ``seq_cd_psnm`` is wired to ``kb_cd``
     - Unit comparison, ``cd``

Status
------

The results below are from the small build with seed 1. The build of
``kb_rx`` with Verilator takes four to eight minutes on a shared machine
(the generated model is built at ``-O1`` and its one-time code at ``-O0``),
and the default tests then take about two and a half minutes, so the
``run`` target takes seven to eleven minutes rather than five. The model
checks run beside the build.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Seen
   * - ``model_check``, ``py_ber``
     - pass
     - As in the model table
   * - ``apb_reset``, ``apb_rw``, ``apb_commit``, ``apb_irq``, ``apb_commit_fast``, ``apb_irq_fast``
     - pass
     -
   * - ``acq_qpsk``, ``reset_core``, ``reset_reg``, ``underrun``, ``track_observe``
     - fail
     - No tracking within 500,000 symbols, as described below.

At 9 dB with a 20 ppm clock offset (``acq_qpsk``) timing does not lock:
the error stays inside its window, but the coherence test of the timing
lock fails in most blocks, and the sequencer stays in TIMING. On the 14 dB
link of ``reset_core``, ``reset_reg``, ``underrun`` and ``track_observe``
the sequencer passes every step and reaches TRACK, but the test sees fewer
than three decoded superframes, with 148 of 1,008 pilot bits wrong. At
20 dB the sequencer declares a loss from the pilot phase error count soon
after TRACK, with about 24 % pilot bit errors and ``MON_SNR`` reading an
Es/N0 of 4.3 dB. With
no impairment at all at 20 dB the sequencer reaches PHASE, SWITCH or TRACK
and restarts with the SLIP and LOSS causes, while ``MON_FO`` swings between
about -310,000 and +480,000 on a channel with no frequency offset.

The corner runs, the long runs and the large build have not been run,
because each needs a receiver that acquires.
