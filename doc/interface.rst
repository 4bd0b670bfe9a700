Interface
=========

Kinabalu-DSP is one synchronous receiver pipeline in the core clock domain
(``clk``) with an APB4 register file in its own domain (``pclk``). This
chapter specifies everything seen at the ports and registers of ``kb_rx``.
Widths below use S for ``SYMS_PER_CLK`` (32 in the small build, 128 in the
large build).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - ``clk``
     - in
     - 1
     - core
     - DSP clock, 384 MHz
   * - ``rst_n``
     - in
     - 1
     - core
     - Active-low reset, asserted asynchronously, released through a synchronizer
   * - ``adc_valid``
     - in
     - 1
     - core
     - A sample word is present on all four lanes
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 8 x 2S
     - core
     - Two's complement samples at two samples per symbol, oldest in the low byte
   * - ``synth_word``
     - out
     - 24
     - core
     - Signed sampling-clock control word
   * - ``synth_valid``
     - out
     - 1
     - core
     - One-cycle strobe when ``synth_word`` takes a new value
   * - ``llr_valid``
     - out
     - 1
     - core
     - An LLR word is present
   * - ``llr_sof``
     - out
     - 1
     - core
     - First word of a superframe's payload, qualified by ``llr_valid``
   * - ``llr_data``
     - out
     - 8 x 12S
     - core
     - Packed LLRs
   * - ``pclk``
     - in
     - 1
     - register
     - APB clock, at most 333 MHz, asynchronous to ``clk``
   * - ``presetn``
     - in
     - 1
     - register
     - Active-low APB reset
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - register
     - APB4 requester signals
   * - ``pready``, ``prdata[31:0]``, ``pslverr``
     - out
     -
     - register
     - APB4 completer signals, ``pready`` low in reset (see Registers)
   * - ``irq``
     - out
     - 1
     - register
     - Level interrupt, high while any enabled cause bit is set

ADC lanes
---------

Each lane carries 2S samples per word. Sample j of lane ``adc_xi`` is
``adc_xi[8*j+7:8*j]``, and sample 0 is the oldest. X is the field
``xi + j*xq`` and Y is ``yi + j*yq``. The ADC is expected to present a word
every clock once ``adc_valid`` has first been seen high after the core leaves
reset and acquisition has been enabled. A clock without ``adc_valid`` after
that is an input underrun: the word is lost, the ``UNDERRUN`` cause is
raised, LLR output stops and acquisition restarts. With ``adc_valid`` low in
clock n, the sequencer leaves tracking at the end of clock n + 1, the last
``llr_valid`` can come in clock n + 3, and no word follows until tracking is
entered again. Words presented while the core is in reset or while
``CTRL.ENABLE`` is low are discarded.

Both polarizations may be spectrally inverted at the front end. One
polarization inverted alone is supported only when it was inverted at the
transmitter, ahead of the carrier offset. One inverted alone at the receiver
front end is not supported.

Sampling-clock control word
---------------------------

``synth_word`` is a signed two's complement value. The synthesizer sets the
sampling frequency to ``fs_nominal * (1 + synth_word * 2^-32)``, so the word
covers plus or minus 1953 ppm with a step of 0.23 ppb. A positive word
raises the sampling rate. The word is zero out of reset and while the timing
loop is not running. ``synth_valid`` pulses for one clock on each update.

The testbench synthesizer model follows the word with a first-order lag of
time constant 64 clocks. The timing loop analysis in the timing recovery
chapter includes that lag.

Framing
-------

The transmitter sends superframes of ``SF_WORDS * S`` symbols per
polarization, with both polarizations framed alike. Symbols 0 to
``TRAIN_WORDS * S - 1`` are training. The remaining symbols are payload, and
payload symbol p (counting from 0 at the end of the training) is a pilot when
``p mod PILOT_K == 0``. Every symbol has unit average power.

Training and pilot symbols are QPSK. Their bits come from one LFSR per
polarization that is loaded with all ones at the start of every superframe.

.. list-table::
   :header-rows: 1

   * - Polarization
     - Polynomial
     - Feedback
   * - X
     - x^15 + x^14 + 1
     - ``f = s[14] ^ s[13]``
   * - Y
     - x^15 + x^4 + 1
     - ``f = s[14] ^ s[3]``

The LFSR state is ``s[14:0]``. Each step outputs ``s[14]`` and shifts to
``{s[13:0], f}``. Output bits are used in pairs, the first for I and the
second for Q, and a bit of 1 gives a negative component of magnitude
``1/sqrt(2)``. Training symbol n uses bits 2n and 2n+1. After the training
the LFSR continues, and pilot j of the superframe uses the next two bits, so
pilot j uses bits ``2*L_T + 2j`` and ``2*L_T + 2j + 1`` where ``L_T`` is the
training length in symbols. Inside the receiver a known QPSK value is carried
as two bits, bit 0 for the sign of I and bit 1 for the sign of Q.

Payload symbols carry random data bits, Gray-mapped per dimension onto
square QPSK, 16QAM or 64QAM. The bits of a symbol are the I bits followed by
the Q bits. Per dimension the first bit is the sign (0 for positive) and the
levels, before normalization by ``1/sqrt(2)``, ``1/sqrt(10)`` or
``1/sqrt(42)``, are:

.. list-table::
   :header-rows: 1

   * - Format
     - Bits per dimension, level
   * - QPSK
     - 0: +1, 1: -1
   * - 16QAM
     - 00: +3, 01: +1, 11: -1, 10: -3
   * - 64QAM
     - 000: +7, 001: +5, 011: +3, 010: +1, 110: -1, 111: -3, 101: -5, 100: -7

The transmitter shapes each polarization with a root-raised-cosine filter of
roll-off 0.1. The receiver supports roll-offs from 0.05 to 0.2.

LLR bus
-------

The LLR bus carries payload LLRs only, in transmission order. Training and
pilot symbols are dropped. Each word holds 12S LLRs of 8 bits, two's
complement, positive for a bit of 0. LLR i of the word is
``llr_data[8*i+7:8*i]``. For each symbol time the X symbol's bits come first
and then the Y symbol's bits, each in the bit order of the mapping above.
A word therefore holds 3S QPSK, 1.5S 16QAM or S 64QAM symbol pairs.

