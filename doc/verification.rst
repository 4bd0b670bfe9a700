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
       noise and frequency offset, applied in that order, then quarter-turn
       phase steps on either polarization at a chosen time and receiver I/Q
       imbalance per polarization. Swapped polarizations and a spectrally
       inverted front end (both polarizations or Y alone) are options.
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
- I/Q imbalance of gain g and angle phi replaces the quadrature part q of a
  polarization by ``g*(q*cos(phi) + i*sin(phi))``, with i the in-phase part.
- A slip is a step of +pi/2 in the phase of one polarization, or of both in
  the same sample, placed at the first sample that the channel has not yet
  produced.
- The clock offset makes the ADC sample faster than twice the symbol rate
  by the stated ppm, so the timing loop must drive ``synth_word`` negative.
- SOP rotation at w rad/s multiplies both polarizations, after the fixed
  Jones matrix of the link, by ``exp(-j*(w*t/2)*(n1*s1 + n2*s2 + n3*s3))``
  with ``s1 = diag(1, -1)``, ``s2 = [[0, 1], [1, 0]]`` and
  ``s3 = [[0, -j], [j, 0]]``. The Stokes vector turns at w about the axis n,
  which is drawn uniformly on the Poincare sphere once per run, and the
  Jones matrix turns by half that angle (1.3 mrad a clock at 1 Mrad/s).
- Laser phase noise is a Wiener process whose increments have a variance of
  ``2*pi*dv`` per second, with dv the combined linewidth.

``sop_rotation`` (``make test``) checks the rotation and the phase noise
on the link of ``track_16qam_dd``. The link is run three times with the
same bits and draws: as it is, without the rotation, and with neither the
rotation nor the phase noise. A unitary matrix of unit determinant that
takes one field vector to another also takes their orthogonal complements
to each other, so the Jones matrix between the first two runs follows
exactly from every single sample. The laser phase is the phase between the
last two runs at every sample. Over 20 us at the emulator's rate of four
samples per symbol the test requires the following:

- Every Jones matrix lies within 1e-9 of the rule above at the time of its
  sample.
- The rotation from each sample to the next is ``w/fs`` within 0.1 %, so
  the rotation never jumps.
- The rotation over each microsecond matches w within 0.1 % on average, with
  its axis within a direction cosine of 0.999 of n.
- The phase steps give the linewidth within 2 %, and none exceeds 6.5
  standard deviations.
- Over 48 draws of n, each component has a mean within 0.25 of zero and a
  mean square within 0.15 of one third.

The check runs for seeds 1 and 2, and for seed 3 without phase noise. The
slip run and both tracking sweeps repeat it on their own link before they
start.

.. list-table::
   :header-rows: 1

   * - Run
     - Rotation rate
     - Axis, lowest direction cosine
     - Step per sample (expected 2.03451e-5 rad)
     - Largest distance from the rule
     - Linewidth
   * - 1 Mrad/s, 500 kHz, seed 1
     - 1.000000 Mrad/s
     - 1.000000
     - 2.03451e-5 rad at every sample
     - 6.9e-16
     - 500.0 kHz
   * - 1 Mrad/s, 500 kHz, seed 2
     - 1.000000 Mrad/s
     - 1.000000
     - 2.03451e-5 rad at every sample
     - 6.7e-16
     - 500.9 kHz
   * - 1 Mrad/s, no phase noise, seed 3
     - 1.000000 Mrad/s
     - 1.000000
     - 2.03451e-5 rad at every sample
     - 6.8e-16
     - 0

The axis means over the 48 draws were -0.060, 0.058 and 0.029. ``make -C
dv/model sop`` makes the older measurement on windows of 2,048 samples
fitted by least squares (1.00017 Mrad/s with phase noise, 0.99998 Mrad/s
without). Its windows blur with the phase noise, which the per-sample
matrix avoids.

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
DP-64QAM. Their penalties are not yet reliable, because the blind
equalizer of the model does not always converge on DP-64QAM in a record of
ten superframes. The fixed-point accuracy target is measured against the
closed-loop model instead (see fixed-point accuracy).

Closed-loop receiver model
--------------------------

``dv/model/rx_loop.cpp`` runs the whole receiver without the design, one
clock word at a time. It chains the unit models of ``dv/model``: the
conditioner, interpolator, block former and dispersion multiply, timing
detector and loops, butterfly and adaptation, which are bit-exact, and the
frame synchronizer, frequency recovery, phase search and demapper of the
back-end model. The channel emulator and the LLR decoder of the testbench
are used as they are, and the ADC sampling phase follows the synthesizer
word through the testbench's lag of 64 clocks. The acquisition sequencer,
the convergence flag, the span constraint with centring and the singularity
test, the phase search lock and the loss rules of tracking are written from
the control, adaptation and phase recovery chapters. It reads the case files
of ``dv/tests/cases``, and ``acq_target`` draws its trials as the testbench
does. A run of 500,000 symbols takes about one second of CPU time.

.. list-table:: Loop delays and simplifications of the model
   :header-rows: 1
   :widths: 40 60

   * - Part
     - Model
   * - Timing loop
     - 30 clocks from a block to the delay register (35 with ``--syms
       128``), synthesizer word every 16 clocks, applied to the channel
       without the 8 clocks of the conditioner
   * - Equalizer loop
     - 32 clocks in CMA and RDE, 67 in DD with the decision return of 39.
       ``--dd-delay`` sets the DD loop from 30 to 96 clocks by changing
       the decision return alone
   * - Dispersion coefficients
     - ``cd_ready`` N + 30 clocks after a change of the value or sign
   * - Span constraint
     - Whole pass applied at its first clock, one pass every 39 clocks at
       the reset CONS_PERIOD
   * - DD decisions
     - Taken from the phase search output and turned back by the angle
       between each output symbol and its input to the frequency recovery,
       known symbols from the training and pilot values
   * - Frequency recovery, phase search
     - The back-end models, with no loop delay in the fine frequency loop
       and no slip buffer

``--syms 128`` runs the large build. Its front end, timing loop and
sequencer are those of the large build, while the equalizer, DD and decision
delays stay those of the small build, so only the steps up to the timing
lock stand for the large build.

``--double`` replaces the butterfly and the adaptation by the same
algorithms in double precision, without rounding, saturation or the dead
zone of the span constraint. The rest of the chain stays bit-exact, so a
whole double-precision receiver is not built. ``make -C dv/model run
CASES="..." SEEDS="..." ARGS="..."`` builds the model and writes one log
per case into ``build/model``. Each run prints the clock of every step end,
the lock flags, and at every end of the CMA step the output power, the CMA
cost ``E(|y|^2 - 1)^2``, the normalized fourth moment
``E|y|^4 / (E|y|^2)^2``, the determinant of W against its norm over the
signal band, the tap energy outside the span and the signal band that W
blocks. It also measures the share of each output's power that the sent X
and Y symbols carry, at the best lag and per sixteenth of the symbol-rate
band, which shows which polarization each output holds in each band.

``--sweep`` runs every seed at each Es/N0 of a list and fits a line to the
natural logarithm of the BER against Es/N0, each point weighted by its
error count. The Es/N0 where the line crosses a BER of 1e-2 is given with
its 95 % interval, taken from the error counts and widened by the scatter
of the points about the line where that is larger. The crossing is also
given for each seed alone, which pairs the seeds of two runs that differ
in one option. ``--skip`` leaves the first superframes of tracking out of
the count. The DD entry step lasts 2,048 blocks, 16 superframes at the
reset SF_WORDS, so the sweeps below skip 16. A sweep fails when a run does
not reach tracking, loses it or decodes too few superframes, and when the
crossing lies outside the points. ``--static`` removes the SOP rotation and
the phase noise of the case and keeps the rest of the link, and
``--sop-rate`` and ``--linewidth`` replace either value alone.

Agreement with the design
^^^^^^^^^^^^^^^^^^^^^^^^^

The design runs are ``make -C dv/tb run-list`` on the cases named, seed 1,
on this round's tree. The design's step ends are STATUS polls 134 clocks
apart, so each step length below is known to plus or minus 134 clocks. The
first dispersion trial of the design ends 678 to 812 clocks after the
enable, against 670 in the model, so steps are compared by their length. The model's tolerance is
160 clocks on a step length, 5,500 symbols on the entry into tracking and
the binomial interval on the BER.

.. list-table::
   :header-rows: 1
   :widths: 14 20 18 18 30

   * - Case
     - Symbols to tracking, design and model
     - Timing step (clocks)
     - CMA step (clocks)
     - BER, design and model
   * - ``ladder_a``
     - 308,832 and 308,032
     - 1,340 and 1,320
     - 6,031 and 6,144
     - 0 and 0 (61,504 bits)
   * - ``ladder_b``
     - 317,376 and 312,128
     - 1,475 and 1,522
     - 6,165 and 6,144
     - 0 and 0
   * - ``ladder_c``
     - 364,576 and 361,280
     - 1,475 and 1,521
     - 7,640 and 7,680
     - 0 and 0
   * - ``ladder_d``
     - 377,440 and 373,568
     - 1,743 and 1,895
     - 7,640 and 7,680
     - 0 and 0
   * - ``ladder_e``
     - 377,440 and 377,664
     - 1,877 and 1,968
     - 7,640 and 7,680
     - 0 and 0
   * - ``ladder_f``
     - 377,440 and 377,664
     - 1,876 and 1,928
     - 7,640 and 7,680
     - 0 and 0 (76,880 and 61,504 bits)
   * - ``acq_qpsk``
     - 300,224 and 299,840
     - 3,619 and 3,619
     - 3,619 and 3,584
     - 6.56e-3 and 5.67e-3, each plus or minus 0.37e-3 (169,136 bits)
   * - ``ladder_g``
     - 300,224 and 299,840
     - 3,619 and 3,621
     - 3,619 and 3,584
     - 8.34e-3 and 7.09e-3, each plus or minus 0.55e-3 (92,256 bits)

Every step length and every entry into tracking lies within the tolerance,
and both see no bit error on rungs (a) to (f). The model also reproduces the
LLR scale of ``acq_qpsk`` (12.4 % below the decoder's expectation, design
12.8 %) and the poor CMA solution at 9 dB (output power 0.63, design 0.63
to 0.69 in ``ladder_g``). At 9 dB the model's BER in tracking is lower than
the design's by 0.9e-3 and 1.2e-3, outside the binomial intervals, so the
model is optimistic in DD tracking at 9 dB (see the known issues). The
other 9 dB and corner cases diverge in detail, because the conditioner
model is within 3 LSB rather than bit-exact and a lock that falls a block
earlier changes the rest of the run, but fail in the same way:
``fo_edge`` ends its CMA step with output Y holding X in part of the band
(output power 0.57 in the model) and restarts from the frame or switch
step in the design, ``fo_edge_pos`` enters tracking and loses it (design at
313,088 symbols, model at 330,528 on pilot phase errors), and
``sop_singular`` leaves tracking or the switch step and does not acquire
within 500,000 symbols in either.

Acquisition at 9 dB
^^^^^^^^^^^^^^^^^^^

On the 16 trials of ``acq_target`` as the testbench draws them (seed 1),
the model passes 2 and reaches tracking within 500,000 symbols in 7
(406,848 to 480,064 symbols). The timing step lasts 5,237 to 9,410 clocks
and the CMA step 3,584 to 5,632, and the lower output power at the end of
the CMA step is 0.54 to 0.71. On this round's tree the design reaches
tracking in 7 trials (381,728 to 493,248 symbols) and fails all 16, with
the timing step at 4,960 to 8,847 clocks and the CMA step at 3,082 to
5,227. The two agree on whether tracking is reached in 14 of the 16
trials. The model's timing step is 550 clocks longer at the median and
differs by up to 1,882 clocks in one trial. The pull-in at 50 ppm slips
cycles and the conditioner model is within 3 LSB rather than bit-exact, so
single trials do not follow the design closely. The 2 trials that pass in
the model do so within 0.35e-3 of the BER bound, which the model's optimism
at 9 dB covers. With the butterfly and adaptation in double precision
(``--double``) the model gives the same result, 2 passing and 7 reaching
tracking, so the cause lies in the algorithm and not in its word widths.

.. list-table:: ``acq_target`` trials in the design (``make -C dv/tb run-list``) and the model
   :header-rows: 1
   :widths: 8 10 14 14 27 27

   * - Trial
     - Offset (GHz)
     - Timing step, design and model (clocks)
     - CMA step, design and model (clocks)
     - Design
     - Model
   * - 0
     - +2.500
     - 7,506 and 7,702
     - 5,227 and 5,120
     - Tracking after 480,384 symbols, then fails
     - Tracking after 480,064 symbols, then fails (BER 6.96e-3)
   * - 1
     - -2.500
     - 5,764 and 7,646
     - 3,083 and 3,584
     - No tracking
     - No tracking
   * - 2
     - -2.167
     - 5,630 and 5,826
     - 3,619 and 3,584
     - No tracking
     - No tracking
   * - 3
     - -0.482
     - 7,640 and 7,861
     - 4,155 and 4,096
     - Tracking after 463,232 symbols, then fails
     - Tracking after 460,608 symbols, then fails (BER 1.29e-2)
   * - 4
     - -1.239
     - 6,166 and 6,946
     - 4,155 and 3,584
     - Tracking after 493,248 symbols, then fails
     - No tracking
   * - 5
     - +1.141
     - 6,836 and 7,058
     - 3,619 and 3,584
     - Tracking after 420,320 symbols, then fails
     - Tracking after 418,624 symbols, passes (BER 5.66e-3)
   * - 6
     - -0.439
     - 5,898 and 7,019
     - 3,619 and 4,608
     - No tracking
     - Tracking after 469,280 symbols, then loses it
   * - 7
     - +2.386
     - 7,372 and 7,504
     - 3,619 and 3,584
     - No tracking
     - No tracking
   * - 8
     - +1.440
     - 4,960 and 6,591
     - 4,691 and 3,584
     - Tracking after 381,728 symbols, then fails
     - Tracking after 406,848 symbols, then fails (BER 1.35e-2)
   * - 9
     - -1.526
     - 6,568 and 5,246
     - 4,557 and 4,096
     - No tracking
     - No tracking
   * - 10
     - +0.474
     - 5,094 and 5,237
     - 4,021 and 5,632
     - Tracking after 394,592 symbols, then fails
     - Tracking after 423,232 symbols, then fails (BER 1.08e-2)
   * - 11
     - +2.363
     - 8,847 and 9,410
     - 3,082 and 3,584
     - No tracking
     - No tracking
   * - 12
     - -0.655
     - 6,568 and 6,262
     - 3,485 and 3,584
     - No tracking
     - No tracking
   * - 13
     - -1.130
     - 6,300 and 6,426
     - 5,093 and 5,120
     - Tracking after 441,760 symbols, then fails
     - Tracking after 439,104 symbols, passes (BER 5.69e-3)
   * - 14
     - -0.303
     - 6,300 and 6,218
     - 3,619 and 3,584
     - No tracking
     - No tracking
   * - 15
     - -1.392
     - 7,640 and 7,777
     - 5,093 and 5,120
     - No tracking
     - No tracking

The CMA step ends on a blind solution in which an output carries X in some
bands and Y in others. At DGD 2 T the differential phase of the principal
states grows by pi over a quarter of the symbol rate, so when they lie near
45 degrees to the receiver axes the Jones matrix of the channel alternates
between a near-identity and a near-swap every quarter of the symbol rate.
From the W seed (a pure delay on both direct sets) each band then starts at
a different permutation. CMA
adapts each band to the permutation it starts from, because within a band
that is already a constant-modulus solution, and only the time-domain
cost couples the bands. On trial 1 (seed 1001) the band map of output X
before CMA starts is Y+XXX+YYY+XXX+.Y (from -0.5 to 0.5 of the symbol rate,
``+`` for mixed), and it is unchanged 3,584 clocks later when the settling
rule ends the step, with the output power at 0.57, the fourth moment at
1.8, the determinant of W at 0.99 of its norm and the taps within the span.
Left to run, CMA frees the trial about 12,000 clocks after the step began.
The singularity test reads a unitary W and the span constraint sees short
taps, so neither acts. The settling rule sees a cost that falls by less
than a sixteenth per 512-block window and accepts it.

The other failing cases end their CMA step in the same state on one
output at least, at the reset values (``make -C dv/model run``, seed 1). The
band maps run from -0.5 to 0.5 of the symbol rate, with ``+`` for a band
that carries both polarizations.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Case
     - End of the CMA step
     - Outcome, and with MU = 7 and SYN_KI = 2
   * - ``ladder_g``
     - Power 0.63 on both outputs, fourth moment 1.51 and 1.56, output Y
       mixed in its top band (mixing 0.18)
     - Tracking after 299,840 symbols with a BER of 7.1e-3 against 6.0e-3
       (design 8.3e-3), because DD starts from an under-converged W. With
       the change, power 0.81 at the CMA end and BER 3.7e-3
   * - ``fo_edge``
     - Output Y at power 0.57 and fourth moment 1.78, band map
       ``+++YYYYYY+++++++`` (mixing 0.34), lowest determinant 0.52 of the
       norm
     - The frame step takes 5,000 clocks while CMA runs on, and the model
       then tracks (the design restarts from the switch step). With the
       change, tracking after 287,552 symbols and BER 1.3e-3 against 2.4e-3
   * - ``fo_edge_pos``
     - Output Y at power 0.57 and fourth moment 1.76, band map
       ``+++Y+++++YYYYYY+`` (mixing 0.27), lowest determinant 0.25
     - Tracking after 330,528 symbols, lost on pilot phase errors 52
       clocks later (the design drops a lock flag after tracking). With the
       change, tracking after 287,552 symbols and BER 1.2e-3
   * - ``sop_singular``
     - Both outputs mixed over half the band (``+++++++++YYYYYYY``, mixing
       0.39 and 0.37), power 0.61, with the SOP turning at 1 Mrad/s
     - Tracking after 296,736 symbols, lost on the frame lock 13 clocks
       later. With the change, tracking after 272,576 symbols, but a BER of
       1.7e-2 against 1.9e-4, because DD does not follow the rotation at
       12 dB (8.9e-4 at MU_DD = 7)

.. list-table:: Causes tested on the 16 trials of ``acq_target`` (``make -C dv/model run CASES=acq_target ARGS=...``)
   :header-rows: 1
   :widths: 30 22 48

   * - Cause
     - Verdict
     - Model figures
   * - (a) W seed 0 above 0.5625/T while a 2.5 GHz offset moves the signal by 0.2 of the symbol rate before frequency recovery
     - Ruled out
     - Without any offset (``--fo-scale 0``) 2 pass and 6 reach tracking.
       A seed over all bins (``--seed-bins 64``) gives 0 and 4, and a seed
       band centred on the offset (``--seed-centred``) 2 and 5. W blocks 6 to
       13 % of the signal energy at the CMA end in passing and failing
       trials alike
   * - (b) Partial, frequency-dependent swap of the polarizations that the span constraint and the singularity test miss
     - Ruled in, the cause
     - Over 80 trials (seeds 1 and 101 to 104) the mixing at the end of the
       CMA step, the share of an output's coherent power that the other
       polarization carries (the smaller of the two shares, so that a whole
       swap counts as none), is 0.36 to 0.50 on each of the 22 trials that
       do not reach tracking, with output power 0.53 to 0.60 and a fourth
       moment of 1.68 to 1.87. The 24 trials that pass have a mixing of 0.03
       to 0.31 (median 0.06), power 0.61 to 0.81 and a fourth moment of 1.23
       to 1.63, and the 34 that track and then fail lie between (median
       mixing 0.24). The failures are set before CMA starts: with W at its
       seed, every one of the 22 has an output whose band map is split
       almost in half between X and Y (0.44 to 0.50 of the bands in the
       minority, a mixed band counted as half), against 0 to 0.41 (median
       0.20) on the trials that pass, and CMA leaves a median 88 % of the
       band labels of the 22 as they were
   * - (c) CMA and DD step sizes and the windows of the settling rule
     - Ruled in for the CMA step, out for the settling windows
     - MU = 8 and MU = 7 during the CMA step (``--acq-mu``) free the bands
       within the step: 13 and 14 of 16 pass, and at MU = 7 with SYN_KI = 2
       the mixing at the end of the step is 0.03 to 0.04 on all 16, with
       output power 0.81 to 0.82 and a fourth moment of 1.22 to 1.23. A fall
       bound of 1/32 (``--fall-log2 5``) or 1,024-block windows
       (``--window 1024``) only lengthen the step on the plateau: 2 and 0
       pass. A re-seed on a fourth moment above 1.5 (``--kurtosis-gate 1.5``)
       passes 1, because a second CMA step does not fit the budget. Once CMA
       has separated the outputs the DD step is not the limit: the BER is
       2.5e-3 to 4.3e-3 on every judging trial below and 3.8e-3 and 3.7e-3
       on ``acq_qpsk`` and ``ladder_g``, against 6.0e-3. MU_DD = 8 changes
       nothing there, because the measured superframes fall within the
       2,048 blocks of the DD entry step
   * - (d) Timing gains and lock rule at 50 ppm, 12,000 ps/nm and 2 T DGD
     - Ruled in as the second cost
     - The synthesizer comes within 2 ppm of the clock offset 1,952 to 5,424
       clocks into the step (median 2,960 over the 64 judging trials),
       because at TR_KP = 2 the inner loop follows only 30 to 61 ppm and
       slips until the outer loop catches up. The lock rule then needs
       another 2,046 to 4,966 clocks (median 3,706), until the error
       average stays within 4,096 for 1,024 blocks while the outer loop
       settles. SYN_KI = 2 shortens the pull-in to a median of 2,056 and the
       rest to 3,228. A proportional path (TR_KI = 8 or 12) leaves the step
       as it is. A run of 512 blocks in the lock rule (``--lock-run 512``)
       takes another 500 clocks off, but alone it passes only 3 of 16,
       and it would need the false-lock check of ``timing_lock`` again

Two changes of reset values fix the target in the model. They were chosen
on 64 trials (``acq_target`` from seeds 101 to 104) and judged on 64 others
(seeds 1 and 201 to 203).

.. list-table:: ``acq_target`` in the model, 64 trials each (``make -C dv/model run CASES=acq_target SEEDS=... ARGS=...``)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Variant
     - Tuning trials passed, median and worst symbols to tracking
     - Judging trials passed, median and worst
     - Step lengths on the judging trials (clocks)
   * - Former reset values (MU = 10, SYN_KI = 3)
     - 22 (51 tracking), 428,256 and not acquired
     - 16 (42 tracking), 460,608 and not acquired
     - Timing 5,237 to 9,410, CMA 3,072 to 5,632
   * - MU = 7 in the CMA step
     - 63, 381,760 and not acquired
     - Not run
     - Not run
   * - MU = 8 in the CMA step, SYN_KI = 2
     - 60 (62 tracking), 357,184 and not acquired
     - Not run
     - Not run
   * - MU = 7 in the CMA step, SYN_KI = 2
     - 64, 340,800 and 471,904
     - 64, 348,992 and 447,296
     - Timing 4,207 to 8,164, CMA 2,560 to 4,608
   * - MU = 7 (the field), SYN_KI = 2
     - 64, 340,800 and 471,904
     - 64, 348,992 and 447,296
     - As above
   * - As above, MU_DD = 8
     - Not run
     - 64, 348,992 and 447,296
     - As above

The failure persists at high Es/N0, where fewer trials fail but 7 of 16
still do at 20 dB, which fits a cause in the channel's DGD rather than in
the noise. On the same 16 trials at other Es/N0 (``--esn0``):

.. list-table:: ``acq_target`` in the model at other Es/N0, 16 trials of seed 1
   :header-rows: 1
   :widths: 16 42 42

   * - Es/N0 (dB)
     - Reset values: passed (tracking), median and worst symbols
     - MU = 7, SYN_KI = 2
   * - 8.5
     - 1 (7), not acquired
     - 16, 365,376 and 451,392
   * - 9
     - 2 (7), not acquired
     - 16, 365,376 and 447,296
   * - 12
     - 3 (9), 467,776 and not acquired
     - 15 (16), 348,992 and 377,664. The one failure has a BER of 2.3e-4
       against 1.9e-4 over its two superframes
   * - 20
     - 9 (11), 471,872 and not acquired
     - 16, 328,512 and 348,992

With the butterfly and adaptation in double precision the change gives the
same 16 passing trials of seed 1 as in fixed point. MU = 7 everywhere gives
the same trials as MU = 7 in the CMA step alone, so the fix is a reset value of EQ.MU of 7 in the register map of
``kb_ctl``, with TR_GAIN.SYN_KI at 2. Both are inside the register ranges,
and both loops have been shown stable at these gains (``stab_rde``,
``tr_gain_max``). With the fix the 22 other cases of the model that pass
today still pass (the ladder, the swap and inversion cases, ``traffic``,
``observe``, ``pilot_straddle``, ``ladder_k16``, ``ladder_k48``,
``track_rde``, ``gain_max``, the two 16QAM rungs), and every one reaches
tracking sooner (the 30 dB rungs in 176,960 to 213,824 symbols instead of
308,032 to 377,664). ``ladder_g``, ``fo_edge`` and ``fo_edge_pos`` then pass
in the model. ``sop_singular`` tracks but fails its BER (1.7e-2 against
1.9e-4), which is a tracking problem of its own. The four 16QAM and 64QAM
rungs at 30 dB, which program MU = 8 today, also pass at MU = 7. At MU = 8
``ladder_a_64qam`` has one bit error in the model, as in the design.

The design was then run with the two values set by its case files
(``acq_target_mu7`` and ``traffic_mu7``, which add them to ``acq_target``
and ``traffic``), without any change to the RTL.

.. list-table:: The design at MU = 7 and SYN_KI = 2, seed 1 (``make -C dv/tb run-list LIST="acq_target_mu7:acq_target:acq_target_mu7 reset_core_mu7:reset_core:traffic_mu7"``)
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Design
     - Model
   * - ``acq_target_mu7``
     - Pass. 16 of 16 trials acquire, in 321,696 to 424,640 symbols (median
       360,288), with a BER of 3.1e-3 to 4.1e-3 against 6.0e-3. Timing step
       4,691 to 6,969 clocks, CMA step 2,949 to 4,557
     - 16 of 16 pass, in 312,128 to 447,296 symbols (median 359,232).
       Timing step 4,358 to 7,697 clocks, CMA step 2,560 to 4,608
   * - ``reset_core_mu7``
     - Pass. Tracking after 248,768 symbols, and again after the core
       reset, with no bit error before or after it
     - Tracking after 242,496 symbols (no core reset in the model)

A larger CMA step was set aside in an earlier round because ``reset_core``
failed after its core reset at MU = MU_DD = 8. At MU = 7 with SYN_KI = 2
it passes. A part of the other lists was run on the design with the two
fields added to copies of their case files in the build folder
(``make -C dv/tb run-list CASES=<copies>``), against the same tests at the
reset values on this round's tree.

.. list-table:: The design with MU = 7 and SYN_KI = 2 added to the case, seed 1
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Seen
   * - ``ladder_a``, ``ladder_b``, ``ladder_c``, ``ladder_e``, ``ladder_f``, ``ladder_a_16qam``, ``ladder_c_16qam``, ``swap_invert``, ``fo_edge``, ``fo_edge_pos``
     - Pass. ``fo_edge`` and ``fo_edge_pos`` fail at the reset values
   * - ``ladder_d``
     - Tracking after 210,176 symbols with no bit error, every W word within
       1 LSB of the model, but one ``ea_dgd`` value (492 against 209 in
       units of T/256) fails the DGD monitor comparison. The comparison
       then took the frame skew 16 clocks before the frame lock, where the
       design samples it with ``moments_valid`` after the lock. With the
       skew taken in that clock ``ladder_d`` passes at the reset values
   * - ``acq_qpsk``, ``ladder_g``
     - BER 3.6e-3 and 3.7e-3 against 6.0e-3 (6.6e-3 and 8.3e-3 at the reset
       values). Both still fail on the LLR scale, 11.5 % and 11.9 % below the
       decoder's expectation, and ``acq_qpsk`` also on the pilot Es/N0
       estimate, 9.58 dB on a 9 dB channel against a limit of 9.5 dB
   * - ``underrun``, ``reset_reg``
     - Seeds 1 to 5. With the change 6 of the 10 runs pass, at the reset
       values 9. Seed 1 fails both on one bit error after the re-acquisition
       (a zero LLR in ``underrun``) against a bound of 4.0e-6 on 61,504 and
       76,880 bits, and both pass there with MU = 7 alone or SYN_KI = 2
       alone. With seed 2 ``underrun`` fails because the sign trial after
       the underrun takes the negative sign on the upright 1,000 ps/nm link
       (STATUS.CD_NEG). ``reset_reg`` with seed 3 has one bit error over the
       register reset with and without the change
   * - ``track_observe``, ``sop_singular``
     - Fail as at the reset values (the dip of the mean \|LLR\| in two
       superframes, no tracking)

The LLR scale and the pilot Es/N0 estimate read the equalizer output as if
its symbol power were 1. CMA holds the power of signal and noise together
near 1, so at 9 dB the symbol power is about 0.89 and the pilot noise is
scaled by the same factor. This is the likely reason that the estimate
reads high, and the better equalizer now brings it above the 0.5 dB limit. These checks concern the
demapper's noise estimate rather than acquisition.

The gain was then found to be that of the MMSE solution of DD tracking,
``1 / (1 + N)``, which the demapper now takes out (demapper chapter, noise
estimate and gain). On that tree ``acq_qpsk`` passes with MON_SNR at
8.94 dB and a mean LLR toward the sent bit of 61.7 against 61.6, and
``fo_edge`` passes with 10.34 dB on its 10 dB link and 77.5 against 77.8
(the tests of ``make -C dv/tb run`` and ``corners``, run alone at seed 1).

MU = 7 and SYN_KI = 2 are now the reset values of EQ.MU and TR_GAIN.SYN_KI,
and the model's register table follows them. Up to this paragraph the
chapter calls MU = 10 and SYN_KI = 3 the reset values, because the runs
above were made before the change. With the new reset values the default
list (``make -C dv/tb run``), the corner list and ``acq_target``,
``acq_k16`` and ``acq_k256`` were run on the design at seed 1, and the
changes of verdict are in the known issues. ``acq_target`` passes 16 of 16
(worst 467,520 and median 360,288 symbols), and the model at its reset
values passes 16 of 16 on the same trials (worst 447,296 and median 365,376
symbols, ``make -C dv/model run CASES=acq_target``). The single bit errors
after re-acquisition at 14 dB were found to be errors of the link, with no
unit mismatch in the ``+compare`` run of ``reset_reg`` with seed 3: over the
17 measurement windows of seeds 1 to 5, 1,214,704 bits in all, the design
made 2 errors at the new values and 1 at the former ones, both below the
bound of 4.0e-6. A step of MU = 7 held for the CMA state alone, as the DD
entry step does for DD, acquires the same trials in the model (``--acq-mu
7``) and was not built.

Acquisition step budgets
^^^^^^^^^^^^^^^^^^^^^^^^

The step budgets of the control chapter were set on the model in fixed point
at the reset values, on ``acq_target_mu7`` (whose MU and SYN_KI lines equal
the reset values) with the 16 trials of each of the seeds 301 to 316 (256
trials). They were judged on the seeds 401 to 440 (640 trials), which were
not looked at while the budgets were set. Trial t of seed s runs the channel
of seed s + 1000 t, so the two sets share no channel with each other or with
the seeds of the earlier rounds (1, 101 to 104 and 201 to 203). The first
two trials of every seed are at +2.5 and -2.5 GHz. ``acq_target_sf256`` is
``acq_target`` with SF_WORDS = 256, and was not run on the design. Each step
length counts the clocks of every attempt of the step before the first entry
into tracking, and a trial whose run ends inside a step gives that step no
length and sorts last. The percentiles are nearest rank.

.. list-table:: Step lengths in clocks, median, 95th and 99th percentile and worst (``make -C dv/model run CASES=... SEEDS=...``)
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Step
     - Tuning, seeds 301 to 316
     - Judging, seeds 401 to 420
     - Judging, seeds 421 to 440
     - SF_WORDS = 256, seeds 401 to 420
   * - Dispersion
     - 1,341, 1,341, 1,341, 1,341
     - 1,341, 1,341, 1,341, 1,341
     - 1,341, 1,341, 1,341, 1,341
     - 1,341, 1,341, 1,341, 1,341
   * - Timing
     - 5,457, 7,449, 9,606, not ended
     - 5,535, 7,452, 9,191, not ended
     - 5,517, 7,866, 9,974, 10,891
     - 5,490, 7,717, 9,239, 10,863
   * - CMA
     - 3,072, 4,096, 4,096, 4,608
     - 3,072, 4,096, 4,608, not ended
     - 3,072, 3,584, 4,096, 4,608
     - 3,072, 4,096, 4,608, 5,120
   * - Frame
     - 201, 256, 312, 1,343
     - 200, 253, 326, 513
     - 196, 254, 313, 605
     - 387, 506, 700, 1,025
   * - Frequency
     - 324, 324, 324, not ended
     - 324, 324, 324, 324
     - 324, 324, 324, 324
     - 580, 580, 580, 580
   * - Phase
     - 16, 16, 32, 32
     - 16, 16, 32, 32
     - 16, 16, 32, 1,085
     - 16, 16, 16, 32
   * - Switch
     - 256, 256, 256, 256
     - 256, 256, 256, 256
     - 256, 256, 256, not ended
     - 256, 256, 256, not ended

