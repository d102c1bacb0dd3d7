Shared blocks
~~~~~~~~~~~~~

Every unit builds its RAMs, queues and reset synchronization from the same four blocks in
``rtl/tbt_common.f``. They are generic and take their sizes as parameters. No block has a
handshake on the RAM ports, and none resets RAM contents.

RAM wrappers
^^^^^^^^^^^^

``tbt_ram_1rw`` is a single-port RAM and ``tbt_ram_1r1w`` has one write and one read port. Both run
on ``clk`` and take ``DEPTH`` (words) and ``WIDTH`` (bits). Addresses are ``$clog2(DEPTH)`` bits wide,
or one bit for a single word. An address at or past ``DEPTH`` must not be used.

.. list-table:: ``tbt_ram_1rw`` ports
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``clk``
     - in
     - Clock.
   * - ``en``
     - in
     - Access in this cycle.
   * - ``we``
     - in
     - With ``en``, the access is a write of ``wdata`` to ``addr``; without it, a read of ``addr``.
   * - ``addr``
     - in
     - Word address.
   * - ``wdata``
     - in
     - Write data.
   * - ``rdata``
     - out
     - Data of the last read, valid from the cycle after the read.

.. list-table:: ``tbt_ram_1r1w`` ports
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``clk``
     - in
     - Clock of both ports.
   * - ``we``, ``waddr``, ``wdata``
     - in
     - Write of ``wdata`` to ``waddr`` in this cycle.
   * - ``re``, ``raddr``
     - in
     - Read of ``raddr`` in this cycle.
   * - ``rdata``
     - out
     - Data of the last read, valid from the cycle after the read.

A read returns its word in the next cycle, and ``rdata`` then holds until the next read. On
``tbt_ram_1r1w``, a read of the address that is written in the same cycle returns the old word. The
new word can be read from the next cycle on. On ``tbt_ram_1rw``, ``rdata`` is undefined after a
write until the next read, and simulation shows X there.

Contents start unknown, and the test runner starts them random, so every table must be written
before it is read.

By default both wrappers are flops. When ``TBT_SYNTH_MACROS`` is defined, which synthesis and the
layout flow do, an array of more than 4,096 bits is built from ASAP7 macros and a smaller one stays
flops. ``tbt_ram_1rw`` uses the single-port ``fakeram7`` macros. ``tbt_ram_1r1w`` uses the
``fakeregfile`` macros, because they are the only ones with a read and a write port. The wrapper
picks the macro size that covers the array with the least area, counting a 2 um halo and a fixed
500 um2 for each macro, and tiles it. Upper address bits select a row of macros, and data wider than
a macro is split over several. For example, a 512 x 256 replay buffer becomes two
``fakeram7_256x256``, and a 1,024 x 64 table eight ``fakeregfile_128x64``. The simulation models of
these macros are in ``dv/macros`` and behave as the wrappers above.

FIFO
^^^^

``tbt_fifo`` holds up to ``DEPTH`` words of ``WIDTH`` bits with a valid/ready handshake on both
sides. A word moves when valid and ready are both high at a rising edge of ``clk``. With
``USE_RAM`` clear the words are in flops. With ``USE_RAM`` set they are in a ``tbt_ram_1r1w`` behind
a two-word output buffer, which suits deep queues.

.. list-table:: ``tbt_fifo`` ports
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``push_valid``, ``push_data``
     - in
     - Word offered for the tail.
   * - ``push_ready``
     - out
     - The queue takes the offered word. Low while ``count`` is ``DEPTH``.
   * - ``pop_valid``, ``pop_data``
     - out
     - Head word. Once ``pop_valid`` is high, it and ``pop_data`` hold until the word is taken.
   * - ``pop_ready``
     - in
     - The reader takes the head word.
   * - ``count``
     - out
     - Words held, from 0 to ``DEPTH``, updated on the edge of each transfer.

Words leave in the order they came. A word pushed into an empty queue is at the head in the next
cycle in both forms. A pushed word counts in ``count`` from the next cycle, even while the RAM form
is still fetching it for the head, which takes at most two cycles. Both sides can move a word in
the same cycle, also when the queue is full or empty, and a word can be popped every cycle.
``push_ready`` does not depend on ``pop_ready`` in the same cycle, so a push into a full queue waits
one cycle even when the head is being popped.

``push_ready`` and ``pop_valid`` come from flops. Reset clears the queue at once and holds
``push_ready`` and ``pop_valid`` low. ``push_ready`` rises in the second cycle after reset ends, so
a push offered in the first cycle waits one cycle.

The bound checker ``tbt_fifo_chk`` is attached to every instance. It checks that ``count`` stays in
range and follows the transfers, that ``push_ready`` is low exactly when the queue is full (after the
first cycle out of reset), that ``pop_valid`` is low when it is empty, and that an offered head word
holds until it is taken.

Reset synchronizer
^^^^^^^^^^^^^^^^^^

``tbt_reset_sync`` takes the asynchronous ``rst_n`` and drives ``rst_out_n``, which asserts at once
with it and releases on the ``STAGES``-th rising edge of ``clk`` after ``rst_n`` rises. ``STAGES``
is 2 (the default) or 3. With two stages, the flops reset by ``rst_out_n`` act again from the third
rising edge. The block is a wrapper so that the flops can be replaced by a synchronizer cell of the
PDK.