Each superframe's payload starts a new word, flagged by ``llr_sof``. The last
word of a superframe's payload is padded with zero LLRs. ``llr_valid`` is
high for one clock per word and only in tracking, except that one last
word can follow in the second clock after tracking ends. The decoder must accept a word on every clock on which
``llr_valid`` is high.

When the sequencer leaves tracking (a loss of lock, CTRL.RESTART or a core
reset), the superframe in delivery stops where it is. Its remaining words
and its padded last word are never sent, and the next word is the
``llr_sof`` word of the first superframe that starts in tracking again. The
decoder must therefore discard a superframe that is followed by ``llr_sof``
before it has its full number of words.

Registers
---------

The register file sits in the ``pclk`` domain behind an APB4 completer with
a 12-bit byte address and 32-bit data. ``pready`` is low while ``presetn``
is asserted and in the first ``pclk`` cycle after its release, and high at
every other time. No transfer therefore completes while the register side
is in reset. An access whose access phase falls in reset or in that first
cycle is extended by wait states and completes normally in the first cycle
in which ``pready`` is high, with the register file out of reset. Every
other access completes without wait states. A reset of the core alone does
not affect ``pready``. A write takes effect at the ``pclk`` edge that ends
its access phase, and a read returns the state during the last cycle of the
access phase, so a read that follows a write sees the written value.
``pstrb`` is honoured on writes: a byte lane whose strobe is low keeps its
old contents, and range checks apply to the merged value. ``pprot`` is ignored. Bits that
belong to no field read as 0 and ignore writes.

``pslverr`` is asserted with ``pready`` at the end of the access phase, and
the register file is left unchanged, in these cases:

- an address that is not in the map below, including one with ``paddr[1:0]``
  not zero (reads return 0),
- a write to a read-only register (ID, BUILD, STATUS and the MON registers),
  whatever the strobes,
- a write whose merged value puts any field outside its range,
- a write of CTRL with COMMIT set while ``STATUS.COMMIT_BUSY`` is set,
- a write of CTRL with COMMIT set while the staging registers break one of
  the loop rules below.

A refused CTRL write is discarded whole, including ENABLE, RESTART and
MON_CLEAR, and the committed set stays as it was.

The loop analyses hold only for gain sets that keep these rules, which are
checked on the staging registers when COMMIT is written:

.. list-table::
   :header-rows: 1

   * - Rule
     - Meaning
   * - SYN_KP >= TR_KP - 4
     - Synthesizer proportional gain at most 16 times the Farrow gain
   * - SYN_KI >= 2 x SYN_KP - 2
     - Synthesizer integral gain at most 4 times the square of its proportional gain
   * - SYN_KP_ACQ >= TR_KP_ACQ - 4
     - The first rule for the acquisition gains
   * - SYN_KI_ACQ >= 2 x SYN_KP_ACQ - 2
     - The second rule for the acquisition gains
   * - NU = 0, or NU >= MU + 6
     - Rate term off, or its step at most 1/64 of the tap step
   * - NU = 0, or TRACK_RDE = 1, or MU_DD >= 8 and NU >= MU_DD + 7 (BUILD.SYMS = 32) or MU_DD + 8 (BUILD.SYMS = 128)
     - With DD tracking and the rate term on, a DD step of at most 2^-8 and a rate term at most 1/128 of it (1/256 at the large build), because the DD loop is longer

Each field is a shift, so the rules compare exponents. The timing gains
give the same loop in samples per clock at both builds. The large build's
``synth_word`` moves the sampling phase four times as far per LSB, so the
timing unit applies SYN_KP, SYN_KI and their acquisition fields two bits
lower there (timing recovery chapter, Loop filters). The ranges of TR_KP
and SYN_KP end where the rules end: with SYN_KI at most 24, the second rule
allows SYN_KP up to 13, and the first rule then allows TR_KP up to 17. The
same holds for SYN_KP_ACQ and TR_KP_ACQ. A
staging write that breaks a rule is accepted, because the rules span several
registers that software writes one at a time. Only the commit is refused.

Access types are RO (read-only), RW, W1C (write 1 to clear) and WO (write
only, reads 0). Registers from 0x100 to 0x15C are shadowed: they are staging
registers that software writes and reads back, and the core uses them only
after a commit, as described under Configuration commit.

Control and status
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ID
     - 0x000
     - ID
     - 31:0
     - RO
     - 0x4B420100
     - Identification
   * - BUILD
     - 0x004
     - SYMS
     - 7:0
     - RO
     - S
     - Symbols per clock (32 or 128)
   * -
     -
     - LOG2_NFFT
     - 11:8
     - RO
     - 7 or 9
     - Base-2 logarithm of the overlap-save block length
   * -
     -
     - CD_MAX
     - 31:16
     - RO
     - 12000 or 5000
     - Largest dispersion magnitude in ps/nm that CD accepts
   * - CTRL
     - 0x008
     - ENABLE
     - 0
     - RW
     - 0
     - Acquisition enable
   * -
     -
     - RESTART
     - 1
     - WO
     - 0
     - Writing 1 restarts acquisition from the first step
   * -
     -
     - COMMIT
     - 2
     - WO
     - 0
     - Writing 1 commits the staging registers
   * -
     -
     - MON_CLEAR
     - 3
     - WO
     - 0
     - Writing 1 clears the monitor counters
   * - STATUS
     - 0x00C
     - COMMIT_BUSY
     - 0
     - RO
     - 0
     - A committed set is on its way to the core or waiting for promotion
   * -
     -
     - TRACKING
     - 1
     - RO
     - 0
     - The sequencer is in tracking
   * -
     -
     - CFG_VALID
     - 2
     - RO
     - 0
     - The core holds a configuration received since its last reset
   * -
     -
     - SEQ
     - 7:4
     - RO
     - 0
     - Sequencer state (see Acquisition sequence)
   * -
     -
     - CD_NEG
     - 8
     - RO
     - 0
     - The negative of CD_PSNM is in use (always 0 after a scan)
   * -
     -
     - TR_LOCK, EA_CONV, FS_LOCK, FR_LOCK, CPR_LOCK
     - 9 to 13
     - RO
     - 0
     - Lock and convergence flags of the units
   * -
     -
     - FS_SWAP, FS_CONJ_X, FS_CONJ_Y
     - 14 to 16
     - RO
     - 0
     - Polarization swap and conjugation found by the frame synchronizer
   * -
     -
     - CENTER_FAULT
     - 17
     - RO
     - 0
     - A tap-centre fault has restarted acquisition, cleared on the next entry into tracking
   * -
     -
     - EA_MODE
     - 21:20
     - RO
     - 0
     - Equalizer error source (0 hold, 1 CMA, 2 RDE, 3 DD)
   * - IRQ_STATUS
     - 0x010
     - CAUSE
     - 10:0
     - W1C
     - 0
     - Sticky cause bits (see Interrupt)
   * - IRQ_ENABLE
     - 0x014
     - CAUSE
     - 10:0
     - RW
     - 0
     - Interrupt enable per cause bit