The 99th percentiles of the tuning trials sum to 15,967 clocks at the
default superframe, more than the target, so the budgets are set at the 95th
percentile. The frequency step lasts two superframes and 68 clocks in every
trial that ends it, also at SF_WORDS = 256 (580 clocks). With COARSE_AVG = 2
and FS_HITS = 3 (``ARGS="--trials 8 --field COARSE_AVG=2 --field
FS_HITS=3"``, seed 501) it lasts 580 clocks at the default superframe, two
superframes more. The frame step lasts at most two superframes and 56 clocks
in 99 % of the tuning trials. One tuning trial needed 1,343 clocks (ten
superframes) and still acquired.

.. list-table:: ``acq_target_mu7`` and ``acq_target_sf256`` in the model (``make -C dv/model run CASES=... SEEDS=...``)
   :header-rows: 1
   :widths: 26 10 12 26 26

   * - Case and seeds
     - Trials
     - Passed
     - Symbols to tracking, median of all trials and worst of the passing ones
     - BER of the passing trials (bound 6.0e-3)
   * - ``acq_target_mu7``, 301 to 316 (tuning)
     - 256
     - 254
     - 344,896 and 488,256
     - 2.6e-3 to 4.6e-3
   * - ``acq_target_mu7``, 401 to 420
     - 320
     - 318
     - 344,896 and 467,776
     - 2.4e-3 to 4.6e-3
   * - ``acq_target_mu7``, 421 to 440
     - 320
     - 317
     - 344,896 and 484,160
     - 2.6e-3 to 4.7e-3
   * - ``acq_target_sf256``, 401 to 420
     - 320
     - 317
     - 353,088 and 492,352
     - 2.4e-3 to 4.4e-3

Over the 640 judging trials at the default superframe 635 pass, with a
median entry into tracking of 344,896 symbols and a worst passing one of
484,160. All 80 judging trials at plus or minus 2.5 GHz pass. At SF_WORDS =
256, the longest superframe for which the target is claimed, 317 of 320
pass, and the timing step overran its budget in 18. The timing step overran its budget in 39 of the 640 judging trials
(6.1 %), the CMA step in 5, the frame step in 7 and the phase step in 1, and
588 trials kept every step within its budget.

All ten failing trials (two of the tuning set, five of the judging set and
three at SF_WORDS = 256) fail because the timing step overruns its budget by
more than the margin. The step lasts 10,226 to 16,887 clocks in these trials
at the default superframe and 9,814 to 10,863 at SF_WORDS = 256. In nine of
them the synthesizer word comes within 2 ppm of the clock offset only after
6,925 to 13,485 clocks, against a median of 3,453 over the judging trials.
In the tenth (seed 13417 at SF_WORDS = 256) it does so after 3,421 clocks,
and the timing lock follows 8,783 clocks later. Run on for 60,000 or 120,000
clocks (``--clocks``), the ten trials reach tracking after 500,544 to 766,816
symbols with a BER of 3.25e-3 to 4.23e-3, so no later step fails in them.
The design was not run on these trials. The butterfly and adaptation in
double precision (``--double``) leave the timing loop in fixed point, so
that mode was not used on the timing tail.

Fixed-point accuracy
^^^^^^^^^^^^^^^^^^^^

The fixed-point accuracy target is measured by ``make -C dv/tb awgn``. It
builds the design and runs the ``awgn_*`` cases at four Es/N0 points 0.2 dB
apart for each format, one simulation per point and seed, three at a time.
Every run is a cold start at the point's own Es/N0 with the registers of the
case (reset values and FINE_KI = 6), with no fiber impairment and no
frequency or clock offset. The reset gains of the adaptation acquire every
point, so 16QAM and 64QAM need no other host gains here. The closed-loop model runs the same cases, points
and seeds in fixed point and with ``--double``, so the design and the model
see the same bits and the same noise and acquire in the same way. Both
leave out the 16 superframes of the DD entry step and count the next 16.
The design's test polls STATUS between superframes and may decode a 17th,
which is not counted. ``dv/py/awgn_model.py`` runs the NumPy receiver of
the design's algorithms at the second point of each format, on its own
channel with seed 2026, over 20 superframes.

``dv/py/awgn_sweep.py`` fits a line to ln BER against Es/N0 through the four
points of each source, each point weighted by the inverse variance of its
ln BER, and takes the Es/N0 where the line crosses 1e-2. The 95 % interval
follows from the covariance of the line and is widened by the scatter of
the points about it where the chi-square per degree of freedom exceeds one.
A format fails when the design needs more than 0.2 dB over the
double-precision model, when a run of the design or the model is missing,
fails or loses tracking, when a crossing lies outside the points, or when
the interval of a design point exceeds 0.05 dB.

A point with a BER p over N independent bits has a variance of ln p of
(1 - p)/(pN). Through the local slope s of ln BER per dB, its 95 % interval
in Es/N0 is plus or minus h = 1.96 sqrt((1 - p)/(pN))/s, so a point needs

.. math::

   N \ge \left(\frac{1.96}{h\,s}\right)^2 \frac{1 - p}{p}

bits. With h = 0.05 dB, p = 1e-2 and the model's slopes of 0.33, 0.29 and
0.24 decades per dB (s = 0.76, 0.67 and 0.55), this is 2,600, 3,400 and
5,100 errors, or 263,000, 341,000 and 511,000 bits, and 27 to 38 % more
bits at the upper points, near a BER of 7.5e-3. The errors are not
independent, because each acquisition settles on its own taps and the
64QAM counts spread between superframes by more than the binomial variance. The variance of each point
is therefore the largest of the binomial one and those estimated from the
spread of its superframe counts and of its seed counts. Each point counts
16 superframes from each of 8 seeds (12 in QPSK and 16 in 64QAM), which
is 2.95, 3.94 and 11.81 million bits.

The sweep was last run at the reset of MU = 7, MU_DD = 8 and NU = 15 with
V_FRAC = 4, on the tree before the sign trial change, which the ``awgn_*``
cases do not reach because they carry no dispersion (``make -C dv/tb
awgn-rerun AWGN_JOBS=3`` with the points and seeds above, on a build with
coverage). It took about 24 minutes for the model sweeps, the NumPy
receiver and the 144 runs of the design, three at a time, and every run
passed its checks.

.. list-table:: Es/N0 at BER 1e-2, dB, with 95 % intervals
   :header-rows: 1

   * - Format
     - Points
     - Design
     - Model, fixed point
     - Model, double
     - Theory
     - NumPy receiver
   * - QPSK
     - 7.4 to 8.0
     - 7.732 +- 0.021
     - 7.723 +- 0.017
     - 7.721 +- 0.018
     - 7.333
     - 7.487 +- 0.053
   * - 16QAM
     - 14.05 to 14.65
     - 14.399 +- 0.015
     - 14.401 +- 0.015
     - 14.400 +- 0.016
     - 13.903
     - 14.356 +- 0.039
   * - 64QAM
     - 20.65 to 21.25
     - 20.974 +- 0.021
     - 20.987 +- 0.024
     - 20.979 +- 0.022
     - 19.735
     - 20.346 +- 0.038

The NumPy column is theory plus the receiver's penalty at its one point, the
second point of each row (9.22e-3 at 7.6 dB, 1.07e-2 at 14.25 dB and
7.26e-3 at 20.85 dB).

.. list-table:: Differences at BER 1e-2, dB
   :header-rows: 1

   * - Format
     - Design less model, double
     - Design less model, fixed point
     - Fixed point less double
     - Model, double, less theory
     - Result of ``awgn_sweep.py``
   * - QPSK
     - +0.011 +- 0.028 (paired +0.010 +- 0.016)
     - +0.009 +- 0.027
     - +0.002 +- 0.025
     - +0.388 +- 0.018
     - Pass
   * - 16QAM
     - -0.001 +- 0.022 (paired -0.002 +- 0.013)
     - -0.002 +- 0.021
     - +0.001 +- 0.022
     - +0.498 +- 0.016
     - Pass
   * - 64QAM
     - -0.006 +- 0.031 (paired -0.011 +- 0.029)
     - -0.014 +- 0.032
     - +0.008 +- 0.033
     - +1.244 +- 0.022
     - Pass

The interval of a difference combines the two intervals as if they were
independent. Because both sides see the same bits and noise, a tighter
interval comes from the crossing of each seed alone and a Student t over the
paired seeds, given in parentheses. The design is within 0.2 dB of the
double-precision model in every format, every crossing lies inside its
points, and every design point has an interval of 0.048 dB or less.

With V at the LSB of W, the same reset gave +0.320 +- 0.196 dB in 64QAM, with
the design and fixed-point crossings beyond the points at 20.35 to 20.95 dB,
because the rate term of NU = 15 moves V by a few LSB per update (adaptation
chapter, Coefficient update). With V_FRAC = 4 and those points the fixed-point
crossing still lay above 20.95 dB, and QPSK at 8 seeds had one design point
interval of 0.050 dB, so the 64QAM points moved up by 0.3 dB and QPSK and
64QAM took 12 and 16 seeds.

Note that ``--double`` covers only the butterfly and the adaptation, so the
dispersion multiply, the back end and the demapper have the same word widths
in both modes of the model. The comparison with the double-precision model
therefore covers the word widths of the equalizer and the adaptation, and
the widths of the other units are compared only against theory and the
NumPy receiver. Against theory the model in double precision needs 0.39,
0.50 and 1.24 dB more, and the NumPy receiver 0.15, 0.45 and 0.61 dB. These
gaps have not been broken down by unit.

At MU_DD = 10 without the rate term and with a DD loop of 67 clocks, the
target gave -0.006 +- 0.015, -0.009 +- 0.012 and -0.007 +- 0.044 dB, with
crossings 0.15 to 0.38 dB lower than today's. With the 77-clock DD loop it
gave -0.006 +- 0.015, +0.002 +- 0.013 and -0.032 +- 0.027 dB.

The previous sweep of the model, with five points, seeds 1 to 4 and 150
superframes, gave double-precision crossings of 7.690, 14.446 and
20.765 dB. The model now gives the same BER at 7.7 dB over 16 and over 150
superframes (9.19e-3 and 9.24e-3), so the lower crossings do not come from
the shorter count. Their cause was not traced.

Tracking and the DD loop delay in the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tracking target is measured on ``track_16qam_dd`` and
``track_16qam_rde``. Their link is DP-16QAM with 2,000 ps/nm, 1 T of DGD, a
random SOP, an offset of 0.5 GHz, SOP rotation at 1 Mrad/s and a combined
linewidth of 500 kHz. The static link is the same case with ``--static``,
which takes out the rotation and the phase noise, so the target compares
the same receiver on the two links. Every sweep has the points 13.9 to
15.9 dB in steps of 0.5 dB and counts 24 superframes after the 16 skipped.
The penalty is the rotating crossing less the static one, and its interval
comes from the paired seeds (Student t).

Without the rate term, at MU_DD = 10 in DD and MU = 7 in RDE, neither mode
holds tracking under the rotation. DD enters tracking and
loses it on pilot phase errors (within 15 clocks where the run was traced),
at loop delays of 32 and 77 clocks and at MU_DD = 7, 8 and 10 alike
(15.4 dB, seeds 1 and 2). RDE loses it in the same way. The same link
without the rotation (``--sop-rate 0``) tracks in DD with a BER of 5.6e-3
at 15.4 dB (seed 1), near the 4.9e-3 of the static link, and the rotation
without the phase noise (``--linewidth 0``) still loses tracking at 25 dB
in both modes. A loop without the rate term lags a steady rotation, so the
rate term is needed, and the loop delay bounds its gain (adaptation
chapter, Loop analysis).

Gains at the DD delay of 77 clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DD runs are at 77 clocks, the DD delay before the decision return was
shortened to its present 67 clocks, and the RDE runs at the blind delay of
32 clocks, at the small build with seeds 1 to 8 unless
stated. The runs are ``make -C dv/model run CASES=track_16qam_dd SEEDS=1-8
ARGS="--quiet --skip 16 --frames 24 --sweep 13.9,14.4,14.9,15.4,15.9
--field MU_DD=<M> --field NU=<N>"``, with and without ``--static`` and
with and without ``--double``, and the same on ``track_16qam_rde`` with
``--field MU=<M>``. The cases carry the gains of the first row, so the
runs without the rate term name them (``--field MU_DD=10 --field NU=0``).
``--double`` runs the butterfly and the adaptation, with its rate term, in
double precision.

.. list-table::
   :header-rows: 1

   * - Mode, shifts
     - Model
     - Static at the same gains, dB
     - Rotating, dB
     - Penalty at the same gains, dB
     - Penalty against the static link at MU_DD = 10 without the rate term, dB
   * - DD, MU_DD = 8, NU = 15
     - Fixed point
     - 14.580 +- 0.028
     - 14.933 +- 0.039
     - 0.36 +- 0.06
     - 0.68 +- 0.04 against 14.250 +- 0.040
   * - DD, MU_DD = 8, NU = 15
     - Double
     - 14.477 +- 0.034
     - 14.829 +- 0.033
     - 0.35 +- 0.06
     - 0.58 +- 0.04 against 14.249 +- 0.039
   * - DD, MU_DD = 8, NU = 16
     - Fixed point
     - 14.403 +- 0.028
     - 16.145 +- 0.023, beyond the points
     - 1.74 +- 0.17
     - About 1.9
   * - DD, MU_DD = 8, NU = 17
     - Double
     - Not run
     - Tracking lost at every point
     - Not found
     - Not found
   * - DD, MU_DD = 10, NU = 0
     - Fixed point
     - 14.250 +- 0.040
     - Tracking lost
     - Not found
     -
   * - DD, MU_DD = 10, NU = 0
     - Double
     - 14.249 +- 0.039
     - Tracking lost
     - Not found
     -
   * - RDE, MU = 8, NU = 15
     - Fixed point
     - Tracking lost in every run up to 15.4 dB
     - 15.685 +- 0.248, tracking lost in one of the eight runs at four of the five points
     - Not found
     - About 1.2 against 14.524 +- 0.023
   * - RDE, MU = 8, NU = 15
     - Double, seeds 1 to 4
     - Tracking lost in every run at 13.9 dB
     - 15.059 +- 0.036
     - Not found
     - 0.60 against 14.455 +- 0.028
   * - RDE, MU = 7, NU = 0
     - Fixed point
     - 14.524 +- 0.023
     - Tracking lost
     - Not found
     -

DD at MU_DD = 8 and NU = 15 meets the target in the model, with a penalty of
0.36 +- 0.06 dB in fixed point and 0.35 +- 0.06 dB in double precision, and
every crossing lies within 0.04 dB. It is the only setting at 77 clocks with
a rate gain of 2^-15 that the root search finds stable. A weaker rate term
loses 1.7 dB at NU = 16, and at NU = 17 it loses tracking (double
precision). In double precision with seeds 1 to 4, MU_DD = 9 with NU = 16,
the strongest rate term that the search allows there, crossed at about 16.6
dB under the rotation (beyond the points) against 14.380 +- 0.035 dB static,
and MU_DD = 10 with NU = 17 lost tracking at every point. The strong rate
term also costs 0.33 +- 0.05 dB on the static link in fixed point and 0.23
+- 0.05 dB in double precision, against MU_DD = 10 without the rate term,
and against that static link the penalty is 0.68 +- 0.04 dB. This setting
is the reset of the small build and the DP-16QAM setting of the interface
chapter, so the static link at the reset gains and at the same gains are
one. The tracking cases carry it.

RDE follows the rotation with the rate term but then loses tracking on the
static link at the same gains, and without the rate term it loses tracking
under the rotation. The other RDE settings screened in double precision
(seeds 1 to 4, rotating link) did no better. MU = 8 with NU = 14 lost
tracking in two to four of the four runs at each point, NU = 16 lost it in
one run with a BER of 2.7e-2 at 14.9 dB and in six of eight static runs at
13.9 dB, NU = 17 lost it at every point, and MU = 9 with NU = 15 lost it in
three of four runs at 13.9 dB. No RDE setting was found that holds both
links, so the target is not judged in RDE.

Single runs at 14.4 dB (seed 1) show where the two links part. At MU = 8 and
NU = 15 RDE loses tracking whenever the SOP stands still, on the static
link, with the phase noise alone (``--sop-rate 0``) and with the offset set
to 0 (``--fo-scale 0``), and holds it with the rotation alone
(``--linewidth 0``). On the static link it also loses tracking at MU = 7
with NU = 14 and 16, at MU = 9 with NU = 17 and at MU = 10 with NU = 16, and
holds it at MU = 7 with NU = 17 and 19 and at MU = 8 with NU = 17 and 18,
with a BER of 1.3e-2 to 2.3e-2. Every one of these holding settings that was
tried under the rotation (MU = 7 and 8 with NU = 17 and 18) loses tracking
there. The cause was not analysed further. Note that W rotates slowly in CMA
and RDE with the rate term on (known issues).

Earlier runs at other delays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the runs above, the loop delay itself was varied with
``--dd-delay <D>`` at seeds 1 to 4 on an earlier state of the model. At 77
clocks with MU_DD = 8 and NU = 15 that state gave a static crossing of
14.769 dB, against 14.580 dB now, so the rows are comparable only with one
another. The penalty against the static link at the gains of the case then
used the static crossings of 14.435 +- 0.025 dB in DD (77 clocks) and
14.828 +- 0.031 dB in RDE.

.. list-table::
   :header-rows: 1

   * - Mode
     - Loop delay, clocks
     - MU_DD, NU
     - Static at the same gains, dB
     - Rotating, dB
     - Penalty at the same gains, dB
     - Penalty against the case gains, dB
   * - DD
     - 32
     - 7, 13
     - 14.840 +- 0.029
     - 14.886 +- 0.044
     - 0.05 +- 0.09
     - 0.45 +- 0.07
   * - DD
     - 46
     - 7, 14
     - 14.650 +- 0.030
     - 14.665 +- 0.035
     - 0.02 +- 0.07
     - 0.23 +- 0.03
   * - DD
     - 64
     - 7, 15
     - 14.613 +- 0.025
     - 14.707 +- 0.049
     - 0.09 +- 0.13
     - 0.27 +- 0.07
   * - DD
     - 77
     - 7, 17
     - 14.508 +- 0.027
     - Tracking lost at every point, and in some runs up to 20 dB
     - Not found
     - Not found
   * - DD
     - 32
     - 8, 14
     - 14.745 +- 0.039
     - 14.808 +- 0.032
     - 0.06 +- 0.11
     - 0.37 +- 0.06
   * - DD
     - 46
     - 8, 14
     - 14.917 +- 0.041
     - 15.019 +- 0.036
     - 0.10 +- 0.19
     - 0.58 +- 0.11
   * - DD
     - 64
     - 8, 15
     - 14.722 +- 0.028
     - 14.829 +- 0.048
     - 0.11 +- 0.16
     - 0.39 +- 0.15
   * - DD
     - 77
     - 8, 15
     - 14.769 +- 0.019
     - 14.918 +- 0.046
     - 0.15 +- 0.20
     - 0.48 +- 0.20
   * - RDE
     - 32
     - MU = 7, 15
     - Tracking lost below 15.9 dB
     - 15.398 +- 0.030
     - Not found
     - 0.57 +- 0.05

In DD the penalty at the same gains is at most 0.15 dB wherever the loop
held tracking in these runs. The delay acts through the rate gain that it
allows and not through the lag at a given gain. At NU = 17 a loop of 32
clocks loses tracking as the 77-clock one does (15.4 dB, seed 1), and at
MU_DD = 7 the 77-clock loop cannot be given a rate term strong enough to
follow 1 Mrad/s. The shorter loops of 46 and 64 clocks reached 0.23 and
0.27 dB against the static link at the case gains at MU_DD = 7.

The model's back end has its decisions two clocks after the equalizer
word, so a delay below 77 clocks takes the same decisions earlier. A
shorter error path built from a short phase-search window would decide
from fewer symbols, so these runs bound what the delay alone can give.
The design's runs of the target are in Tracking target on the design.

DP-QPSK under rotation at the reset gains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link of ``sop_singular`` (DP-QPSK at 12 dB, 2,000 ps/nm, 1 T of DGD,
0.5 GHz, random SOP turning at 1 Mrad/s about a random axis, no linewidth)
was run at FINE_KI = 8 and for 24 superframes, with
``make -C dv/model run CASES=sop_singular SEEDS=1-8 ARGS="--quiet --frames
24 --field FINE_KI=8 --field MU_DD=<M> --field NU=<N>"``, with and without
``--double``. The BER is over the decoded superframes of all seeds, and the
loss is the Es/N0 at which theory gives that BER, less 12 dB. The bound of
the case is 1 dB (1.9e-4).

.. list-table::
   :header-rows: 1

   * - MU_DD, NU
     - Model
     - Runs that hold tracking
     - BER
     - Loss, dB
   * - 10, 0
     - Fixed point, seeds 1 to 4
     - 0 of 4, tracking lost after 400 to 1,950 clocks and the sequence
       restarted
     - 1.2e-2 to 4.7e-2
     - Not found
   * - 10, 0
     - Double, seeds 1 to 4
     - 0 of 4
     - 1.2e-2 to 5.4e-2
     - Not found
   * - 8, 15
     - Fixed point
     - 8 of 8
     - 7.4e-5
     - 0.41
   * - 8, 15
     - Double
     - 8 of 8
     - 7.1e-5
     - 0.39
   * - 8, 16
     - Fixed point
     - 8 of 8
     - 9.8e-5
     - 0.58
   * - 8, 16
     - Double
     - 8 of 8
     - 9.4e-5
     - 0.56
   * - 9, 16
     - Fixed point
     - 8 of 8
     - 1.0e-4
     - 0.59
   * - 8, 17
     - Fixed point
     - 8 of 8
     - 5.7e-4
     - 1.75
   * - 9, 17
     - Fixed point
     - 8 of 8
     - 7.5e-4
     - 1.97

Without the rate term DD does not follow the rotation. The reset gains,
MU_DD = 8 with NU = 15 at the small build, keep the loss at 0.41 dB, and
NU = 16, the reset of the large build, at 0.58 dB. The small build resets
to NU = 15 because it holds the link with the wider BER margin and is the
setting of the tracking target, although NU = 16 leaves the DD loop a wider
phase margin (adaptation chapter, Loop analysis). The case itself, with
FINE_KI = 6 and 8 superframes, passes at seeds 1 to 8 at the reset gains
(BER 4.9e-5 to 1.3e-4).

On the design at the small build, ``sop_singular`` passes at seed 1
(``make -C dv/tb run-list LIST=sop_singular:sop_track:sop_singular``). It
tracks after 240,192 symbols, decodes its 8 superframes with a BER of
7.3e-5 and holds every lock, with IRQ_STATUS at 0 after the rotating run.
The same link at FINE_KI = 8 for 24 superframes, run from a copy of the
case without its FINE_KI line, tracks after 248,768 symbols with a BER of
8.7e-5 (0.51 dB from theory) and no pilot error in 11,976.

The rate term is on in every mode, so the reset gains also change
acquisition and the static link. On the same model:

.. list-table::
   :header-rows: 1

   * - Case
     - MU_DD = 10, NU = 0
     - Reset gains (MU_DD = 8, NU = 15)
   * - ``acq_target``, 16 trials of seed 1
     - 16 of 16, median 267,072, worst 316,224 symbols
     - 16 of 16, median 271,168, worst 299,840 symbols
   * - ``acq_k16``, 20 trials of seed 1
     - Not run
     - 20 of 20, median 266,912, worst 328,352 symbols, BER at most
       1.43e-2 against 1.91e-2
   * - ``acq_qpsk``, seeds 1 to 4
     - 4 of 4, BER 2.9e-3 to 3.4e-3 (bound 6.0e-3)
     - 4 of 4, BER 3.4e-3 to 3.9e-3
   * - ``awgn_qpsk``, BER 1e-2 crossing, seeds 1 to 8, fixed point
     - 7.586 +- 0.010 dB
     - 7.720 +- 0.009 dB
   * - ``awgn_qpsk``, the same in double precision
     - 7.582 +- 0.010 dB
     - 7.710 +- 0.009 dB

The ``awgn_qpsk`` rows are ``make -C dv/model run CASES=awgn_qpsk
SEEDS=1-8 ARGS="--quiet --skip 16 --frames 16 --sweep 7.4,7.6,7.8,8.0"``,
as ``make -C dv/tb awgn`` runs the model. The rate term costs 0.13 dB on the
static link, and fixed point stays within 0.01 dB of double precision. At
NU = 16 the crossings are 7.636 and 7.629 dB.

Timing acquisition gains
^^^^^^^^^^^^^^^^^^^^^^^^

The model can run the timing loop with wider gains while the sequencer is in
its timing step and change to the TR_GAIN fields on the clock on which the
timing lock ends that step. ``--acq-syn-kp`` and ``--acq-syn-ki`` set the
outer shifts for the timing step, down to 0. ``--acq-tr-kp`` sets the inner
shift, which is held through the CMA step as well unless ``--acq-tr-lock``
ends it at timing lock too. The delay ``t`` and the outer integrator ``w_i``
are carried over as they stand, because each holds its quantity in its own
units and a shift only scales what is added on later clocks. The
proportional term ``t >>> (SYN_KP + 2)`` does change, and at lock ``t``
still lies 0.43 to 0.70 sample from its centre (SYN_KI = 3 below), so the
word would step by up to 21 ppm. On the clock of the change the model therefore adds the
difference of the two proportional terms to ``w_i``. A copy of the model
with a print at that clock showed the word unchanged across it in all 32
trials of seeds 301 and 302.

At TR_KP = 2 the inner loop follows 30 to 61 ppm without slipping (timing
recovery chapter, Pull-in), so at 50 ppm it slips wherever g lies below
about 1.6. While it slips, the delay averages near zero and changes sign, so
the outer integrator drifts and may first run the wrong way. On trial 0 of
seed 301 the word stays 40 to 65 ppm from the offset for 8,000 clocks at the
reset gains, and with SYN_KP = 1 and SYN_KI = 0 it runs to 1,000 ppm
(``SEEDS=301 ARGS="--trials 1 --clocks 16000 --trace -400 ..."``). At
TR_KP = 1 the inner loop follows 61 to 122 ppm, so the clock offset of the
target is followed without slips and the outer loop pulls in from a delay
that carries the offset. A wider proportional path then shortens the
pull-in further.

The gains were screened on the 32 trials of seeds 301 and 302, which belong
to the tuning set, with each run cut at 14,000 clocks. The pull-in counts
the clocks from the start of the timing step until the synthesizer word
first lies within 2 ppm of the clock offset.

.. list-table:: Screening in the model (``make -C dv/model run CASES=acq_target_mu7 SEEDS=301-302 ARGS="--clocks 14000 ..."``)
   :header-rows: 1
   :widths: 34 33 33

   * - Gains in the timing step (ARGS)
     - Timing step, median, 95th percentile and worst (clocks)
     - Pull-in, median and worst (clocks)
   * - Reset values (TR_KP 2, SYN_KP 2, SYN_KI 2)
     - 5,388, 8,473, not ended
     - 2,048, 8,416
   * - ``--acq-syn-kp 1 --acq-syn-ki 1``
     - 4,180, 8,315, not ended
     - 1,648, not reached
   * - ``--acq-syn-kp 1 --acq-syn-ki 2``
     - 4,203, 7,781, 8,495
     - 1,712, 5,600
   * - ``--acq-tr-kp 1``, with or without ``--acq-tr-lock``
     - 4,220, 5,068, 5,197
     - 1,232, 1,936
   * - ``--acq-tr-kp 1 --acq-syn-kp 1 --acq-syn-ki 0``
     - 2,823, 3,575, not ended
     - 704, not reached
   * - ``--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 0 --acq-syn-ki 1``
     - 2,729, 4,178, 4,542
     - 720, 2,128
   * - ``--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 0 --acq-syn-ki 2``
     - 2,430, 3,766, not ended
     - 704, not reached
   * - ``--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 1``
     - 2,827, 3,830, 4,258
     - 608, 1,968
   * - ``--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 2``
     - 2,289, 2,878, 2,980
     - 640, 1,520
   * - ``--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 3``
     - 2,204, 2,769, 2,842
     - 608, 1,536

The outer gains alone shorten the median but leave the tail, which is set
by the slips of the inner loop. A larger outer integrator, or SYN_KP = 0,
leaves single trials whose word runs away from the offset early in the
step and is never reached. The last two rows were
run on all 256 tuning trials (``SEEDS=301-316``). With SYN_KI = 2 one
trial (seed 1306) ran away to more than 300 ppm and did not lock, and 254
passed. With SYN_KI = 3, whose integral is half as fast as at the reset
value, all 256 passed. This setting was judged on the 320 trials of seeds
401 to 420, and later on seeds 421 to 440 and at SF_WORDS = 256.

.. list-table:: ``acq_target_mu7`` at the reset gains and with TR_KP = 1, SYN_KP = 1 and SYN_KI = 3 in the timing step (``make -C dv/model run CASES=... SEEDS=...``, adding ``ARGS="--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 3"`` for the acquisition gains)
   :header-rows: 1
   :widths: 22 13 25 25 15

   * - Seeds and gains
     - Passed
     - Timing step, median, 95th and 99th percentile and worst (clocks)
     - Symbols to tracking, median of all trials and worst of the passing ones
     - BER of the passing trials
   * - 301 to 316, reset gains
     - 254 of 256
     - 5,457, 7,449, 9,606, not ended
     - 344,896 and 488,256
     - 2.6e-3 to 4.6e-3
   * - 301 to 316, acquisition gains
     - 256 of 256
     - 2,219, 3,019, 3,663, 5,554
     - 242,496 and 361,280
     - 2.6e-3 to 4.9e-3
   * - 401 to 420, reset gains
     - 318 of 320
     - 5,535, 7,452, 9,191, not ended
     - 344,896 and 467,776
     - 2.4e-3 to 4.6e-3
   * - 401 to 420, acquisition gains
     - 320 of 320
     - 2,210, 3,108, 3,701, 4,434
     - 242,496 and 324,416
     - 2.4e-3 to 4.7e-3
   * - 421 to 440, reset gains
     - 317 of 320
     - 5,517, 7,866, 9,974, 10,891
     - 344,896 and 484,160
     - 2.6e-3 to 4.7e-3
   * - 421 to 440, acquisition gains
     - 320 of 320
     - 2,231, 3,123, 3,493, 4,368
     - 242,496 and 316,224
     - 2.5e-3 to 4.5e-3
   * - 401 to 420 at SF_WORDS = 256 (``acq_target_sf256``), reset gains
     - 317 of 320
     - 5,490, 7,717, 9,239, 10,863
     - 353,088 and 492,352
     - 2.4e-3 to 4.4e-3
   * - 401 to 420 at SF_WORDS = 256, acquisition gains
     - 319 of 320
     - 2,238, 3,266, 3,777, 13,161
     - 254,784 and 369,472
     - 2.8e-3 to 4.8e-3

Over the 640 judging trials at the default superframe all pass, against
635 at the reset gains, and the timing step stays below its budget of 7,488
clocks in every one. The pull-in takes a median of 640 clocks and at most
2,512, against a median of 3,453 at the reset gains. At SF_WORDS = 256 one
trial of 320 fails (seed 7419, at 1.44 GHz). Its word moves away from the
offset within the first 700 clocks of the step and stays 70 to 110 ppm from
it for 7,000 clocks, beyond what the inner loop follows at TR_KP = 1. The
loop slips there as at the reset gains, pulls in after 9,296 clocks and
locks after 13,161. The
runaway seen with the other outer gains above is therefore reduced at
SYN_KI = 3 but not removed. The tail falls from 39 overruns of the timing
budget in 640 trials to none, and at SF_WORDS = 256 from 18 in 320 to one.

A still slower integrator (SYN_KI = 4, ``--acq-syn-ki 4``) was tried after
this failure. It was run on the tuning trials and then on the sets above,
which had been seen by then, so it was also run on 320 trials of seeds 441
to 460 that no earlier run had used.

.. list-table:: ``acq_target_mu7`` and ``acq_target_sf256`` with TR_KP = 1, SYN_KP = 1 and SYN_KI = 4 in the timing step (``make -C dv/model run CASES=... SEEDS=... ARGS="--acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 4"``)
   :header-rows: 1
   :widths: 22 13 25 25 15

   * - Case and seeds
     - Passed
     - Timing step, median, 95th and 99th percentile and worst (clocks)
     - Symbols to tracking, median of all trials and worst of the passing ones
     - BER of the passing trials
   * - ``acq_target_mu7``, 301 to 316
     - 256 of 256
     - 2,290, 3,137, 3,849, 4,319
     - 242,496 and 316,224
     - 2.5e-3 to 4.8e-3
   * - ``acq_target_mu7``, 401 to 420
     - 320 of 320
     - 2,263, 3,161, 3,749, 4,127
     - 238,400 and 324,416
     - 2.4e-3 to 4.8e-3
   * - ``acq_target_sf256``, 401 to 420
     - 320 of 320
     - 2,287, 3,304, 3,947, 4,975
     - 254,784 and 353,088
     - 2.6e-3 to 4.3e-3
   * - ``acq_target_mu7``, 441 to 460
     - 320 of 320
     - 2,215, 3,179, 4,153, 4,754
     - 242,496 and 328,512
     - 2.5e-3 to 5.4e-3

SYN_KI = 4 passes all 1,216 trials that were run with it, including seed
7419 at SF_WORDS = 256, and its longest timing step lies 2,513 clocks below
the budget. No trial needed a restart. Seeds 421 to 440 were not run with
it. The highest BER, 5.4e-3 on seed 12448, is the highest of all these runs
and is within the bound of 6.0e-3. That trial entered tracking after
217,920 symbols. SYN_KI_ACQ therefore resets to 4.

After lock the loop runs at its reset gains, so the tracking loop is the
one analysed in the timing recovery chapter. With SYN_KI = 3 the BER of the
passing judging trials at the default superframe spans 2.4e-3 to 4.7e-3,
as at the reset gains, and the highest value rises from 4.6e-3 to 4.9e-3 on
the tuning trials and from 4.4e-3 to 4.8e-3 at SF_WORDS = 256. Tracking now
starts about 100,000 symbols earlier, while the equalizer is still
converging, which is the likely reason. Other cases were run at seed 1 with
SYN_KI = 3, with SYN_KI = 4 and at the reset gains (``make -C dv/model run
CASES="..."``). ``ladder_a`` to ``ladder_g``, ``acq_qpsk``, ``traffic``,
``observe``, ``pilot_straddle``, ``ladder_k16``, ``ladder_k48``,
``track_rde``, ``gain_max``, ``swap_invert``, ``swap_xy``, ``invert_y``,
``invert_both``, ``invert_nocd``, ``ladder_a_16qam``, ``ladder_c_16qam``,
``fo_edge`` and ``fo_edge_pos`` pass in all three. With either set of
acquisition gains 13 of them reach tracking sooner (``ladder_g`` and
``acq_qpsk`` at 217,920 symbols instead of 291,648), ``ladder_c`` 4,096
symbols later, and the rest at the same symbol. ``tr_gain_max`` does not
pass in the model in any of the three, because its case holds the CMA step
open. At Es/N0 30 dB (``SEEDS=1 ARGS="--esn0 30 ..."``) all 16 trials pass
with the gains, with a timing step of 1,726 (SYN_KI = 3) and 1,730
(SYN_KI = 4) clocks at the median and 1,988 and 1,990 at worst, against
4,384 and 4,966 at the reset gains.

The inner-loop analysis of the timing recovery chapter, redone for
TR_KP = 1 (Loop analysis there), finds the loop unstable at g = 2 at both
builds. It is stable below g = 1.95 at 30 clocks and g = 1.69 at 35 clocks,
and at g = 1.68 and 30 clocks its phase margin is 12 degrees. A copy of the
model with a print gave the largest 256-block mean of g in the timing step
with these gains. It was 0.90 to 1.19 in the 32 trials of seeds 441 and 442,
1.35 to 1.60 in 96 trials at 20 dB (seeds 443 to 448, ``--esn0 20``) and
1.40 to 1.68 in 224 trials at 30 dB (seeds 441 to 454, ``--esn0 30``). The
trials all passed. They stay below the stability limit of the small build,
but at 30 dB they come within 0.01 of that of the large build.

A copy of ``tr_loop`` was run with TR_KP = 1, SYN_KP = 1 and SYN_KI = 4 held
throughout, on a 20 ppm scenario at DGD 0 and a 50 ppm scenario at DGD T/2,
where g is 1.68 and 1.75. At the 30-clock delay the spread of the delay rose
from 0.0009 and 0.0004 sample rms at the default gains to 0.0038 and 0.0080
sample. With the plant delay at 35 clocks the second scenario oscillated at
0.041 rad per clock, with a spread of 0.013 sample rms and 0.057 sample peak
to peak, and ``tr_lock`` stayed high. The runs of ``timing_lock`` with the
acquisition gains, which include its false-lock check, are given below.

The reciprocal table of the timing recovery chapter (Tone and error)
keeps g at or below 1, so TR_KP = 1 has at most the inner gain that
TR_KP = 2 has at g = 2, and keeps the 41 degrees of the large build. It was
run in the model (``--tr-norm table``) at the reset gains and with
TR_KP = 1, SYN_KP = 1 and SYN_KI = 4 in the timing step, and the leading
one was run again at the reset gains on the same trials. The acquisition
gains were run on the tuning trials first and then judged on seeds 441 to
460, which were not used for tuning, and at SF_WORDS = 256.

.. list-table:: ``acq_target_mu7`` and ``acq_target_sf256`` with the leading one and with the reciprocal table (``make -C dv/model run CASES=... SEEDS=... ARGS="--tr-norm lead"``, ``ARGS="--tr-norm table"``, or ``ARGS="--tr-norm table --acq-tr-kp 1 --acq-tr-lock --acq-syn-kp 1 --acq-syn-ki 4"``)
   :header-rows: 1
   :widths: 24 10 24 10 18 14

   * - Case, seeds and setting
     - Passed
     - Timing step, median, 95th and 99th percentile and worst (clocks)
     - Timing steps over 7,488 clocks
     - Symbols to tracking, median of all trials and worst of the passing ones
     - BER of the passing trials
   * - ``acq_target_mu7``, 301 to 316, leading one, reset gains
     - 254 of 256
     - 5,457, 7,449, 9,606, not ended
     - 12
     - 344,896 and 488,256
     - 2.6e-3 to 4.6e-3
   * - ``acq_target_mu7``, 301 to 316, table, reset gains
     - 246 of 256
     - 6,340, 9,618, not ended, not ended
     - 53
     - 369,472 and 492,384
     - 2.5e-3 to 4.8e-3
   * - ``acq_target_mu7``, 301 to 316, table, acquisition gains
     - 256 of 256
     - 2,565, 3,818, 4,707, 6,138
     - 0
     - 254,784 and 378,176
     - 2.2e-3 to 4.7e-3
   * - ``acq_target_mu7``, 441 to 460, leading one, reset gains
     - 320 of 320
     - 5,460, 7,346, 8,876, 10,197
     - 14
     - 340,800 and 476,000
     - 2.5e-3 to 4.7e-3
   * - ``acq_target_mu7``, 441 to 460, table, reset gains
     - 308 of 320
     - 6,153, 9,590, 14,075, not ended
     - 57
     - 365,376 and 492,352
     - 2.5e-3 to 5.0e-3
   * - ``acq_target_mu7``, 441 to 460, table, acquisition gains
     - 320 of 320
     - 2,509, 3,832, 4,635, 5,118
     - 0
     - 250,688 and 357,184
     - 2.3e-3 to 4.7e-3
   * - ``acq_target_sf256``, 401 to 420, leading one, reset gains
     - 317 of 320
     - 5,490, 7,717, 9,239, 10,863
     - 18
     - 353,088 and 492,352
     - 2.4e-3 to 4.4e-3
   * - ``acq_target_sf256``, 401 to 420, table, reset gains
     - 304 of 320
     - 6,295, 9,832, 14,499, not ended
     - 61
     - 385,856 and 492,352
     - 2.9e-3 to 4.2e-3
   * - ``acq_target_sf256``, 401 to 420, table, acquisition gains
     - 320 of 320
     - 2,596, 4,040, 4,994, 6,356
     - 0
     - 262,976 and 402,240
     - 2.7e-3 to 4.7e-3

On the tuning trials and at SF_WORDS = 256 the leading one at the reset
gains repeats the figures of the earlier runs. With the table alone, 858 of
the 896 trials pass against 891, and the timing step overruns its budget in
171 trials against 44. The table lowers g at 9 dB from a median of 0.86 to 0.63 (timing recovery
chapter, Tone and error), so at TR_KP = 2 the inner loop follows only
about 37 ppm and slips for longer at the 50 ppm of the case. The table
must therefore not be built without the acquisition gains.

With the table and the acquisition gains, all 896 trials pass, no timing
step overruns, and the longest step, 6,356 clocks, lies 1,132 clocks below
the budget. The pull-in takes a median of 976 to 1,040 clocks and at most
4,384, against a median of 2,064 to 2,128 at the reset gains with the
leading one. Against the leading one with the same gains (table above) the
steps are longer, with a median of 2,509 against 2,215 clocks and a worst of
5,118 against 4,754 on seeds 441 to 460, and tracking starts at a median of
250,688 symbols against 242,496. The inner loop runs at the lower g of the
table, 0.63 at the median, where the leading one gives 0.86. The highest
BER of the passing trials, 4.7e-3, equals that at the reset gains and is
below the bound of 6.0e-3.

The timing loop of the model is integer whether or not the equalizer runs
in double precision. With ``--double`` added, the table and the
acquisition gains pass all 32 trials of seeds 441 and 442, with a timing
step of 2,540 clocks at the median and 4,806 at worst. The exact division
of the timing recovery chapter (``--tr-norm exact`` in place of
``--tr-norm table``) passes the same 32 trials without ``--double``, with
a timing step of 2,474 clocks at the median and 4,056 at worst.
The 24 other cases that pass above (``ladder_a`` to ``fo_edge_pos``) also
pass at seed 1 with the table and the acquisition gains (``make -C dv/model
run CASES="..." ARGS="--tr-norm table --acq-tr-kp 1 --acq-tr-lock
--acq-syn-kp 1 --acq-syn-ki 4"``), and ``ladder_g`` and ``acq_qpsk`` reach
tracking after 217,920 symbols, as with the leading one and the same gains.

``timing_lock`` was run with the table and with the acquisition gains held
throughout at the 35-clock loop delay of the large build (``timing_lock 4
32768 --norm table --kp 1 --syn-kp 1 --syn-ki 4 --delay 35``, the binary of
``make -C dv/tb model``). It passes. Every run with a signal tracks and
locks, with no missed lock, and noise alone does not lock in 4 runs. The
jitter is 0.017 sample rms at 30 dB and 0.081 sample at 7 dB, against
0.0095 and 0.053 at the default gains with the table, and the largest
4,096-block mean of the word is 0.74 ppm from the offset. With the leading
one (``--norm lead``) the same run also passes, with a jitter of
0.024 sample rms at 30 dB and 0.093 sample at 7 dB. Its g is 1.26 to 1.29
at 30 dB, below the 1.69 at which the inner loop becomes unstable at
35 clocks, so this link does not show the instability at the top of the
octave.

The reciprocal table and the acquisition gains are both in the RTL. The
error is normalized as the timing recovery chapter gives it (Tone and
error), and TR_ACQ holds TR_KP_ACQ, SYN_KP_ACQ and SYN_KI_ACQ at the reset
values 1, 1 and 4 with TR_ACQ_EN set (interface chapter, Registers). The
loop rules apply to the three fields as to TR_GAIN. ``kb_tr`` uses them
from the rise of ``seq_tr_en`` to the timing lock and moves the dropped
proportional term into ``w_i`` on the first block with the tracking gains,
as the model does. The model takes its table and its acquisition gains from
the same reset values, so ``--tr-norm table`` and the ``--acq-*`` options
above are now its defaults, and ``--tr-norm lead`` and ``--field TR_ACQ_EN=0`` give
the earlier loop. Its lock is formed 30 blocks earlier relative to its
integrators than the design's (timing recovery chapter, Acquisition gains),
so the design keeps the acquisition gains for 30 more blocks of error.

The RTL was run on ``tr_det``, ``tr_loop``, ``tr_noise``, ``tr_farrow``,
``regmap``, ``ctl`` and ``ctl_large`` (``make unit T=...``), which all pass
(figures in the timing recovery chapter, Verification), and on the default
top-level list (``make -C dv/tb run``). In that list 33 of the 36 checks
passed on the first run. ``acq_qpsk`` and ``dd_loop`` fail as listed in
the known issues, and ``apb_rw`` failed because it still probed 0x15C as
an unmapped address. It now probes 0x160, and ``apb_rw``, ``reg_fields``
and ``reg_rules`` pass on the rebuilt binary (``make -C dv/tb run-list``).
The ``tr`` comparison of the
front end found no mismatch of ``tr_farrow_mu`` in any test that reports
it, so the gain switch of the design matches the model block for block.

.. list-table:: Default top-level list with the table and the acquisition gains
   :header-rows: 1

   * - Test
     - Before
     - With the table and TR_ACQ
   * - ``acq_qpsk``, timing step
     - not recorded
     - 1,608 clocks
   * - ``acq_qpsk``, tracking
     - after 291,648 symbols, BER 3.6e-3
     - after 218,720 symbols, BER 3.5e-3
   * - ``tr_gain_max``, lock after the enable
     - 5,248 clocks
     - 3,376 clocks
   * - ``tr_delay``
     - 30 clocks
     - 30 clocks

At its new defaults the closed-loop model passes ``ladder_a`` and
``acq_qpsk`` (``make -C dv/model run``). Its ``acq_qpsk`` timing step lasts
1,659 clocks and it tracks after 217,920 symbols, against 1,608 clocks and
218,720 symbols in the design.

The long acquisition runs were then made on this design at seed 1, on a
build without coverage (``make -C dv/tb build COVERAGE=0``) and in the way
that the ``long`` target runs them (``make -C dv/tb run-list``). The corner
cases and the large build were not run again, so their figures in the
README and in this chapter are those of the leading one at the TR_GAIN
shifts.

``acq_target`` passes its 16 trials, and all 20 with ``EXTRA=+trials=20``
as ``long`` gives it. None of these trials was used to set the gains or the
step budgets, and none needs a restart or a return to CMA. The design
reaches tracking after 235,904 to 356,000 symbols (median 268,064) with a
BER of 2.4e-3 to 3.9e-3 against the bound of 6.0e-3. Its timing step lasts
1,743 to 4,021 clocks, so the longest lies 3,467 clocks below the budget of
7,488. The design's step lengths are taken from STATUS polls every 128
clocks, so each is known to within 128 clocks. The model ran the same
channels (``make -C dv/model run CASES=acq_target``, with ``ARGS="--trials
20"`` for the last four) and passes all 20 as well, after 226,112 to
316,224 symbols (median 260,928) with a BER of 2.4e-3 to 3.9e-3 and a
timing step of 1,831 to 3,850 clocks. Single trials differ by up to 1,628
clocks in the timing step and 76,640 symbols to tracking (trial 14),
because the pull-in at 50 ppm does not follow the model closely, as in the
earlier rounds.

.. list-table:: ``acq_target`` with the table and the acquisition gains, design and model (``make -C dv/tb run-list LIST=acq_target:acq_target:acq_target EXTRA=+trials=20``, ``make -C dv/model run CASES=acq_target ARGS="--trials 20"``)
   :header-rows: 1
   :widths: 10 14 26 25 25

   * - Trial
     - Offset (GHz)
     - Symbols to tracking, design and model
     - BER, design and model
     - Timing step, design and model (clocks)
   * - 0
     - +2.500
     - 253,056 and 250,688
     - 3.09e-3 and 3.38e-3
     - 2,949 and 2,654
   * - 1
     - -2.500
     - 235,904 and 287,552
     - 3.09e-3 and 3.32e-3
     - 1,877 and 2,707
   * - 2
     - -2.167
     - 304,512 and 287,552
     - 3.88e-3 and 3.41e-3
     - 3,217 and 2,786
   * - 3
     - -0.482
     - 257,344 and 250,688
     - 2.86e-3 and 3.19e-3
     - 2,547 and 2,572
   * - 4
     - -1.239
     - 257,344 and 262,976
     - 3.22e-3 and 3.84e-3
     - 2,145 and 2,465
   * - 5
     - +1.141
     - 244,480 and 238,400
     - 3.35e-3 and 3.41e-3
     - 2,681 and 2,777
   * - 6
     - -0.439
     - 265,920 and 267,072
     - 2.93e-3 and 3.80e-3
     - 1,877 and 3,086
   * - 7
     - +2.386
     - 313,088 and 279,360
     - 3.35e-3 and 3.28e-3
     - 3,351 and 3,052
   * - 8
     - +1.440
     - 270,208 and 246,592
     - 3.28e-3 and 3.35e-3
     - 2,949 and 2,477
   * - 9
     - -1.526
     - 248,768 and 254,784
     - 3.64e-3 and 3.87e-3
     - 2,815 and 3,029
   * - 10
     - +0.474
     - 265,920 and 226,112
     - 3.22e-3 and 2.96e-3
     - 1,743 and 1,831
   * - 11
     - +2.363
     - 313,088 and 291,648
     - 3.51e-3 and 3.67e-3
     - 3,351 and 3,393
   * - 12
     - -0.655
     - 287,360 and 291,648
     - 3.19e-3 and 3.90e-3
     - 2,547 and 2,860
   * - 13
     - -1.130
     - 244,480 and 242,496
     - 3.25e-3 and 3.71e-3
     - 2,279 and 2,350
   * - 14
     - -0.303
     - 356,000 and 279,360
     - 3.51e-3 and 3.80e-3
     - 3,619 and 1,991
   * - 15
     - -1.392
     - 317,376 and 316,224
     - 2.37e-3 and 2.44e-3
     - 3,485 and 3,644
   * - 16
     - +2.259
     - 300,224 and 242,496
     - 3.12e-3 and 3.84e-3
     - 4,021 and 2,798
   * - 17
     - +1.089
     - 313,088 and 308,032
     - 3.12e-3 and 2.80e-3
     - 3,351 and 3,850
   * - 18
     - -0.896
     - 244,480 and 258,880
     - 3.25e-3 and 3.35e-3
     - 2,279 and 2,917
   * - 19
     - +2.161
     - 287,360 and 222,016
     - 2.80e-3 and 3.58e-3
     - 2,949 and 2,304

``acq_k16`` passes 20 of 20 (worst 287,392 and median 259,488 symbols, BER
1.1e-2 to 1.5e-2 against 1.9e-2). ``acq_k256`` passes 19 of 20 and so
fails, where it passed all 20 with the leading one at the TR_GAIN shifts.
Its passing trials track after at most 291,680 symbols (median 274,496)
with a BER of 1.1e-2 to 1.89e-2 against 1.91e-2. Trial 6 (channel seed
6001, -0.439 GHz) enters the phase step 7,814 clocks after the enable and
stays there until the budget of 500,000 symbols is spent, because the reset
TO_PHASE of 65,536 clocks is far longer. The trial runs alone with
``+test=acq_trials +case=dv/tests/cases/acq_k256.case +seed=6001
+trials=1`` and the other arguments of ``run-list``, and ``+trace=128``
adds a poll of the monitors about every 190 clocks. MON_FO reads -341,231
kHz at the first poll of the frequency step that shows a value and -342,236
kHz at the end of the run, about 97 MHz from the offset. This is twice R_s
/ K (48 MHz at K = 256), so the fine loop locks on an alias. FR_LOCK is
set, CPR_LOCK stays low, and MON_SNR reads 65,535. The model (``make -C
dv/model run CASES=acq_k256 ARGS="--trials 20"``, whose trials 2 to 19 have
the channels of the design's) passes all 20 and tracks in this trial after
248,000 symbols.

With ``+verilator+seed+6001`` in place of ``+verilator+seed+1`` the same
trial passes on the design, tracking after 248,768 symbols. MON_TONE
differs from the first poll after the enable (13,255 against 13,248), and
MON_FO reads -411,455 kHz at the same first poll of the frequency step. The
random initial state of the design thus changes the run from its start, and
the coarse estimate of this trial lies at the edge of the hand-over rule of
the frequency recovery chapter. A build with coverage draws its initial
state in another order, so ``make -C dv/tb long`` can decide this trial
either way.

The whole of ``acq_k256`` was also run from two other initial states
(``+seed=1 +trials=20`` with ``+verilator+seed+2`` and
``+verilator+seed+3``, the binary run alone), and every trial passed in
both, with a BER of at most 1.48e-2. One alias lock was therefore seen in
60 trials.

The three acquisition runs were made again with the AGC gear and the EQ
reset of MU = 7, MU_DD = 8 and NU = 15, on the tree before the sign trial
change, at seed 1, with 20 trials each as ``long`` gives them
(``make -C dv/tb run-list LIST="acq_target:acq_target:acq_target
acq_k16:acq_trials:acq_k16 acq_k256:acq_trials:acq_k256"
EXTRA=+trials=20``, three at a time on the binary with coverage of the
corner list).

.. list-table:: Acquisition runs, seed 1, tree before the sign trial change
   :header-rows: 1

   * - Test
     - Result
     - Symbols to tracking, worst and median
     - BER and bound
     - Wall time (s)
   * - ``acq_target``
     - 20 of 20
     - 364,576 and 278,784
     - 2.7e-3 to 4.5e-3 against 6.0e-3
     - 443
   * - ``acq_k16``
     - 20 of 20
     - 308,832 and 274,496
     - 1.20e-2 to 1.55e-2 against 1.91e-2
     - 393
   * - ``acq_k256``
     - 20 of 20
     - 321,696 and 287,392
     - 1.18e-2 to 1.43e-2 against 1.91e-2
     - 495

No trial of ``acq_target`` shows a restart in its step sequence. The
dispersion step ends 1,616 clocks after ENABLE in every trial and the timing
step lasts 1,743 to 5,496 clocks against its budget of 7,488. Its first 16
trials give the figures that the same test gave on the tree with the AGC
gear before this run (worst 338,848 and median 280,928 symbols), so the
trials repeat exactly. Trial 6 of ``acq_k256``, which locked on an alias
before the AGC gear, tracks after 300,256 symbols. In trial 4 of
``acq_k16`` the testbench logged that MON_ACQ counted no entry into
tracking, read eight clocks after the STATUS read that showed tracking.
The trial loop of ``acq_trials`` does not turn such an error into a failed
trial, so the test passes (known issues).

.. list-table:: ``acq_target`` trials, seed 1, tree before the sign trial change
   :header-rows: 1

   * - Trial
     - Offset (GHz)
     - Symbols to tracking
     - BER
     - Timing step (clocks)
   * - 0
     - +2.500
     - 270,208
     - 3.97e-3
     - 2,413
   * - 1
     - -2.500
     - 287,360
     - 3.58e-3
     - 2,815
   * - 2
     - -2.167
     - 270,208
     - 3.67e-3
     - 1,743
   * - 3
     - -0.482
     - 325,984
     - 3.38e-3
     - 4,155
   * - 4
     - -1.239
     - 278,784
     - 3.35e-3
     - 2,681
   * - 5
     - +1.141
     - 240,192
     - 3.06e-3
     - 1,877
   * - 6
     - -0.439
     - 287,360
     - 4.36e-3
     - 2,547
   * - 7
     - +2.386
     - 257,344
     - 3.90e-3
     - 2,011
   * - 8
     - +1.440
     - 265,920
     - 3.94e-3
     - 2,145
   * - 9
     - -1.526
     - 283,072
     - 3.45e-3
     - 2,681
   * - 10
     - +0.474
     - 265,920
     - 3.19e-3
     - 2,145
   * - 11
     - +2.363
     - 338,848
     - 3.87e-3
     - 4,021
   * - 12
     - -0.655
     - 287,360
     - 3.87e-3
     - 2,011
   * - 13
     - -1.130
     - 278,784
     - 4.45e-3
     - 2,547
   * - 14
     - -0.303
     - 283,072
     - 2.73e-3
     - 2,279
   * - 15
     - -1.392
     - 287,360
     - 4.10e-3
     - 2,949
   * - 16
     - +2.259
     - 265,920
     - 3.58e-3
     - 2,279
   * - 17
     - +1.089
     - 270,208
     - 2.99e-3
     - 1,877
   * - 18
     - -0.896
     - 364,576
     - 3.61e-3
     - 5,496
   * - 19
     - +2.161
     - 278,784
     - 3.28e-3
     - 3,083

Return to CMA and the CMA gate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``--fallback`` applies the return to CMA of the control chapter to the model's
sequencer, with the same conditions and the same limit of two returns.
``--cma-gate G`` refuses the end of a CMA step in QPSK when the normalized
fourth moment of either output, over the last 256 equalizer words, is above
G, and a refusal then fails the CMA step. The bound of 1.40 was chosen on the
tuning trials (seeds 301 to 316). There the first CMA end has a largest
fourth moment of 1.215 to 1.235 in 255 trials and 1.601 in the one that
ends the step with both polarizations on output X (seed 9303). A separated
QPSK output with Gaussian noise has ``(1 + 4 s + 2 s^2) / (1 + s)^2`` for a
noise-to-signal ratio s, which is 1.30 at 7 dB, and an even mix of the two
polarizations has 1.5.

.. list-table:: Return to CMA and the CMA gate in the model (``make -C dv/model run CASES=acq_target_mu7 SEEDS=... ARGS=...``)
   :header-rows: 1
   :widths: 30 14 14 20 22

   * - Options and seeds
     - Passed
     - Returns, refusals
     - Symbols to tracking, median and worst of the passing trials
     - Timing and CMA step, 95th percentile and worst (clocks)
   * - None, 441 to 460 (judging)
     - 320 of 320
     - 0, 0
     - 340,800 and 476,000
     - 7,346 and 10,197, 3,584 and 5,120
   * - ``--fallback --cma-gate 1.4``, 441 to 460
     - 320 of 320
     - 0, 0
     - 340,800 and 476,000
     - 7,346 and 10,197, 3,584 and 5,120
   * - None, 301 to 316 (tuning)
     - 254 of 256
     - 0, 0
     - 344,896 and 488,256
     - 7,437 and 11,617, 4,096 and 4,608
   * - ``--fallback --cma-gate 1.4``, 301 to 316
     - 254 of 256
     - 1, 1
     - 344,896 and 488,256
     - 7,437 and 11,617, 4,096 and 6,144
   * - Timeouts at 1.5 times the budgets, with or without ``--fallback``, 441 to 460
     - 320 of 320
     - 0, 0
     - 340,800 and 476,000
     - 7,346 and 10,197, 3,584 and 5,120

No trial of the judging seeds times out, loses lock or ends its CMA step on a
refused solution, so both options leave every judging trial as it was. On
the tuning seeds the gate refuses the CMA end of seed 9303, the return
re-seeds W and the second CMA step separates the polarizations (fourth
moment 1.228 and 1.234). The trial then tracks after 451,392 symbols instead
of 389,952, where without the gate the frame step took 1,343 clocks and
the singularity test re-seeded the Y row. The gate without ``--fallback``
restarts that trial from the dispersion trials, and it then fails (15 of
the 16 trials of seed 303 pass). The two tuning trials that
fail do so on the timing step, as before, and neither option acts on them.
``fo_edge``, ``sop_singular`` and ``ladder_g`` (seed 1) give the same step
ends and results with ``--fallback``, with ``--cma-gate 1.4`` and with both
as without them (``fo_edge`` and ``ladder_g`` pass, ``sop_singular`` tracks
after 226,112 symbols and fails on its BER), because none of them times
out, loses lock or reaches the bound. The timeouts of the last row are
TO_CD = 32, TO_TIMING = 176, TO_CMA = 96, TO_FRAME = 8, TO_FREQ = 9,
TO_PHASE = 2 and TO_SWITCH = 6 (``--field``), and none of them expires on
the judging trials.

At the top level ``track_loss`` (``make -C dv/tb run``) shows both kinds of
restart. The losses on pilot phase errors and on the frame lock return to
CMA, and the chain tracks again 90,080 symbols after each. The loss of the
timing tone restarts from the dispersion trials and tracks again after
167,296 symbols.

At the former reset values, where CMA often ends on a poor solution, the
return alone changes no outcome and the gate at 1.40 does harm. The runs
below are ``acq_target`` with ``--field MU=10 --field SYN_KI=3`` on seeds 1
and 201 to 203 (64 trials), the trials of the earlier round.

.. list-table:: ``acq_target`` at MU = 10 and SYN_KI = 3 in the model
   :header-rows: 1
   :widths: 40 15 15 30

   * - Options
     - Passed
     - Tracking within the target
     - Restarts and returns to CMA
   * - None
     - 16
     - 42
     - 4 restarts
   * - ``--fallback``
     - 16
     - 42
     - 4 returns
   * - ``--fallback --cma-gate 1.4``
     - 6
     - 9
     - 90 returns, all on refusals
   * - Timeouts at 1.5 times the budgets
     - 13
     - 29
     - 34 restarts
   * - The same timeouts with ``--fallback``
     - 13
     - 29
     - 46 returns
   * - The same timeouts with ``--fallback --cma-gate 1.4``
     - 6
     - 9
     - 90 returns, all on refusals

Every trial ends the same with and without ``--fallback``, both at the reset
timeouts and at 1.5 times the budgets. At MU = 10 many CMA ends that still
reach tracking lie above 1.40 (1.23 to 1.63 in the earlier round), and a
second CMA step from the same seed at the same MU does not fit the target,
so the gate refuses trials that would have passed. A bound that holds at
one MU is therefore not one that holds at every MU, and a gate in the RTL
would need its bound as a register field or a rule tied to MU.

SNR loss of DP-64QAM at 30 dB
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``ladder_a_64qam`` and ``ladder_c_64qam`` at MU = MU_DD = 8 and the reset
ANGLES and SWITCH_SETTLE decoded 1 and 2 bit errors on the design against a
bound of 2.3e-10, with a pilot Es/N0 of 24.9 to 27.5 dB in tracking. The
model was used to find where the 30 dB of the link are lost.

``--stages`` prints, for each superframe of tracking, the SNR at three
boundaries of the back end: the equalizer output as the frame synchronizer
passes it on, the frequency recovery output, and the phase search output.
The reference of a payload symbol is the slicer decision on the phase
search output and that of a pilot its known value, so the figures hold only
where nearly every decision is right. The equalizer and frequency figures
fit one complex gain per clock word and polarization, so a carrier phase
that is constant over 32 symbols costs nothing. The phase search output is
fitted with one gain per superframe and polarization, so every phase error
left by the search counts as noise, and the phase of its gain per word is
the phase error of the search. The tables give the mean noise over the
superframes named and over the seeds, in dB below the signal.

.. list-table:: Rungs (a) and (c) at 30 dB in the model, one change at a time, seeds 1 to 8, over the four superframes that the ladder test decodes (``make -C dv/model run CASES="ladder_a_64qam ladder_c_64qam" SEEDS=1-8 ARGS="--stages --field <NAME>=<V>"``)
   :header-rows: 1
   :widths: 34 18 18 12 18

   * - Change to the case before the fix
     - Equalizer output, (a) and (c) (dB)
     - Phase search output, (a) and (c) (dB)
     - Phase error rms, (a) (degrees)
     - Runs with bit errors, (a) and (c)
   * - None (MU = MU_DD = 8, ANGLES 16, SWITCH_SETTLE 4)
     - 27.59, 27.41
     - 26.95, 26.86
     - 1.49
     - 2, 6
   * - ``--double``
     - 27.38, 27.13
     - 26.67, 26.47
     - 1.40
     - 3, 7
   * - MU_DD = 10
     - 27.59, 27.41
     - 26.95, 26.86
     - 1.49
     - 2, 6
   * - MU_DD = 12
     - 26.63, 26.70
     - 25.85, 26.01
     - 1.57
     - 8, 7
   * - ANGLES = 24
     - 27.59, 27.43
     - 27.21, 26.94
     - 0.91
     - 1, 1
   * - ANGLES = 32
     - 27.60, 27.43
     - 27.27, 27.11
     - 0.70
     - 1, 1
   * - BPS_WIN = 16
     - 27.58, 27.41
     - 26.78, 26.72
     - 1.36
     - 3, 5
   * - EQ_TAPS = 32
     - 28.05, 27.95
     - 26.85, 27.17
     - 1.60
     - 1, 4
   * - DC_SHIFT = 14
     - 27.91, 27.75
     - 27.63, 26.78
     - 1.24
     - 2, 4
   * - AGC_SHIFT = 14
     - 27.65, 27.45
     - 26.66, 26.69
     - 1.68
     - 5, 4
   * - GS_SHIFT = 14
     - 27.63, 27.44
     - 27.09, 26.77
     - 1.35
     - 2, 7
   * - SWITCH_SETTLE = 64
     - 28.34, 28.03
     - 27.68, 26.89
     - 1.36
     - 0, 5
   * - ANGLES = 32 and SWITCH_SETTLE = 32 (the fix)
     - 28.07, 27.80
     - 27.76, 27.50
     - 0.66
     - 0, 0
   * - ANGLES = 32, SWITCH_SETTLE = 64, EQ_TAPS = 32 and DC_SHIFT = 14
     - 28.64, 28.53
     - 28.33, 28.14
     - 0.67
     - 0, 0

The frequency recovery output is within 0.01 dB of the equalizer output
with one gain per word, and 0.1 to 0.2 dB below it with one gain per
superframe. The loss has three parts.

- The chain ahead of the back end has a floor of about 32 dB. Without noise
  (``--esn0 60``, seeds 1 and 2, superframes 1 to 12) the equalizer output
  reads 32.0 dB, 33.5 dB with EQ_TAPS = 32 and 33.2 dB with DC_SHIFT = 14.
  The SNR trace of the design on ``snr_a`` points to the same two causes
  (SNR at the unit boundaries). With 30 dB of noise the floor leaves
  27.9 dB.
- The equalizer is still settling when tracking starts. Over superframes
  16 to 24 of tracking (``--frames 24``) rung (a) reads 28.10 dB at the
  equalizer output against 27.59 dB over the first four.
- The phase search derotates by the angle of its winning slot, and the
  slots lie a quarter turn over ANGLES apart. The phase error is therefore
  up to half a step, 2.8 degrees at 16 angles, and about 1.6 degrees rms
  when the carrier phase sweeps the grid. A corner point of 64QAM, at 1.53
  times the rms amplitude, then moves by up to 0.075 of the rms amplitude,
  0.053 along each axis, which is a third of its distance of 0.154 to
  each of its two decision boundaries. A
  superframe whose phase sits between two slots loses up to 3 dB (seed 1,
  superframe 4 of rung (a): 27.74 dB at the equalizer output, 24.75 dB at
  the phase search output). Without noise the phase search output reads
  29.8 dB at 16 angles and 31.7 dB at 32.

The word widths of the butterfly and the adaptation and the DD step are
not the cause. ``--double`` gains nothing. MU_DD = 10 runs its entry step at 2^-8 for 2,048 blocks, which
covers the four superframes, so it equals MU_DD = 8 there. Over
superframes 16 to 24 rung (a) reads 27.24 dB at the phase search output at
MU_DD = 8, 27.05 dB at 10 and 26.69 dB at 12, so a smaller step settles
more slowly and its lower gradient noise does not show at this SNR.

The fix is a host setting, given in the interface chapter (Recommended
settings): 32 test angles, and SWITCH_SETTLE = 32, which runs 2,048 clocks
of DD in the switch step before tracking and the first LLR word. The
settling is the length of the DD entry step, because the first superframes
of DD are where the equalizer still gains. The ladder test counts every
superframe from the first LLR word, and the bound of theory at 29 dB is
kept. SWITCH_SETTLE of 16 and 24 with 32 angles left bit errors in 2 and 1
of 24 runs of rung (c). With the fix, seeds 1 to 24 read 28.11 and 27.80 dB
at the equalizer output and 27.78 and 27.45 dB at the phase search output
(worst seed 27.48 and 27.11 dB), with no bit error in 4,428,288 bits per
rung.

The design ran the four QAM rungs at 30 dB with their cases, the 16QAM
cases unchanged, on the small build at seed 1 (``make -C dv/tb run-list
LIST="ladder_a_64qam:ladder:ladder_a_64qam ladder_c_64qam:ladder:ladder_c_64qam
ladder_a_16qam:ladder:ladder_a_16qam ladder_c_16qam:ladder:ladder_c_16qam"``).
Every run passed with every unit comparison and no pilot error. The pilot
Es/N0 is ``dm_snr`` at the superframe starts of tracking.

.. list-table::
   :header-rows: 1
   :widths: 24 20 24 32

   * - Test
     - Symbols to tracking
     - Bits, bit errors
     - Pilot Es/N0 in tracking, MON_SNR at the end (dB)
   * - ``ladder_a_64qam``
     - 253,056
     - 184,512, 0
     - 27.1 to 28.0, 27.2
   * - ``ladder_c_64qam``
     - 291,648
     - 184,512, 0
     - 27.1 to 27.8, 27.8
   * - ``ladder_a_16qam``
     - 193,024
     - 153,760, 0
     - 25.5 to 27.6, 27.6
   * - ``ladder_c_16qam``
     - 231,616
     - 123,008, 0
     - 25.1 to 26.6, 26.9

Before the fix the same 64QAM rungs read 26.2 to 27.5 dB and 24.9 to
26.0 dB. Both 64QAM rungs also pass with ``SEED=2`` and ``SEED=3``, with no
bit error and MON_SNR between 27.4 and 28.6 dB. In the model, 32 angles and the same settling raise the phase
search output of the 16QAM rungs from 27.08 to 27.76 dB (a) and from 26.68
to 27.51 dB (c) over seeds 1 to 8, which decode without error either way,
so the 16QAM cases keep ANGLES and SWITCH_SETTLE at their reset values.

Dispersion sign trial in the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The model reports every trial of the dispersion step with its sums of
``tr_tone`` and TONE_MIN, a tone of the same blocks with the multiply, the
tone matrix and its determinant in double precision, and the conditioner
power, AGC gain, q gain, orthogonality and DC movement over the window. Each
decision is given with the ratio of the negative to the programmed tone sum,
and each case ends with the number of decisions, negative signs and wrong
signs and the mean and standard deviation of the ratios. A sign is wrong
when it is negative behind an upright front end, or programmed behind an
inverted one at 1,000 ps/nm or more. ``--sign-stop 1`` ends a run at its
first decision, about 0.2 s of CPU time, and ``--restart-at`` restarts the
sequencer at a given clock as an underrun does. ``--cd`` and ``--adc-rms``
take lists, and every seed runs each pair. The runs below were made with
``make -C dv/model run CASES=... SEEDS=... ARGS="--sign-stop 1 ..."``. They
stop before tracking, so the target reports them as failed, and the figures
come from the sign lines of the logs.

At zero dispersion both trials use the same coefficients, so the ratio
shows the scatter between the two windows alone. The power ratio between
the windows has a standard deviation of 0.1 % to 0.6 % in every row.

.. list-table:: Ratio of the negative to the programmed tone at 0 ps/nm, 64 seeds
   :header-rows: 1
   :widths: 40 40 20

   * - Link
     - ``ARGS`` besides ``--sign-stop 1 --cd 0``
     - Mean, SD
   * - ``traffic`` (14 dB, 0.5 T, 5 ppm, 24 LSB rms)
     -
     - 1.012, 0.096
   * - ``traffic``, double-precision tone
     -
     - 1.015, 0.096
   * - ``traffic`` without clock offset
     - ``--sco 0``
     - 1.003, 0.093
   * - The same at 60 dB
     - ``--sco 0 --esn0 60``
     - 0.996, 0.061
   * - The same without DGD and with a fixed SOP
     - ``--sco 0 --esn0 60 --dgd 0 --fixed-sop``
     - 0.999, 0.053
   * - ``traffic``, AGC gain held
     - ``--sign-hold 1``
     - 1.012, 0.096
   * - ``traffic``, AGC, DC and Gram-Schmidt loops held
     - ``--sign-hold 2``
     - 1.012, 0.095
   * - ``traffic`` at CD_SETTLE = 16 and 32
     - ``--field CD_SETTLE=16`` (32)
     - 0.998, 0.071 and 0.992, 0.059
   * - ``cd_sign`` at 128 LSB rms
     - ``--adc-rms 128``
     - 0.995, 0.094
   * - ``cd_sign_target`` at 36 LSB rms (9 dB)
     - ``--adc-rms 36``
     - 1.011, 0.138
   * - The same at 20 dB and 60 dB
     - ``--adc-rms 36 --esn0 20`` (60)
     - 0.990, 0.087 and 0.989, 0.078

The scatter is that of the tone estimate itself, from the data and the
noise, and holding the conditioner's loops does not lower it. The wrong
sign lowers the tone by only about a tenth at 1,000 ps/nm and the right
sign raises it by about a quarter at 1,500 ps/nm on the target link, so
the margin of an eighth cannot separate them at this scatter. The tone
also follows the sampling phase by about 20 %, and the phase drifts with
the clock offset while the timing loop is off. At 100 and 128 LSB rms the
clipping distortion adds a tone over the whole band that is 1.5 to 1.8
times larger with the wrong sign at 1,600 to 2,300 ps/nm, and at 0.5 LSB
rms the quantization distortion saturates ``tr_tone``.

Residual dispersion turns the phase of the tone of each bin pair linearly
across the band edge, while the sampling phase, clock and carrier offset,
DGD, SOP, gain and clipping do not. ``--sign-slope`` uses this. Over every
8 blocks the 2x2 tone matrix of each bin pair (k, k + N/2) is summed, its
determinant formed, and the products of each determinant with the
conjugate of its neighbour's are added over the window. The angle of the
sum is near 0 with the right sign and about 0.2 rad per 1,000 ps/nm of
residual at the small build (0.9 rad at the large build). The negative sign
is taken when its angle is smaller by the margin. From 4,000 ps/nm (2,000
ps/nm at the large build, where the wrong sign's folded angle falls back
toward the margin near 3,200 ps/nm) the tone sums decide as before. ``--sign-fixed 6`` forms the sums
in integers from the detector's 24-bit products, with 27-bit block sums,
determinants rounded by 6 bits into 28 bits and neighbour products into
32 bits. Its angles are within 0.001 rad of double precision, with a
determinant word saturating at 128 LSB rms and no effect on the angle.

The model now decides by this integer slope by default, as the design
does. ``kb_tr_slope`` forms it in every block, and the sequencer part adds
the held value in every clock from 64 clocks after ``cd_ready`` to 8
clocks before the end of each trial into 48-bit sums, then compares the
two trials with the integer rule of the control chapter (Sign trial) at a
margin of 0.2 rad. ``--sign-slope 0`` returns to the tone sums and
``--sign-double`` to the double-precision slope. The tables below were
measured with the switches they name, before this default.

.. list-table:: Link classes (``SEEDS`` and ``ARGS`` besides ``--sign-stop 1``)
   :header-rows: 1
   :widths: 12 30 58

   * - Class
     - Case
     - Seeds and arguments
   * - a
     - ``traffic``
     - ``1-64`` (1,000 ps/nm, cold start)
   * - a restart
     - ``traffic``
     - ``1-32``, ``--sign-stop 2 --restart-at 9000`` (in tracking)
   * - b
     - ``cd_sign``
     - ``1-16``, ``--adc-rms 100,128 --cd 1600,-1600,2000,-2000``
   * - b sweep
     - ``cd_sign``
     - ``1-8``, ``--adc-rms 100`` at +-1,700, 1,800, 1,900 and 2,300 ps/nm
   * - b low
     - ``cd_sign``
     - ``1-8``, ``--adc-rms 0.5,1,12,36 --cd 1600,-1600,2000,-2000``
   * - b small
     - ``cd_sign``
     - ``1-8``, ``--adc-rms 0.5,1,100,128`` at +-100, 300 and 600 ps/nm
   * - b target
     - ``cd_sign_target``
     - ``1-16``, ``--adc-rms 100 --cd 1600,-1600,2000,-2000``
   * - b target small
     - ``cd_sign_target``
     - ``1-16``, ``--adc-rms 36`` at +-200, 500 and 1,000 ps/nm
   * - b target tiny
     - ``cd_sign_target``
     - ``1-8``, ``--adc-rms 0.5,100,128`` at +-100, 300 and 600 ps/nm
   * - b target large
     - ``cd_sign_target``
     - ``1-8``, ``--adc-rms 36,100`` at +-3,000, 3,900, 4,000, 5,000,
       8,000 and 12,000 ps/nm
   * - c
     - ``cd_sign_target_invert``
     - ``1-16``, ``--cd 1500,-1500,2500,-2500``
   * - c floor
     - ``cd_sign_target_invert``
     - ``1-16``, ``--cd 1000,-1000,1200,-1200``
   * - c large
     - ``cd_sign_target_invert``
     - as b target large
   * - c 20 dB
     - ``cd_sign_invert``
     - ``1-16``, ``--adc-rms 36,100 --cd 1500,-1500,2500,-2500``

.. list-table:: Wrong signs per class, small build, integer tone path
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Class
     - Reset rule
     - ``--sign-hold 1``
     - ``--sign-hold 2``
     - ``--sign-trials 3``
     - CD_SETTLE 16
     - ``--sign-band 4``
     - Slope
   * - a
     - 4 of 64
     - 4 of 64
     - 4 of 64
     - 2 of 64
     - 0 of 64
     - 2 of 64
     - 0 of 64
   * - a restart
     - 1 of 32, 1 of 32
     - 1 of 32, 1 of 32
     - 1 of 32, 1 of 32
     - 0 of 32, 2 of 32
     - 0 of 32, 0 of 32
     - 0 of 32, 1 of 32
     - 0 of 32, 0 of 32
   * - b
     - 94 of 128
     - 94 of 128
     - 95 of 128
     - 94 of 128
     - 94 of 128
     - 0 of 128
     - 0 of 128
   * - b sweep
     - 45 of 64
     - 45 of 64
     - 45 of 64
     - 46 of 64
     - 44 of 64
     - 0 of 64
     - 0 of 64
   * - b low
     - 3 of 128
     - 2 of 128
     - 3 of 128
     - 2 of 128
     - 2 of 128
     - 0 of 128
     - 0 of 128
   * - b small
     - 54 of 192
     - not run
     - not run
     - not run
     - not run
     - not run
     - 2 of 192
   * - b target
     - 11 of 64
     - 12 of 64
     - 11 of 64
     - 13 of 64
     - 7 of 64
     - 8 of 64
     - 0 of 64
   * - b target small
     - 13 of 96
     - 13 of 96
     - 13 of 96
     - 14 of 96
     - 8 of 96
     - 20 of 96
     - 0 of 96
   * - b target tiny
     - 22 of 144
     - not run
     - not run
     - not run
     - not run
     - not run
     - 3 of 144
   * - b target large
     - 0 of 192
     - 0 of 192
     - 0 of 192
     - 0 of 192
     - 0 of 192
     - 19 of 192
     - 0 of 192
   * - c
     - 18 of 64
     - 17 of 64
     - 17 of 64
     - 17 of 64
     - 11 of 64
     - 35 of 64
     - 0 of 64
   * - c floor
     - 39 of 64
     - 39 of 64
     - 39 of 64
     - 37 of 64
     - 36 of 64
     - 51 of 64
     - 2 of 64
   * - c large
     - 0 of 192
     - 0 of 192
     - 0 of 192
     - 0 of 192
     - 1 of 192
     - 97 of 192
     - 0 of 192
   * - c 20 dB
     - 36 of 128
     - 36 of 128
     - 36 of 128
     - 36 of 128
     - 34 of 128
     - 16 of 128
     - 0 of 128
   * - Step (clocks)
     - 1,448
     - 1,448
     - 1,448
     - 2,119
     - 2,472
     - 1,448
     - 1,448

The slope column is ``--sign-slope 0.25 --sign-skip 64 --sign-fixed 6``,
which starts the sums 64 clocks after ``cd_ready`` and so sums 448 clocks in
the same step length. ``--sign-band 4`` forms the trial tone from the pairs
within 4 bins of N/4 only. It removes the clipping error, but the band edge
moves by 13 bins at a carrier offset of 2.5 GHz, so the target link gets
worse. The double-precision tone gives the same counts as the integer one
under the reset rule. With the slope rule the two programmed signs of c
floor are both at 1,000 ps/nm, where either sign is allowed. The wrong
signs of b small and b target tiny are all at 0.5 LSB rms, where the
three-level quantization holds a spectrally inverted part that favours the
negative compensation. The reset rule is wrong in 54 of 192 runs of b
small and 22 of 144 of b target tiny. With a margin of 0.3 rad the slope
rule is wrong in 1 and 2 of them, and c floor keeps the programmed sign in
6 of 64 runs (5 of 16 at +1,000 ps/nm).

On the large build (``--syms 128``, seeds 1 to 4, 36 and 100 LSB rms) the
slope and the reset rule take no wrong sign on ``cd_sign_target`` and
``cd_sign_target_invert`` at +-500, 1,000, 1,500, 2,500 and 4,000 ps/nm.
In full runs with the slope rule ``traffic`` passes at seeds 1 to 8 (median
226,112 symbols), and ``acq_target`` at 2,000 ps/nm (seed 1, 16 trials)
passes with a median of 275,264 and a worst of 320,320 symbols, as without
it. No rule was changed in the design.

Top-level tests
---------------

Each test runs from a random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with seed 1, assertions on, and writes
``<name> PASS`` or ``<name> FAIL`` to ``results.txt``. A test whose binary
is missing, that crashes or that reaches its watchdog fails. Channel and
register settings come from ``dv/tests/cases/<case>.case``. Every traffic
case sets FR.FINE_KI to 6, the value that the frequency recovery chapter
tests with. DP-16QAM and DP-64QAM cases also raise EQ_CONS.CMA_CONV above
the CMA error floor of their format. Other fields keep their reset values.
Bounds on the BER are the theoretical BER at the channel Es/N0 less a
penalty, 1.0 dB unless stated.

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
   * - ``reg_rules``
     - Twenty-two staging sets on both sides of each loop-gain rule
       (``SYN_KP >= TR_KP - 4``, ``SYN_KI >= 2*SYN_KP - 2``, NU 0 or at least
       ``MU + 6``, and with DD tracking MU_DD at least 8 and NU at least
       ``MU_DD + 7``), each with its own CD_PSNM, committed with the core idle.
       A refused commit is written together with ENABLE and RESTART. The
       largest committable TR_KP (17) and the one above it are among them
     - Refusal with PSLVERR exactly where the register model breaks a rule,
       no COMMIT_BUSY or COMMIT cause, CTRL unchanged, MON_CD still at the
       last accepted set, staging as written
     - Commit rules
   * - ``reg_fields``
     - EQ_ADAPT and CD after reset, SING_THRESH and CENTER_WIN at 0, 1 and
       their maxima and one step above, reserved bits set, CD.SCAN with
       CD_PSNM at both range ends and beyond, then a commit
     - Exact against the register model
     - New fields
   * - ``reg_monitors``
     - Every MON register with the core idle after both resets, a write to
       each, MON_CD of a committed set over a register reset alone
     - Counters, MON_CD, MON_SYNTH and MON_FO at 0, bits 31:16 of MON_DGD,
       MON_SNR and MON_TONE clear, PSLVERR on every write, MON_CD 0 or the
       committed value in the first read after the reset and the committed
       value within 16 reads
     - Monitor registers
   * - ``reset_ports``
     - A write to MODE whose access phase spans ``presetn`` and its release,
       both resets with ``presetn`` released first, reads during a core
       reset alone, and ADC words with gaps of two clocks during it
     - ``pready`` low in reset and in the first cycle after the release,
       high in the second, the write completed on the reset register file,
       CTRL.ENABLE kept, no wait state while only the core is in reset, no
       UNDERRUN cause and no LLR word afterwards
     - Resets at the ports
   * - ``reset_dr5``
     - With the core idle, each reset alone after one and after two
       commits, during a commit in flight, and one clock after an underrun
       event
     - MON_CD equal to the active set (the last commit, the re-sent set
       after a core reset, the old or the new set for a register reset
       during a commit), staging and IRQ_ENABLE as the interface chapter
       gives them, no cause bit from a reset
     - DR-5
   * - ``acq_qpsk``
     - Cold start in DP-QPSK at Es/N0 9 dB, 5,000 ps/nm, 2 T DGD (a
       quarter of the 16-tap span), random SOP, 2.0 GHz offset, 20 ppm
       clock offset, integer lane skew, then ten superframes of BER, and
       the tracking status below
     - Tracking within 500,000 symbols, BER at most 6.0e-3 (theory
       2.4e-3), clean LLR framing, LOCK raised
     - Target 2 (one trial), DR-1, DR-2, end-to-end BER
   * - ``reset_core``
     - ``rst_n`` alone for 16 clocks off the clock edge in mid-superframe,
       an access in the first cycle after it, staging kept, no cause bit
       set, re-acquisition without any register write, MON_ACQ cleared
     - Tracking again within 500,000 symbols, BER bound at 14 dB
     - Core reset, DR-5
   * - ``reset_reg``
     - ``presetn`` alone for 6 ``pclk`` in tracking, an access in the first
       cycle after it, staging back to defaults, then the same set
       re-committed
     - No superframe lost or mis-decoded, tracking kept, no cause raised
     - Register reset, DR-5
   * - ``underrun``
     - ``adc_valid`` low for one clock in tracking
     - Programmed sign in use after the cold start (STATUS.CD_NEG, the
       CD_NEG cause and MON_CD), UNDERRUN and LOSS causes, ``irq``, one
       more restart in MON_ACQ, tracking left within 512 clocks, no LLR
       word until tracking again, re-acquisition
     - Underrun
   * - ``track_observe``
     - DP-QPSK at 12 dB for eight superframes, monitors read and logged
     - Per-lane bit errors within 5 standard deviations of the mean, mean
       LLR magnitude of each superframe within 10 % of the average, no
       superframe skipped, no SLIP, LOSS or TIMEOUT cause, MON_SLIPS zero,
       MON_CLEAR clearing MON_PILOT_CNT without disturbing tracking
     - Phase continuity, output power, slips
   * - ``ladder_a``, ``ladder_b``
     - The first two rungs of the bring-up ladder below
     - As below
     - Bring-up
   * - ``track_rde``
     - Rung (a) of the ladder with ``MODE.TRACK_RDE`` set, so the sequencer
       switches to RDE instead of DD, without ``+compare``
     - As for a ladder rung
     - RDE tracking
   * - ``gain_max``, ``rate_max``
     - Rung (a) of the ladder with ``+compare`` at the largest adaptation
       gains, EQ.MU and EQ.MU_DD at 7, and in ``rate_max`` EQ.MU at 7,
       EQ.MU_DD at 8 and EQ.NU at 15
     - As for a ladder rung
     - Adaptation loop stability at its largest gains
   * - ``seq_timeout``
     - Cold start on the clean 30 dB link with the TO field of one step at
       1 at a time (dispersion, timing, CMA, frame, frequency and switch),
       each committed during acquisition together with the previous field
       put back, then every TO back at its reset value
     - The step seen in STATUS.SEQ, then the TIMEOUT cause, never tracking
       while a TO is at 1, and tracking once all are back
     - Step timeouts, commit during acquisition
   * - ``track_loss``
     - Tracking on the clean 30 dB link, then a commit of PHERR_BOUND 0, of
       TONE_MIN 65535, of SF_WORDS one word longer than the link, and of the
       same SF_WORDS with PHERR_BOUND 65535, each put back after the loss
     - LOSS cause within 256 polls of 128 clocks after each commit, and
       tracking again within 500,000 symbols
     - Losses in tracking
   * - ``angles_8``, ``angles_32``, ``span_odd``
     - Rung (a) of the ladder with ``+compare`` and CPR.ANGLES 8, ANGLES 32,
       or EQ.TAPS 15
     - As for a ladder rung
     - Test angles, odd span
   * - ``phase_timeout``
     - Cold start on the clean 30 dB link at PILOT_K 256 with TO_PHASE 1,
       so that the phase step needs more known symbols than arrive in its
       65 clocks. Three timeouts of the phase step are followed, then
       TO_PHASE is put back at its reset value
     - For each timeout STATUS.SEQ at 8 for 65 clocks within the polling
       interval, then at 5 (CMA) after fewer than two returns and at 2 or 3
       after two, where STATUS.TR_LOCK is high in the last poll of the phase
       step, and at 2 or 3 otherwise. The TIMEOUT cause and ``irq`` without LOSS or LOCK, one
       more restart in MON_ACQ for every timeout, never SWITCH or TRACK
       while TO_PHASE is 1, then tracking within 500,000 symbols with the
       tracking status and BER bound
     - Phase step timeout, return to CMA and its limit
   * - ``timing_loss``
     - Tracking on the clean 30 dB link, then TR_KP 17, SYN_KP 13 and
       SYN_KI 24 committed, which hold both timing loops still within the
       loop rules, and the ADC clock offset stepped by 2 ppm, so that the
       timing phase turns until the coherent mean drops ``tr_lock``. The
       gains and the clock are put back after the loss
     - Tracking kept for 2,048 clocks with the loops held, LOSS within
       60,000 clocks of the step with TRACKING, FS_LOCK and CPR_LOCK high in
       the poll before it, no UNDERRUN, TIMEOUT or CENTER cause,
       STATUS.CENTER_FAULT low, one more restart in MON_ACQ, ``irq``, no
       LLR word while re-acquiring, then tracking with the tracking status
       and BER bound
     - Loss of the timing lock in tracking
   * - ``center_loss``
     - Tracking on the clean 30 dB link, then a commit of CENTER_WIN 1. On
       this link the taps settle with their centroid about 1.3 taps early
       (closed-loop model), inside the centring dead band and outside a
       window of one tap. CENTER_WIN is put back after the loss
     - LOSS within 8,192 clocks of the promotion with the flags above high
       before it, the CENTER cause, STATUS.CENTER_FAULT set after the loss
       and clear again in tracking, one more restart in MON_ACQ, ``irq``,
       no LLR word while re-acquiring, then tracking with the tracking
       status and BER bound
     - Tap-centre fault in tracking
   * - ``cd_sign``, ``cd_sign_invert``
     - Cold starts that end with the dispersion step (see Dispersion step
       below)
     - As below
     - Sign trial, input levels
   * - ``cd_sign_restart``
     - Cold start on the 14 dB link, CTRL.RESTART from tracking three
       times and then a core reset from tracking, at three seeds (see
       Dispersion step below)
     - As below
     - Sign trial after a restart and a core reset

Every test that reaches tracking also checks the status and monitors
against the channel: every lock flag set, CD_NEG equal to the inversion of
the front end, FS_CONJ_X and FS_CONJ_Y equal to the inversion of each
polarization, EA_MODE at DD (or RDE where the case sets TRACK_RDE), MON_CD
equal to the dispersion with the chosen sign (where the dispersion was
programmed), the mean of the last 256 words of ``synth_word`` within 1 ppm
of the word that cancels the clock offset, MON_SYNTH within 1 ppm of
``synth_word``, at least one entry into tracking in MON_ACQ, and
the pilot error ratio MON_PILOT_ERR / MON_PILOT_CNT within the QPSK bound
plus four standard deviations. Up to 20 dB the pilot Es/N0 estimate
``65536 / MON_SNR`` must lie between the channel Es/N0 plus 0.5 dB and the
channel Es/N0 less the penalty and 1 dB. In DP-QPSK the mean LLR taken
toward the sent bit must be within 10 % of the mean that the demapper
chapter gives, ``8/N`` quarter nats per unit of the received part,
saturated to 8 bits. N is the ``dm_snr`` of the clock on which each LLR
word leaves, and the payload noise is taken as the last MON_SNR. The noise
estimate still falls for several superframes after tracking is entered
(from 0.098 to 0.014 over five superframes in ``ladder_a``), so a single
MON_SNR for the whole measurement would overstate the mean. It also checks that no LLR word
came more than 528 clocks before STATUS first showed tracking, which is the
polling interval and the snapshot delay.

The end-to-end BER bound of 1.0 dB holds the 0.2 dB fixed-point target,
the 0.14 dB of the double-precision model, and the equalizer and phase
noise of a receiver that has only just converged. The fixed-point target
itself is measured by the ``awgn_*`` runs.

Bring-up ladder
^^^^^^^^^^^^^^^

Each rung adds one impairment to the rung before it and runs the ``ladder``
test. The test must reach tracking within 500,000 symbols, and then decode
every superframe from the first LLR word on, with STATUS read every 128
clocks, until the case's number of superframes has been decoded. In that
time TRACKING and every lock flag must stay set, no superframe may be
missing, the LOSS cause must stay clear and the BER must be within its
bound. Above 20 dB MON_PILOT_ERR must stay at zero. The tracking status
checks above apply at the end.

.. list-table::
   :header-rows: 1
   :widths: 10 44 16 30

   * - Rung
     - Channel
     - Formats
     - List
   * - a
     - Es/N0 30 dB, no dispersion, identity SOP, no DGD, no frequency or
       clock offset, no skew
     - QPSK, 16QAM, 64QAM
     - ``run`` (QPSK), corners
   * - b
     - a with 5,000 ps/nm
     - QPSK
     - ``run``
   * - c
     - b with a random SOP and 2 T DGD, a quarter of the 16-tap span
     - QPSK, 16QAM, 64QAM
     - corners
   * - d
     - c with a 20 ppm clock offset
     - QPSK
     - corners
   * - e
     - d with a 2 GHz frequency offset
     - QPSK
     - corners
   * - f
     - e with integer lane skew (0, 1, 2 and 1 samples) and receiver I/Q
       imbalance (0.5 dB and 3 degrees on X, -0.4 dB and -2 degrees on Y)
     - QPSK
     - corners
   * - g
     - f at 9 dB, the channel of the acquisition target
     - QPSK, 16QAM, 64QAM
     - long

The cases are ``ladder_<rung>`` for QPSK and ``ladder_<rung>_16qam`` and
``ladder_<rung>_64qam`` for the other formats. The 16QAM and 64QAM rungs
program MU = MU_DD = 8, and the 64QAM rungs at 30 dB also program the
recommended ANGLES = 32 and SWITCH_SETTLE = 32 of the interface chapter,
so that 2,048 clocks of DD pass before the first LLR word (SNR loss of
DP-64QAM at 30 dB). Every ladder case passes
``+compare`` to the simulator through its ``plusarg`` line, which turns on
the unit comparisons. A plusarg that no part of the testbench reads is
ignored. ``+compare_back`` turns on the back-end comparisons alone.

Two more runs of the ``ladder`` test measure the fine frequency loop on a
30 dB QPSK link with a 0.3 GHz offset, both with ``+compare_back``, so the
back-end comparison checks the loop delay and every loop update:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Case
     - Conditions
     - Shows
   * - ``fr_loop_delay``
     - K = 32, reset loop gains except ``FINE_KI`` = 6, 1,000 ps/nm
     - Loop delay of 16 clocks
   * - ``fr_gain_max``
     - K = 256, ``FINE_KP`` = 3 and ``FINE_KI`` = 6 (the largest gains the
       fields allow), 5,000 ps/nm, six superframes
     - Stability at the largest gains, where the loop analysis of the
       frequency chapter has the least margin

Resets in mid-traffic
^^^^^^^^^^^^^^^^^^^^^

The six ``reset_<domain>_<phase>`` corner runs apply ``rst_n`` alone
(``core``), ``presetn`` alone (``reg``) or both, off the clock edge, on the
14 dB link of ``traffic``. The reset comes either in acquisition, once the
sequencer has passed the dispersion step, or in tracking after three
decoded superframes. While ``presetn`` is low a write is held in its access
phase and ``pready`` must stay low, and the transfer is then dropped
before the release. While ``rst_n`` is low the ADC words
come with gaps, no LLR word may appear and ``synth_word`` must be zero. The
first APB access is made in the first ``pclk`` cycle after each release.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Reset
     - Expected afterwards
   * - ``rst_n`` alone
     - Staging and CTRL.ENABLE kept, no cause bit, re-acquisition without
       any register write, then three superframes with held locks
   * - ``presetn`` alone
     - Staging back to defaults, CTRL.ENABLE kept, no cause bit. In
       tracking, MON_CD unchanged and no superframe lost or mis-decoded. In
       acquisition, tracking reached on the active set
   * - Both
     - CTRL.ENABLE cleared and CFG_VALID set again, then programmed,
       enabled and re-acquired

Corner runs
^^^^^^^^^^^

``make -C dv/tb corners`` runs the ladder rungs and resets above and these
cases. The ``ladder`` runs use the checks of the bring-up ladder, and the
others the BER bound and LLR framing checks of ``acq_qpsk``. ``swap_invert``,
``span_8`` and ``span_32`` run in the default list of ``make -C dv/tb run``
instead, because they take about 20 s each and are the only tests that
reach the swap, inversion and span bins of the functional coverage.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Stimulus and checks
     - Covers
   * - ``swap_invert``
     - Swapped polarizations and an inverted front end at 10,000 ps/nm
     - Swap and inversion, DR-3, DR-7
   * - ``swap_xy``
     - Swapped polarizations only, 5,000 ps/nm (``ladder``)
     - Swap
   * - ``invert_both``
     - Both polarizations inverted, 5,000 ps/nm, random SOP (``ladder``)
     - Inversion, DR-3
   * - ``invert_y``
     - Y alone inverted at the transmitter, ahead of the fiber and the
       carrier offset as in DR-13, so that after the frame synchronizer
       conjugates it Y carries the negated offset. Identity SOP and no
       dispersion or DGD (``ladder``, FS_CONJ_X low and FS_CONJ_Y high)
     - Inversion of one polarization, DR-13
   * - ``invert_nocd``
     - Inverted front end with no dispersion
     - DR-3
   * - ``fo_edge``, ``fo_edge_pos``
     - -2.5 GHz and +2.5 GHz offset, 1.5 T DGD, clock offset
     - Offset at the edge of the range, DR-2
   * - ``sop_singular``
     - SOP rotation at 1 Mrad/s with 1 T DGD for eight superframes
       (``sop_track``)
     - Held locks, no LOSS cause, no superframe above 10 % bit errors (no
       uncorrected slip), DR-9
   * - ``sop_qpsk_reset``, ``sop_qpsk_reset_seeds``
     - The link of ``sop_singular`` (12 dB, 2,000 ps/nm, 1 T DGD, 0.5 GHz,
       1 Mrad/s about a random axis, no linewidth) with every field at its
       reset value, and a case that sets a field fails (``sop_hold``).
       STATUS is polled every 128 clocks for 64 superframes after tracking
       is seen, and tracking and every lock flag must stay high, with no
       LOSS cause, MON_ACQ unchanged (no return to CMA), no superframe
       missing or above 10 % bit errors, a BER within 1 dB of QPSK theory
       (1.94e-4) and the tracking status checks of ``acq_qpsk``.
       ``sop_qpsk_reset`` runs seed 1 in the default list, and
       ``sop_qpsk_reset_seeds`` seeds 1 to 4, one cold start each
     - SOP rotation through the singular point at the DP-QPSK setting of
       the interface chapter
   * - ``pilot_straddle``
     - Pilot spacing 24 in a 96-word superframe, so pilots fall on every
       lane and across overlap-save block boundaries (``ladder``)
     - Pilot across the block boundary
   * - ``format_change``
     - DP-QPSK to DP-16QAM committed half way through a superframe at 20 dB,
       the transmitter switching at the next one
     - Every superframe over the switch decoded in its own format with bit
       errors within the bound of that format plus four standard
       deviations, none missing, tracking kept, no LOSS cause
   * - ``restart``
     - CTRL.RESTART in tracking and again during re-acquisition
     - DR-9
   * - ``span_8``, ``span_16``, ``span_32``
     - EQ.TAPS 8, 16 and 32 against a DGD of 1, 2 and 4 T, a quarter of
       each span, at 30 dB with a random SOP and 5,000 ps/nm, with
       ``+compare`` (``span_dgd``). The ladder checks and MON_DGD within
       1/8 symbol of the channel
     - Equalizer span, DGD monitor
   * - ``ladder_k16``, ``ladder_k48``
     - Rung b at pilot spacing 16 (two pilots per word, on lanes 0 and 16)
       and 48 (pilots on lanes 0 and 16 in two words of three), with
       ``+compare`` (``ladder``)
     - Pilot tags, the pilot loop and the anchor off lane 0
   * - ``slip_last_pilot``, ``slip_last_pilot_k256``
     - A quarter-turn step on X from the second symbol after the last pilot
       of a superframe, at 20 dB with identity SOP, no dispersion and a
       0.5 GHz offset, with ``+compare``. MON_SLIPS and MON_SLIPS_X must read
       1 and MON_SLIPS_Y 0, the SLIP cause must be set, the slipped
       superframe may carry at most one bit error per symbol after the step
       (plus the BER allowance), and every later superframe must be within
       the bound. The second case uses K = 256 and 32 training words, the
       case of the design review.
     - DR-14

At the reset setting (MU = 7, MU_DD = 8, NU = 15) every seed of
``sop_qpsk_reset_seeds`` holds tracking for the 64 superframes, with no
LOSS cause and no restart, and a BER of 7.0e-5 to 7.5e-5 (0.39 to 0.43 dB
below the link by QPSK theory), after 235,904 to 283,104 symbols to
tracking (``make -C dv/tb run-list``, small build, tree before the sign
trial change below). At the former MU_DD = 10 and NU = 0 every seed left
tracking 410 to 2,018 clocks after entering it and went back to CMA.

Corner list at the present reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The corner list was run at seed 1 on the small build with coverage, on the
tree that has the AGC gear and the EQ reset of MU = 7, MU_DD = 8 and
NU = 15 but not the change of the dispersion sign trial (the tree before
the sign trial change). ``cd_sign_sweep``, ``cd_sign_target`` and
``cd_sign_target_invert`` were left out. Each test ran from the binary of
``make -C dv/tb build`` through ``make -C dv/tb run-list`` with
``TEST_TIMEOUT=1800``, three simulations at a time, and each draw of
``cd_scan_acc`` ran as its own simulation with ``+draw``. The whole list
took 30 minutes at a load average of 8 to 13 on the shared host. The wall
time of each test is in the last column.

.. list-table:: Corner list, seed 1, tree before the sign trial change
   :header-rows: 1
   :widths: 24 8 54 14

   * - Test
     - Result
     - Figures
     - Wall time (s)
   * - ``ladder_c``, ``ladder_d``, ``ladder_e``, ``ladder_f``
     - Pass
     - Tracking after 205,856 to 205,888 symbols, no bit error, every unit
       comparison passes, MON_DGD 1.988 to 1.996 T
     - 26, 25, 18, 28
   * - ``ladder_a_16qam``, ``ladder_c_16qam``
     - Pass
     - Tracking after 214,464 and 240,192 symbols, no bit error in 123,008
       bits each
     - 30, 20
   * - ``ladder_a_64qam``, ``ladder_c_64qam``
     - Pass
     - Tracking after 261,632 and 295,936 symbols, no bit error in 184,512
       bits each, pilot Es/N0 28.0 and 27.6 dB
     - 19, 19
   * - ``reset_core_acq``, ``reset_core_track``, ``reset_reg_track``, ``reset_both_acq``, ``reset_both_track``
     - Pass
     - Re-acquisition, no bit error
     - 20, 27, 19, 21, 34
   * - ``reset_reg_acq``
     - Fail
     - STATUS.CD_NEG set in tracking on the upright 1,000 ps/nm link. The
       cold start took the negative sign before the reset (known issues).
       Tracking after 175,872 symbols and no bit error in 61,504 bits after
       the reset
     - 17
   * - ``restart``, ``format_change``
     - Pass
     - No bit error before or after the restarts. Two bit errors in
       123,008 over the format change
     - 41, 25
   * - ``swap_xy``, ``invert_both``, ``invert_y``, ``invert_nocd``, ``pilot_straddle``
     - Pass
     - Tracking after 218,752 to 235,904 symbols, BER 4.9e-5 to 1.3e-4
       against 1.94e-4
     - 19, 20, 27, 25, 22
   * - ``fo_edge``, ``fo_edge_pos``
     - Pass
     - Tracking after 253,056 and 261,632 symbols, BER 1.2e-3 and 1.4e-3
       against 2.4e-3
     - 26, 25
   * - ``sop_singular``
     - Pass
     - Tracking after 257,344 symbols, BER 8.1e-5 over 8 superframes
       against 1.94e-4
     - 25
   * - ``sop_qpsk_reset_seeds``
     - Pass
     - Seeds 1 to 4 as above
     - 143
   * - ``mon_fo``, ``mon_fo_invert``
     - Pass
     - MON_FO within 0.63 MHz from -2.5 to +2.5 GHz, 0.22 MHz behind the
       inverted front end
     - 69, 21
   * - ``mon_snr``
     - Pass
     - 0.33, 0.37, 0.52, 0.64 and 0.74 dB below the link at 8, 11, 14, 17
       and 20 dB
     - 95
   * - ``mon_ber``
     - Pass
     - 8.40e-3 against a payload ratio of 7.89e-3 at 8 dB, and 8.76e-3
       against 7.64e-3 after CTRL.MON_CLEAR
     - 29
   * - ``mon_dgd``, ``span_16``
     - Pass
     - 0.008, 1.000 and 1.984 T at 0, 1 and 2 T, and 1.996 T at a quarter
       of span 16
     - 63, 23
   * - ``mon_slips``
     - Pass
     - MON_SLIPS 7, MON_SLIPS_X 5 and MON_SLIPS_Y 2, as injected
     - 13
   * - ``mon_cd``, ``mon_cd_invert``
     - Pass
     - Exact, with CD_NEG behind the inverted front end
     - 73, 21
   * - ``mon_synth``
     - Fail
     - MON_SYNTH within 0.03 ppm at every point. At -50 ppm the mean of
       the last 256 ``synth_word`` updates is 2.17 ppm off 586 clocks after
       tracking was reached, a window that reaches back into acquisition.
       With the check taken over the words since tracking (timing recovery
       chapter, Synthesizer word) the test passes on the final tree, at
       -50 ppm with the mean 0.16 ppm off (``make -C dv/tb run-list``)
     - 120
   * - ``cd_scan``
     - Fail
     - Errors of -8, +143, +12, +35 and -61 ps/nm at 12,000, -12,000, 0,
       4,400 and -7,300 ps/nm, the second beyond C/16
     - 974
   * - ``cd_scan_invert``
     - Pass
     - Errors of 0, 0, 86, 37 and 96 ps/nm in magnitude
     - 954
   * - ``cd_scan_acc``
     - Fail
     - 1 of 10 draws beyond C/16 (see Dispersion step)
     - 145 to 261 a draw, 2,093 in all
   * - ``stab_rde``, ``stab_dd_rate``
     - Pass
     - Pilot SNR 25.9 and 25.2 dB, no bit error over 24 and 25
       superframes
     - 22, 20
   * - ``settle_a``
     - Pass
     - No bit error over 97 superframes
     - 34
   * - ``ladder_k16``, ``ladder_k48``
     - Pass
     - No bit error, every unit comparison passes
     - 15, 15
   * - ``slip_last_pilot``, ``slip_last_pilot_k256``
     - Pass
     - 30 and 254 bit errors in the slipped superframe, one for each
       payload symbol after the step, and every later superframe within
       the bound
     - 13, 14

At seed 2 (``SEED=2``, same binary, two at a time) ``cd_scan`` fails again,
with errors of -174, 0, +36, +42 and +98 ps/nm at the same five values,
and ``cd_scan_invert`` passes with errors of 0, 0, 3, 85 and 1 ps/nm in
magnitude. They
took 724 and 759 s.

``cd_scan`` and ``cd_scan_invert`` ran longer than the 900 s default
watchdog, so ``make -C dv/tb corners`` gives each test of its list 7,200 s.

Monitor accuracy
^^^^^^^^^^^^^^^^

These corner runs make one cold start per value of the swept channel
parameter, each with a new seed, and compare a monitor with the channel
after the measurement, against the accuracy that the monitor table of the
interface chapter gives. The monitor is compared only while tracking has
been held since it was first reached, which means STATUS shows tracking and
every lock, the LOSS cause is clear and MON_ACQ counts no restart since the
clear that follows acquisition. A point that never tracks fails as not
acquired, and one that loses tracking fails as not held, with its monitors
logged but not compared. The log ends with one ``point`` line per value
giving the verdict and the figures.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Test
     - Sweep
     - Check
   * - ``mon_fo``
     - -2.5, -1.25, 0, +1.25 and +2.5 GHz at 15 dB
     - MON_FO in kHz against the channel offset
   * - ``mon_fo_invert``
     - +1.25 GHz at 15 dB behind an inverted front end
     - MON_FO against the channel offset, not negated, because the frame
       synchronizer conjugates both polarizations ahead of frequency
       recovery, so the signal there turns as the carrier does
   * - ``mon_snr``
     - Es/N0 8, 11, 14, 17 and 20 dB
     - ``10 log10(65536 / MON_SNR)`` against the channel Es/N0
   * - ``mon_ber``
     - Es/N0 8 and 10 dB, DP-QPSK, eight superframes
     - MON_PILOT_ERR / MON_PILOT_CNT against the payload BER of the same
       interval within four binomial standard deviations of both counts,
       because QPSK payload symbols are decided like the pilots. Then
       CTRL.MON_CLEAR, after which MON_PILOT_CNT must drop within 16 reads
       to no more than the pilot bits that can arrive after the write
       (``4 x ceil(S/K)`` a clock), and MON_PILOT_ERR likewise, with MON_ACQ
       at 0. Over the next eight superframes MON_PILOT_CNT must then rise by
       the pilot bits of the framing in that time, within one superframe of
       pilots, and the ratio must again lie within the bound of the payload
       ratio of the same superframes
   * - ``mon_cd``
     - Programmed dispersion of -12,000, -4,400 and +7,300 ps/nm at 15 dB
     - MON_CD equal to CD_PSNM while STATUS.SEQ shows the programmed-sign
       trial and to its negative in the other trial (the first poll of each
       trial is skipped, since a snapshot can fall on the state change), then
       equal to the channel value with CD_NEG low in tracking
   * - ``mon_cd_invert``
     - -5,000 ps/nm programmed behind an inverted front end
     - As ``mon_cd``, with MON_CD at +5,000 and CD_NEG set in tracking
   * - ``mon_dgd``
     - DGD 0, 1 and 2 T (0, 1/8 and 1/4 of the 16-tap span)
     - MON_DGD / 256 against the DGD in symbols
   * - ``mon_synth``
     - ADC clock offset -50, -20, 0, +20 and +50 ppm at 15 dB
     - The mean of 64 reads of MON_SYNTH over 4,096 clocks within 1 ppm of
       the word that cancels the clock offset
   * - ``mon_slips``
     - A quarter-turn phase step on X, then on Y, then on both in the same
       sample, at 20 dB with identity SOP and no DGD. A first step on X
       goes in at the next sample that the channel makes, which at seed 1
       falls inside a pilot. The next three are placed halfway between two
       pilots in the middle of a chosen superframe.
       Two more steps on X come a quarter symbol ahead of the peak of a
       pilot and of the pilot after it, so that pilot reads about 70
       degrees off and falls at two places in the decision windows
     - MON_SLIPS_X, MON_SLIPS_Y and MON_SLIPS equal to the steps injected
       on X, on Y and on both (1, 1 and 2 for the step on both), SLIP
       cause raised each time, locks held. The slipped superframe may carry
       one bit error per slipped polarization for each payload symbol
       between the step and the next pilot, or K symbols for the first
       step and the steps on a pilot (plus the BER allowance), and every
       other superframe must be within the BER bound
   * - ``cd_scan``
     - CD.SCAN set and CD_PSNM 0, CD_SETTLE 64, channel at +12,000,
       -12,000, 0, +4,400 and -7,300 ps/nm, with 5,000,000 symbols to reach
       tracking because the scan alone takes about 128,000 clocks
     - Tracking reached, CD_NEG low, MON_CD within C/16 (128 ps/nm at the
       small build) of the channel. The last MON_TONE read while MON_CD
       shows each candidate is logged
   * - ``cd_scan_invert``
     - As ``cd_scan`` behind an inverted front end, channel at +12,000,
       -12,000, 0, -4,400 and +7,300 ps/nm
     - MON_CD within C/16 of the negated channel value

Dispersion step
^^^^^^^^^^^^^^^

These tests make one cold start per link, each with its own seed, and stop
once STATUS.SEQ, polled every 64 clocks, shows a state after the dispersion
step. STATUS and MON_CD are read 64 clocks later and IRQ_STATUS 64 clocks
after that, so that a cause still crossing is seen. The log ends with one
``point`` line per run.

The sign trial tests (``cd_sign``) program CD_PSNM equal to the line
dispersion and keep every other field at its reset value. On an upright
front end the programmed sign compensates the line exactly, so its tone is
the largest that the link gives and the rule of the interface chapter
(Acquisition sequence) keeps it. Behind a front end that inverts both
polarizations (XQ and YQ negated) the negative sign compensates the line.
The programmed sign may then be kept only below about 1,000 ps/nm (known
issues), and the tests require the negative sign from 1,000 ps/nm on. Every run
must also show the negative trial in STATUS.SEQ, end the step with the CD_NEG
cause equal to STATUS.CD_NEG and MON_CD equal to CD_PSNM with the chosen
sign, and have no restart in MON_ACQ and no TIMEOUT cause.

The restart test (``cd_sign_restart``) runs on the 14 dB link of the
reset and underrun tests (``traffic``: 1,000 ps/nm, 0.5 T DGD, 0.5 GHz,
5 ppm, ADC lanes at 24 LSB rms, upright front end). Each seed makes a cold
start, writes CTRL.RESTART from tracking three times, and then holds
``rst_n`` alone for 16 clocks in tracking. The trials run again after
every restart to state 2, and only a core reset runs the AGC gear again,
so the restarts measure the trials on a settled conditioner and the core
reset on a new gear. IRQ_STATUS is cleared before each restart. Each
restart must leave tracking within 2,048 clocks, show state 2 or 3 in a
poll, and reach tracking again within 500,000 symbols. In tracking after
every acquisition STATUS.CD_NEG and the CD_NEG cause must be clear and
MON_CD must read CD_PSNM. Seeds ``SEED`` to ``SEED + 2`` run in one
simulation (``EXTRA=+trials=N`` runs more), and the log ends with one
``point`` line per seed. ``underrun`` makes the same check after its cold
start.

The scan test (``cd_scan_acc``) runs on the link on which the interface
chapter states the accuracy of MON_CD after a blind scan (Monitors), with
CD.SCAN set, CD_SETTLE at 64 and FINE_KI at 6. The scan must go on to the
timing step without a restart, never show state 3, and leave CD_NEG and its
cause clear. The chain must then reach tracking within 500,000 symbols,
where MON_CD must still hold the scan result and lie within C/16 (128 ps/nm
at the small build) of the channel dispersion.

The monitor scan test (``mon_cd_scan``) checks the MON_CD row of the
interface chapter on the same link. Each seed makes 20 draws, and each
draw takes the line dispersion uniformly within +-12,000 ps/nm, an upright
or inverted front end with equal chance, and an ADC sampling phase
uniformly within one symbol (case key ``sample_phase_draw``). The phase is
drawn because the scan runs while the timing loop is held, so it measures
the tone at whatever phase the ADC clock has. The checks are those of
``cd_scan_acc``, no second scan may run before tracking, and the three
superframes after tracking must decode within the BER bound of the link
less 1 dB with MON_CD, STATUS.CD_NEG and the CD_NEG cause unchanged.
MON_CD must lie within the interface chapter's figure of the dispersion at
the ADC. No draw of either test was used to fit the scan's loss term.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - List
     - Links
   * - ``cd_sign``
     - ``run``
     - Upright front end, DP-QPSK at 20 dB, random SOP, no DGD or offsets,
       ADC lanes at 1, 12, 16, 36 and 100 LSB rms, each at +-1,600 and
       +-2,000 ps/nm (20 runs)
   * - ``cd_sign_invert``
     - ``run``
     - Inverted front end at 36 LSB rms, otherwise as ``cd_sign``, at
       +-1,500 and +-2,500 ps/nm
   * - ``cd_sign_restart``
     - ``run``
     - The ``traffic`` link, five acquisitions per seed, seeds 1 to 3
   * - ``cd_sign_levels``
     - corners
     - As ``cd_sign`` at 0.5, 2, 4 and 128 LSB rms (16 runs)
   * - ``cd_sign_invert_edge``
     - corners
     - As ``cd_sign_invert`` at +-1,000 to +-1,400 ps/nm in steps of
       100 ps/nm (10 runs)
   * - ``cd_sign_sweep``
     - corners
     - As ``cd_sign`` at +-1,600 to +-2,000 ps/nm in steps of 100 ps/nm and
       at +-2,300 ps/nm (60 runs)
   * - ``cd_sign_target``
     - corners
     - The levels and values of ``cd_sign`` on the acquisition target link:
       9 dB, 2 T DGD, random SOP, a clock offset of 50 ppm of random sign
       and a carrier offset drawn within +-2.5 GHz for each run
   * - ``cd_sign_target_invert``
     - corners
     - ``cd_sign_invert`` on the acquisition target link
   * - ``cd_scan_acc``
     - corners
     - Blind scan on DP-QPSK at 15 dB, static random SOP, 1 T DGD, +0.5 GHz
       carrier offset, no clock offset, ADC lanes at 24 LSB rms, with ten
       dispersion values drawn uniformly within +-9,000 ps/nm from the seed
   * - ``mon_cd_scan``
     - corners
     - The link of ``cd_scan_acc`` with 20 draws of dispersion within
       +-12,000 ps/nm, front end and sampling phase

A sign trial run takes about 1,500 clocks and a scan about 127,500 clocks,
followed by about 6,500 clocks to tracking. On the shared machine
``cd_sign`` took 84 s, ``cd_sign_sweep`` 362 s and one draw of
``cd_scan_acc`` about 165 s, so the scan tests are not in the default list.
A draw of ``mon_cd_scan`` took 68 to 158 s with six simulations at a time.
``cd_sign_restart`` makes about 36,000 clocks per seed and took 192 s at a
load average of 11.
``EXTRA=+draw=N`` runs draw N of ``cd_scan_acc`` or ``mon_cd_scan`` alone,
with the values that it takes in the full run, so that the draws can be
split over several simulations.

The results below are from ``make -C dv/tb run-list`` at seed 1 on the
small build, and for ``cd_scan_acc`` and ``mon_cd_scan`` from the same
kind of binary with one simulation per draw (``+draw``). The CD_NEG cause and MON_CD agreed with
STATUS.CD_NEG in every run.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Failed
     - Runs that failed
   * - ``cd_sign``
     - 4 of 20
     - Every run at 100 LSB rms took the negative sign (MON_CD at minus
       CD_PSNM)
   * - ``cd_sign_invert``
     - 0 of 4
     -
   * - ``cd_sign_restart``
     - 2 of 3 seeds
     - The cold start of seed 1 and the second restart of seed 2 took the
       negative sign (MON_CD at -1,000 ps/nm). The other 13 of the 15
       acquisitions kept the programmed sign, among them every core reset
   * - ``cd_sign_sweep``
     - 8 of 60
     - At 100 LSB rms +-1,600, +-1,700, +-1,800, +1,900 and +2,000 ps/nm
       took the negative sign, and -1,900, -2,000 and +-2,300 ps/nm kept
       the programmed sign. Every run at 36 LSB rms and below kept it
   * - ``cd_sign_target``
     - 1 of 20
     - 100 LSB rms at -2,000 ps/nm took the negative sign
   * - ``cd_sign_target_invert``
     - 2 of 4
     - -1,500 and +2,500 ps/nm kept the programmed sign
   * - ``cd_sign_levels``
     - 4 of 16
     - Every run at 128 LSB rms took the negative sign. Every run at 0.5, 2
       and 4 LSB rms kept the programmed sign
   * - ``cd_sign_invert_edge``
     - 2 of 10
     - -1,000 and +1,100 ps/nm kept the programmed sign
   * - ``cd_scan_acc``
     - 1 of 10
     - On the tree before the sign trial change (Corner list at the present
       reset), MON_CD in tracking was 170 ps/nm off at -6,590 ps/nm. The
       ten errors were -170, -11, +122, +19, -37, +1, +121, -50, -84 and
       -44 ps/nm (RMS 85 ps/nm) at -6,590, -6,545, -878, -8,622, -2,684,
       +7,404, -526, -7,660, +1,257 and +2,434 ps/nm, each the value that
       MON_CD held at the end of the scan. Every draw tracked after 180,128
       to 214,464 symbols. On the withdrawn fit 3 of 10 failed (RMS
       117 ps/nm)
   * - ``mon_cd_scan``
     - 1 of 80
     - Seeds 1 to 4, one simulation per draw, on the final tree. Every
       draw lies within 600 ps/nm of the dispersion at the ADC (largest
       497 ps/nm, RMS 164 ps/nm, 16 of 80 beyond 200 ps/nm, control
       chapter, Top-level results). Seed 4 draw 12 decoded one bit error in
       46,128 bits, above its BER bound (known issues)

Tracking target on the design
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make -C dv/tb tracking`` runs the three tests below, three simulations at
once, on the link of the model section above. Every sweep point and the
slip run start from a cold acquisition, and a point that does not reach or
hold tracking fails the test.

.. list-table:: Tracking target, ``make -C dv/tb tracking``
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Measures
     - Bound
   * - ``tracking_16qam_dd``, ``tracking_16qam_rde``
     - ``tracking_sweep`` on ``track_16qam_dd`` and ``track_16qam_rde``. At
       each Es/N0 of the case (12.9 to 15.9 dB in steps of 0.5 dB) the
       link runs with neither the rotation nor the phase noise and then
       with both, on the same seed. Once tracking is reached, 16
       superframes of settling pass and the next 64 (1,968,128 bits, set by
       ``TRACK_ARGS``) are counted. The BER 1e-2 point of each curve
       comes from a weighted line through log10 BER of the two points on
       each side of it
     - Rotating crossing less static crossing at most 0.5 dB. At least three
       points around each crossing with one on each side, each point's 95 %
       interval at most 0.05 dB in Es/N0, no uncorrected slip
   * - ``slips_16qam``
     - ``slip_run`` on ``track_16qam_slips``, 4,000,000 symbols (977
       superframes) of tracking at the rotating crossing in the recommended
       mode, with MON_SLIPS_X and MON_SLIPS_Y read every 128 clocks
     - No uncorrected slip, no superframe missing, every lock held, MON_SLIPS
       counts the end of every turned stretch

The weight of a point is the inverse variance of its log10 BER. That
variance is the larger of the binomial one and the one that the scatter of
the superframe ratios gives, because errors come in bursts. The scatter
was two to five times the binomial figure in the runs below. A point's
interval in Es/N0 is 1.96 standard deviations of its log10 BER divided by
the slope of the line, and the interval of a crossing follows from the
variances of the line's mean and slope. The penalty's interval adds those
of the two crossings in quadrature.

Slips are counted from the sent symbols by ``dv/tb/slips.cpp``. The hard
decisions of each payload symbol on the LLR bus (the sign of each LLR) are
mapped back to a point of the constellation and compared with the sent
point turned by 0 to 3 quarter turns. The turn that matches, if any, is
kept for each polarization. The offset of a polarization changes to k when
at least 12 of its last 16 payload symbols show k. A stretch of symbols
turned against the sent ones runs from one change to the next. A stretch
that lasts longer than the slip buffer of the phase recovery chapter
(``D = 2048/S + 8`` words, 2,304 symbols at the small build), or that is
still open at the end of the run, is an uncorrected slip, because the
correction cannot reach behind the buffer. A superframe that the decoder
cannot match, as a turned one cannot be, is still counted as the one after
the last. Every change that ends a stretch must be met by a MON_SLIPS_X or
MON_SLIPS_Y count on that polarization within 1,000 clocks, which covers
the slip buffer, the demapper and the polling. A count without a visible
stretch is a slip corrected before its first symbol left the buffer.

The counting is checked in two ways before it is used. ``slip_run`` first
feeds it streams made from the transmitted bits: a clean one, one with 200
symbol times of X turned by a quarter, and one with Y turned from the third
superframe to the end through a superframe that the decoder did not match.
These must give no change, one stretch of 200 symbols within a window, and
one uncorrected slip. On the design, ``slip_run`` on the ``mon_slips`` link
(DP-QPSK at 20 dB, no rotation) with ``+symbols=300000 +inject=6`` places
six quarter-turn steps on X, Y and both in turn, halfway between two
pilots. The counting saw eight stretches of 17 and 18 symbols, each ended
by a count within 1,000 clocks, and MON_SLIPS_X and MON_SLIPS_Y read 4 and
4, as injected.

The results below are from the three tests at seed 1 on the tree before
the sign trial change, with the AGC gear and the EQ reset of MU = 7,
MU_DD = 8 and NU = 15 (``make -C dv/tb run-list`` with the list, the
``EXTRA=+frames=64`` and the ``TEST_TIMEOUT=14400`` of ``make -C dv/tb
tracking``, on the binary with coverage of the corner list, three at a
time).

.. list-table::
   :header-rows: 1

   * - Test
     - Mode and gains
     - Static, dB
     - Rotating, dB
     - Penalty, dB
     - Result
     - Wall time (s)
   * - ``tracking_16qam_dd``
     - DD, MU_DD = 8, NU = 15
     - 14.484 +- 0.016
     - 14.778 +- 0.017
     - 0.294 +- 0.023
     - Pass. All 14 runs held tracking, the widest point used is
       +- 0.038 dB, no uncorrected slip
     - 816
   * - ``tracking_16qam_rde``
     - RDE, MU = 8, NU = 15
     - Not found. The static link loses tracking at every point, in the
       settling, with the sequencer back in CMA
     - 15.347 +- 0.015, with 12.9 and 13.4 dB losing tracking
     - Not found
     - Fail
     - 603
   * - ``slips_16qam``
     - DD, MU_DD = 8, NU = 15, 14.81 dB
     -
     -
     -
     - Pass. No uncorrected slip, one slip corrected unseen
     - 482

On the final design before the AGC gear (DD loop of 67 clocks, build
without coverage) the same sweep gave 14.474 +- 0.016 and 14.809 +-
0.015 dB, a penalty of 0.335 +- 0.023 dB, and RDE crossed at 15.350 +-
0.018 dB under rotation.

The static and rotating curves of DD have slopes of -0.303 and -0.257
decades per dB at their crossings. The same sweep on the design before its
decision return was shortened, with a DD loop of 77 clocks, gave 14.518 +-
0.018 and 14.847 +- 0.016 dB, a penalty of 0.329 +- 0.024 dB. The model
gives 0.36 +- 0.06 dB for the same gains at 77 clocks (Tracking and the DD
loop delay in the model), which agrees with the design. Before the recommended gains were
set, the DD sweep (24 superframes a point, no settling) at the reset gains
(MU_DD = 10, NU = 0) and at MU_DD = 8 with NU = 18 crossed at 14.268 +-
0.019 and 14.436 +- 0.014 dB on the static link, and the rotating link did
not reach or hold tracking at any point, as in the model.

``slips_16qam`` ran at 14.81 dB, the static crossing plus the penalty of
the earlier run, in DD at the recommended gains. On the tree before the
sign trial change it reached tracking after 253,056 symbols and then
decoded 977 superframes (4,001,792 symbols, 30,044,704 bits) with a BER of
9.6e-3. No decision stretch was turned against the sent symbols, so no
slip was seen and none was left uncorrected, and every lock was held.
MON_SLIPS read 1 (MON_SLIPS_X 1), a slip corrected before its first
symbol left the slip buffer. On the design before the AGC gear the run
reached tracking after 244,480 symbols and MON_SLIPS stayed at 0. Runs at 14.85 dB on the same design and on the design
with the 77-clock loop, and at 14.93 dB, the model's crossing, on the
latter, gave the same. With no slip in the run, the comparison of
MON_SLIPS with the slips seen rests on the injected steps above.

Long runs and the large build
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table:: Long runs, ``make -C dv/tb long``
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Measures
     - Bound
   * - ``ladder_g``, ``ladder_g_16qam``, ``ladder_g_64qam``
     - Rung g of the bring-up ladder
     - As the ladder
   * - ``acq_target``
     - Cold starts at 12,000 ps/nm, 2 T DGD, random SOP, 50 ppm clock offset
       and a frequency offset of +2.5 GHz (first trial), -2.5 GHz (second)
       and drawn in plus or minus 2.5 GHz (the rest), on fixed seeds, at
       least 16 and as many as ``+trials`` gives (20 in the ``long`` target).
       Each trial logs the clock after enable at which STATUS first showed
       the end of each acquisition step (polled every 128 clocks). The log
       ends with the worst and median symbol counts to tracking, which
       include trials that reached tracking and then failed a check
     - Every trial tracking within 500,000 symbols with held locks and the
       BER bound (target 2)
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
     - The sweep of ``make -C dv/tb awgn`` (see fixed-point accuracy),
       which ``long`` runs last on its own build
     - Design within 0.2 dB of the double-precision model at BER 1e-2
       (target 1)

``make -C dv/tb large`` builds the large build and runs ``large_qpsk`` and
``large_qpsk_cd``, cold starts in DP-QPSK at 20 dB with 1 T DGD, 1 GHz
offset and 10 ppm clock offset, without dispersion and at 5,000 ps/nm. Both
use the checks of the bring-up ladder with ``+compare``, so no pilot error
is allowed and every unit comparison runs. The sequencer times its steps in
clocks, and the unit loops update once per block, so the large build is
expected to acquire in about as many clocks as the small build. Both cases
therefore allow 2,000,000 symbols to tracking, the 15,625 clocks that the
500,000 symbols of the acquisition target take at the small build.
``large_ladder_e`` is rung e of the bring-up ladder on the large build at
20 dB: random SOP, a DGD of 2 T (a quarter of the reset span of 16 taps),
5,000 ps/nm, 20 ppm and 2 GHz, with the same checks and limit.
``large_reset`` is a cold start of the large build with every field at
its reset value: DP-QPSK at 30 dB, random SOP, no dispersion, DGD, carrier
or clock offset, and ADC lanes at 36 LSB rms. It uses the ladder checks
without ``+compare``, the same limit, and allows no bit error.
``large_tr_gain_max`` runs ``tr_gain_max`` on the large build, with all
four shifts of TR_GAIN at 2, the largest gains that the loop rules allow
at either build. Its wait for timing lock is the same limit.
``large_tr_stable`` shows the timing loop of the large build stable at its
largest gains, on an offset that the large build pulls in. Every shift of
TR_GAIN is at 2 and every shift of TR_ACQ at 1, the smallest values that
the loop rules allow. The channel is that of ``tr_gain_max`` (20 dB,
1,000 ps/nm, 0.5 T DGD, 0.5 GHz) with random SOP and a clock offset of
12.5 ppm. That is half the stated pull-in range of the large build and
the phase ramp of the 50 ppm of ``tr_gain_max`` at the small build. It
uses the ladder checks with ``+compare`` over 16 superframes of tracking,
so the interpolator delay and ``tr_lock`` are compared with the front-end
model on every clock from the cold start, STATUS.TR_LOCK must hold
through tracking, and the mean of the last 256 words of ``synth_word``
must lie within 1 ppm of the offset. A restart of the acquisition within the limit
does not fail the checks.

In the closed-loop model (``make -C dv/model run CASES=large_tr_stable
SEEDS=1-8 ARGS="--syms 128"``) all 8 seeds pass without a restart. Timing
lock comes 4,134 to 4,284 clocks after the enable, tracking 8,506 to
9,530 clocks after it, no superframe has a bit error, and the last
``synth_word`` of each run lies within 0.08 ppm of the offset. On the
design it passes at seed 1 (table below).

The large model is verilated without ``--build``, because Verilator stays
resident during its own build and joins the generated C++ into four files
per class of about 100 MB each, which took the build past 13.8 GB with four
jobs. The generated makefile then compiles the 599 generated files one per
process, three at a time (``LARGE_JOBS``), with Clang (``LARGE_CXX``,
``clang++-14`` by default). GCC 12.4 runs out of 10 GB on the file that
holds the sequential block function of the phase search and the transform
stages. The model is compiled at ``-O0`` and the
testbench at ``-O1``. The large build carries no coverage instrumentation.

.. list-table:: Build of ``make -C dv/tb large``, under a 10 GB address-space limit
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - Verilation
     - 10 min
     - 6.2 GB
   * - C++ compile and link, three jobs
     - 21 min
     - 2.2 GB for the three jobs together, 0.76 GB for the largest

The machine ran other builds at a load average of 13 to 19 meanwhile. The
testbench, the runtime library and the first 55 model files, 72 of the 612
objects, came from an earlier compile at ``-O1`` that was stopped, because
Clang at ``-O1`` took 4 minutes for a generated file of 5.5 MB and more
than 10 minutes for each of 11 MB. A compile from scratch therefore takes a few
minutes longer than the figure above. The three tests then ran on that
binary with ``make -C dv/tb rerun-large TEST_JOBS=3``, the test half of
``large``, in 12.5 minutes together at 0.2 GB each.

.. list-table:: Large-build runs, seed 1, ``make -C dv/tb large``
   :header-rows: 1

   * - Test
     - Tracking after
     - Result
   * - ``large_qpsk``
     - 8,444 clocks (1,080,832 symbols)
     - No bit error in 184,512 bits, no pilot error, every unit comparison
       passes, pilot Es/N0 estimate 19.63 dB
   * - ``large_qpsk_cd``
     - 8,578 clocks (1,097,984 symbols)
     - No bit error in 184,512 bits, no pilot error, every unit comparison
       passes, MON_CD 5,000 ps/nm, estimate 19.28 dB
   * - ``large_ladder_e``
     - 13,537 clocks (1,732,736 symbols)
     - No bit error in 184,512 bits, no pilot error, every unit comparison
       passes, estimate 19.54 dB against the bound of 18.0 dB
   * - ``large_reset``
     - 6,835 clocks (874,880 symbols)
     - No bit error in 184,512 bits, estimate 25.45 dB
   * - ``large_tr_gain_max``
     - No timing lock within 15,625 clocks
     - Fails, 50 ppm being past the pull-in range of the large build
   * - ``large_tr_stable``
     - 9,115 clocks (1,166,720 symbols)
     - Lock held over 16 superframes, no bit error in 984,064 bits, every
       unit comparison passes, estimate 19.58 dB

These runs were made on the final RTL, with the two-block tone window of
the large build, the slope rule of the sign trial and the four fraction
bits of the rate state. Before those changes rung e tracked after 11,795
clocks with an estimate of 17.95 dB, which failed its bound. The timing
step of each run was not recorded.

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

SNR at the unit boundaries
--------------------------

With ``+snr_trace`` the testbench measures the signal to noise ratio of the
symbol words at every boundary that the probes ``kb_rx_probe_front`` and
``kb_rx_probe_back`` expose: ``eq_x``, ``fs_x``, ``fr_x`` and ``cpr_x`` and
their Y streams, and the same equalizer block recomputed in double precision
from the observed ``cd_x`` spectrum and ``ea_w`` coefficients. Words are
split into blocks of 64 symbols per polarization. A fourth-power phase gives
first decisions, one complex gain is fitted against the decisions, and the
decisions are taken again through that gain. The SNR is the fitted signal
power over the residual power. A second figure fits one gain over 4,096
symbols, so a phase error left by the recovery counts as noise, and a third
fits the training and pilot symbols against their known values. The
boundaries ahead of the frequency recovery (``eq_x``, ``fs_x`` and the
recomputed block) are first derotated over each 4,096-symbol window by the
carrier offset that the fourth power of the symbol-to-symbol rotation gives,
which holds up to 1.5 GHz at the small build. Their window and pilot figures
still carry the phase wander of the equalizer output and are not used.

The two-sample streams ``ic_x`` and ``tr_x`` go through a root-raised-cosine
matched filter of 32 symbols each side at 32 delays per symbol. A parabola
through the noise of the best delay and its two neighbours gives the figure
at the fitted delay, because the grid alone leaves up to a 64th of a symbol
of delay error, which reads as a floor near 33 dB. That figure means
something only on a link without dispersion, DGD or polarization rotation
(``observe_nocd``, ``snr_a``, ``snr_quiet``). The trace also gives the mean
power at each boundary, the demapper pilot estimate, the movement of
``ea_w`` between two reports, and the timing error. The timing error is the
spread of the ADC clock drift against the nominal clock less the
interpolator delay, in samples.

The ``snr_floor`` test reaches tracking, then runs a number of symbols
(``+symbols``, 131,072 by default) in each of several phases, each after a
commit and four superframes of settling: reset settings, adaptation held
(MU and MU_DD at 24, NU off), TR_KP and SYN_KP four steps larger, CONS_PERIOD
at 255, EQ_TAPS at 32, MU and MU_DD two steps larger, and combinations. With
``+settle=N`` it first tracks N symbols at the reset settings and reports
every N/8 symbols. It fails only on a stream or commit error, so it is a
measurement and is not in the default list.

The table gives X figures in dB at the small build. The entry rows are the
first phase of ``make -C dv/tb run-list LIST="snr_floor:snr_floor:<case>"``,
which starts four superframes after the sequencer enters tracking. The
other rows are from the same target with ``EXTRA=+settle=1048576``. The
cases are ``observe`` (12 dB, seed 1), ``traffic`` (14 dB, ``SEED=2``) and
``snr_a`` (30 dB, seed 1). The matched filter figure at 12 dB is from
``observe_nocd``, and ``traffic`` has none because of its dispersion.

.. list-table::
   :header-rows: 1

   * - Boundary and phase
     - 12 dB
     - 14 dB
     - 30 dB
   * - ``tr_x``, matched filter
     - 12.0
     - not measured
     - 28.8
   * - ``eq_x``, entry
     - 10.1
     - 11.4
     - 21.6
   * - ``cpr_x``, entry
     - 10.5
     - 11.7
     - 21.4
   * - BER, entry
     - 6.9e-4
     - 1.3e-4
     - 0
   * - ``eq_x``, after 1,048,576 symbols
     - 11.5
     - 13.5
     - 25.7
   * - ``cpr_x``, after 1,048,576 symbols
     - 11.9
     - 13.6
     - 25.3
   * - BER, after 1,048,576 symbols
     - 6.9e-5
     - 1.9e-6
     - 0
   * - ``cpr_x``, then adaptation held
     - 11.9
     - 13.7
     - 25.4
   * - ``cpr_x``, then timing gains divided by 16
     - 11.9
     - 13.8
     - 25.5
   * - ``cpr_x``, then CONS_PERIOD 255
     - 11.9
     - 13.8
     - 25.7
   * - ``cpr_x``, then EQ_TAPS 32
     - 12.0
     - 13.8
     - 26.2
   * - Timing error, reset gains (sample rms)
     - 0.0314
     - 0.0321
     - 0.0069
   * - Timing error, timing gains divided by 16
     - 0.0043
     - 0.0045
     - 0.0031

The conditioner and the interpolator lose nothing measurable at 12 dB. The
penalty of ``track_observe`` arises at ``eq_x``. The recomputed block agrees
with ``eq_x`` within 0.03 dB, so the fixed-point equalizer adds nothing, and
the boundaries after it lose at most 0.4 dB. What remains is the convergence
of the adaptation after the sequencer enters tracking. The same link gains
1.4 dB at ``cpr_x`` over the first million symbols of tracking, while the
coefficients still move by -19.5 dB of their power in the second 131,072
symbols and by -28.7 dB in the eighth. ``track_observe`` decodes the first 8
superframes of tracking and reads a BER of 9.4e-4. With MU_DD at 8 instead
of 10 (a copy of ``observe`` with that field) the converged SNR is the same,
the BER of the first 131,072 symbols falls from 7.7e-4 to 3.7e-4, and
``track_observe`` reads 6.5e-4.

Once converged, the phases change ``cpr_x`` by 0.2 dB or less at 12 and 14
dB. The figures that rise phase by phase in a run without ``+settle`` follow
the convergence and not the settings. In particular the timing gains divided
by 16 cut the timing error by a factor of seven at 12 and 14 dB and raise
``cpr_x`` by 0.05 dB at 12 dB, which is the loss that the jitter figure of
the timing recovery chapter predicts.

At 30 dB the converged equalizer stays 3 dB below the matched filter. The
span of 16 taps accounts for about 1 dB (EQ_TAPS 32), and the equalizer
passes the noise of the band outside the signal, where its coefficients keep
their seed (adaptation chapter). The matched filter itself reads 28.8 dB on
``tr_x`` and 29.6 dB on ``tr_y`` at 30 dB. On ``snr_quiet`` at 60 dB
(``EXTRA="+settle=262144 +symbols=65536"``, first phase) it reads 33.7 dB on
``ic_x`` and 40.9 dB on ``ic_y``, which is near the quantization floor of
the 8-bit ADC words. The training and pilot symbols repeat in every
superframe, and those of X have a mean of about (0.0134, 0.0060), which puts
a line at DC 36.7 dB below the signal. The DC removal of the conditioner
takes this line out as an offset, which leaves the X floor. The known
symbols of Y have a mean 48 dB below the signal.

Front-end unit comparison
-------------------------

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
     - Error applied 9 clocks after ``cd_valid`` (10 at the large build)
   * - ``tr``
     - As above, TONE_MIN
     - ``tr_tone``, ``tr_lock``
     - Exact value within 2 clocks, lock within 16 clocks
     -
   * - ``cd``
     - ``tr_x``, ``tr_y``, FFT_FWD, the bank live since the last rise of ``cd_ready``
     - ``cd_x``, ``cd_y``
     - Bit-exact transform and multiply, coefficient from the rounded CORDIC angle, 1 LSB plus ``|X| 2 sqrt(2) / 16384``
     - 15 clocks (19 at the large build)
   * - ``fft``
     - The same blocks through a double-precision DFT and the exact coefficient
     - ``cd_x``, ``cd_y``
     - Accuracy bound of the block FFT chapter for the scaling in use, plus 0.5 LSB and ``|X| 2 sqrt(2) / 16384`` for the coefficient, rms bound plus 0.5 LSB per block
     - 15 clocks (19 at the large build)
   * - ``eq``
     - ``cd_x``, ``cd_y``, ``ea_w`` of the same clock, FFT_INV
     - ``eq_x``, ``eq_y``
     - Bit-exact
     - 15 clocks (19 at the large build)
   * - ``eq power``
     - ``eq_x``, ``eq_y`` while ``ea_conv`` is high
     - Mean power per polarization over 256 words
     - 0.75 to 1.25
     -
   * - ``ea``
     - ``eq_x``, ``eq_y``, the spectrum of the same block, ``fs_dd`` words, ``seq_ea_mode``, ``seq_ea_seed``, ``fs_lock``, ``ea_singular``, EQ, EQ_CONS, EQ_ADAPT, FFT_ERR and FFT_CONS fields, and ``ea_w`` as read by the constraint pass
     - ``ea_w``
     - 24-bit W and V words of the chapter with the constraint pass, tap centring and Y-row re-seed, top 16 bits within 1 LSB
     - Blind gradient 17 clocks after ``eq_valid``, DD gradient 15 clocks after ``fs_dd_valid`` (21 and 19 at the large build), each decision paired with the equalizer word 39 clocks (40 at the large build) before it

The output power bound covers the CMA fixed point of DP-QPSK down to an
Es/N0 of 8 dB (0.80) and decision-directed operation up to 20 dB. After a
change between hold, the blind errors and DD, the ``ea`` model restarts from
``ea_w`` 24 clocks later, because the blocks dropped in flight depend on the
pipeline position. The ``ea`` comparison also checks that every ``fs_dd``
word has an equalizer word exactly one decision return before it, which is
the pairing rule of the adaptation chapter.

The constraint pass reads W from ``ea_w`` as the design showed it, so that
the pass works on the words the design read, and V from the model. The
chapter gives neither the clock on which a pass reads a set nor the clock on
which its difference is added, so both are found on the first passes of a
run. The read clock is the one of 0 to 16 clocks after the start that alone
explains the first W difference, and the add clock is the first clock on
which the design shows the difference. Both are printed in the summary. A
re-seed of the model follows the ``ea_singular`` pulse, and a pulse for a W
that the model finds regular, or a singular W without a pulse, is a
mismatch.

The chapter samples ``fs_skew`` for the DGD monitor on ``moments_valid`` but
gives no clock for it, except that it cannot come before the last W set of
the pass has left the inverse transform. The comparison takes the skew on
every clock from then (the read clock plus 3 + L) to the end of the pass,
and each value seen gives a candidate estimate from the taps of the pass.
Every new ``ea_dgd`` must lie within 2 T/256 of a candidate of a pass whose
W sets were read 220 to 290 clocks earlier. Where the frame lock rises
inside that window, as in ``ladder_d``, the skew before and after the lock
both stay candidates.

The models are checked against NumPy and SciPy by ``front_check`` in the
``model`` target (``dv/model/front_vectors.cpp`` and
``dv/py/check_front.py``). The block transform meets the accuracy table of
the block FFT chapter at both sizes of each build, the dispersion
coefficients are within 0.63 LSB of the exact phase, the interpolator is
within 0.57 LSB of cubic Lagrange interpolation, and the butterfly, the blind
errors and a W update agree with double precision within 1 LSB. Three
constraint passes on W with taps across the whole block (span 16 unshifted
and shifted one symbol earlier, span 8 shifted one symbol later) leave every
tap outside the span below 2^-10 and every tap inside within 2^-10 of the
shifted NumPy taps, with the centroid within 0.05 taps of NumPy. The
singularity decision agrees with double precision on five matrices at
SING_THRESH 32, and the re-seeded Y row is exact. With ``SYMS=128`` the
three passes change taps inside the span by 1.23 to 1.48 times 2^-10 at the
reset FFT_SCALE1.CONS, above the bound of the adaptation chapter, so
``front_check`` fails at the large build. The same error at a quarter of
the input level shows that it is the rounding of the N-point difference
transform. The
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
     - M11 (``kb_ic.v`` line 69)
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

Small build, seed 1, ``+compare``, design with the 8-bit detector product
shift.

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
most words, and the arithmetic shift rounds every such step down.

These runs were made before the detector product shift was raised from 8 to
12 bits. With the shift of 8 the unsaturated tone average was about 3.4
million, so ``tr_tone`` stayed at 65,535.

With the 12-bit shift, ``reset_core`` no longer reaches tracking. The
``ic``, ``cd``, ``eq`` and ``fft`` comparisons still agree, the tone
average is 12,795, and ``tr_farrow_mu`` and ``tr_tone`` match exactly. The
first ``fs_dd`` word again arrives with its decisions 48 words behind,
after 7,536 equalizer words, and ``ea_w`` departs from the model at clock
8,107 in DD mode. That departure has not been traced.

Back-end unit comparison
------------------------

The back-end units (``kb_fs``, ``kb_fr``, ``kb_cpr`` and ``kb_dm``) each have a
transaction-level model in ``dv/model/rx_back.cpp``, configured by the unit's
register fields and called once per clock word at the unit boundary. The
NCO, the phase search with its unwrap and derotation, the demapper and the
packer are bit-exact. The correlator, the training estimates, the pilot loop
and the anchor are in double precision.

``kb_rx_probe_back`` is bound into ``kb_rx`` and makes the boundary wires of
the four units readable from the testbench. With ``+compare`` every unit's
model is fed the inputs and the active configuration that the probe sees, and
its outputs are compared with the design's, open loop. A mismatch message
names the unit, the clock, the word, the lane and both values. Any mismatch
fails the test, and so does a unit that saw no word to compare.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Unit
     - Compared
     - Rule
   * - fs
     - Every output word (symbols, tags, known values, ``fs_sof``) from the
       first ``fs_valid`` word, and swap and conjugation when the lock is taken
     - Exact. ``fs_lock`` must follow the model's lock within 32 valid words.
   * - fs
     - ``fs_train_word``
     - High exactly two clocks before each ``fs_sof`` word while locked
   * - fr
     - ``fr_nco_x`` and ``fr_nco_y``
     - Exact against an NCO fed with ``fr_freq`` 8 clocks earlier. The
       alignment is searched from 0 to 27 clocks, and 8 is the one found.
   * - fr
     - Lane phases of every word
     - Each lane step is ``floor(f / 2^16)`` or one more, and lane 0 follows
       the last lane of the previous word by the step of that word.
   * - fr
     - ``fr_x``, ``fr_y`` and the side information
     - Within 2 LSB of the ``fs`` word 9 clocks earlier rotated exactly by the
       reported phase. Tags, known values and ``fr_sof`` are exact.
   * - fr
     - The first two steps of ``fr_freq`` after ``seq_fr_en`` rises
     - The first within 2e-4 turn per symbol of the lag-1 estimate, and the
       second within 2e-4 / L of the lag-L estimate of a training that
       started after the first step. The model forms both from the derotated
       training of the last ``cfg_coarse_avg`` superframes and may take
       either of the last three windows, because the frequency chapter gives
       the order of the steps but not their latency.
   * - fr
     - Every later step of ``fr_freq``
     - Exact against the next pilot loop update whose step is not zero,
       formed from the pilot pairs of the ``fr_x`` and ``fr_y`` words. The
       loop starts on one of the last 16 updates before its first step. A
       run with no matched update fails.
   * - fr
     - Fine loop delay
     - The NCO alignment (8 clocks) plus the clocks from the ``fr_valid``
       word that holds the pilot pairs to the step of ``fr_freq`` they
       cause, which must be 16 for every matched update
   * - fr
     - ``fr_lock``
     - Equal to the lock rule of the frequency chapter, run on the pilot
       pairs from the second estimate on, except for at most 32 words in a
       row
   * - fs
     - ``fs_dd_x``, ``fs_dd_y``
     - Exact against the ``cpr_dd`` word 3 clocks earlier and the two valid
       words before it, turned back by 2S - D symbols, conjugated and swapped
       as the forward path. D is found on the first returned word after a
       lock and held.
   * - cpr
     - ``cpr_x``, ``cpr_y`` and the side information
     - Exact up to a quarter turn against the search, unwrap and derotation
       model. Side information exact.
   * - cpr
     - ``cpr_dd_x``, ``cpr_dd_y``
     - Within 3 LSB of the model decision turned back by the search angle and
       the NCO phase, which is agreement of every decision
   * - cpr
     - Anchor quadrant of ``cpr_x``, ``cpr_y``
     - Exact against an anchor model that decides once per word on the last
       ``cfg_slip_m`` known symbols and drops the known symbols of the two
       following words after an event. Words between the known symbol before
       the decision window and the event may carry either quadrant. Words
       that entered within 32 words of ``seq_cpr_en`` rising are not
       compared.
   * - cpr
     - ``cpr_slip_x``, ``cpr_slip_y``
     - Every pulse pairs with a slip of the anchor model on its own
       polarization within 32 words, and every model slip with a pulse. Slips
       on words that entered within 32 words of ``seq_cpr_en`` rising, and
       pulses in the first 48 words, are not compared.
   * - cpr
     - ``cpr_lock``
     - Equal to both polarizations anchored with their last block of 16 or
       more known symbols within the bound, except for at most 32 words in a
       row. A block within 2 % of its limit may go either way.
   * - cpr
     - Pilot phase error of the output
     - The mean of every ``cfg_slip_m`` pilots of a polarization within 45
       degrees, for words that entered at least 16 words after
       ``seq_cpr_en`` rose
   * - dm
     - ``llr_data`` and ``llr_sof``
     - Exact against the demapper and packer fed with ``dm_snr`` of the clock
       before the word
   * - dm
     - ``dm_pilot_bits``, ``dm_pilot_errs``
     - Exact against the word five clocks earlier, or 0 where ``seq_dm_en``
       was low with that word
   * - dm
     - ``dm_snr``
     - Within 5 % or 16 LSB of the model estimate of one of the last twenty
       clocks, every 1,024 words

The probe leaves out ``cpr_pherr_num``, which is not compared.

The unit chapters leave the following open, and the comparison assumes:

- Lane i of a symbol bus is ``[24i +: 24]`` as ``{im, re}``, a tag or known
  value is ``[2i +: 2]`` and an NCO phase ``[16i +: 16]``. The exact match of
  every word confirms this.
- Conjugation in ``kb_fs`` saturates an imaginary part of -2048 to 2047.
- ``fr_nco_x`` follows ``fr_freq`` by the 8 clocks of the loop delay
  (offsets, lane phases, phasor and derotation).
- The frequency chapter orders the estimate steps but gives no latency from
  the end of a training to its step, so the comparison takes the order only.
- The carrier phase chapter gives no latency from an anchor event to its
  ``cpr_slip_x`` or ``cpr_slip_y`` pulse, and no rule for the lock blocks
  around the known symbols dropped at an event. The comparison allows 32
  words and leaves the dropped symbols out of the blocks.
- The carrier phase chapter does not say whether the words that are in the
  search front end when ``seq_cpr_en`` rises, whose unwrap carry was held in
  reset, feed the anchor. The design pulses ``cpr_slip_x`` or ``cpr_slip_y``
  about 13 clocks after the enable in some runs (``ladder_b`` and
  ``ladder_f`` on seed 1), where a
  model that starts the anchor on the first word after the enable has no
  slip. The comparison leaves these words out.
- A part of 0 counts as positive in ``dm_pilot_errs``.
- The demapper gain is 65535 when N is 0, and a flush with nothing held
  gives no word.

.. list-table:: Comparison on the 14 dB link of ``reset_core`` (seed 1, small build), up to the reset
   :header-rows: 1
   :widths: 10 20 70

   * - Unit
     - Words compared
     - Result
   * - fs
     - 1,113
     - Every word, tag and known value exact. The lock, swap and conjugation
       agree. The equalizer output reaches ``kb_fs`` at Es/N0 8.9 to 10.6 dB
       by its moments, against 14 dB in the channel.
   * - fr
     - 1,104
     - NCO phases exact and continuous, derotation within 1 LSB. The first
       coarse step of ``fr_freq`` is 176,198,400 against a lag-1 estimate of
       176,217,007 from the model (the offset is 174,762,667). The lag-16
       step agrees with the model, all 905 pilot loop updates are exact, and
       the loop delay is 16 clocks for every one of them.
   * - cpr
     - 2,089 and 1,076 decision words
     - Every symbol exact up to a quarter turn, every decision agrees, and
       no group of four pilots is off by more than 45 degrees.
   * - dm
     - 156 LLR words
     - Every LLR word exact. Of the 2,220 pilot bits counted in tracking 2
       are wrong.

.. list-table:: Back-end comparison on the ladder and slip runs (seed 1, small build, ``make -C dv/tb run-list`` with the case's ``+compare``)
   :header-rows: 1
   :widths: 16 56 28

   * - Run
     - Back-end result
     - LLR mean toward the sent bit, measured and model
   * - ``ladder_a``
     - The first ``fr_freq`` step is 1,484,800 at clock 3,618 where the
       lag-1 estimate gives -2,934,099. The long-lag step and 1,099 loop
       updates are exact. fs 1,317 words and 1,275 returned decision words
       exact, cpr 61,312 anchor quadrants and no slip on either side, dm 222
       words exact, lock flags in agreement. The ``tr`` comparison fails once
       on ``tr_lock``.
     - 123.5 and 124.6
   * - ``ladder_b``
     - Pass. Both estimate steps and 1,125 loop updates exact, fs 1,343
       words and 1,301 returned decision words exact, 62,976 anchor
       quadrants, no slip, dm 230 words exact.
     - 122.3 and 123.7
   * - ``ladder_c``
     - The first ``fr_freq`` step is -36,152,064 at clock 5,538 against
       -5,889,067. fs, cpr and dm agree. The front comparison reports an
       equalizer output power of 0.70 on Y.
     - 111.3 and 115.9
   * - ``ladder_f``
     - The first ``fr_freq`` step is 712,537,600 at clock 6,050 against
       695,757,733. fs, cpr and dm agree, with the same equalizer output
       power report as ``ladder_c``.
     - 112.0 and 116.5
   * - ``ladder_k16``
     - The first ``fr_freq`` step is -1,088,256 at clock 4,002 against
       -3,150,132. Everything else agrees, with 1,351 fs words and 1,309
       returned decision words exact.
     - 127.5 and 127.0
   * - ``ladder_k48``
     - The first ``fr_freq`` step is -4,582,656 at clock 4,002 against
       -3,071,545. Everything else agrees.
     - 109.5 and 111.9
   * - ``slip_last_pilot``
     - The first ``fr_freq`` step is 174,602,496 at clock 3,746 against
       171,942,749. One slip on X in the model and one ``cpr_slip_x``
       pulse, paired, and the anchor quadrant agrees across the correction.
       The slipped superframe has 30 bit errors, one for each payload symbol
       after the step, and the next two have none. The test's own checks
       pass.
     - Not checked (no tracking status)
   * - ``slip_last_pilot_k256``
     - The first ``fr_freq`` step is 173,736,704 at clock 3,905 against
       174,707,274, 2.3e-4 turn per symbol apart. The slip is paired as
       above, the slipped superframe has 255 bit errors and the next two
       none, and the test's own checks pass. On the previous front end the
       same case passed in full, with both estimate steps exact.
     - Not checked (no tracking status)

``ladder_d`` does not reach tracking on this front end, and ``ladder_e``
fails on the equalizer output power and the first ``fr_freq`` step. The
remaining LLR differences follow the equalizer output power, because the
model assumes a unit symbol power.

To show that the comparison fails, rows of the mutant table were applied to
a copy of the RTL outside the repository, and the copy was run with
``reset_core`` on ``traffic.case`` and ``+compare``. M17, M05, M22 and M20
were applied together to one copy. This is sound because every unit is
compared open loop on its own observed inputs, so a fault in one unit cannot
raise a mismatch in another.

.. list-table:: Mutants against the back-end comparison, seed 1, small build
   :header-rows: 1
   :widths: 8 8 34 50

   * - Unit
     - Mutant
     - Fault
     - First mismatch
   * - fs
     - M17
     - Pilot lane position subtracts the lane index
     - None in 8,042 words of ``reset_core``, where K = S = 32 puts every
       pilot on lane 0 and the fault has no effect. Applied alone and run
       with ``ladder_k16`` and ``ladder_k48``: clock 3,579 (and 3,580), word
       5, lane 16, tag 1 (pilot) from the model and 0 from the design.
   * - fs
     - M25
     - Superframe pulse condition formed with OR instead of AND
       (applied alone)
     - Clock 7,690, ``fs_train_word`` high with no ``fs_sof`` two clocks
       later
   * - fr
     - M05
     - Training mask of the estimator inverted
     - Clock 7,968, training estimate step 440,653,568 where the model gives
       171,403,877. The lag-16 step fails as well.
   * - cpr
     - M22
     - Decision tap takes the wrong level set for QPSK payload
     - Clock 7,841, word 5, lane 1, decision x (473,196) from the model,
       (285,481) from the design
   * - dm
     - M20
     - Pilot error count decremented
     - Clock 7,906, pilot bits and errors 4 and 2 from the model, 4 and 254
       from the design. This run used the row as it stood before the pilot
       counts became a register tree. The row now names the first adder of
       the shared ``kb_add_tree`` and was not run against the comparison.

The models are also chained behind an ideal front end (the transmitted
symbols at one sample per symbol with AWGN, an offset of 0.01 turn per
symbol and phase noise of 5.1e-5 rad^2 per symbol) and checked against a
double-precision NumPy receiver on the same symbols (frequency from the
training, 64-angle search, anchoring on four pilots) and against theory.
``python3 dv/py/check_back.py`` runs 40 superframes of 64 words per format
with 32 test angles and a 32-symbol window, in about 20 seconds. The model
must be within 0.2 dB of the NumPy receiver, the fixed-point target.

.. list-table:: Back-end chain at the theoretical BER 1e-2 point, seed 1
   :header-rows: 1

   * - Format
     - Es/N0 (dB)
     - Model BER
     - Model gap to theory (dB)
     - NumPy BER
     - NumPy gap (dB)
   * - DP-QPSK
     - 7.33
     - 1.15e-2
     - 0.19
     - 1.09e-2
     - 0.12
   * - DP-16QAM
     - 13.90
     - 1.13e-2
     - 0.19
     - 1.12e-2
     - 0.18
   * - DP-64QAM
     - 19.74
     - 1.19e-2
     - 0.30
     - 1.16e-2
     - 0.25

Coverage
--------

Coverage is taken from the runs of ``make test`` themselves. The unit tests
and the top-level tests are built with Verilator's ``--coverage-line`` and
``--coverage-user``, and each run writes its own data file, in
``build/unit/<test>/coverage.dat`` and ``build/top/cov/<test>.dat``. A test
that makes several simulations (a sweep) writes one numbered file for each
further simulation. ``make coverage`` merges the files of the last
``make test`` with ``verilator_coverage``, writes annotated copies of every
source file with an uncovered point to ``build/coverage/annotated``, and
writes the report to ``build/coverage/report.txt``. It fails when the data
file of any unit test or default top-level test is missing, so a test that
crashed or timed out before writing its data fails coverage too.
``COVERAGE=0`` builds the tests without instrumentation. The mutants are
never instrumented.

Code coverage
^^^^^^^^^^^^^

Verilator instruments the statements of procedural blocks. A line is a
source line that holds such a statement, and a branch is one arm of an
``if``, an ``else``, a ``case`` item or a conditional operator in a
procedural block. Continuous assignments carry no point. Points are summed
over every instance, so a line counts as hit when any instance of its
module runs it in any test. The simulation models of the memory macros
(``rtl/macros.f``) are not counted. Toggle coverage is not collected.
Verilator switches it on for the whole model, and its only switch per file
or line turns off line coverage there too, so the control paths cannot have
toggle coverage alone.

Every uncovered line and branch must be listed in
``dv/coverage_reasons.txt`` by file and line with one of three reasons:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reason
     - Meaning
   * - ``unreachable``
     - The point cannot be reached by construction. It is left out of the
       figures.
   * - ``other-build``
     - The point is reached only with the parameters of the large build. It
       is left out of the figures.
   * - ``test``
     - A test that would reach the point has not been written. The point
       stays in the figures as missed.

A unit passes when at least 90 % of its counted lines and of its counted
branches are hit and every uncovered point has a reason. ``make coverage``
fails if any unit does not pass, except a unit listed as
``coverage_<unit>`` in ``dv/known_failures.txt``, which is reported as a
known failure.

The figures below are from ``make unit-tests JOBS=3`` and one run of the
default top-level tests with coverage on this tree, at the small build with
seed 1, followed by ``make coverage``. They match the earlier ``.ci/run``
of this round except in ``ea`` and ``cpr``, where ``timing_loss`` makes a
centring shift toward later taps while it acquires again and the frame
loss of ``track_loss`` fills a slip queue. The "Left out" column counts the
points with an ``unreachable`` or ``other-build`` reason. Every uncovered
point has a reason, and every unit passes. The ``top`` row (``kb_rx``) has
no procedural point.

The unit test ``ic_limits`` reaches the limits of the conditioner's
accumulators, both arms of each clamp of ``kb_ic_dc`` and ``kb_ic_pol``.
The AGC and Gram-Schmidt limits are reached at shift 4. The DC limits are
reached only at a DC shift of 0 on the unit ports. At every DC_SHIFT of the
register range (4 to 15) the estimate follows the mean of the deskew
output, which stays well inside its range, and the register file refuses
the lower values, so in the receiver these clamps can only act as a guard.

.. list-table:: Code coverage per unit, ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
     - Left out
     - Verdict
   * - ``cd``
     - 29 of 29 (100.0 %)
     - 38 of 38 (100.0 %)
     - 0
     - pass
   * - ``cpr``
     - 288 of 288 (100.0 %)
     - 257 of 257 (100.0 %)
     - 13
     - pass
   * - ``ctl``
     - 320 of 321 (99.7 %)
     - 258 of 266 (97.0 %)
     - 2
     - pass
   * - ``dm``
     - 229 of 229 (100.0 %)
     - 133 of 135 (98.5 %)
     - 5
     - pass
   * - ``ea``
     - 346 of 346 (100.0 %)
     - 311 of 318 (97.8 %)
     - 4
     - pass
   * - ``eq``
     - 18 of 18 (100.0 %)
     - 8 of 8 (100.0 %)
     - 0
     - pass
   * - ``fft``
     - 74 of 74 (100.0 %)
     - 21 of 21 (100.0 %)
     - 13
     - pass
   * - ``fr``
     - 312 of 312 (100.0 %)
     - 183 of 184 (99.5 %)
     - 4
     - pass
   * - ``fs``
     - 300 of 300 (100.0 %)
     - 165 of 170 (97.1 %)
     - 32
     - pass
   * - ``ic``
     - 113 of 113 (100.0 %)
     - 45 of 45 (100.0 %)
     - 0
     - pass
   * - ``tr``
     - 93 of 95 (97.9 %)
     - 72 of 80 (90.0 %)
     - 0
     - pass
   * - ``common``
     - 69 of 69 (100.0 %)
     - 56 of 56 (100.0 %)
     - 11
     - pass

Functional coverage
^^^^^^^^^^^^^^^^^^^

The covergroups of ``dv/checkers/kb_rx_cov.sv`` are bound into
``kb_ctl``, ``kb_ctl_seq`` and ``kb_ctl_regs`` in the top-level build only.
Verilator's ``get_coverage()`` returns 0 and ignores ``binsof``, so the
report reads the count of every bin from the merged data file.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_setting``
     - On each entry into tracking, and on each promotion in tracking
     - FORMAT, PILOT_K (16, 32, 48, 256, any other value that is not a
       power of two), EQ_TAPS (8, 16, 32, odd), ANGLES (8, 16, 32), and the
       tracking mode (RDE, DD, DD with NU not 0)
   * - ``cg_polarity``
     - On each entry into tracking
     - CD_NEG, FS_SWAP, FS_CONJ_X and FS_CONJ_Y, each low and high
   * - ``cg_commit``
     - On each promotion (``ctl_epoch`` toggles)
     - Core idle, in acquisition, in tracking
   * - ``cg_slip``
     - On each slip correction
     - X alone, Y alone, both in one clock
   * - ``cg_state``
     - On each change of the sequencer state
     - Every state of STATUS.SEQ
   * - ``cg_step_done``, ``cg_step_timeout``
     - When a step ends by moving on, and on each timeout
     - Dispersion (both trials), timing, CMA, frame, frequency, phase and
       switch
   * - ``cg_track_loss``
     - On each loss of tracking
     - Underrun, frame, timing lock, tap centre, singular equalizer, tone,
       pilot phase error, and a diagnostic bin for a loss with none of them
   * - ``cg_cause``
     - On each clock in which a cause reaches the register side
     - Each of the eleven cause bits
   * - ``cg_strobe``, ``cg_commit_write``, ``cg_field_write``
     - On each completed APB write
     - Every PSTRB pattern, a CTRL write with COMMIT accepted and refused,
       a write of a shadowed register accepted and refused

A timeout is counted against the last state other than the target of the
restart (state 2, or state 5 on a return to CMA), because the TIMEOUT event
can come with the restart or one clock after it. A timeout of CD_POS or of
CMA that leaves the state unchanged is counted against that state. A loss is given the first of these conditions seen in
any of the last four clocks in tracking: an underrun, ``fs_lock`` low,
``tr_lock`` low, a tap-centre fault, a singular-equalizer event, ``tr_tone``
below TONE_MIN, a pilot phase error. Each of them ends tracking in the clock
in which it is seen, so one clock is enough, and clocks before the entry
into tracking are not recorded. ``+cov_trace`` prints the cause and the
recorded conditions of every loss in tracking.

The COMMIT bit does not travel with the core events, because the register
file raises it itself. The checker therefore follows the commit transfer on
the handshake of the configuration crossing in ``kb_ctl_regs``: a transfer
that starts while an accepted commit is pending carries it, and its
completion counts as a COMMIT cause. The re-send after a core reset raises
no COMMIT and is not counted.

``dv/coverage_bins.txt`` names the test meant to hit each bin and the list
it belongs to. A bin that ``make test`` does not hit is reported with that
test, and a bin with no test named fails ``make coverage``. A top-level run
outside ``make test`` on the same build folder (for example
``make -C dv/tb corners BUILD=$PWD/build/top``) leaves its data beside the
others, and the report then names the runs that hit each bin not hit by
``make test``. These runs never count toward the code coverage figures.

The bins below are from one run of the default top-level tests with
coverage at seed 1 on this tree, three at a time
(``make -C dv/tb run-list`` on a build with ``COVERAGE=1``), and the unit
tests of ``make unit-tests JOBS=3``, then ``make coverage``. ``make test``
hits 88 of the 96 bins. ``ladder_a_16qam``, ``ladder_k16``, ``ladder_k48``
and ``pilot_straddle`` of the corner list ran with coverage on the same
build and hit four more, which the report names with them. They take 46 to
49 s each and stay out of ``make test``. No test hits the two singular
bins, because ``sop_singular`` holds tracking at the reset gains without
raising the SINGULAR cause. The 64QAM bin is for
``ladder_a_64qam``, which passes since its case programs the recommended
64QAM settings and hit the bin in the corner list with coverage on the
tree before the sign trial change. The last is the diagnostic bin of a loss with no named
cause, which must stay empty.

.. list-table:: Functional bins, ``make coverage``
   :header-rows: 1
   :widths: 40 12 48

   * - Bin
     - Hits
     - Not hit in ``make test``
   * - ``cg_cause.cp_cd_neg.raised``
     - 1
     -
   * - ``cg_cause.cp_center.raised``
     - 1
     -
   * - ``cg_cause.cp_commit.raised``
     - 76
     -
   * - ``cg_cause.cp_farrow_sat.raised``
     - 22
     -
   * - ``cg_cause.cp_lock.raised``
     - 32
     -
   * - ``cg_cause.cp_loss.raised``
     - 7
     -
   * - ``cg_cause.cp_sat.raised``
     - 83
     -
   * - ``cg_cause.cp_singular.raised``
     - 0
     - None. ``sop_singular`` (corners) holds tracking without a re-seed
   * - ``cg_cause.cp_slip.raised``
     - 16
     -
   * - ``cg_cause.cp_timeout.raised``
     - 8
     -
   * - ``cg_cause.cp_underrun.raised``
     - 10
     -
   * - ``cg_commit.cp_phase.acquisition``
     - 14
     -
   * - ``cg_commit.cp_phase.idle``
     - 100
     -
   * - ``cg_commit.cp_phase.tracking``
     - 7
     -
   * - ``cg_commit_write.cp_result.accepted``
     - 77
     -
   * - ``cg_commit_write.cp_result.refused``
     - 11
     -
   * - ``cg_field_write.cp_result.accepted``
     - 2,234
     -
   * - ``cg_field_write.cp_result.refused``
     - 105
     -
   * - ``cg_polarity.cp_cd_neg.negated``
     - 1
     -
   * - ``cg_polarity.cp_cd_neg.programmed``
     - 31
     -
   * - ``cg_polarity.cp_conj_x.conjugated``
     - 1
     -
   * - ``cg_polarity.cp_conj_x.straight``
     - 31
     -
   * - ``cg_polarity.cp_conj_y.conjugated``
     - 1
     -
   * - ``cg_polarity.cp_conj_y.straight``
     - 31
     -
   * - ``cg_polarity.cp_swap.straight``
     - 31
     -
   * - ``cg_polarity.cp_swap.swapped``
     - 1
     -
   * - ``cg_setting.cp_angles.angles16``
     - 37
     -
   * - ``cg_setting.cp_angles.angles32``
     - 1
     -
   * - ``cg_setting.cp_angles.angles8``
     - 1
     -
   * - ``cg_setting.cp_format.qam16``
     - 0
     - ``ladder_a_16qam`` (corners, run with coverage)
   * - ``cg_setting.cp_format.qam64``
     - 0
     - ``ladder_a_64qam`` (corners)
   * - ``cg_setting.cp_format.qpsk``
     - 39
     -
   * - ``cg_setting.cp_pilot_k.k16``
     - 0
     - ``ladder_k16`` (corners, run with coverage)
   * - ``cg_setting.cp_pilot_k.k256``
     - 2
     -
   * - ``cg_setting.cp_pilot_k.k32``
     - 37
     -
   * - ``cg_setting.cp_pilot_k.k48``
     - 0
     - ``ladder_k48`` (corners, run with coverage)
   * - ``cg_setting.cp_pilot_k.not_pow2``
     - 0
     - ``pilot_straddle`` (corners, run with coverage)
   * - ``cg_setting.cp_span.odd``
     - 1
     -
   * - ``cg_setting.cp_span.taps16``
     - 36
     -
   * - ``cg_setting.cp_span.taps32``
     - 1
     -
   * - ``cg_setting.cp_span.taps8``
     - 1
     -
   * - ``cg_setting.cp_track_mode.dd``
     - 37
     -
   * - ``cg_setting.cp_track_mode.dd_rate``
     - 1
     -
   * - ``cg_setting.cp_track_mode.rde``
     - 1
     -
   * - ``cg_slip.cp_slip.both``
     - 5
     -
   * - ``cg_slip.cp_slip.x``
     - 37
     -
   * - ``cg_slip.cp_slip.y``
     - 35
     -
   * - ``cg_state.cp_state.cd_neg``
     - 41
     -
   * - ``cg_state.cp_state.cd_pos``
     - 46
     -
   * - ``cg_state.cp_state.cma``
     - 38
     -
   * - ``cg_state.cp_state.frame``
     - 36
     -
   * - ``cg_state.cp_state.frequency``
     - 35
     -
   * - ``cg_state.cp_state.idle``
     - 2
     -
   * - ``cg_state.cp_state.phase``
     - 34
     -
   * - ``cg_state.cp_state.switch_step``
     - 33
     -
   * - ``cg_state.cp_state.timing``
     - 41
     -
   * - ``cg_state.cp_state.tracking``
     - 32
     -
   * - ``cg_state.cp_state.wait_cfg``
     - 2
     -
   * - ``cg_step_done.cp_step.cma``
     - 36
     -
   * - ``cg_step_done.cp_step.dispersion``
     - 41
     -
   * - ``cg_step_done.cp_step.frame``
     - 35
     -
   * - ``cg_step_done.cp_step.frequency``
     - 34
     -
   * - ``cg_step_done.cp_step.phase``
     - 33
     -
   * - ``cg_step_done.cp_step.switch_step``
     - 32
     -
   * - ``cg_step_done.cp_step.timing``
     - 38
     -
   * - ``cg_step_timeout.cp_step.cma``
     - 2
     -
   * - ``cg_step_timeout.cp_step.dispersion``
     - 2
     -
   * - ``cg_step_timeout.cp_step.frame``
     - 1
     -
   * - ``cg_step_timeout.cp_step.frequency``
     - 1
     -
   * - ``cg_step_timeout.cp_step.phase``
     - 3
     -
   * - ``cg_step_timeout.cp_step.switch_step``
     - 1
     -
   * - ``cg_step_timeout.cp_step.timing``
     - 1
     -
   * - ``cg_strobe.cp_pstrb.pattern[0]`` to ``[15]``
     - 88 to 1,294 each
     -
   * - ``cg_track_loss.cp_cause.center``
     - 1
     -
   * - ``cg_track_loss.cp_cause.frame``
     - 1
     -
   * - ``cg_track_loss.cp_cause.pilot_error``
     - 2
     -
   * - ``cg_track_loss.cp_cause.singular``
     - 0
     - None. ``sop_singular`` (corners) holds tracking without a re-seed
   * - ``cg_track_loss.cp_cause.timing``
     - 1
     -
   * - ``cg_track_loss.cp_cause.tone``
     - 1
     -
   * - ``cg_track_loss.cp_cause.underrun``
     - 1
     -
   * - ``cg_track_loss.cp_cause.unknown``
     - 0
     - Diagnostic, a loss whose cause the checker could not name

The loss that ``track_loss`` makes with a superframe one word longer than
the link is a pilot phase error loss. The word counter follows SF_WORDS at
once, so the pilots are tagged at the wrong places from the next training
on and PHERR_COUNT pilots with an error arrive within a few clocks, while
the frame tracker needs FS_MISS missed trainings. The test therefore makes
its frame loss with PHERR_BOUND at 65535 in the same commit, which no pilot
phase error can exceed.

Cost in CI
^^^^^^^^^^

Instrumentation was measured on a machine shared with other builds (a load
of 13 to 38 on 8 cores), so the figures are CPU times, which the load
affects less than wall times. The unit tests were built and run one at a
time with one compile job, once with ``COVERAGE=0`` and once with
``COVERAGE=1``.

.. list-table::
   :header-rows: 1

   * - Run
     - Without coverage
     - With coverage
   * - ``ctl``, build and run
     - 22.1 s
     - 25.1 s
   * - ``ctl_scan``, build and run
     - 12.0 s
     - 17.4 s
   * - ``fft``, build and run
     - 21.1 s
     - 26.5 s
   * - ``dm_pack``, build and run
     - 11.7 s
     - 17.2 s
   * - ``ctl`` and ``ctl_scan``, simulation alone
     - 2.1 and 2.3 s
     - 2.1 and 3.0 s
   * - ``make unit-tests JOBS=3``, all 43 tests
     - not measured
     - 5,057 s wall, 3,467 s CPU
   * - ``kb_rx`` top-level build, Verilator and C++ compile
     - 277 s (170 s wall) with four jobs, 246 MB of C++, largest compile
       job 2.0 GB. 1,057 s (985 s wall) with two jobs, largest compile job
       2.3 GB.
     - 1,405 s (1,108 s wall) with two jobs, largest compile job 4.5 GB
   * - ``ladder_a``, simulation alone
     - 4.8 s, 42 MB
     - 8.7 s, 129 MB
   * - ``seq_timeout``, ``track_loss``, ``angles_8``, simulation alone
     - not measured
     - 30.4, 29.1 and 9.1 s (53, 48 and 16 s wall)
   * - ``phase_timeout``, ``timing_loss``, ``center_loss``, simulation
       alone, three at once at a load average of about 14
     - not measured
     - 41, 46 and 28 s wall
   * - ``swap_invert``, ``span_8``, ``span_32``, the same
     - not measured
     - 20, 19 and 24 s wall

The four unit tests take 29 % more CPU time together, nearly all of it in
the C++ compile. The two top-level builds with two jobs ran one after the
other at a load average of 11 to 13. With coverage the build takes 33 %
more CPU time, and its largest compile job needs twice the memory.

Coverage does not run anything twice. ``make coverage`` itself takes about
a second after the tests.

Checks that rest on assumptions
-------------------------------

The interface chapter does not state these behaviours, and the tests
assume them until it does.

.. list-table::
   :header-rows: 1
   :widths: 60 40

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
   * - Back-to-back constraint passes start 2L + 13 clocks apart (39 at the
       small build), one clock more than the pass length of the adaptation
       chapter
     - Unit comparison, ``ea``
   * - A pass may start on the clock of a seed and then carries the new
       generation
     - Unit comparison, ``ea``
   * - The centring decision needs ``fs_lock`` low when the four W sets have
       been read, and the shift it asks for is made only if ``fs_lock`` is
       still low when the next pass starts
     - Unit comparison, ``ea``
   * - The DGD estimate of a pass takes ``fs_skew`` in the clock of
       ``moments_valid``, L + 6 clocks after its last W set is read, and
       ``ea_dgd`` changes exactly 249 clocks later
     - Unit comparison, ``ea``; ``ea_dgd``
   * - MON_DGD within 1/8 symbol of the channel DGD at spans 8, 16 and 32
     - ``span_8``, ``span_16``, ``span_32``
   * - The conditioner loops close 5, 10 and 9 words after the word they
       measure, as in the loop delay table
     - Unit comparison, ``ic`` (within its tolerance)
   * - ``kb_cd`` takes ``cfg_cd_psnm``. The probe must follow when the scan
       value ``seq_cd_psnm`` is wired to ``kb_cd``
     - Unit comparison, ``cd``
   * - With CTRL.ENABLE low, MON_CD shows CD_PSNM of the active set
     - ``reg_rules``, ``reset_dr5``, ``reg_monitors``
   * - MON_PILOT_CNT and MON_PILOT_ERR read as cleared within 16 reads of
       the write of CTRL.MON_CLEAR
     - ``mon_ber``

The accuracy of each monitor is taken from the monitor table of the
interface chapter. The saturation of the pilot counters cannot be reached
in a top-level run (about 2^30 clocks at K = 32) and is not simulated.
Whether a commit aborted by a core reset and sent again raises the COMMIT
cause is not stated, so ``reset_dr5`` ignores that bit after a core
reset during a commit.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in
``dv/formal/jobs.txt``, four at a time, on the blocks that simulation covers
least easily: the APB completer of the register file, the two crossing
blocks, the acquisition sequencer, the RAM wrapper mapped to macros, the
parallel NCO, the phase unwrap and the slip queue of the carrier phase
recovery. A proof that ends in anything but a pass
fails the target, and so does a timeout or an undecided result. The one
exception is a counterexample of a proof listed in
``dv/known_failures.txt``, which is reported and described in the known
issues.

Yosys reads only immediate assertions and clocked assertions of one
expression, so each property is written twice in one checker file in
``dv/checkers``: as a clocked assertion of one expression, selected by the
``FORMAL`` macro, and as concurrent SVA otherwise. A small harness in
``dv/formal`` instantiates the module and the checker for the proof and
states the assumptions on the inputs. The concurrent form is bound from
outside the RTL to every instance of the module in the unit tests listed
under Bound checkers, which pass with it.

Every checker sees only the ports of its module, except
``kb_cpr_slip_checker``, which reads the queue state of ``kb_cpr_slip_buf``
and is connected to it by hierarchical names in the proof harness. The two-clock proofs use
``multiclock on`` with both clocks as free inputs, so every order of edges is
covered, and each reset asserts at any time and is released on its own
clock. The other proofs have one clock, and their resets assert at any
clock.

.. list-table::
   :header-rows: 1
   :widths: 34 22 10 14 8 12

   * - Property
     - Module and parameters
     - Engine
     - Depth
     - Result
     - Run time
   * - ``pready`` low while ``presetn`` is asserted and in the first cycle after it, high otherwise. ``pslverr`` only with ``pready`` in an access. A read of a staging word or IRQ_ENABLE returns the last accepted write merged under ``pstrb``. A write that puts a field out of range is refused, and one in range accepted. An access with ``paddr[1:0]`` not 0 is refused. A commit is refused while one is pending or the crossing is busy. A refused CTRL write leaves the committed set and ENABLE. An accepted commit copies staging to committed
     - ``kb_ctl_regs``, S = 32, 23 configuration words
     - smtbmc yices
     - 8 clocks
     - Pass
     - 77 s
   * - Every delivered word is the word of an accepted start and is delivered once. A completion follows its delivery, once. The word arrives within 5 destination clocks of the start once the destination side is out of reset
     - ``kb_bundle_cdc``, W = 4, REQ_STAGES = 2, ACK_STAGES = 2
     - abc pdr
     - Unbounded
     - Pass
     - 25 s
   * - The same
     - ``kb_bundle_cdc``, W = 4, REQ_STAGES = 2, ACK_STAGES = 3 (the configuration crossing of ``kb_ctl``)
     - abc pdr
     - Unbounded
     - Pass
     - 25 s
   * - No bit is delivered more often than it was raised. Every event is delivered within 17 rounds
     - ``kb_pulse_cdc``, W = 2
     - abc bmc3
     - 60 steps of the global clock
     - Pass
     - 108 s
   * - The state is one of the eleven. IDLE is left with ENABLE and a configuration, WAIT_CFG with a configuration, and TRACK on a loss of ``fs_lock``, each on the next clock. ENABLE low gives IDLE on the next clock. A restart into CMA follows a clock with ``tr_lock`` high in CMA or a later state, and comes at most twice without a restart to the dispersion trials
     - ``kb_ctl_seq``, S = 32, timeouts fixed as below
     - abc pdr
     - Unbounded
     - Pass
     - 5 s
   * - Every step from timing to switch ends within TO x 64 + 1 clocks of its first clock, and none times out earlier
     - ``kb_ctl_seq``, S = 32, timeouts fixed as below
     - abc bmc3
     - 210 clocks
     - Pass
     - 230 s
   * - The dispersion step, both trials together, ends within TO_CD x 64 + 1 clocks (``ctl_seq_trials``)
     - ``kb_ctl_seq``, S = 32, TO_CD = 1
     - abc bmc3
     - 80 clocks
     - Pass, after the fix described below
     - 36 s
   * - A read returns what ``kb_ram_1r1w_model`` returns, for every address written before the read, with a read of the word being written and ``rdata`` held while ``re`` is low
     - ``kb_ram_1r1w``, AW = 8, DW = 17 (two rows of ``fakeregfile_128x64``)
     - smtbmc bitwuzla
     - 10 clocks
     - Pass
     - 34 s
   * - On every word the lane step is the same on all lanes and equals the frequency word of two clocks earlier. Lane 0 continues from the last lane of the previous word by one step, across frequency updates and gaps in ``word_valid``. The first word after a reset or a clear starts at 0
     - ``kb_fr_nco``, S = 8
     - smtbmc yices
     - 10 clocks
     - Pass
     - 132 s
   * - The same
     - ``kb_fr_nco``, S = 16
     - smtbmc yices
     - 6 clocks
     - Pass
     - 196 s
   * - The quadrant of every lane equals a sequential unwrap over the lanes, starting from the carry and the last angle of the previous word, and a priming word gives 0
     - ``kb_cpr_unwrap``, LANES = 16, B = 8
     - abc bmc3
     - 8 clocks
     - Pass
     - 48 s
   * - The same
     - ``kb_cpr_unwrap``, LANES = 16, B = 9
     - abc bmc3
     - 8 clocks
     - Pass
     - 55 s
   * - The same
     - ``kb_cpr_unwrap``, LANES = 16, B = 32
     - abc bmc3
     - 8 clocks
     - Pass
     - 47 s
   * - The slip queue of each polarization holds at most Q entries and never receives an event while full (carrier phase recovery chapter, Slip queue)
     - ``kb_cpr_anchor`` and ``kb_cpr_slip_buf``, LANES = 16, reach 64, 128 and 256 symbols
     - abc bmc3
     - 26, 29 and 37 clocks
     - Pass
     - 30, 51 and 42 s

The run times are from one ``make formal``, which took 269 s in all with
four proofs at a time and the longest first, on a machine shared with other
builds (load average about 30 on 8 cores), so they are upper bounds. The
proofs are meant to take about five minutes on four cores in CI. The slip
queue tasks were run on their own with ``sby``, six at a time, and are not
in that figure.

Harness assumptions
^^^^^^^^^^^^^^^^^^^

- APB completer. The requester follows APB4: an access phase follows each
  setup phase, and the transfer holds its signals until ``pready``. The
  configuration crossing is replaced by its source-side contract: busy from
  a start until its completion or a drop of the link. Snapshots, causes and
  CFG_VALID are free. The enable reset asserts only with ``presetn``. The
  proof follows one staging word, chosen freely at time zero, and
  IRQ_ENABLE. The bound checker follows all of them. A commit refused by a
  loop rule is simply not accepted, because the rules span words that the
  proof does not follow.
- Bundle crossing. The acknowledgment comes at or after each delivery, once,
  and is dropped when the link drops, as the configuration promotion does. A
  start counts once the source side has left the crossing reset (second
  source edge after both resets are released), because the link is seen two
  clocks late and can read high in the clocks just after a reset. Delivery
  is counted in destination edges once that side has left reset.
- Pulse crossing. Events count from the fifth source edge after both resets
  are released, when the link of the inner crossing is up. A round is a
  source edge after at least one destination edge, so every synchronizer
  stage moves at least once per round. An event that just misses a word
  waits 5 rounds for that word, 4 for its acknowledgment, 1 for the next
  start and 5 for the next word, and the pulse is sampled a round later, so
  the bound is 17 rounds.
- Sequencer. The settle times are one unit (64 clocks), the scan is off,
  TO_CD is three units (one in ``trials``), TO_CMA two and every other
  timeout one, so that a step that reads another step's field is caught.
  Unit inputs are free, and the single-clock events may pulse on any clock.
  A step starts on a change of state, or with ``seq_ev_restart``, and the two
  dispersion trials are one step. The ``trials`` proof found that a first
  trial ending in the clock where the step expires moved the sequencer to
  the second trial, so the step timed out one clock late. The end of the
  first trial now gives way to the timeout, and the proof passes.
- RAM wrapper. 256 words of 17 bits, which the wrapper maps to two rows of
  ``fakeregfile_128x64``. The proof follows one address chosen freely at
  time zero and compares the read data with ``kb_ram_1r1w_model`` whenever
  that address has been written before the read. The bound checker follows
  every address.
- NCO. Frequency words are limited to 8 signed bits, because at full width
  none of the four engines finished the first checked word within minutes. The lane phases still wrap. A word
  is checked from the third clock after time zero, because the lane
  offsets follow the frequency by two clocks in and out of reset.
- Unwrap. One angle count per task (8, 9 and 32), and only the slots that
  count uses. The front end holds real words from its first valid one until
  reset. The enable is sampled with the words (see the known issues).
- Slip queue. The assumptions and the shortened reach are given in the
  carrier phase recovery chapter (Slip queue). The reset is asserted only in
  the first clock, because a later reset returns the design to its reset
  state with an arbitrary buffer, which the first one already covers. A
  counterexample of this harness ends in an error of the witness conversion
  (``yosys-witness``) instead of a failure, which fails ``make formal`` all
  the same.

Bound checkers
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Unit tests that run it
   * - ``kb_ctl_apb_chk``
     - ``kb_ctl_regs``
     - ``ctl``
   * - ``kb_ctl_seq_step_chk``
     - ``kb_ctl_seq``
     - ``ctl``
   * - ``kb_bundle_cdc_chk``
     - ``kb_bundle_cdc``, also inside ``kb_pulse_cdc`` and ``kb_ctl``
     - ``cdc``, ``ctl``
   * - ``kb_pulse_cdc_chk``
     - ``kb_pulse_cdc``
     - ``cdc``, ``ctl``
   * - ``kb_ctl_cfg_path_chk``
     - ``kb_ctl``
     - ``ctl``
   * - ``kb_ram_map_chk``
     - ``kb_ram_1r1w``
     - ``ram``, ``cpr_bps``, ``cpr_slip``
   * - ``kb_fr_nco_chk``
     - ``kb_fr_nco``
     - ``fr_nco``
   * - ``kb_cpr_unwrap_chk``
     - ``kb_cpr_unwrap``
     - ``cpr_bps``, ``cpr_slip``
   * - ``kb_cpr_slip_checker``
     - ``kb_cpr_slip_buf``
     - ``cpr_bps``, ``cpr_slip``

All six tests pass with the checkers bound (``make unit T=<name>``). In
``ctl`` the crossing checkers run on all four crossings of ``kb_ctl`` with
the clock pairs of that test. ``kb_ctl_cfg_path_chk`` follows TONE and
FFT_SCALE1 from the APB port to the ``cfg_*`` ports of ``kb_ctl``: the
active fields hold the reset set while the core is in reset, change only
with ``ctl_epoch``, and at a promotion equal, all together, the committed
set, the set of the last accepted commit or the set before it. The first
covers a re-send that starts on the edge of a commit, and the second a
register-side reset that meets a promotion.

The same checker has a proof harness (``dv/formal/ctl_cfg.sby``, both
clocks free, ``abc bmc3``). It passes to 28 steps of the global clock in
22 s, which is about the shortest commit that reaches the core, but each
further step took minutes, and at that depth it caught none of 12 planted
faults in ``kb_ctl_cfg``, ``kb_ctl_regs`` and ``kb_bundle_cdc``. It is
therefore not part of ``make formal`` and is run by hand with ``sby -f
ctl_cfg.sby path`` in ``dv/formal``. The use of the crossings in
``kb_ctl`` rests on the ``ctl`` test.

The top-level builds of ``make -C dv/tb`` bind ``kb_cpr_slip_checker`` and
``kb_cpr_lock_checker`` as well, so every top-level test runs the slip
queue, the slip-buffer position and the lock-block assertions of the phase
search.

The ``ram`` test uses a 2,560-bit array, which stays in flops, so the macro
mapping is exercised by the slip buffer of ``cpr_bps`` (one row of 28
macros) and by the proof (two rows).

Planted faults
^^^^^^^^^^^^^^

Each proof was run against copies of its module with one line changed by the
operator list of ``dv/mutants/operate.py``. The lines were drawn at random,
at first from the whole file and then from the lines that Yosys places in
the input cone of the checked outputs. The copies are not kept.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Lines changed
     - Caught
   * - ``ctl_apb_bmc``
     - ``kb_ctl_regs``
     - 140, 148
     - Both
   * - ``cdc_bundle_ack2``
     - ``kb_bundle_cdc``
     - 62, 70, 122, 138, 140
     - 70, 138 and 140
   * - ``cdc_pulse``
     - ``kb_pulse_cdc``
     - 30
     - 30
   * - ``ctl_seq_exits``
     - ``kb_ctl_seq``
     - 19 lines
     - 129 only
   * - ``ctl_seq_bound``
     - ``kb_ctl_seq``
     - 183, 275
     - 275
   * - ``ram_map_rows2``
     - ``kb_ram_1r1w``
     - 83
     - 83
   * - ``fr_nco_s8``
     - ``kb_fr_nco``
     - 32, 34
     - Both
   * - ``cpr_unwrap_b9``
     - ``kb_cpr_unwrap``
     - 49, 81, 116, and 208, 216, 217, 244, 250 outside the quadrant cone
     - 49, 81 and 116

Two faults planted in copies of ``kb_ctl_seq`` for the return to CMA, a
FALLBACK_MAX of 3 and the return condition without ``tr_lock``, fail the
``ctl`` test on ``a_fallback_limit`` and ``a_fallback_lock`` of
``kb_ctl_seq_step_chk``. ``ctl_seq_exits`` ran for 600 s on the first of
them without a result and was stopped, so neither is shown to be caught by a
proof.

The faults that survived were not shown to be equivalent. The five in
``kb_cpr_unwrap`` lie outside the input cone of the quadrant outputs, which
is all that the proof checks. Three further draws (``kb_bundle_cdc`` lines 101 and 136,
``kb_pulse_cdc`` line 28) did not elaborate and are not counted.

Continuous integration
----------------------

``make ci`` runs the static checks, the unit tests, the top-level tests,
the proofs, the coverage report and the mutants on one machine, and fails
if any of them fails. ``lint`` and then ``elab`` run in the background while
the unit tests build and run with six jobs. When the unit tests end, the
proofs of ``make formal`` start in the background, four at a time, beside
the top-level tests. After the build these run four at a time
(``TEST_JOBS=4``, which is 1 outside CI). ``make coverage`` then reads the
data of both test sets, and the mutants run last, six at a time.

Lint
^^^^

``make lint`` runs Verilator ``-Wall`` and slang on ``kb_rx`` at both
builds, all four at once. Every waiver in ``syn/lint_waivers.vlt`` carries
its reason.

Structural checks
^^^^^^^^^^^^^^^^^

``make elab`` checks the small build and ``make elab-large`` the large build
with Yosys and its slang frontend. ``kb_rx`` passes only ``SYMS_PER_CLK`` to
its units, so each unit is elaborated alone as the top with the build's
``SYMS_PER_CLK``, which gives it the parameters of its instance in
``kb_rx``. Up to three units are elaborated at once, largest first
(``ELAB_JOBS``). Three kinds of run are made for each build.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Run
     - Design
     - Fails on
   * - Unit
     - One unit, flattened with every module below it
     - A module or port that does not resolve (``hierarchy -check``), a net
       that is read but not driven, a net with more than one driver, a
       combinational loop (``check -assert``), and any ``$dlatch``,
       ``$adlatch`` or ``$dlatchsr`` cell
   * - Top connections
     - ``kb_rx`` with every unit as a black box that keeps its port
       directions
     - A unit input left open at its instance, a unit input or top-level
       output bit that is not driven, and a net with more than one driver
       among the unit outputs and top-level inputs
   * - Top loops
     - ``kb_rx`` with every unit replaced by its combinational skeleton,
       flattened
     - A combinational loop through two or more units, and any latch

The skeleton of a unit is made once its own checks pass. Its registers,
synchronous memory read ports and memory writes are removed, every net they
drove becomes a free input (``$anyseq``), and logic that does not reach an
output is removed. What is left is the combinational logic from the unit's
inputs to its outputs, bit for bit, so the loop run sees every path across
units that the whole flattened design has.

Together the runs find what one check of the whole flattened build finds.
The connection run is stricter in one case: it also fails on an undriven bit
at a unit input that the unit does not read. A failing run leaves its log in
``build/elab/s<syms>/``.

On the small build every run passes.

The wide vectors of the blind phase search (``kb_cpr_score``), the tap store
(``kb_ea_coef``) and the tap moments (``kb_ea_center``) are built with
``generate`` loops. A ``for`` loop in ``always @(*)`` that writes one slice of
a wide vector in each iteration costs the slang frontend work that grows with
the square of the slice count. Each constraint pass reads one set of the
1,024-word tap store through a four-way select for each word, because a read
at a computed index into the whole store made ``check`` take 519 s of the
689 s of ``kb_ea``. The rewritten ``kb_cpr_score`` is proved equivalent to the
loop version by the miter of ``dv/mutants/prove.sh`` (297 s), and
``kb_ea_center`` by matched registers (745 s). ``kb_ea_coef`` was not
proved. Its select has 3,072 fewer cells than the indexed read, which carried
a range check that could never fail. Every unit test that uses the three
modules passes unchanged.

The times below are for each unit alone as the top, with the checks of
``make elab``, while other builds loaded the 8-core machine. The figures
before the change come from the same working copy, except ``kb_ea``, which
was stopped at 8.4 GB of memory and whose figure is that of the last run
with one unit at a time.

.. list-table:: Unit runs of ``make elab``, small build
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Peak memory after
   * - ``kb_ea``
     - 3,248 s (956 s CPU)
     - 101 s (108 s CPU)
     - 2.5 GB
   * - ``kb_cpr``
     - 435 s (309 s CPU)
     - 171 s (157 s CPU)
     - 3.2 GB

The large build has four times as many lanes and slices. ``make
elab-large`` was run with ``ELAB_JOBS=1`` under an address-space limit of
10 GB, with the raised unroll limit. It took 28 minutes and fails, because
three units do not elaborate within the limit. Peak memory is the largest
resident set of the Yosys process.

.. list-table:: Unit runs of ``make elab-large``
   :header-rows: 1

   * - Unit
     - Result
     - Wall time
     - Peak memory
   * - ``kb_cd``
     - Pass
     - 235 s
     - 5.9 GB
   * - ``kb_ctl``
     - Pass
     - 1 s
     - 0.1 GB
   * - ``kb_eq``
     - Pass
     - 129 s
     - 4.0 GB
   * - ``kb_fr``
     - Pass
     - 21 s
     - 0.7 GB
   * - ``kb_fs``
     - Pass
     - 93 s
     - 2.0 GB
   * - ``kb_ic``
     - Pass
     - 60 s
     - 4.3 GB
   * - ``kb_tr``
     - Pass
     - 83 s
     - 5.3 GB
   * - ``kb_cpr``
     - Aborts in ``proc_dlatch``, after the frontend has passed the loops
       over the 4,096 cells of ``kb_cpr_window``
     - 191 s
     - 8.2 GB
   * - ``kb_ea``
     - Aborts in ``proc_dlatch``, after the frontend has passed the register
       loop of ``kb_ea_coef``
     - 523 s
     - 7.1 GB
   * - ``kb_dm``
     - ``std::bad_alloc`` in the slang frontend
     - 345 s
     - 7.5 GB

The units were run again one at a time after the rewrites of
``kb_dm_llr``, ``kb_ea_coef``, ``kb_ea_cons``, ``kb_cpr_score`` and
``kb_cpr_window``, with the Yosys line of ``syn/elab.sh`` under an
address-space limit of 11 GB. ``kb_dm`` now passes in 47 s at 1.68 GB,
because the frontend's memory for ``kb_dm_llr`` grows with the lane count
instead of about threefold per doubling. ``kb_ea`` still aborts in
``proc_dlatch``, in 160 s at 8.3 GB. It passes in 150 s at 6.0 GB with
``kb_fft`` as a black box. ``kb_cpr_window`` alone passes in 185 s at
1.8 GB, and ``kb_cpr`` with the window as a black box passes in 357 s at
8.45 GB (before the ``kb_cpr_score`` rewrite), but ``kb_cpr`` whole was not
run again. ``proc_dlatch`` grows with the whole flattened unit rather than
with one block. Checking ``kb_fft`` and ``kb_cpr_window`` alone and their
parents with them as black boxes is the change proposed for the script,
and has not been made.

The aborts of ``kb_cpr`` and ``kb_ea`` end with exit status 134 and no
message, because the script discards the standard error of each run. Both
come at a resident set within 2 GB of the limit, so a failed allocation is
the likely cause. The three units therefore need more than 10 GB, and how
much more is not known. The script makes the connection and loop runs of
the top only when every unit passes. The connection run was made by hand
with the script's commands and passes (22 s, 3.0 GB). The loop run needs
the skeletons of all ten units and was not made.

Unit tests
^^^^^^^^^^

The tests of one unit share their testbench through an include file in
``dv/unit/common`` (the unit instance, clock, reset and file I/O), so each
test holds only its own stimulus and checks. ``make unit-tests`` builds and
runs every test in ``dv/unit`` with ``JOBS``
make jobs, which the C++ compiles share. The builds are started longest
first, by the build time of the last run where it is known and by source
size otherwise. A test listed in ``dv/unit/shared_models.txt`` runs on the
compiled model of another test, with its own stimulus and the plusargs given
there (``ea_phase`` on ``ea_cma``, and ``cpr_slip`` on ``cpr_bps`` with
``+cases=5``), and starts once that test has run. A model is built once for
each run of the suite.

Three modules that the large build holds at 128 lanes are also tested on
their own, because the unit tests of their units run at the small build.
Each test instantiates the module with the parameters of both builds,
compares every output against a model in the testbench written from the
unit chapter, and reports one verdict for both. The packer and window tests
plan their stimulus in functions and replay it from one timed loop.
Verilator copies a timed task into the C++ at every call, and with timed
tasks the packer test took six minutes to build.

.. list-table::
   :header-rows: 1

   * - Test
     - Module
     - Build and run with coverage, load average near 8
   * - ``fs_rot``
     - ``kb_fs_rot``, every delay from 0 to 2S (frame synchronizer chapter)
     - 9 s
   * - ``dm_pack_large``
     - ``kb_dm_pack``, every fill level of every format (demapper chapter)
     - 13 s
   * - ``cpr_window``
     - ``kb_cpr_window``, every window length from 4 to 32 (carrier phase
       recovery chapter)
     - 20 s

Mutants
^^^^^^^

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the tests of that row in turn, six rows at a time in
``make ci``. A row is killed when one of its tests fails. A build error or a
wall-clock timeout does not count as a kill. A survivor needs a disposition
in ``dv/mutants/dispositions.txt``, and at most two may be waived. Every row
is a deliberate fault for testing the tests. It is applied to the copy
only, and no switch in the RTL selects it. ``MUTANT_ROWS="M31 M32"`` runs
the named rows alone, and ``results.txt`` in the output folder gives the
verdict and the time of each row.

The table holds 53 rows from two draws by ``dv/mutants/draw.sh``. The script
takes the assignment and condition lines of ``rtl/units`` and ``rtl/common``,
splits them into control lines (names with valid, state, count, lock,
enable and the like) and data lines, and draws half of its count from each
with ``shuf``, seeded by a word. Each line gets the first operator of the
fixed list in ``dv/mutants/operate.py`` that applies to it. The first draw
(M01 to M30) was made across every unit at once. Its seed word was not
recorded, so it cannot be repeated. It left ``cd``, ``eq``, ``fft`` and
``tr`` without a row and ``ic``, ``dm`` and ``ea`` with one or two. The
second draw (M31 to M53) was made on the tree of commit 4ae1ec7, one unit
folder at a time through the optional folder argument of ``draw.sh``, with
a new seed word for each unit. The commands are kept as comment lines of
the table, and running them again on that commit gives the same rows:

.. code-block:: sh

   bash dv/mutants/draw.sh 4 second-cd rtl/units/cd
   bash dv/mutants/draw.sh 4 second-eq rtl/units/eq
   bash dv/mutants/draw.sh 4 second-fft rtl/units/fft
   bash dv/mutants/draw.sh 4 second-tr rtl/units/tr
   bash dv/mutants/draw.sh 3 second-ic rtl/units/ic
   bash dv/mutants/draw.sh 2 second-dm rtl/units/dm
   bash dv/mutants/draw.sh 2 second-ea rtl/units/ea

.. list-table:: Rows per unit
   :header-rows: 1

   * - Unit
     - Rows
     - Control
     - Data
   * - ``cd``
     - M31 to M34
     - 2
     - 2
   * - ``cpr``
     - M02, M04, M16, M21, M22
     - 2
     - 3
   * - ``ctl``
     - M06 to M10, M26
     - 5
     - 1
   * - ``dm``
     - M01, M03, M50, M51
     - 3
     - 1
   * - ``ea``
     - M18, M27, M52, M53
     - 1
     - 3
   * - ``eq``
     - M35 to M38
     - 2
     - 2
   * - ``fft``
     - M39 to M42
     - 2
     - 2
   * - ``fr``
     - M05, M19, M23, M29
     - 1
     - 3
   * - ``fs``
     - M13, M14, M15, M17, M25, M30
     - 3
     - 3
   * - ``ic``
     - M11, M47, M48, M49
     - 2
     - 2
   * - ``tr``
     - M43 to M46
     - 2
     - 2
   * - Common blocks
     - M12, M20, M24, M28
     - 1
     - 3
   * - All
     - 53
     - 26
     - 27

Each new row names the fastest unit test of its module. M52 and M53 name
``ea_cons`` and ``ea_pow`` rather than the whole adaptation tests, and M18
now tries ``ea_pow`` before ``ea_ctl`` and ``ea_cma``. The results below
come from one run of the whole table, ``make mutants MUTANT_JOBS=3``, on the
8-core host with a load average near 32 from other work. It took 2,480 s.
The times of the rows add up to 7,299 s (4,413 s for M01 to M30 and 2,886 s
for M31 to M53), nearly all of it the Verilator compile, so six jobs on the
same host would take about 1,220 s, well over the 8 minutes aimed at. The
table was not run at six jobs.

.. csv-table:: Kill of each row
   :header: "Row", "Kind", "Line", "Tests", "Result"
   :widths: 7, 10, 33, 22, 28

   "M01", "control", "``kb_dm_pack.v`` 288", "``dm_pack``", "Killed by ``dm_pack``, 68 s"
   "M02", "control", "``kb_cpr_anchor.v`` 452", "``cpr_slip``, ``cpr_bps``", "Killed by ``cpr_slip``, 490 s"
   "M03", "control", "``kb_dm.v`` 42", "``dm_pack``", "Survives, waived, 69 s"
   "M04", "control", "``kb_cpr_anchor.v`` 463", "``cpr_slip``, ``cpr_bps``", "Killed by ``cpr_slip``, 472 s"
   "M05", "control", "``kb_fr.v`` 263", "``fr_acq``", "Killed by ``fr_acq``, 80 s"
   "M06", "control", "``kb_ctl_seq.v`` 231", "``ctl``, ``regmap``", "Killed by ``ctl``, 135 s"
   "M07", "control", "``kb_ctl_seq.v`` 301", "``ctl``, ``regmap``", "Killed by ``ctl``, 150 s"
   "M08", "control", "``kb_ctl_seq.v`` 131", "``ctl``, ``regmap``", "Killed by ``ctl``, 92 s"
   "M09", "control", "``kb_ctl_regs.v`` 417", "``ctl``, ``regmap``", "Killed by ``ctl``, 104 s"
   "M10", "control", "``kb_ctl_regs.v`` 294", "``ctl``, ``regmap``", "Killed by ``ctl``, 212 s"
   "M11", "control", "``kb_ic.v`` 69", "``ic_cond``, ``ic_ctrl``", "Killed by ``ic_cond``, 72 s"
   "M12", "control", "``kb_bundle_cdc.v`` 97", "``cdc``, ``ctl``", "Killed by ``cdc``, 22 s"
   "M13", "control", "``kb_fs.v`` 214", "``fs_sync``", "Killed by ``fs_sync``, 65 s"
   "M14", "control", "``kb_fs.v`` 65", "``fs_sync``", "Killed by ``fs_sync``, 62 s"
   "M15", "control", "``kb_fs_corr.v`` 107", "``fs_sync``", "Killed by ``fs_sync``, 39 s"
   "M16", "data", "``kb_cpr_score.v`` 168", "``cpr_bps``", "Survives, equivalent, 394 s"
   "M17", "data", "``kb_fs_frame.v`` 99", "``fs_sync``", "Killed by ``fs_sync``, 36 s"
   "M18", "data", "``kb_ea_pow_tree.v`` 29", "``ea_pow``, ``ea_ctl``, ``ea_cma``", "Killed by ``ea_pow``, 64 s"
   "M19", "data", "``kb_fr_est.v`` 235", "``fr_acq``", "Survives, waived, 63 s"
   "M20", "data", "``kb_add_tree.v`` 49", "``dm_pack``", "Killed by ``dm_pack``, 44 s"
   "M21", "data", "``kb_cpr_unwrap.v`` 250", "``cpr_bps``", "Killed by ``cpr_bps``, 419 s"
   "M22", "data", "``kb_cpr_dd.v`` 39", "``cpr_bps``", "Killed by ``cpr_bps``, 425 s"
   "M23", "data", "``kb_fr.v`` 379", "``fr_acq``", "Survives, equivalent, 65 s"
   "M24", "data", "``kb_bundle_cdc.v`` 101", "``cdc``, ``ctl``", "Killed by ``cdc``, 26 s"
   "M25", "data", "``kb_fs.v`` 445", "``fs_sync``", "Killed by ``fs_sync``, 59 s"
   "M26", "data", "``kb_ctl_regs.v`` 381", "``ctl``, ``regmap``", "Killed by ``ctl``, 95 s"
   "M27", "data", "``kb_ea_etx.v`` 84", "``ea_ctl``, ``ea_cma``", "Killed by ``ea_ctl``, 466 s"
   "M28", "data", "``kb_pulse_cdc.v`` 30", "``cdc``, ``ctl``", "Killed by ``cdc``, 19 s"
   "M29", "data", "``kb_fr_recip.v`` 43", "``fr_acq``", "Killed by ``fr_acq``, 56 s"
   "M30", "data", "``kb_fs_corr.v`` 97", "``fs_sync``", "Killed by ``fs_sync``, 50 s"
   "M31", "control", "``kb_cd_coef.v`` 92", "``cd_coef``", "Killed by ``cd_coef``, 24 s"
   "M32", "control", "``kb_cd_mult.v`` 46", "``cdeq_path``", "Killed by ``cdeq_path``, 269 s"
   "M33", "data", "``kb_cd_coef.v`` 153", "``cd_coef``", "Killed by ``cd_coef``, 25 s"
   "M34", "data", "``kb_cd_coef.v`` 178", "``cd_coef``", "Killed by ``cd_coef``, 31 s"
   "M35", "control", "``kb_eq_fold.v`` 48", "``cdeq_path``", "Killed by ``cdeq_path``, 238 s"
   "M36", "control", "``kb_eq_bfly.v`` 47", "``cdeq_path``", "Killed by ``cdeq_path``, 228 s"
   "M37", "data", "``kb_eq_fold.v`` 49", "``cdeq_path``", "Killed by ``cdeq_path``, 254 s"
   "M38", "data", "``kb_eq_fold.v`` 80", "``cdeq_path``", "Killed by ``cdeq_path``, 280 s"
   "M39", "control", "``kb_fft.v`` 45", "``fft``", "Killed by ``fft``, 148 s"
   "M40", "control", "``kb_fft.v`` 143", "``fft``", "Killed by ``fft``, 143 s"
   "M41", "data", "``kb_fft_butterfly.v`` 57", "``fft``", "Killed by ``fft``, 145 s"
   "M42", "data", "``kb_fft_butterfly.v`` 62", "``fft``", "Killed by ``fft``, 134 s"
   "M43", "control", "``kb_tr_loop.v`` 246", "``tr_loop``", "Killed by ``tr_loop``, 120 s"
   "M44", "control", "``kb_tr_loop.v`` 244", "``tr_loop``", "Killed by ``tr_loop``, 106 s"
   "M45", "data", "``kb_tr_loop.v`` 142", "``tr_loop``", "Killed by ``tr_loop``, 117 s"
   "M46", "data", "``kb_ic_fir4.v`` 46", "``tr_farrow``", "Killed by ``tr_farrow``, 81 s"
   "M47", "control", "``kb_ic.v`` 71", "``ic_cond``, ``ic_ctrl``", "Killed by ``ic_cond``, 94 s"
   "M48", "data", "``kb_ic_pol.v`` 271", "``ic_cond``, ``ic_ctrl``", "Killed by ``ic_cond``, 92 s"
   "M49", "data", "``kb_ic_dc.v`` 73", "``ic_cond``, ``ic_ctrl``", "Killed by ``ic_cond``, 88 s"
   "M50", "control", "``kb_dm_pack.v`` 289", "``dm_pack``", "Killed by ``dm_pack``, 57 s"
   "M51", "data", "``kb_dm_llr.v`` 85", "``dm_pack``", "Killed by ``dm_pack``, 57 s"
   "M52", "control", "``kb_ea_cons.v`` 190", "``ea_cons``", "Killed by ``ea_cons``, 84 s"
   "M53", "data", "``kb_ea_pow.v`` 168", "``ea_pow``", "Survives, equivalent, 71 s"

Four rows of the second draw needed a new check. M37, M45 and M52 survived
their first run. M39 only adds the outputs outside ``KEEP_FIRST`` and
``KEEP_COUNT`` to ``sat``, and every engine of the ``fft`` test then kept
all outputs, so the test was extended before the row was first run. Each
check is written from its unit chapter, and the unmutated design passes it.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Row
     - Fault
     - Check added
   * - M37
     - The fold's saturation flag resets high, which gives one ``eq_sat``
       pulse after each reset with no block in flight
     - ``cdeq_path`` counts ``cd_sat`` and ``eq_sat`` on every clock out of
       reset, not only while a run is collected, because every run is at
       the nominal level
   * - M39
     - Every output of the last stage counts in ``sat``
     - ``fft`` has a fifth engine (64 points, forward, ``KEEP_FIRST`` = 16,
       ``KEEP_COUNT`` = 32) with seven tones that overflow only the last
       stage, in their own bin, and must set ``sat`` exactly when that bin
       is kept
   * - M45
     - The delay limit flag is set while the loop is disabled
     - ``tr_loop`` and ``tr_noise`` require ``tr_farrow_sat`` low while
       ``seq_tr_en`` is low
   * - M52
     - The constraint pass reads W and V on every clock of the pass, and
       from reset until the first pass
     - ``ea_cons`` requires each of the two single passes to add a
       difference to each of the eight sets once and to hand four W tap
       sets to ``kb_ea_center``, and nothing before the first pass

Five rows survive with a disposition.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Row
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
     - A wider evaluation cut back to the same 20 bits, proved below.
   * - M23
     - equivalent
     - A zero constant of 19 bits, zero-extended to the same 29-bit reset
       value of ``fr_avg_re``, proved below.
   * - M53
     - equivalent
     - A zero constant of ``WINDOW_W - 1`` bits, zero-extended to the same
       reset value of the ``WINDOW_W + 1`` bits of ``ea_pow_excess``, proved
       below.

``dv/mutants/prove.sh <id> [out] [-G<name>=<value> ...]`` proves a survivor
equivalent, and ``dv/mutants/prove.sh all`` reruns the proof of every row
that ``dispositions.txt`` lists as equivalent, at the module's default
parameters. It elaborates the mutated module and the original with the
given parameters and every other module as a black box, and tries two
proofs in turn.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Method
   * - Miter
     - Both designs go into one miter, and ``opt -full`` merges every cell
       and register that they share. SAT then proves the outputs equal for
       one step from any register state. A register that is not merged
       starts from a free value, so the proof can miss an equivalence but
       never passes a real fault. It misses wherever a changed register
       feeds back on itself.
   * - Matched registers
     - Registers and named nets are matched by name (``equiv_make``), each
       match is proved with ``equiv_simple`` and the rest by induction with
       ``equiv_induct``. It takes about a fifth of a second for each
       matched bit, which is too slow for the wide pipelines.

eqy was used before. It cuts ``kb_fr`` into 18,396 partitions and proves each
in a process of its own, at about five partitions a second here. A one-line
fault in ``kb_cpr_score`` that slices every format against the QPSK level
fails the miter in 13 s at ``LANES`` = 1.

.. list-table::
   :header-rows: 1
   :widths: 10 26 40 24

   * - Mutant
     - Module
     - Parameters and result
     - Time
   * - M16
     - ``kb_cpr_score``
     - Equivalent at ``LANES`` = 32 by the miter, in which every cell and
       register merges
     - 256 s
   * - M23
     - ``kb_fr``
     - Equivalent at ``SYMS_PER_CLK`` = 32 by matched registers
     - 37 s
   * - M53
     - ``kb_ea_pow``
     - Equivalent at ``SYMS_PER_CLK`` = 32 by matched registers
     - 12 s

The times are those of one ``dv/mutants/prove.sh all`` run (323 s and
1.4 GB in all) beside other work. When first proved, M16 took 244 s, M23
264 s and M53 52 s.

Run times
^^^^^^^^^

The whole ``make ci``, run through ``.ci/run`` on a clean clone of the
present tree with an empty HOME on the 8-core host, took 2,597 s
(43 minutes). The stage end times were not recorded in this run.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage
     - Result
   * - ``make lint`` and ``make elab``, beside the unit tests
     - Pass. Lint took 180 s (small build) and 906 s (large build), and the
       longest unit of ``make elab`` was ``kb_cpr`` at 152 s
   * - Unit tests, six jobs
     - All pass but ``ctl_scan``, a known failure
   * - ``make formal``, beside the top-level tests
     - Pass in 206 s
   * - Top-level build and default tests, four at a time, with coverage
     - All pass but ``dd_loop``, a known failure. With the unit tests and
       the model checks, 101 pass
   * - ``make coverage``
     - Pass, every unit at or above 90 %, 88 of 96 bins hit
   * - ``make mutants``, six jobs
     - 53 rows, 48 killed, 5 survivors each proved equivalent or waived

The run of the previous round took 1,980 s.

The run before this round's changes took 1,957 s, with the stages ending
at 830, 983, 1,173, 1,494, 1,496 and 1,957 s.

The run before the lane-multiplexer rewrites and the three 128-lane unit
tests took 1,790 s, with the stages ending at 772, 951, 1,172, 1,374,
1,376 and 1,790 s.

The run before that one, on a host shared with the fixed-point and tracking
sweeps, took 2,263 s and failed at its start on a mutant row whose line had
moved and in coverage on one branch of the sign trial that its tests no
longer reached. The row was moved and the ``ctl`` test was given the trial
in which neither sign finds the tone.

Lint, elab and test therefore took 25 minutes against the ten minutes
aimed at, and the whole sequence 33 minutes against half an hour. The
stages below were measured one at a time in one working copy at a load
average of 7 to 16 on 8 cores, before that run, so they are upper bounds.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Stage
     - Time
     - Result
   * - ``make formal``, four proofs at a time
     - 374 s, largest process 334 MB
     - 13 of 13 proofs pass
   * - ``kb_rx`` build with coverage, two C++ jobs
     - 1,108 s (985 s without coverage)
     - Builds
   * - Default top-level tests with coverage, one at a time
       (``make -C dv/tb rerun``)
     - 1,113 s (830 s without coverage)
     - 27 of 31 pass. ``acq_qpsk``, ``track_observe``, ``rate_max`` and
       ``dd_loop`` fail as listed in the known issues.
   * - The same, two at a time (``TEST_JOBS=2``)
     - 381 s, at a lower load
     - The same verdicts, line, branch and bin counts
   * - ``make coverage``
     - 2 s
     - See the coverage section
   * - ``make unit T=ctl``, ``fft`` and ``fft_halving`` with coverage
     - 87, 110 and 5 s
     - Pass
   * - ``make unit T=cdc``, ``fr_nco``, ``ram``, ``ea_cons`` and
       ``cdeq_path`` with coverage
     - 14, 14, 9, 43 and 72 s
     - Pass

In ``make ci`` the proofs start with the top-level stage, which took
2,221 s here with its build and one run at a time, so they no longer add
their time to the end.

The figures below were measured in one working copy on the same machine
while other builds ran, so they are upper bounds for an idle machine. The
unit tests ran with at most two Verilator runs at once, which left the C++
compiles their four jobs.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Target
     - Before the generate loops
     - After
   * - ``make lint``
     - 388 s for the large build in the last CI run. 383 s and 3.8 GB for
       the large build alone here.
     - 760 s, both builds at once. The large build takes 759 s and 5.7 GB
       for Verilator, and the small build 210 s.
   * - ``make elab``
     - 797 s in the last CI run, three units at once
     - 433 s with one unit at a time (``ELAB_JOBS=1``). ``kb_cpr`` is the
       longest unit at 160 s.
   * - ``make unit-tests JOBS=4``
     - 2,712 s, all 35 tests pass
     - 1,325 s, all 38 tests pass

The generate loops nearly doubled the Verilator time of the large build
(694 s of CPU time against 374 s), so lint now takes longer than
``make elab``. Which of the three modules costs the most was not measured.

Refactor equivalence
--------------------

Seven modules were rewritten without a change of function: the folds of
``kb_dm_snr`` (pilot counts and error sum on ``kb_add_tree``),
``kb_cpr_derotate`` and ``kb_cpr_slip_buf`` (quarter-turn rotation in
``kb_cpr_turn``) and ``kb_cpr_anchor`` (one field each for the place of a
known symbol and the slip settings), the generate rewrite of
``kb_ea_coef``, and the lane multiplexers that replace the wide shifts of
``kb_fs_rot`` and ``kb_cpr_window``. ``make equiv`` proves each against its version before the
rewrite. ``dv/equiv/folds.txt`` names the commit of each rewrite, and
``dv/equiv/run.sh <module> <lanes>`` takes the module from the parent of
that commit with ``git show``, places it in a copy of the current RTL and
runs eqy with ``dv/equiv/<module>.eqy`` under a 6 GB memory limit and a
15 minute timeout. ``EQUIV_LANES`` sets the lane counts (32 by default) and
``EQUIV_MODULES`` the modules. The target is outside CI because the set
takes longer than CI allows.

Both versions are read with the frontend of ``make elab`` and flattened.
The unchanged modules ``kb_cmul``, ``kb_cordic``, ``kb_cpr_dd``,
``kb_ram_1r1w`` and ``kb_round_sat`` stay black boxes, and their inputs are
compared. The frontend cannot make a black box of ``kb_cordic``, whose
constants are real, so both versions of ``kb_cpr_anchor`` read a port-only
copy of it from ``dv/equiv``. eqy matches registers and nets by name, cuts the
design into partitions between matched points and proves each partition for
any state of its matched points. A partition goes to k-induction of depth 5
with bitwuzla and then to PDR, so a passing module is equivalent for every
input sequence, without a depth bound. The ``sat`` strategy of eqy is not
used. Under Yosys 0.69 it asks for an undefined initial state and for
defined formal values at once, which cannot both hold when the former
version has a register in the partition, so such a partition passes with
nothing checked. A former register loaded with the input XOR 5 against a
new one loaded with the input XOR 6 passes that strategy and fails
bitwuzla. The results in the table below were taken with ``sat`` as the
first strategy of most rows, so they must be taken again. The nets of a new shared module repeat the names of the code it
replaced, so those names are hidden in the new version.

``kb_fs_rot`` and ``kb_cpr_window`` are set up differently, because the
former shifts take a 32-bit amount and every output bit of them would be a
partition holding the whole shifter. In the former version the amounts are
first cut to the bits that can be set (``wreduce`` on the multiply and the
shift). Each output register is proved as one partition, and in
``kb_cpr_window`` only the ports, the registers and the two clamped amounts
are matched, because matching every named net gave about 276,000
partitions at 32 lanes. Every register is then a match point, so each
partition is combinational and a proof of depth 1 is complete.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Module
     - 32 lanes
     - 128 lanes
   * - ``kb_dm_snr``
     - Equivalent, 917 partitions in 289 s
     - Equivalent, 1,458 partitions in 668 s
   * - ``kb_cpr_derotate``
     - Equivalent, 33 partitions in 9 s
     - Equivalent, 129 partitions in 46 s
   * - ``kb_cpr_slip_buf``
     - Equivalent, 2,167 partitions in 268 s
     - Equivalent, 8,309 partitions in 308 s
   * - ``kb_cpr_anchor``
     - Equivalent, 707 partitions in 60 s
     - Equivalent, 994 partitions in 200 s
   * - ``kb_ea_coef``
     - Not proved. The former version does not elaborate: the slang frontend
       runs out of 6 GB within two minutes, and the Yosys frontend was still
       in ``proc`` after 15 minutes.
     - Not run, because 32 lanes do not elaborate
   * - ``kb_fs_rot``
     - Equivalent, 2,308 partitions in 554 s
     - Not run
   * - ``kb_cpr_window``
     - Not decided. The registers of the lane prefix, the running total,
       the three held words and the two clamped amounts were proved (8 of 12
       partitions), but bitwuzla had not decided either window end after 20
       minutes, and the run was stopped at 1,861 s.
     - Not run
   * - ``kb_ea_pow``
     - Equivalent, 332 partitions in 78 s
     - Not run
   * - ``kb_fs_corr``
     - Not run. Its 702 partitions at 32 lanes include 128 metric
       partitions of about 80 s each with bitwuzla, about 85 minutes in all
       at two jobs, past the 15 minute timeout.
     - Not run
   * - ``kb_dm_pack``
     - Not run, because no synthesis slot of the shared machine came free
     - Not run
   * - ``kb_dm_llr``
     - Not run, because no synthesis slot of the shared machine came free
     - Not run

``kb_ea_pow``, ``kb_fs_corr``, ``kb_dm_pack`` and ``kb_dm_llr`` were
rewritten in the same round as ``kb_fs_rot`` and ``kb_cpr_window``.
``kb_ea_pow`` moved the squaring of each symbol and its adder tree into
``kb_ea_pow_sq`` and ``kb_ea_pow_tree``, and ``kb_fs_corr`` moved the
product and power of each lane into ``kb_fs_corr_lane`` and each block of
positions into ``kb_fs_corr_chunk``. ``kb_dm_pack`` ranks its payload lanes
with a prefix tree and shifts the new units with one level per bit of its
fill, and ``kb_dm_llr`` gives each dimension and metric a process of its
own. ``kb_ea_coef`` was rewritten again, with one process per word,
together with ``kb_ea_cons`` and ``kb_cpr_score``. These three have no
proof of their own, and the ``kb_ea_coef`` row above compares the version
before the first rewrite with the present one. The former and the new
``kb_dm_pack`` matched on 9,893 words at 128 lanes and 10,131 at 32 lanes
of random traffic in a Verilator comparison, which is not committed. Every
rewritten module passes the unit tests of its unit, and the tree that
holds them all passes ``make ci``.

``kb_cpr_derotate`` and ``kb_cpr_slip_buf`` at 32 lanes ran from a clean
clone, the other runs in the working tree. The host load was near 30, except
for the 128-lane runs of ``kb_cpr_slip_buf`` and ``kb_cpr_anchor`` at a load
near 10. At a load near 30 the 128-lane ``kb_cpr_slip_buf`` run had not
finished after 15 minutes, and ``kb_cpr_anchor`` with the whole CORDIC
inside it (4,921 partitions at 32 lanes, 17,892 at 128) took 373 s at 32
lanes and did not finish at 128. The 128-lane run of ``kb_cpr_derotate`` ran
before the SAT step got its one-minute limit. The start registers of the
known-symbol slots of ``kb_cpr_anchor`` are proved by PDR alone. At 8 lanes
the former ``kb_ea_coef`` elaborates, but eqy was still cutting it into
partitions after 15 minutes. Two runs by hand at 8 lanes did not decide it
either: ``equiv_simple`` and ``equiv_induct`` did not finish in 15 minutes,
and a bounded miter from an all-zero state ran out of 6 GB at its second
step. A one-step miter failed, which proves nothing, because the registers
that do not merge take free values.

The ``kb_fs_rot`` and ``kb_cpr_window`` runs were made in the working tree,
with one and two jobs and a memory limit of 4.5 GB. Both rewrites also
matched their former versions bit for bit in a Verilator comparison on
random words, delays and window settings at 32 and 128 lanes.

The ``kb_dm_snr`` results were taken before its noise estimate gained the
restart on a rise of ``seq_dm_en``. That change alters the function of the
module, so ``make equiv`` can no longer pass for it. It was not rerun.

The splits made for the large-build synthesis have rows of their own. Each
row names the commit of its split, and a row may list several files where
the split changed the ports of submodules too (``kb_eq``, ``kb_fft``).
``kb_dm_llr`` and ``kb_cpr_window`` already had rows for an earlier rewrite,
so the proofs of their splits are ``kb_dm_llr_lanes`` and
``kb_cpr_window_slots``. ``kb_cpr`` keeps every submodule as a black box, and
the search instances that moved into ``kb_cpr_search`` are matched to their
former names. In ``kb_eq`` the products of bins k and k + NFFT/2 are matched
into their pair, with the upper half of that map written for 32 lanes.
``kb_fft`` is proved at 16 points, the smallest transform with the new first
stage pair and quarter transforms. These rows pass only on a tree that holds
the splits.

The results below were taken with ``bash dv/equiv/run.sh <proof> 32`` in a
checkout of the commit named, under a 3 GB limit instead of the 6 GB of
``make equiv``. A proof that stopped at that limit or at the 15 minute
timeout is not a pass.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Proof
     - Commit
     - 32 lanes
   * - ``kb_fr_fine``
     - ``6cedc19``
     - Equivalent, 521 partitions in 294 s
   * - ``kb_ea_sing``
     - ``0cb08f8``
     - Equivalent, 149 partitions in 82 s
   * - ``kb_ea_center``
     - ``0cb08f8``
     - Equivalent, 1,454 partitions in 888 s
   * - ``kb_dm_llr_lanes``
     - ``ddd2046``
     - Not decided. Each of the 384 output partitions holds the lane's
       unmatched pipeline, and the first ones had run 8 minutes without a
       result when the timeout stopped the run. With fault M51 placed in
       the new version the same proof reports every decided partition as
       not equivalent, so the configuration does check the new logic.
   * - ``kb_tr_farrow``
     - ``f2556e8``
     - Not run to a result. eqy ran out of the 3 GB limit while cutting the
       design into partitions.
   * - ``kb_ic_deskew``
     - ``f2556e8``
     - Fails, not finished. 14 of the 256 bit partitions of ``dsk_s1_taps``
       differ at the first step (the former version holds 0x80 in bits
       1095 to 1088 with a zero window and ``dsk_index`` = 0, the new one
       0x00), and the partitions of the outputs had not been reached. Whether
       the taps differ or only sit in another order under the same name is
       open.
   * - ``kb_cpr``
     - ``ddd2046``
     - Not run to a result. The first run stopped on an aliased clock of
       ``kb_cpr_coef``, and the corrected configuration did not get a slot.
   * - ``kb_ic_pol``, ``kb_tr_slope``, ``kb_fr``, ``kb_ea_coef_bins``,
       ``kb_cpr_score``, ``kb_cpr_window_slots``, ``kb_eq``, ``kb_fft``
     -
     - Not run. The shared machine had no slot free for them in time.

Status
------

The corner list without the three sign tests, the fixed-point sweep, the
acquisition runs of the long list and the tracking target were last run on
the tree before the sign trial change (Corner runs, Fixed-point accuracy,
Timing acquisition gains, Tracking target on the design). The table below is from the earlier trees that this
section describes.

The lists below were run on the small build with seed 1: the default list
of ``make -C dv/tb run``, and the corner list of ``make -C dv/tb corners``
on the same binary. They ran on two trees of this round before these were
joined, one with the noise estimate restart and one with the scan, DGD
monitor and ``ea_dgd`` comparison changes. On the joined tree only the
default list ran (``make ci``), and on the tree with the new loss and
timeout tests it ran once more with coverage, where every test passed but
``acq_qpsk`` and ``dd_loop``, as listed. The default list ran again with
coverage on the tree that joins those tests with the return to CMA, with
the same two failures. ``phase_timeout`` was changed there to expect the
return, and it and ``seq_timeout`` were run again after the cover checker
learned to name the step of a timeout that returns to CMA. The model checks
(``model_check``, ``front_check``, ``back_check``, ``timing_lock``,
``py_ber``) pass. The long list was not run. The large-build list passes
(see long runs and the large build).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Seen
   * - ``apb_*``, ``reg_*``, ``reset_ports``, ``reset_dr5``
     - Pass.
   * - ``ladder_a``, ``ladder_b``, ``track_rde``, ``gain_max``, ``rate_max``
     - Pass. Tracking with no bit error and no pilot error, and every unit
       comparison agrees, ``ea`` over every constraint pass and, in
       ``rate_max``, across the switch to DD.
   * - ``tr_delay``, ``tr_gain_max``, ``fr_loop_delay``, ``fr_gain_max``
     - Pass. The timing loop measures 30 clocks and the fine frequency loop
       16.
   * - ``reset_core``, ``reset_reg``, ``underrun``
     - Pass. Tracking on the 14 dB link after 244,480 symbols, no bit error
       before and after each reset or underrun.
   * - ``track_observe``
     - Pass. MON_PILOT_CNT reads 4,464 before CTRL.MON_CLEAR and 88 after
       the delay of the interface chapter.
   * - ``acq_qpsk``
     - Failed on the LLR scale, 61.7 against 69.6. Passes since the demapper
       takes out the equalizer gain (see above), BER 3.4e-3 against 6.0e-3.
   * - ``span_32``, ``mon_dgd``, ``cd_scan_invert``
     - Pass (corner list). ``cd_scan_invert`` also passes at seed 2.
   * - ``cd_scan``
     - Fails. MON_CD lands 153 ps/nm (seed 1) and 134 ps/nm (seed 2) inside
       a range end against 128 ps/nm, and within the bound at the other
       four values.
   * - ``seq_timeout``, ``track_loss``, ``angles_8``, ``angles_32``, ``span_odd``
     - Pass, with coverage. Each step but the phase step times out, and
       each of the four commits in tracking raises LOSS, named by the
       checker as a pilot phase error, a tone, a pilot phase error and a
       frame loss.
   * - ``swap_invert``, ``span_8``, ``span_32``
     - Pass, with coverage, in the default list of this tree.
       ``ladder_a_16qam``, ``ladder_k16``, ``ladder_k48``,
       ``pilot_straddle`` and ``invert_y`` pass on the same build.
   * - ``phase_timeout``, ``timing_loss``, ``center_loss``
     - Pass, with coverage. The phase step was seen for 69, 69 and 65
       clocks between polls before each TIMEOUT cause, and the sequencer
       went to CMA, CMA and CD_POS. ``timing_loss`` lost tracking 5,101
       clocks after the 2 ppm step, on ``tr_lock``, and restarted in CD_POS.
       ``center_loss`` lost it 142 clocks after the promotion of
       CENTER_WIN 1, on a tap-centre fault, and returned to CMA. Each tracked
       again and decoded without bit error.
   * - ``dd_loop``
     - Fails. The DD loop measures 67 clocks against 46.
   * - ``ladder_c``, ``ladder_d``, ``ladder_e``, ``ladder_f``, ``ladder_a_16qam``, ``ladder_c_16qam``, ``ladder_k16``, ``ladder_k48``, ``slip_last_pilot``, ``slip_last_pilot_k256``, ``stab_rde``, ``stab_dd_rate``, ``settle_a``
     - Pass (corner list). Rungs (c) to (f) track after 201,600 to 214,464
       symbols with no bit error, and ``ladder_d`` agrees with every
       ``ea_dgd`` value of the model within 0.92 T/256.
   * - ``reset_core_acq``, ``reset_core_track``, ``reset_reg_acq``, ``reset_reg_track``, ``reset_both_acq``, ``reset_both_track``, ``restart``, ``format_change``
     - Pass (corner list).
   * - ``swap_xy``, ``swap_invert``, ``invert_y``, ``invert_both``, ``invert_nocd``, ``pilot_straddle``, ``fo_edge_pos``, ``span_8``, ``span_16``
     - Pass (corner list).
   * - ``mon_fo``, ``mon_fo_invert``, ``mon_slips``, ``mon_cd``, ``mon_cd_invert``, ``mon_synth``
     - Pass (corner list).
   * - ``ladder_a_64qam``, ``ladder_c_64qam``
     - Failed on BER, 1 and 4 bit errors against a bound of 2.3e-10, with
       every unit comparison passing. With parts on a decision boundary
       resolved by the demapper, 1 and 2 errors and no zero LLR. Pass with
       ANGLES = 32 and SWITCH_SETTLE = 32 in their cases (``make -C dv/tb
       run-list``, below).
   * - ``sop_singular``
     - Failed at MU_DD = 10 without the rate term, the reset of that round.
       Passes at the present reset (DP-QPSK under rotation at the reset
       gains).
   * - ``fo_edge``, ``mon_snr``, ``mon_ber``
     - Failed on the pilot Es/N0 estimate and the LLR scale. Pass since the
       demapper takes out the equalizer gain.
