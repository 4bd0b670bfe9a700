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
     - APB clock, asynchronous to ``clk``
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
     - APB4 completer signals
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
raised, LLR output stops and acquisition restarts. Words presented while the
core is in reset or while ``CTRL.ENABLE`` is low are discarded.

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
high for one clock per word and never high outside tracking. The decoder must
accept a word on every clock on which ``llr_valid`` is high.