COMMIT_BUSY and CFG_VALID are live. The other STATUS bits and all MON
registers come from the latest status snapshot (see Status snapshots).

Shadowed configuration
^^^^^^^^^^^^^^^^^^^^^^

Every field below is RW and shadowed. Ranges are inclusive, and a field
without a range takes every value of its width. Shift fields give a loop gain
as 2^-value, so a larger value is a smaller gain.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Field
     - Bits
     - Reset
     - Range
   * - MODE
     - 0x100
     - FORMAT
     - 1:0
     - 0
     - 0 to 2 (QPSK, 16QAM, 64QAM)
   * -
     -
     - TRACK_RDE
     - 4
     - 0
     - 0 tracks in DD, 1 in RDE
   * - CD
     - 0x104
     - CD_PSNM
     - 17:0
     - 0
     - Signed, -CD_MAX to +CD_MAX
   * -
     -
     - SCAN
     - 31
     - 0
     - 0 uses CD_PSNM, 1 runs the blind dispersion scan
   * - FRAME
     - 0x108
     - PILOT_K
     - 8:0
     - 32
     - 16 to 256
   * -
     -
     - SF_WORDS
     - 23:12
     - 128
     - 64 to 4095
   * - TRAIN
     - 0x10C
     - TRAIN_WORDS
     - 6:0
     - 4
     - 2 to 64
   * -
     -
     - FS_MISS
     - 11:8
     - 3
     - 1 to 15
   * -
     -
     - FS_HITS
     - 15:12
     - 2
     - 2 to 15
   * -
     -
     - FS_THRESH
     - 23:16
     - 128
     - 16 to 255
   * - IC_SKEW_INT
     - 0x110
     - SKEW_INT lane i
     - 4i+3:4i
     - 0
     - 0 to 15 samples
   * - IC_SKEW_FRAC
     - 0x114
     - SKEW_FRAC lane i
     - 8i+7:8i
     - 0
     - 0 to 255 (1/256 sample)
   * - IC_GAIN
     - 0x118
     - DC_SHIFT
     - 3:0
     - 10
     - 4 to 15
   * -
     -
     - AGC_SHIFT
     - 11:8
     - 10
     - 4 to 15
   * -
     -
     - GS_SHIFT
     - 19:16
     - 10
     - 4 to 15
   * - TR_GAIN
     - 0x11C
     - TR_KP
     - 4:0
     - 2
     - 2 to 17
   * -
     -
     - TR_KI
     - 12:8
     - 24
     - 2 to 24
   * -
     -
     - SYN_KP
     - 20:16
     - 2
     - 2 to 13
   * -
     -
     - SYN_KI
     - 28:24
     - 2
     - 2 to 24
   * - EQ
     - 0x120
     - EQ_TAPS
     - 5:0
     - 16
     - 8 to 32
   * -
     -
     - MU
     - 12:8
     - 7
     - 7 to 24
   * -
     -
     - NU
     - 20:16
     - 15 (BUILD.SYMS = 32), 16 (BUILD.SYMS = 128)
     - 0 (rate term off), or 7 to 24
   * -
     -
     - MU_DD
     - 28:24
     - 8
     - 7 to 24
   * - EQ_CONS
     - 0x124
     - CONS_PERIOD
     - 7:0
     - 16
     - 1 to 255 blocks
   * -
     -
     - SING_COUNT
     - 15:8
     - 4
     - 1 to 255
   * -
     -
     - CMA_CONV
     - 31:16
     - 32768
     - 0 to 65535 (2^-16 of the symbol power)
   * - FR
     - 0x128
     - FINE_KP
     - 4:0
     - 4
     - 3 to 24
   * -
     -
     - FINE_KI
     - 12:8
     - 8
     - 6 to 24
   * -
     -
     - COARSE_AVG
     - 19:16
     - 1
     - 1 to 15 superframes
   * -
     -
     - LONG_LAG
     - 27:20
     - 16
     - 2 to 128 symbols
   * - CPR
     - 0x12C
     - ANGLES
     - 5:0
     - 16
     - 8 to 32
   * -
     -
     - BPS_WIN
     - 13:8
     - 32
     - 4 to 32
   * -
     -
     - SLIP_M
     - 19:16
     - 4
     - 1 to 8 pilots
   * - LOSS
     - 0x130
     - PHERR_BOUND
     - 15:0
     - 8192
     -
   * -
     -
     - PHERR_COUNT
     - 23:16
     - 16
     - 1 to 255
   * - TONE
     - 0x134
     - TONE_MIN
     - 15:0
     - 256
     -
   * - SETTLE
     - 0x138
     - CD_SETTLE
     - 15:0
     - 8
     - 1 to 65535
   * -
     -
     - SWITCH_SETTLE
     - 31:16
     - 4
     - 1 to 65535
   * - TIMEOUT0
     - 0x140
     - TO_CD, TO_TIMING
     - 15:0, 31:16
     - 1024
     - 1 to 65535
   * - TIMEOUT1
     - 0x144
     - TO_CMA, TO_FRAME
     - 15:0, 31:16
     - 1024
     - 1 to 65535
   * - TIMEOUT2
     - 0x148
     - TO_FREQ, TO_PHASE
     - 15:0, 31:16
     - 1024
     - 1 to 65535
   * - TIMEOUT3
     - 0x14C
     - TO_SWITCH
     - 15:0
     - 1024
     - 1 to 65535
   * - FFT_SCALE0
     - 0x150
     - FFT_FWD
     - 8:0
     - 0x0AA
     -
   * -
     -
     - FFT_INV
     - 24:16
     - 0x055
     -
   * - FFT_SCALE1
     - 0x154
     - FFT_ERR
     - 8:0
     - 0x055
     -
   * -
     -
     - FFT_CONS
     - 24:16
     - 0x0AA
     -
   * - EQ_ADAPT
     - 0x158
     - SING_THRESH
     - 7:0
     - 32
     - 1 to 255
   * -
     -
     - CENTER_WIN
     - 13:8
     - 4
     - 1 to 16
   * - TR_ACQ
     - 0x15C
     - TR_KP_ACQ
     - 4:0
     - 1
     - 1 to 17
   * -
     -
     - TR_ACQ_EN
     - 8
     - 1
     - 0 or 1
   * -
     -
     - SYN_KP_ACQ
     - 20:16
     - 1
     - 1 to 13
   * -
     -
     - SYN_KI_ACQ
     - 28:24
     - 4
     - 1 to 24

