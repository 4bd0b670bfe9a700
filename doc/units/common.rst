Common blocks
=============

The synchronizers, the two crossing blocks and the RAM wrapper below sit in
``rtl/common`` and are used by every unit. No unit contains its own copy.

Reset synchronizer
------------------

``kb_rst_sync`` (``clk``, ``rst_n_in``, ``rst_n_out``) asserts ``rst_n_out``
asynchronously with ``rst_n_in`` and releases it on the second rising edge
of ``clk`` after ``rst_n_in`` rises. The output comes from its own flop, so
it only drives asynchronous resets.

Bit synchronizer
----------------

``kb_bit_sync #(W, STAGES)`` (``clk``, ``rst_n``, ``d``, ``q``) passes each
bit of ``d`` through ``STAGES`` flops (2 by default), reset to 0. Each bit
is synchronized on its own, so a bus must be quasi-static or Gray coded. A
level that is held for ``STAGES + 1`` destination clocks is always seen.

Bundle crossing
---------------

``kb_bundle_cdc #(W, REQ_STAGES, ACK_STAGES)`` moves a W-bit word from the
source clock to the destination clock over a toggle handshake.

.. list-table::
   :header-rows: 1

   * - Port
     - Side
     - Description
   * - ``src_rst_n``, ``dst_rst_n``
     - both
     - Reset of each side, asserted asynchronously and released synchronously to that side's clock
   * - ``src_start``, ``src_data``
     - source
     - Start a transfer of ``src_data``, ignored while ``src_busy`` or while the link is down
   * - ``src_busy``
     - source
     - A transfer is in flight or its completion has not been reported
   * - ``src_done``
     - source
     - One-clock pulse when the destination has acknowledged
   * - ``src_link``, ``dst_link``
     - both
     - The crossing is out of reset, seen two clocks late
   * - ``dst_valid``, ``dst_data``
     - destination
     - One-clock pulse with a new word, held in ``dst_data`` until the next one
   * - ``dst_ack``
     - destination
     - Acknowledgment of the last word, at or after ``dst_valid``

A start loads a hold register and toggles the request. The destination
passes the request through ``REQ_STAGES`` flops, loads ``dst_data`` from
the hold register on the clock in which it sees the toggle change, and
raises ``dst_valid`` two clocks later. The hold register does not change
until the acknowledgment toggle has come back through ``ACK_STAGES`` flops,
so the destination always loads a settled word. ``src_busy`` stays high
through the clock of ``src_done``, so a new start never shares a clock with
the completion of the previous transfer.

The crossing is reset as one unit. ``src_rst_n & dst_rst_n`` drives a
``kb_rst_sync`` on each side, so either reset clears the toggles and the
synchronizer flops of both sides at the same instant, and each side leaves
reset on its own clock once both resets are released. A cleared pair of
toggles shows no change, so a reset never produces a transfer, and a
transfer in flight at a reset is dropped without a completion. A start in
the two clocks before ``src_link`` drops is lost in the same way. The hold
and destination data registers have no reset, so a reset never changes a
word that is being captured. ``dst_valid`` and ``src_done`` are retimed by
flops on the local reset of their side, so a crossing reset that asserts in
the middle of a clock can only remove a pulse, and a pulse that survives
carries a complete word.

With two-flop synchronizers a transfer takes 4 to 5 destination clocks from
the request toggle to ``dst_valid``, and the acknowledgment takes 3 to 4
source clocks from ``dst_ack`` to ``src_done``.

Pulse crossing
--------------

``kb_pulse_cdc #(W)`` (``src_clk``, ``src_rst_n``, ``src_pulse``,
``dst_clk``, ``dst_rst_n``, ``dst_pulse``) carries W event bits. Pulses are
OR-ed into a pending word, which is sent through a bundle crossing whenever
it is idle, and delivered as a one-clock ``dst_pulse``. Events of one bit
that arrive while a word is in flight are merged into one pulse. No event
is lost while the crossing is out of reset, and events pending at a reset
are dropped.

RAM wrapper
-----------

``kb_ram_1r1w #(AW, DW)`` (``clk``, ``we``, ``waddr``, ``wdata``, ``re``,
``raddr``, ``rdata``) is a 2^AW by DW memory with one write and one read
port on one clock. A read returns the word on the clock after ``re`` and
``rdata`` holds while ``re`` is low. A read of the address written in the
same clock returns the old word. For simulation the wrapper instantiates
``kb_ram_1r1w_model``, a register array, and the layout flow replaces the
model by the platform macro behind the same ports. Its contents are not
reset.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cdc``
     - A bundle crossing with three acknowledgment stages, a 4-bit pulse crossing, a bit synchronizer and a reset synchronizer at a slow source against a fast destination and the reverse. Every delivered word was started and matches, none is duplicated or reordered, a word is missing only after a reset, every completion follows its delivery, no pulse is delivered more often than raised and the last one always arrives, random resets of either side or both (some shorter than a clock) during traffic, and resets with no traffic produce no transfer and no event. The bound checker asserts the handshake rules.
   * - ``ram``
     - Random reads and writes against a model, with reads of the address being written and ``rdata`` held while ``re`` is low.
