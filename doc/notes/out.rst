Output buffer
=============

``bqk_out`` turns the LLR blocks of the demapper into AXI4-Stream beats. One
block is one beat. The unit holds up to 8 blocks. They are written into a
``bqk_ram_1r1w`` of ``SYMBOLS·30 + 3`` bits by 8 words and read from it into
a 4-entry flop FIFO that drives the stream port. At 14 lanes the RAM is
built from flops and at 140 lanes from register-file macros.

Unit boundary
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, also the stream reset
   * - ``i_soft_rst``
     - in
     - 1
     - datapath soft reset
   * - ``i_valid``
     - in
     - 1
     - the block on ``i_llr`` is valid
   * - ``i_llr``
     - in
     - ``SYMBOLS·30``
     - LLRs packed as on ``o_tdata``
   * - ``i_qam64``
     - in
     - 1
     - the block was demapped as 64-QAM
   * - ``i_disc``
     - in
     - 1
     - first block after an FFE bank swap
   * - ``i_slip``
     - in
     - 1
     - the tap guard slipped the stream at this block
   * - ``o_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``i_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``o_tdata``
     - out
     - ``TDATA_W``
     - one block of LLRs
   * - ``o_tkeep``
     - out
     - ``TDATA_W/8``
     - bytes that hold LLR bits
   * - ``o_tlast``
     - out
     - 1
     - tied high
   * - ``o_tuser``
     - out
     - 2
     - bit 0 discontinuity, bit 1 slip
   * - ``o_drop``
     - out
     - 1
     - one-cycle pulse per dropped block

Queue behaviour
---------------

We describe the unit as a queue ``Q`` of at most 8 entries, a pending
discontinuity flag ``disc_p`` and a pending slip flag ``slip_p``. ``Q``
holds every block that was written and not yet accepted, whether it sits in
the RAM, in a read in flight or in the port FIFO. The inputs
of cycle ``c`` act at the edge that ends cycle ``c``, in this order:

#. If ``o_tvalid`` and ``i_tready`` are high in cycle ``c``, the head of
   ``Q`` is accepted and removed.
#. If ``i_soft_rst`` is high, no block is written. Every entry except a head
   that was presented in cycle ``c`` and not accepted is removed. ``disc_p``
   is set and ``slip_p`` is cleared.
#. Otherwise, if ``i_valid`` is high and ``Q`` held 8 entries at the start
   of cycle ``c``, the block is dropped. ``o_drop`` is high in cycle
   ``c+1``, ``disc_p`` is set and ``slip_p`` becomes ``slip_p | i_slip``.
#. Otherwise, if ``i_valid`` is high, the block is appended to ``Q`` with
   the flags ``disc = disc_p | i_disc`` and ``slip = slip_p | i_slip``, and
   both pending flags are cleared.
#. Otherwise the slot is invalid. ``disc_p`` is set and ``slip_p`` becomes
   ``slip_p | i_slip``.

The full test in step 3 uses the count at the start of the cycle, so a block
that arrives in the cycle a beat is accepted from a full queue is still
dropped. We keep ``i_tready`` out of the write path this way. A soft reset
also cancels the RAM reads in flight, and the FIFO keeps only the beat that
step 2 keeps.

An edge that samples ``i_rst_n`` low empties ``Q``, sets ``disc_p``, clears
``slip_p`` and clears ``o_drop``. ``o_tvalid`` is gated with ``i_rst_n``, so
it is low in every cycle with ``i_rst_n`` low, including the first one.

Presentation and latency
------------------------

Every entry of ``Q`` keeps the cycle in which its block arrived (the cycle
with ``i_valid`` high). A block that arrives in cycle ``t`` can be presented
from cycle ``t+4`` at the earliest. The port follows this rule in every
cycle ``c``:

* ``o_tvalid`` is high exactly when ``i_rst_n`` is high, ``Q`` is not empty
  at the start of cycle ``c`` and the oldest entry of ``Q`` arrived in cycle
  ``c-4`` or earlier.