Skew lanes are numbered 0 to 3 for XI, XQ, YI and YQ. The timeouts and
settle times count in units of 64 core clocks. The meaning of each field is
given in the chapter of the unit that uses it. Software must keep
TRAIN_WORDS below SF_WORDS, which is not checked. Address 0x13C is not
mapped.

Monitors
^^^^^^^^

The MON registers are read-only and come from the status snapshot, so each
is refreshed about every eight ``pclk`` cycles (see Status snapshots). Signed
values are sign-extended to 32 bits. The counters count in the core, stop at
all ones, and are cleared by writing CTRL.MON_CLEAR or by a core reset. After a
register-side reset every MON register reads 0 until the first snapshot
arrives. Rates and frequencies below use the symbol rate
R_s = S x 384 MHz (12.288 GBd and 49.152 GBd).

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Bits
     - Reset
     - Description
   * - MON_CD
     - 0x200
     - 31:0
     - 0
     - Dispersion in use: the scan result after a blind scan, otherwise CD_PSNM with the sign chosen by the dispersion step. During the dispersion step it follows the trial or candidate being measured
   * - MON_TONE
     - 0x204
     - 15:0
     - 0
     - Timing tone magnitude
   * - MON_SYNTH
     - 0x208
     - 31:0
     - 0
     - Sampling-clock control word
   * - MON_FARROW
     - 0x20C
     - 31:0
     - 0
     - Farrow delay of timing recovery
   * - MON_FO
     - 0x210
     - 31:0
     - 0
     - Carrier frequency offset removed by frequency recovery: the carrier offset of the line signal, positive for a signal that turns counter-clockwise, with the same sign behind a spectrally inverted front end
   * - MON_SNR
     - 0x214
     - 15:0
     - 0
     - Pilot noise estimate N of the demapper, so Es/N0 is 65536 / MON_SNR
   * - MON_DGD
     - 0x218
     - 15:0
     - 0
     - DGD estimated from the equalizer taps
   * - MON_PILOT_ERR
     - 0x21C
     - 31:0
     - 0
     - Pilot bit errors
   * - MON_PILOT_CNT
     - 0x220
     - 31:0
     - 0
     - Pilot bits checked
   * - MON_SLIPS
     - 0x224
     - 31:0
     - 0
     - Corrected cycle slips of both polarizations
   * - MON_SAT
     - 0x228
     - 31:0
     - 0
     - Core clocks with a saturation in any unit (conditioner, dispersion, Farrow, equalizer, adaptation)
   * - MON_ACQ
     - 0x22C
     - 15:0
     - 0
     - Entries into tracking
   * -
     -
     - 31:16
     - 0
     - Restarts of the sequence (timeout, loss, failed scan, centre fault, underrun or CTRL.RESTART), returns to CMA included
   * - MON_SLIPS_X
     - 0x230
     - 31:0
     - 0
     - Corrected cycle slips of the X polarization
   * - MON_SLIPS_Y
     - 0x234
     - 31:0
     - 0
     - Corrected cycle slips of the Y polarization

The next table gives the unit, range, update rate and accuracy of each
monitor. The update rate is that of the value in the core, which the
snapshot then samples. The counters count events of the clock in which
they occur, and are exact. The accuracy of the estimated monitors holds in
tracking, on the small build, in DP-QPSK, with a static random SOP, no laser
linewidth, ADC lanes at 24 LSB rms and the reset values except FINE_KI = 6,
on the links of the second table.


.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Range
     - Update
     - Accuracy
   * - MON_CD
     - ps/nm, signed
     - -CD_MAX - 8F to +CD_MAX + 8F during a scan, otherwise -CD_MAX to +CD_MAX
     - At each dispersion trial or scan candidate, then held
     - Exactly the value applied. After a blind scan at CD_SETTLE = 64 on the links of the second table at the small build, within 600 ps/nm of the channel dispersion as seen at the ADC, which is the negated line dispersion behind a spectrally inverted front end. The figure is measured over random sampling phases of the ADC against the symbols, which the scan does not control and which move the result by several hundred ps/nm. The fit assumes the tone loss of those links, so on a link with another tone floor (another Es/N0 or ADC level) the result can be biased further, and no accuracy is stated for it. No accuracy is stated at the large build. At the reset CD_SETTLE of 8 the scatter of the result is larger by the square root of 8
   * - MON_TONE
     - as ``tr_tone``
     - 0 to 65535
     - Every block, averaged over 16 blocks
     - Exactly ``tr_tone``
   * - MON_SYNTH
     - 2^-32 of the sampling rate, signed
     - -2^23 to 2^23 - 1
     - Every timing loop update
     - Mean of 256 consecutive updates (4,096 clocks) within 1 ppm of the
       word that brings the sampling rate back to twice the symbol rate,
       which is negative for an ADC clock that runs fast, from an Es/N0 of
       15 dB
   * - MON_FARROW
     - 2^-14 sample, signed
     - -16384 to 16384
     - Every timing loop update
     - Exactly the Farrow delay applied
   * - MON_FO
     - kHz, signed
     - -R_s/2 to R_s/2
     - Every word that holds a pilot pair
     - Within 10 MHz of the carrier offset, for offsets from -2.5 GHz to +2.5 GHz
   * - MON_SNR
     - 2^-16 of the symbol power
     - 0 to 65535
     - Every second clock, averaged over 256 pilots, or over the pilots since tracking began where fewer
     - 10 log10(65536 / MON_SNR) is the Es/N0 at the demapper input, so it includes the receiver's own loss. It lies within 1 dB of the Es/N0 of the link from 8 dB to 20 dB on the links of the second table, and further below the link where larger impairments raise that loss
   * - MON_DGD
     - T/256
     - 0 to 65535
     - Every constraint pass (CONS_PERIOD blocks)
     - Within T/8 (32) of the DGD of the link at 0, 1/8 and 1/4 of the equalizer span
   * - MON_PILOT_ERR, MON_PILOT_CNT
     - bits
     - counter
     - Every clock in tracking
     - MON_PILOT_ERR / MON_PILOT_CNT lies within 4 sigma + 2 / MON_PILOT_CNT of the payload bit error ratio p of a DP-QPSK link, where sigma^2 = p (1 - p) (1 / MON_PILOT_CNT + 1 / n) for n payload bits
   * - MON_SLIPS, MON_SLIPS_X, MON_SLIPS_Y
     - slips
     - counter
     - Every clock
     - Exactly one count per corrected slip on X, on Y, and two on MON_SLIPS for a slip on both in one clock
   * - MON_SAT
     - clocks
     - counter
     - Every clock
     - Exact
   * - MON_ACQ
     - events
     - counter
     - Every clock
     - Exact

.. list-table:: Links on which the monitor accuracy holds
   :header-rows: 1

   * - Monitor
     - Es/N0
     - Dispersion
     - DGD
     - Carrier offset
     - Clock offset
   * - MON_CD after a blind scan
     - 15 dB
     - -12,000 to +12,000 ps/nm, upright or inverted front end
     - 1 T
     - +0.5 GHz
     - 0
   * - MON_SYNTH
     - 15 dB
     - 2,000 ps/nm
     - 1 T
     - +0.5 GHz
     - -50 to +50 ppm
   * - MON_FO
     - 15 dB
     - 2,000 ps/nm
     - 1 T
     - -2.5 to +2.5 GHz, and +1.25 GHz behind an inverted front end
     - 0
   * - MON_SNR
     - 8 to 20 dB
     - 2,000 ps/nm
     - 1 T
     - +0.5 GHz
     - 0
   * - MON_DGD, span 16
     - 15 dB
     - 2,000 ps/nm
     - 0, 1 T and 2 T
     - +0.5 GHz
     - 0
   * - MON_DGD, spans 8, 16 and 32
     - 30 dB
     - 5,000 ps/nm
     - A quarter of the span
     - 0
     - 0
   * - MON_PILOT_ERR, MON_PILOT_CNT
     - 8 to 10 dB
     - 2,000 ps/nm
     - 1 T
     - +0.5 GHz
     - 0

MON_FO is ``floor(f x 3000 / 2^(25 - log2 S))`` for the frequency word f of
frequency recovery, which already holds the coarse estimate, so one unit of
f is R_s / 2^32 and the result has a resolution of 1 kHz.

MON_PILOT_ERR and MON_PILOT_CNT add the demapper's counts of every clock and
stop together when either would pass all ones, so their ratio remains the
pre-FEC bit error ratio of the pilots. The three slip counters count every
slip, so a clock with a slip on both polarizations adds 2 to MON_SLIPS and
1 to each of MON_SLIPS_X and MON_SLIPS_Y.

Configuration commit
--------------------

The configuration passes through four sets of registers: staging (written
by APB), committed (``pclk`` domain), shadow and active (core). Writing
CTRL.COMMIT copies every staging register into the committed set at the
write edge and sets COMMIT_BUSY. The committed set is then sent to the
core's shadow set over a handshake, and the core promotes shadow to active:

- while ``fs_lock`` is high, at the first all-training clock word of a
  superframe (``fs_train_word``) that comes at least one clock after the set
  has reached the shadow,
- while ``fs_lock`` is low, on the clock after the set has reached the
  shadow.

Units upstream of the frame synchronizer use the new values from the clock
after promotion. The core toggles ``ctl_epoch`` on the same edge, and the
units downstream switch with the first word whose epoch tag has changed.
The whole set is promoted at once, never a part of it. After promotion the
acknowledgment returns to the register side, COMMIT_BUSY clears and the
COMMIT cause is raised on the same ``pclk`` edge. A promotion that waits for
a training word therefore keeps COMMIT_BUSY set for up to one superframe.

The control bits CTRL.ENABLE, CTRL.RESTART, CTRL.MON_CLEAR, IRQ_ENABLE and
IRQ_STATUS are not shadowed and act at once. ENABLE reaches the core through
a two-flop synchronizer. RESTART and MON_CLEAR reach it as one-clock pulses
over a handshake. Counting the access edge of the CTRL write as ``pclk``
edge 0, the pulse acts on the fifth or sixth ``clk`` edge after ``pclk``
edge 2: MON_CLEAR clears the counters on that edge, and RESTART moves the
sequencer to state 2 on it. This holds when no earlier RESTART or MON_CLEAR
is still crossing. A pulse written while one is crossing waits until the
earlier transfer is acknowledged, and pulses written in that time act
together on one edge. The MON registers show the cleared counters from the
first status snapshot sampled after the clearing edge.

Acquisition sequence
--------------------

Acquisition runs while CTRL.ENABLE is set and the core holds a
configuration. The sequencer states, read in STATUS.SEQ, are:

.. list-table::
   :header-rows: 1

   * - SEQ
     - State
     - Leaves when
   * - 0
     - Idle, CTRL.ENABLE low
     - ENABLE is set
   * - 1
     - Waiting for the configuration after a core reset
     - The re-sent committed set has been promoted
   * - 2, 3
     - Dispersion, programmed sign then its negative, or the blind scan in state 2 alone
     - Either tone of the two trials, or the best tone of the scan, reaches TONE_MIN
   * - 4
     - Timing
     - ``tr_lock``
   * - 5
     - CMA
     - ``ea_conv``, raised when the CMA error power has settled below
       CMA_CONV above the floor of the format (rule in the adaptation
       chapter, Convergence flag)
   * - 6
     - Frame
     - ``fs_lock``
   * - 7
     - Frequency
     - ``fr_lock``
   * - 8
     - Phase
     - ``cpr_lock``
   * - 9
     - Switch to RDE or DD
     - SWITCH_SETTLE has passed with ``fs_lock`` and ``cpr_lock`` high
   * - 10
     - Tracking
     - A loss of lock