* The port then shows the oldest entry of ``Q``.

There is no bubble beyond this rule. A beat kept through a soft reset
arrived well before the soft reset, so it stays valid. With ``i_tready``
held high and no older block held, the block on ``i_llr`` in cycle ``t`` is
on ``o_tdata`` in cycle ``t+4``, so the buffer latency is 4 cycles. The
latency is the same at every lane count, because the RAM wrapper registers
its addresses and enables in the flop build as well as in the macro build.

While a beat waits for ``i_tready``, ``o_tdata``, ``o_tkeep`` and ``o_tuser``
stay unchanged. While ``o_tvalid`` is low, ``o_tkeep`` and ``o_tuser`` are
zero and ``o_tdata`` is undefined.

Read path
---------

``i_tready`` reaches no RAM address or enable. It pops only the port FIFO,
and the RAM reads are issued from registered state:

#. A block that arrives in cycle ``t`` is counted into the RAM at the edge
   that ends ``t``. The RAM wrapper registers the write address and enable
   beside its macros, and the entry is registered once to meet them, so the
   macro writes it at the edge that ends ``t+1``.
#. A read is issued in a cycle when the RAM holds a block and a FIFO credit
   is free. The credit count starts at 4 and counts the FIFO entries and the
   reads in flight. Both tests use registers only.
#. The wrapper registers the read address and enable, the macro reads at
   the next edge, and the FIFO takes the data at the edge after that. A
   read issued in cycle ``r`` is on the port from cycle ``r+3``.
#. A beat accepted in cycle ``p`` frees its credit for a read in cycle
   ``p+1``, whose data is on the port from cycle ``p+4``. Four FIFO entries
   cover this loop, so the port keeps up with one beat per cycle.

The earliest read of a block arriving in cycle ``t`` is issued in cycle
``t+1``, and the macro reads it at the edge that ends ``t+2``, one edge
after the write. This gives the 4 cycles of latency. Reads never
run ahead of ``i_tready``, so a stall costs no entry and no re-read. The
FIFO entries count within the 8 blocks, so the drop rule is the one of the
queue above.

The FIFO keeps its own copy of the head select, the fill enables and the
valid bit for every 64 bits of the entry. No select or enable net then
drives more than 64 bits before layout buffers it, and ``i_tready`` drives
one gate per group.

Beat contents
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - 16-QAM block
     - 64-QAM block
   * - ``o_tdata`` bits below ``20·SYMBOLS`` or ``30·SYMBOLS``
     - ``i_llr`` of the block
     - ``i_llr`` of the block
   * - ``o_tdata`` bits above
     - zero
     - zero
   * - ``o_tkeep`` bytes high
     - ``ceil(20·SYMBOLS/8)``
     - ``ceil(30·SYMBOLS/8)``
   * - ``o_tuser``
     - ``{slip, disc}`` of the entry
     - ``{slip, disc}`` of the entry

The unit clears the ``i_llr`` bits above the last LLR itself, so the zero
bits do not depend on what the demapper drives there. ``o_tkeep`` is high
from byte 0 up to the count in the table and low above.

Flag rules
----------

The queue rules give these cases, which tests can check one by one:

* the first block written after ``i_rst_n`` carries ``disc``
* the first block written after a soft reset carries ``disc``
* a block written after an invalid slot or a dropped block carries ``disc``
* a block with ``i_disc`` high carries ``disc``
* a block with ``i_slip`` high carries ``slip``
* a slip on a dropped block or an invalid slot moves to the next block
  written, unless a soft reset comes first
* a block is never written, dropped or counted while ``i_soft_rst`` or
  ``i_rst_n`` holds it off

Assertions
----------

The unit checks the stream handshake (``o_tvalid`` and the beat held until
accepted), an occupancy of 8 or less, the credits against the FIFO and the
reads in flight, no write into a full queue, no write during a soft reset,
no read of an empty RAM, no FIFO write when full, and ``o_drop`` only after
an arriving block. The formal harness proves the ordering, the flags and
the presentation rule of this page against the queue model.