In this section ``cd_ready`` is the flag that the sequencer sees. It is high
when the dispersion coefficients for the value in use are in place and the
input conditioner has left its AGC gear (input conditioner chapter, AGC
gear). After CTRL.ENABLE is set or a core reset ends, the gear ends 271
clocks (small build) or 272 clocks (large build) after the first ADC word
taken in state 2, so no trial and no scan candidate counts a clock before
then. The gear does not run again on a restart to state 2.

Each dispersion trial ends in the first clock in which ``cd_ready`` is high
and has been high for the CD_SETTLE x 64 clocks before it. Its tone T is the
sum of ``tr_tone`` over the last CD_SETTLE x 32 of those clocks, and it
reaches TONE_MIN when T is at least the sum of TONE_MIN over the same
clocks. The switch step waits SWITCH_SETTLE x 64 clocks from its first
clock.

Each trial also sums ``tr_slope_re`` and ``tr_slope_im``, the phase slope
of the timing tone, over the clocks that lie at least 64 clocks after the
first of the CD_SETTLE x 64 clocks and at least 9 clocks before the clock in
which the trial ends. The angle of a trial's slope is taken with
the imaginary sum folded to its magnitude, so it lies between 0 and pi. The
settle count and all four sums of a trial restart in the first clock of
state 2 and of state 3, also after a restart in which ``cd_ready`` stays
high.

The negative sign is used when its tone T_neg reaches TONE_MIN and the tone
T_pos of the programmed sign does not. When both reach TONE_MIN, the rule
depends on CD_PSNM:

- Below SIGN_SLOPE_MAX_PSNM in magnitude (4,000 ps/nm at the small build,
  2,000 ps/nm at the large build), the
  negative sign is used when the slope angle of the programmed sign exceeds
  that of the negative sign by more than 0.2 rad. The integer form of this
  comparison is given in the control chapter (Sign trial).
- At and above SIGN_SLOPE_MAX_PSNM, the negative sign is used when
  ``T_neg > T_pos + floor(T_pos / 8)``.

In every other case, and always when CD_PSNM is 0, the programmed sign is
used. At CD_SETTLE = 1 the slope window is empty, so below the limit the
programmed sign is kept whenever both tones reach TONE_MIN. The CD_NEG cause
is raised when the negative sign is used. When neither tone reaches TONE_MIN
the two trials repeat. The trials run again after every restart to state 2.

Every step from dispersion to switch has its own timeout, and the two
dispersion trials count as one step. A step that has not completed in the TO x 64 clocks from
its first clock times out in the next clock, so it lasts TO x 64 + 1 clocks.
When a commit lowers the TO of the running step so that TO x 64 is at most
the time already spent, the step times out in the next clock.
A timeout raises the TIMEOUT cause and restarts the sequence, in state 5 or
in state 2 as described below (Return to CMA). When a step completes in the clock in which its timeout expires,
it completes and no timeout is raised. The end of the first dispersion trial
does not complete the dispersion step, so a first trial that ends in the
clock in which the step expires times out. Entering tracking raises the LOCK cause, and LLR words are
sent only in tracking.

The reset timeouts only detect a hung step. The time budget of each step
at the small build, and the longest superframe for which the acquisition
target is claimed, are given in the control chapter (Step budgets).

CD.SCAN is sampled in the first clock of the dispersion step, and a commit
that changes it during the step takes effect when the step is next entered.
With SCAN set the step is a blind scan, described below, and state 3 is not
used.

In tracking, any of these restarts the sequence and raises the LOSS cause:

- ``fs_lock`` low,
- ``tr_lock`` low,
- PHERR_COUNT pilots with a phase error above PHERR_BOUND, counted per pilot
  over both polarizations, each within the longest pilot spacing
  (``floor(PILOT_K/S) + TRAIN_WORDS + 1`` clocks) of the one before. The
  pilots of one clock word count one each,
- SING_COUNT singular-equalizer events, each within 65,536 clocks of the one
  before,
- the timing tone below TONE_MIN,
- a tap-centre fault (the equalizer centroid outside CENTER_WIN while frame
  locked),
- an input underrun.

PHERR_BOUND is in units of 2^-16 turn and resets to 8192 (45 degrees),
because by a Gaussian estimate of the pilot phase error a 22.5 degree bound
with the reset PHERR_COUNT gives a false loss about every 900 clocks at 9 dB.

A tap-centre fault in any other running state also restarts the sequence,
without LOSS. Every tap-centre fault in a running state raises the CENTER
cause and sets STATUS.CENTER_FAULT, which clears when the sequencer next
enters tracking. An input underrun in any other running state also restarts
the sequence. Every underrun raises the UNDERRUN cause. CTRL.RESTART
restarts the sequence without a cause.

Return to CMA
^^^^^^^^^^^^^

A restart goes to state 5 instead of state 2 when all of these hold in the
core clock of the decision:

- the state is 5 to 10, and not the first clock of state 5,
- ``tr_lock`` is high and ``tr_tone`` is at least TONE_MIN,
- neither CTRL.RESTART nor an input underrun is present,
- fewer than two restarts have gone to state 5 since the last restart to
  state 2, or since the sequencer last left state 0 or 1.

A timeout of states 5 to 9, a tap-centre fault, and a loss in tracking
through ``fs_lock``, pilot phase errors or singular-equalizer events can
therefore return to state 5. On a return the dispersion value and sign in
use and the timing loop are kept, ``seq_ea_seed`` is high in the first clock
of state 5, and the frame synchronizer, frequency and phase recovery and
the demapper are disabled as in state 5. A return raises the same causes as
a restart to state 2 and counts in MON_ACQ[31:16]. Entering tracking does
not clear the count of returns.

Blind dispersion scan
^^^^^^^^^^^^^^^^^^^^^

The scan looks for the dispersion value that gives the largest timing tone.
It drives a series of candidates onto the dispersion unit in place of
CD_PSNM, with the sign fixed to positive, and sums ``tr_tone`` for each
one over the second half of the settle time of the sign trials. The coarse pass covers the whole range of the build in steps of C
ps/nm. The fine pass then measures 17 candidates in steps of F ps/nm around
the best coarse candidate, and the peak is found by a fit to the fine sums.

.. list-table::
   :header-rows: 1

   * - Build
     - C
     - F
     - Coarse candidates
     - Candidates in all
   * - Small
     - 2048
     - 512
     - 13
     - 30
   * - Large
     - 128
     - 32
     - 81
     - 98

Coarse candidate k is ``k x C`` for k from ``-ceil(CD_MAX/C)`` to
``ceil(CD_MAX/C)``, limited to plus or minus CD_MAX, measured in that order.
Fine candidate j is ``c + j x F`` for j from -8 to 8, where c is the best
coarse candidate. Near a range end the fine candidates run past CD_MAX by
up to 8F, and MON_CD shows them as they are.

Counting from the first clock of a candidate, the clocks in which
``cd_ready`` is high are counted, and a clock with ``cd_ready`` low clears
the count and the sum. ``tr_tone`` is added to the sum in every clock in
which the count lies from 32 x CD_SETTLE to 64 x CD_SETTLE - 1. The sample
is the clock in which the count reaches 64 x CD_SETTLE, and the next
candidate is presented in the clock after it, so candidate i takes
``R_i + 64 x CD_SETTLE + 1`` clocks, where R_i is the number of clocks from
its first clock to the first clock of ``cd_ready`` high (0 when the value
did not change). Four further clocks lie between the last coarse sample and
the first fine candidate.

Each sum is converted to ``L = 256 p + m + floor(11 m (256 - m) / 2^13) +
floor((A |v| + B floor(v^2 / 2^12)) / 2^16)``, where p is the position of
its leading one, m the 8 bits below it (bits below bit 0 read as 0, and a
zero sum gives 0) and v the candidate value. A is 841 and B is 34 at the
small build, and A is 3,205 and B is 774 at the large build.
The best candidate of a pass is the first one with the largest L, and the
best tone is the ``tr_tone`` value in the sample clock of the best fine
candidate. With ``S1 = sum of j x L_j`` and ``S2 = sum of (j^2 - 24) x L_j``
over the fine candidates, ``q = floor(19 x |S1| x F / (2 x -S2))``. When S2
is negative and q is at most 5F, the result is c + q when S1 is positive or
zero and c - q when it is negative. Otherwise the result is the best fine
candidate. The result is limited to plus or minus CD_MAX. The step ends in
the clock log2(F) + 12 clocks after the last fine sample, so a scan lasts
the sum over its candidates plus ``log2(F) + 16`` clocks. When the best tone reaches TONE_MIN, the result
becomes the dispersion in use and the sequence goes on to timing. Otherwise
the scan has failed and is handled as a timeout of the step. The TIMEOUT
cause is raised and the sequence restarts.

The step timer restarts with every candidate, so TO_CD limits each candidate
rather than the whole scan. ``kb_cd`` raises ``cd_ready`` 146 to 158 clocks
after a change of the value at the small build and 530 to 542 clocks at the
large build, which gives these durations from the first clock of the step
to its end:

.. list-table::
   :header-rows: 1

   * - Build
     - Candidates
     - Clocks at CD_SETTLE = 8
     - Clocks at CD_SETTLE = 64
     - Time at 384 MHz and CD_SETTLE = 64
   * - Small
     - 30
     - 19,795 to 20,155
     - 127,315 to 127,675
     - 332 us
   * - Large
     - 98
     - 102,235 to 103,411
     - 453,467 to 454,643
     - 1.18 ms

The shortest duration at CD_SETTLE = 8 is measured at both builds by
``make unit T=ctl_scan``. A scan that starts after CTRL.ENABLE is set or a
core reset ends waits for the AGC gear in its first candidate, which adds
about 113 to 125 clocks at the small build and nothing at the large build,
where ``kb_cd`` takes longer than the gear.

The scan result stays in use until the sequence restarts in state 2 or ENABLE is
cleared, and a commit that changes CD_PSNM after a scan has no effect until
then. STATUS.CD_NEG stays 0 and the CD_NEG cause is not raised in scan mode.

Recommended settings
--------------------

The reset values are the DP-QPSK setting. For DP-16QAM and DP-64QAM the
host programs the fields below with FORMAT, before the commit that starts
acquisition.

.. list-table::
   :header-rows: 1
   :widths: 12 9 7 7 12 10 9 10 24

   * - Format
     - TRACK_RDE
     - MU
     - MU_DD
     - NU
     - CMA_CONV
     - ANGLES
     - SWITCH_SETTLE
     - Measured by
   * - DP-QPSK
     - 0
     - 7
     - 8
     - 15 (16 at the large build)
     - 32768
     - 16
     - 4
     - ``sop_singular`` and the reset-value tests
   * - DP-16QAM
     - 0
     - 7
     - 8
     - 15 (16 at the large build)
     - 40960
     - 16
     - 4
     - Tracking target (verification chapter)
   * - DP-64QAM
     - 0
     - 8
     - 8
     - 0
     - 32768
     - 32
     - 32
     - ``ladder_a_64qam``, ``ladder_c_64qam`` (verification chapter, SNR
       loss of DP-64QAM at 30 dB)

NU is the smallest value that the DD rule allows at MU_DD = 8 (loop rules
above). With the rate term DD follows SOP rotation at 1 Mrad/s, and the
same gains serve DP-QPSK and DP-16QAM. The large build has not been
measured under rotation in either format. The runs behind the table also
program FINE_KI = 6, as the top-level cases do (known issues).

DP-64QAM needs the larger CMA step, because at MU = 7 the equalizer has not
settled for this format when tracking starts. With 16 angles the phase
search leaves a phase error of up to 2.8 degrees, which takes a third of
the margin of the outer points. SWITCH_SETTLE = 32 gives 2,048 clocks of DD
in the switch step, so that the LLR output starts on a settled equalizer.
It lengthens every acquisition by 1,792 clocks (57,344 symbols at the small
build), and the step budgets of the control chapter then sum to 15,744
clocks at the default superframe, more than the 15,625 clocks of the
acquisition target. The target is therefore claimed at the reset
SWITCH_SETTLE only.

RDE tracking is not recommended for DP-16QAM, because no setting was found
that holds tracking on both a rotating and a static link.

Interrupt
---------

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised when
   * - 0
     - LOCK
     - The sequencer enters tracking
   * - 1
     - LOSS
     - Tracking is lost
   * - 2
     - TIMEOUT
     - An acquisition step times out
   * - 3
     - UNDERRUN
     - The ADC missed a word
   * - 4
     - COMMIT
     - A committed set has been promoted in the core
   * - 5
     - SLIP
     - Carrier recovery corrected a cycle slip on either polarization
   * - 6
     - SINGULAR
     - The adaptation found a singular equalizer and re-seeded it
   * - 7
     - FARROW_SAT
     - The Farrow delay saturated
   * - 8
     - SAT
     - An arithmetic saturation in the conditioner, dispersion, equalizer or adaptation
   * - 9
     - CD_NEG
     - The dispersion step chose the negative of CD_PSNM
   * - 10
     - CENTER
     - The adaptation found the tap centroid outside CENTER_WIN while frame locked, and acquisition restarted

Events from the core cross to the register side as pulses, and several
events of one cause that arrive within one handshake round trip set the bit
once. Cause bits are sticky until written with 1 to IRQ_STATUS. ``irq`` is
``|(IRQ_STATUS & IRQ_ENABLE)`` registered in ``pclk``, so it follows a
change of either register one ``pclk`` cycle later.

Status snapshots
----------------

The core samples the STATUS flags and monitors into one snapshot and sends
it to the register side over its own handshake. A new snapshot starts as
soon as the previous one has been acknowledged, which is about every four
cycles of each clock, so a read returns values at most about eight cycles
of each clock old.
All fields of a register read come from the same snapshot, and so do all
registers read between two snapshots. The interrupt causes take their own
path, so a cause can be seen in IRQ_STATUS before the snapshot that shows
the same event in STATUS or a monitor (MON_ACQ counts a restart about one
snapshot after LOSS or UNDERRUN is set). MON_ACQ also counts an entry into
tracking one core clock after the sequencer enters it, so one snapshot can
show STATUS.TRACKING with the entry not yet counted.

Resets
------

``rst_n`` resets the core and ``presetn`` the register side. ``rst_n`` is
asserted asynchronously and released through a synchronizer. ``presetn`` is
asserted asynchronously and must be released synchronously to ``pclk``, as
for any APB completer. The APB port holds off accesses during a
register-side reset and in the first cycle after it, as given under
Registers. At power-up both resets must be asserted together for
at least one cycle of each clock.
Each crossing (configuration, status snapshots, events and control pulses)
is reset as one unit whenever either reset is asserted, and it leaves reset
when both have been released. A crossing reset aborts a transfer in flight
and never produces a transfer, an event or a partly captured set.

A core reset alone:

- resets every unit, the sequencer, the monitors and the active set (to the
  reset values of the table),
- discards ADC words presented during the reset,
- clears CFG_VALID and aborts a commit in flight, which is sent again,
- leaves the staging and committed sets, CTRL, IRQ_STATUS, IRQ_ENABLE and
  the last snapshot on the register side as they were, and sets no cause
  bit,
- leaves the APB port serving every access without wait states, during the
  reset and from the first ``pclk`` cycle after it.

CTRL.RESTART and CTRL.MON_CLEAR reach the core over a crossing that is down
during a core reset and for a few cycles of each clock after it. One that is
written in that time can be dropped. The sequencer and the monitors leave
reset in the state that the pulse would have given them, so either outcome
is correct.

When the core leaves reset the register side sends the committed set again
without a write from software (COMMIT_BUSY is set meanwhile) and the core
promotes it at once, since the frame is not locked. The sequencer waits in
state 1 until then. The re-sent set raises no COMMIT cause. A commit written
during the core reset is accepted and sent when the core leaves reset.

A register-side reset alone:

- returns the staging and committed registers, IRQ_STATUS, IRQ_ENABLE and
  the snapshot copies to their reset values,
- aborts a commit in flight unless the core has already promoted it, so the
  core holds either its previous active set or the whole committed set,
- leaves the core running on its active set, with its sequencer state and
  monitors, and sends no configuration to it.

CTRL.ENABLE is cleared only while both resets are asserted together, so a
reset of either domain alone leaves acquisition enabled. The first
snapshot after a reset of either domain arrives within one round trip of
the handshake.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Commit and a frame boundary
     - The set is promoted at the first ``fs_train_word`` at least one clock after it reaches the shadow set, otherwise one superframe later
   * - Commit while COMMIT_BUSY is set
     - Refused with ``pslverr``, the committed set, the transfer and CTRL are unchanged
   * - Write of a staging register while a set is in flight or being promoted
     - The write changes staging only and is used by the next commit
   * - W1C write and a new event of the same cause in one ``pclk`` cycle
     - The bit stays set
   * - CTRL.RESTART and a timeout or loss in the same core clock
     - One restart to state 2, and the TIMEOUT or LOSS cause is raised
   * - Step completion and its timeout in the same core clock
     - The step completes, no timeout
   * - An underrun and a timeout in the same core clock
     - One restart, and both UNDERRUN and TIMEOUT are raised
   * - CTRL.MON_CLEAR and a counted event in the same core clock
     - The counter is cleared and the event is not counted
   * - Commit and a core reset
     - The set is sent again after the core reset
   * - Commit and a register-side reset
     - The set is promoted whole or not at all
   * - Two events of one cause within one round trip
     - The cause bit is set once
   * - Commit while COMMIT_BUSY is set and the staging set breaks a loop rule
     - Refused with ``pslverr`` as for either reason alone
   * - Commit and a staging write that repairs a broken rule, in consecutive transfers
     - The rule is checked on the staging set at the commit, so the order of the two transfers decides
   * - An APB access and the assertion or release of ``presetn``
     - ``pready`` stays low until the second cycle after the release, and the access then completes on the reset register file
   * - An APB access and a core reset
     - The access completes without wait states, as outside the reset
   * - A tap-centre fault and another loss or restart in the same core clock
     - One restart, with CENTER raised beside the other causes
   * - Step completion and a tap-centre fault in the same core clock
     - The sequence restarts, the step does not complete
   * - Slips on both polarizations in the same core clock
     - MON_SLIPS counts 2, MON_SLIPS_X and MON_SLIPS_Y count 1 each, SLIP is set once
   * - A commit that changes CD.SCAN during the dispersion step
     - The step runs on in the mode it started with, and the new SCAN applies at the next entry to the step
   * - A commit that changes CD_PSNM during a scan
     - The scan is unaffected
   * - A commit that changes CD_PSNM in tracking after a scan
     - The scan result stays in use until the next restart to state 2
