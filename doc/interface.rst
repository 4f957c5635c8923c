Bananaquit-KK interface specification
=====================================

Bananaquit-KK is a fixed-latency pipeline on one clock. Every clock it takes
one block of ``LANES`` ADC samples and, a fixed number of cycles later, it
delivers one block of ``SYMBOLS = LANES/2`` symbols of LLRs to the output
buffer. Nothing inside the pipeline stalls. The only flow control is the
AXI4-Stream output, where an 8-block buffer absorbs backpressure and drops
whole blocks once it is full.

This document gives what is seen at the ports and registers of ``bqk_top``.
The arithmetic inside each unit, the loop delays and the latency of each unit
are given in the design notes, which are part of the specification.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LANES``
     - multiple of 14 (140 in the product, 14 for layout and most tests)
     - ADC samples per clock
   * - ``LOW_CSPR``
     - 0 or 1
     - 0 is the 2-sample-per-symbol build, 1 the low-CSPR build with the 2x
       upsampler
   * - ``CDC``
     - 0 (default) or 1
     - 1 adds the dispersion compensator ahead of the FFE, in either build
   * - ``VOLTERRA``
     - 0 (default) or 1
     - 1 adds the second-order Volterra kernel beside the FFE, in either
       build; needs ``CDC = 0``

Derived values are ``SYMBOLS = LANES/2``, ``RLANES = LANES`` (2-sps) or
``2·LANES`` (low-CSPR), ``ERR_SYMBOLS = LANES/14`` and
``TDATA_W = 8·ceil(SYMBOLS·30/8)``. The CDC builds add
``CDC_N = 2^ceil(log2(LANES + 48))`` and
``CDC_DELAY = 2·floor((CDC_N - LANES)/4)``:

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - ``CDC_N``
     - ``CDC_DELAY``
   * - 14
     - 64
     - 24
   * - 140
     - 256
     - 58

A build with ``CDC = 0`` and ``VOLTERRA = 0`` has exactly the ports,
registers, latency and output bits of the build without the options.

Ports
-----

All inputs are sampled and all outputs change on the rising edge of
``i_clk``. Multi-lane buses are packed with lane 0 in the least significant
bits, and lane 0 is the earliest sample of the block in time.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, 400 MHz in the product
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, resets the whole block
   * - ``i_adc_valid``
     - in
     - 1
     - the block on ``i_adc_data`` is valid; there is no backpressure
   * - ``i_adc_data``
     - in
     - ``LANES·8``
     - unsigned ADC codes, lane ``l`` in bits ``[8l+7:8l]``
   * - ``i_psel``
     - in
     - 1
     - APB4 select
   * - ``i_penable``
     - in
     - 1
     - APB4 enable
   * - ``i_pwrite``
     - in
     - 1
     - APB4 write
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address; bits 1:0 are ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data, zero on an error and on writes
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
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
     - one block of LLRs per beat
   * - ``o_tkeep``
     - out
     - ``TDATA_W/8``
     - bytes of ``o_tdata`` that hold LLR bits
   * - ``o_tlast``
     - out
     - 1
     - high on every beat
   * - ``o_tuser``
     - out
     - 2
     - bit 0 discontinuity, bit 1 slip
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, high while any enabled status bit is set

The layout constrains every input and every output with a delay outside
the block of at most 0.2 and at least 0.02 of the clock period, relative to
the rising edge of ``i_clk``, with an ideal driver and no load.

ADC input
~~~~~~~~~

A block is accepted at every rising edge where ``i_adc_valid`` is high,
``i_rst_n`` is high and ``CTRL.SOFT_RST`` is clear. Blocks offered during
either reset are ignored. A cycle without ``i_adc_valid``, after at least one
block was accepted since the last reset, is a gap. Each gap (one or more
consecutive cycles without valid) counts once in ``LOST_VALID_COUNT`` and sets
``IRQ_STATUS.LOST_VALID``.

The pipeline never marks a block valid if its computation reaches into a
sample from before a reset or a gap. Such blocks are dropped inside the
pipeline, and every block that is delivered has the same latency.

APB
~~~

The APB4 slave has no wait states once it is out of reset. ``o_pready`` is
low while ``i_rst_n`` is low and in the first cycle after it rises, and high
from then on, so a transfer whose access phase starts in the first cycle
after reset takes one wait state and completes. A soft reset does not affect
the APB port.

A write honours ``i_pstrb`` byte by byte on every register that can be
written. A write to a read-only register, or a read or write of an address
that is not in the register map, completes with ``o_pslverr`` high, leaves
every register unchanged and returns zero read data. A write to a register
field marked reserved is ignored and the field reads as zero.

AXI4-Stream output
~~~~~~~~~~~~~~~~~~

One beat carries one whole block of ``SYMBOLS`` symbols. ``o_tlast`` is high
on every beat. The beat stays on the port, unchanged, from the cycle
``o_tvalid`` rises until the cycle ``i_tready`` is high. The packing depends on
the QAM order that the block was demapped with:

.. list-table::
   :header-rows: 1

   * - Order
     - Bits per symbol
     - Symbol ``j``
     - LLR ``b`` of symbol ``j``
   * - 16-QAM
     - 20
     - ``o_tdata[20j+19:20j]``
     - ``o_tdata[20j+5b+4:20j+5b]``, ``b`` = 0..3
   * - 64-QAM
     - 30
     - ``o_tdata[30j+29:30j]``
     - ``o_tdata[30j+5b+4:30j+5b]``, ``b`` = 0..5

Symbol 0 is the earliest in time. LLR ``b`` belongs to label bit ``b`` of
the Gray mapping in the demapper notes. An LLR is a signed 5-bit value of
0.5 nat per LSB, and a positive LLR favours label bit 0.

The phase tracker locks to the constellation at one of four angles 90
degrees apart, and no detector can tell them apart. Firmware steps
``DEMAP_CTRL.ROTATION`` (with an APPLY) until its FEC frame locks.

Bits above the last LLR are zero, and ``o_tkeep`` is high for every byte
that holds at least one LLR bit (``ceil(20·SYMBOLS/8)`` bytes for 16-QAM,
``ceil(30·SYMBOLS/8)`` for 64-QAM). While ``o_tvalid`` is low, ``o_tkeep``
and ``o_tuser`` are zero and ``o_tdata`` is undefined.

``o_tuser`` carries two flags, attached to a block when the block is written
into the output buffer:

* Discontinuity (bit 0) is set on the first block written after
  ``i_rst_n``, after a soft reset, after a block that was invalid inside the
  pipeline (for example because of a gap), after a dropped block, and on the
  first block equalized after an FFE bank swap.
* Slip (bit 1) is set on the first block that the FFE equalized with the
  slipped taps. When that block is invalid or dropped, the flag moves to the
  next block written into the buffer, so a slip is never reported on a block
  older than the slip. A slip made just before a soft reset is reported on
  the first block written after the soft reset, which also carries the
  discontinuity bit. A soft reset discards a flag only when the block slot
  that carries it reaches the output buffer while the soft reset is
  asserted. Only a block that had left the FFE before the soft reset began
  can be affected, because the buffer is 8 cycles behind the FFE output.
  ``SLIP_COUNT`` and ``IRQ_STATUS.SLIP`` count every slip when the tap guard
  makes it (``o_slip`` of the LMS engine), also during a soft reset, so a
  slip whose flag was discarded is still counted.

The buffer holds 8 blocks. A block is dropped when the buffer holds 8 blocks
at the start of the cycle in which it arrives, also if a beat is accepted in
that cycle. A dropped block is dropped whole, counted in ``DROP_COUNT`` and
sets ``IRQ_STATUS.DROP``, and the next block written carries the
discontinuity bit. With ``i_tready`` held high the latency from the ADC port
to ``o_tdata`` is a fixed number of cycles, given in the design notes.

Interrupt
~~~~~~~~~

``o_irq`` is registered and is high while ``IRQ_STATUS & IRQ_ENABLE`` is not
zero.

Resets
------

.. list-table::
   :header-rows: 1

   * - State
     - ``i_rst_n`` low
     - ``CTRL.SOFT_RST`` set
   * - registers, shadows, counters, interrupt status
     - reset values
     - kept
   * - apply tag and pending settings
     - cleared, pending set to the reset values
     - kept, a tag in flight keeps moving and completes
   * - pipeline block-valid bits
     - cleared
     - cleared and held clear
   * - AGC gain
     - 1.0 (``0x100``)
     - kept, unchanged in every cycle of the soft reset
   * - carrier estimate, NCO phase, phase tracker, running MSE
     - initial values
     - initial values
   * - LMS engine (mode, gradients in flight, guard hold-off)
     - radius-directed, empty
     - radius-directed, empty
   * - LMS running means of ``|z|^2`` and ``|z|^4`` (``LMS_Z2``,
       ``LMS_Z4``)
     - cleared, loaded again from the first valid block, and no decision
       by ``K`` until each span is filled (LMS notes)
     - cleared, loaded again from the first valid block, and no decision
       by ``K`` until each span is filled
   * - LMS mode hold (``STATUS.MODE_HOLD``)
     - cleared
     - cleared
   * - LMS 64-QAM stage flag (``STATUS.CM_STAGE`` in 64-QAM
       radius-directed mode)
     - constant-modulus stage
     - constant-modulus stage
   * - LMS hold after a soft reset
     - none, ``i_rst_n`` also clears a hold that a soft reset in the same
       cycle would start
     - no tap update or guard shift for the first 512 blocks that leave the
       phase tracker valid after the soft reset ends
   * - both tap banks with their window phases, active bank
     - centre spike, ``p = 0``, bank 0
     - kept, no update or guard shift in any cycle of the soft reset, tap
       writes and bank swaps as usual
   * - tap snapshot
     - cleared
     - kept
   * - kernel coefficients and ``ψ`` of both tap banks (``VOLTERRA = 1``)
     - zero
     - kept, no update or guard shift in any cycle of the soft reset
   * - running means of the kernel's lag products (``VOLTERRA = 1``)
     - cleared, loaded again from the first counted block (Volterra kernel
       notes)
     - cleared, loaded again from the first counted block
   * - both coefficient banks of the compensator, ``CDC_CTRL`` and the bank
       in use (``CDC = 1``)
     - every bin ``1 + 0j`` (I = 0x400, Q = 0), bank 0
     - kept
   * - output buffer
     - empty, ``o_tvalid`` low in the same cycle
     - a beat already presented stays until accepted, the rest is flushed

``i_rst_n`` is sampled on the clock. While it is low the APB port completes no
transfer and ``o_tvalid`` is low. The AXI4-Stream sink shares ``i_rst_n``.

``CTRL.SOFT_RST`` is a level. The datapath is held in soft reset from the
cycle after the write that sets it until the cycle after the write that
clears it. During a soft reset the ADC input is ignored, no block is written
into the output buffer, and no gap that starts during it is counted. The first block written after
it carries the discontinuity bit.

Initial values of the trackers are given in the design notes. Datapath
registers other than valid bits are not reset, so a simulation from a random
initial state must give the same output blocks as one from zero.

The AGC gain is kept through a soft reset because it follows the optical
input level. The hold lasts 512 valid blocks, which is 35,840 symbols at 140
lanes and 3,584 at 14 lanes, so adaptation after a soft reset starts only
when the hold ends. The convergence target of 30,000 symbols is counted from
``i_rst_n``, or from a bank swap made after the hold has ended.

Settings and the apply tag
--------------------------

Every datapath setting is held in a shadow register. A write changes only the
shadow, and a read returns the shadow. Writing 1 to ``CMD.APPLY`` copies
every shadow into the pending set in the cycle of the write, sets
``STATUS.APPLY_BUSY``, and attaches the apply tag to the ADC block slot
sampled at the next rising edge (the tagged block, valid or not). The tag
moves down the pipeline with its block slot. Each unit loads its settings
from the pending set when the tag reaches it, so every unit uses the old
settings for every block before the tagged block and the new settings from
the tagged block on. Tracker settings (loop shifts, freeze, override) take
effect in the update made from the tagged block. ``STATUS.APPLY_BUSY`` clears
in the cycle after the tag leaves the last unit of the pipeline. The number of
cycles from the APPLY write to the clearing of ``APPLY_BUSY`` is fixed and is
given in the design notes.

When requests meet on one register or resource the outcome is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CMD.APPLY`` while ``APPLY_BUSY`` is set
     - ignored, the pending set is unchanged, ``IRQ_STATUS.APPLY_IGNORED``
       is set
   * - shadow write while ``APPLY_BUSY`` is set, or in the cycle the tag is
       issued
     - only the shadow changes, the pending set keeps the values copied at
       the APPLY
   * - ``CMD.APPLY`` during a soft reset
     - accepted as normal, the tag moves and every unit loads its settings
   * - ``CMD.APPLY`` and ``CTRL.SOFT_RST`` change in one transfer
     - cannot happen, they are separate registers
   * - ``i_rst_n`` during an apply
     - the tag and pending set are cleared, ``APPLY_BUSY`` clears
   * - ``CMD.CLEAR_COUNTERS`` in the cycle a counter increments
     - the counter is loaded with that cycle's increment, so no event is lost
   * - counter at its maximum
     - it stays at ``2^32 - 1``
   * - W1C write to ``IRQ_STATUS`` in the cycle a source sets the same bit
     - the bit stays set
   * - ``CMD.SNAPSHOT`` while ``SNAP_BUSY`` is set
     - ignored
   * - snapshot at a block boundary where a bank swap or a guard shift happens
     - the snapshot shows the bank that is active after the boundary, with
       its taps and ``p`` after the swap or shift, see Tap bank access
   * - tap write to the active bank, or any tap write while ``APPLY_BUSY`` is
       set
     - refused with ``o_pslverr``, no tap changes
   * - forced mode (``LMS_CTRL.FORCE_MODE`` 1 or 2) against an automatic
       switch
     - the forced mode wins, and the automatic switch is suppressed and not
       counted. On return to automatic the mode stays as it is, and the
       tagged block starts a mode hold of one short span, during which
       only a power below ``LMS_POWER_WINDOW.LOW`` changes the mode
   * - apply during a mode hold (``STATUS.MODE_HOLD`` set) that changes
       ``LMS_MSE_ENTER``, ``LMS_MSE_EXIT``, ``LMS_MSE64``,
       ``LMS_POWER_WINDOW``, ``LMS_K16``, ``LMS_K64`` or ``LMS_CM64``
     - the hold goes on, neither restarted nor cleared. The new values are
       used from the tagged block, by the MSE and ``K`` once the hold has
       ended
   * - apply that changes ``DEMAP_CTRL.QAM64``, during a mode hold or not
     - a hold goes on, neither restarted nor cleared. The LMS running means
       restart from the tagged block with the spans of the new order, so
       ``K`` takes no decision until they are filled again. The 64-QAM
       radius-directed stage restarts in the constant-modulus stage
   * - ``LMS_CM64.STAGE`` written on either side of ``LMS_K64.ENTER``
     - stored as written. Decision-directed mode is entered only from the
       nearest-ring stage, so with ``STAGE`` below ``ENTER`` the entry
       needs the short-span ``K`` below ``STAGE`` first
   * - ``GUARD_CTRL.THRESH`` written below 48 (0.75 sample)
     - stored as 48
   * - ``GUARD_CTRL.HOLDOFF`` written below ``D_LMS``
     - stored as ``D_LMS``
   * - ``AGC_CTRL.LOOP_SHIFT`` written below 3
     - stored as 3
   * - ``CARRIER_CTRL.LOOP_SHIFT`` written below 2
     - stored as 2
   * - ``CPR_CTRL`` written with ``KP_SHIFT`` below 3, or with ``KI_SHIFT``
       below ``max(KP_SHIFT + 4, 8)``
     - ``KP_SHIFT`` stored as ``max(KP_SHIFT, 3)``, then ``KI_SHIFT`` as
       ``max(KI_SHIFT, KP_SHIFT + 4, 8)`` with the stored ``KP_SHIFT``,
       applied to the word after the byte merge, so a write of byte 0 alone
       can raise ``KI_SHIFT``
   * - ``LMS_POWER_WINDOW`` with ``1.25·LOW`` above ``HIGH``
     - stored as written; the entry range is empty, so the automatic rule
       never enters decision-directed mode, and a power below ``LOW`` still
       sends it back
   * - ``LMS_CTRL.STEP_K`` written outside 6 to 16
     - stored clamped to 6 or 16
   * - ``LOG_FLOOR`` written as 0
     - stored as 1
   * - ``LOG_FLOOR`` written above 2047
     - stored as 2047
   * - ``TAP_WDATA`` written with ``TAP_INDEX.INDEX`` above 25
     - refused with ``o_pslverr``, no tap changes
   * - ``LMS_K16`` or ``LMS_K64`` written with ``ENTER`` above ``EXIT``
     - stored as written
   * - ``CDC_DATA`` write to the bank in use (``CDC_INDEX.BANK`` equal to
       ``STATUS.CDC_BANK``), or any ``CDC_DATA`` write while ``APPLY_BUSY``
       is set
     - refused with ``o_pslverr``, no coefficient changes and
       ``CDC_INDEX.INDEX`` does not increment
   * - ``CDC_DATA`` read, also of the bank in use or while ``APPLY_BUSY`` is
       set
     - completes without an error and ``CDC_INDEX.INDEX`` increments
   * - ``CDC_DATA`` access with ``CDC_INDEX.INDEX`` at ``CDC_N - 1``
     - ``INDEX`` wraps to 0 and ``BANK`` is unchanged
   * - ``CDC_INDEX.INDEX`` written with a bit set at or above
       ``log2(CDC_N)``
     - those bits are stored as 0
   * - ``CDC_CTRL``, ``CDC_INDEX`` or ``CDC_DATA`` accessed in a build with
       ``CDC = 0``
     - unmapped, ends with ``o_pslverr`` and read data zero

Register map
------------

Addresses are byte offsets. Access types: RO read-only, RW read-write (takes
effect at once), SH shadowed read-write (takes effect at the tagged block),
WO write-only (reads zero), W1C write one to clear. All fields not listed are
reserved.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x42514B10
     - [31:0] identification
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [15:0] ``LANES``, [16] ``LOW_CSPR``, [17] ``CDC``, [18] ``VOLTERRA``
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``SOFT_RST``
   * - 0x00C
     - ``CMD``
     - WO
     - 0
     - [0] ``APPLY``, [1] ``SNAPSHOT``, [2] ``CLEAR_COUNTERS``
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - [0] ``APPLY_BUSY``, [1] ``SNAP_BUSY``, [2] ``DD_MODE``,
       [3] ``SOFT_RST``, [4] ``ACTIVE_BANK``, [5] ``CDC_BANK``, the
       coefficient bank in use (0 when ``CDC = 0``), [6] ``MODE_HOLD``,
       the LMS mode hold is running, so the MSE and ``K`` change no mode,
       [7] ``CM_STAGE``, the LMS adapts in the 64-QAM constant-modulus
       stage of radius-directed mode (0 in the nearest-ring stage, in
       decision-directed mode and in 16-QAM),
       [8] ``KERNEL_SAT``, sticky, set when a kernel coefficient saturated,
       cleared only by ``i_rst_n`` (0 when ``VOLTERRA = 0``)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``LOST_VALID``, [1] ``DROP``, [2] ``SLIP``, [3] ``SNAP_DONE``,
       [4] ``TAP_SAT``, [5] ``MODE_CHANGE``, [6] ``APPLY_IGNORED``,
       [7] ``CDC_SAT``, set when an H product of a valid block saturated
       (never set when ``CDC = 0``), [8] ``KERNEL_SAT``, set when a kernel
       update saturated (never set when ``VOLTERRA = 0``)
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [8:0] one enable per ``IRQ_STATUS`` bit, bit 7 reads 0 when
       ``CDC = 0`` and bit 8 when ``VOLTERRA = 0``
   * - 0x100
     - ``AGC_CTRL``
     - SH
     - 0x90
     - [0] ``FREEZE``, [1] ``OVERRIDE``, [7:4] ``LOOP_SHIFT`` (3 to 15, loop
       gain at most ``2^-LOOP_SHIFT`` per block at any lane count, divided
       by the settled gain)
   * - 0x104
     - ``AGC_GAIN_SET``
     - SH
     - 0x100
     - [11:0] gain used while ``OVERRIDE`` is set, unsigned 4.8
   * - 0x108
     - ``DARK_LEVEL``
     - SH
     - 0
     - [7:0] code subtracted from every ADC sample
   * - 0x10C
     - ``LOG_FLOOR``
     - SH
     - 1
     - [11:0] intensity floor, 1 to 2047 (64 once the AGC gain has
       settled, see the log notes)
   * - 0x110
     - ``CARRIER_CTRL``
     - SH
     - 0x70
     - [0] ``FREEZE``, [1] ``OVERRIDE``, [7:4] ``LOOP_SHIFT`` (2 to 15, loop
       gain ``2^-LOOP_SHIFT`` per block at any lane count)
   * - 0x114
     - ``CARRIER_SET``
     - SH
     - 0
     - [9:0] carrier level used while ``OVERRIDE`` is set, signed 3.7
   * - 0x118
     - ``NCO_FREQ``
     - SH
     - 0
     - [31:0] frequency word ``F``, signed, turns per ADC sample times
       ``2^32``, the same offset in both builds
   * - 0x120
     - ``FFE_CTRL``
     - SH
     - 0
     - [0] ``BANK_SEL``, the active tap bank
   * - 0x130
     - ``LMS_CTRL``
     - SH
     - 0x0A
     - [4:0] ``STEP_K`` (6 to 16), [8] ``FREEZE``, [10:9] ``FORCE_MODE``
       (0 automatic, 1 radius-directed, 2 decision-directed, 3 automatic),
       [12] ``GUARD_EN``, [20:16] ``LEAK_SHIFT`` (0 is off)
   * - 0x134
     - ``LMS_MSE_ENTER``
     - SH
     - 0x1456
     - [15:0] running MSE below which the LMS may enter decision-directed
       mode in 16-QAM (reset value -11 dB)
   * - 0x138
     - ``LMS_MSE_EXIT``
     - SH
     - 0x2000
     - [15:0] running MSE above which it returns to radius-directed mode
       in 16-QAM (reset value -9 dB)
   * - 0x13C
     - ``GUARD_CTRL``
     - SH
     - 0x200040
     - [7:0] ``THRESH``, centre-of-mass threshold in samples, unsigned 2.6,
       at least 48. [23:16] ``HOLDOFF`` in blocks, at least ``D_LMS``
   * - 0x140
     - ``CPR_CTRL``
     - SH
     - 0x0A04
     - [3:0] ``KP_SHIFT`` (3 to 15), [12:8] ``KI_SHIFT`` (at least 8 and
       at least ``KP_SHIFT + 4``)
   * - 0x144
     - ``DEMAP_CTRL``
     - SH
     - 0
     - [0] ``QAM64``, [9:8] ``ROTATION``, the symbols are multiplied by
       ``j^ROTATION`` (counter-clockwise) before the demapper
   * - 0x148
     - ``MSE_CTRL``
     - SH
     - 6
     - [3:0] ``AVG_SHIFT``, time constant ``2^AVG_SHIFT`` blocks
   * - 0x14C
     - ``LMS_POWER_WINDOW``
     - SH
     - 0x8028
     - [7:0] ``LOW``, [15:8] ``HIGH``, unsigned 2.6 multiples of the
       constellation's mean power. The LMS enters decision-directed mode
       only while the running output power is inside ``[1.25·LOW, HIGH]``,
       and returns to radius-directed mode when it falls below ``LOW``
   * - 0x150
     - ``LMS_K16``
     - SH
     - 0x01920188
     - [9:0] ``ENTER``, [25:16] ``EXIT``, thresholds of the normalized
       fourth moment ``K = E|z|^4/(E|z|^2)^2`` of the FFE output in 16-QAM,
       unsigned 2.8 (0x100 is 1.0). The LMS enters decision-directed mode
       only while the short-span ``K`` is below ``ENTER``, and returns to
       radius-directed mode when the long-span ``K`` is above ``EXIT`` and
       the short-span ``K`` above ``ENTER``, outside a mode hold (spans and
       hold in the LMS notes)
   * - 0x154
     - ``LMS_K64``
     - SH
     - 0x017A016B
     - the same for 64-QAM; the thresholds of the QAM order that a block
       was equalized with apply to its mode update
   * - 0x158
     - ``LMS_CM64``
     - SH
     - 0x16C
     - [9:0] ``STAGE``, threshold of the short-span ``K`` between the two
       stages of radius-directed mode in 64-QAM, unsigned 2.8. The LMS
       moves from the constant-modulus stage to the nearest-ring stage
       while ``K`` is below ``STAGE`` and back while it is above, outside
       a mode hold, and enters decision-directed mode only from the
       nearest-ring stage (LMS notes, 64-QAM stages)
   * - 0x15C
     - ``LMS_MSE64``
     - SH
     - 0x20001456
     - [15:0] ``ENTER``, [31:16] ``EXIT``, the running MSE thresholds of
       ``LMS_MSE_ENTER`` and ``LMS_MSE_EXIT`` for 64-QAM blocks (reset
       values -11 dB and -9 dB)
   * - 0x160
     - ``CDC_CTRL``
     - SH
     - 0
     - [0] ``BANK_SEL``, the coefficient bank in use (``CDC = 1`` only)
   * - 0x170
     - ``KERNEL_CTRL``
     - SH
     - 0x10008
     - [4:0] ``STEP``, the kernel step exponent ``kv`` (6 to 16), [8]
       ``FREEZE``, [16] ``ENABLE`` (``VOLTERRA = 1`` only)
   * - 0x200
     - ``TAP_INDEX``
     - RW
     - 0
     - [4:0] ``INDEX`` (0 to 24 a tap, 25 the window phase), [8] ``BANK``
   * - 0x204
     - ``TAP_WDATA``
     - WO
     - 0
     - [15:0] I, [31:16] Q, signed 6.10 (0x0400 is 1.0); for ``INDEX`` 25,
       [0] is ``p``. The write loads the tap
   * - 0x210
     - ``SNAP_INDEX``
     - RW
     - 0
     - [4:0] index into the snapshot, as ``TAP_INDEX``; [5:0] when
       ``VOLTERRA = 1``, where 32 to 46 are the kernel coefficients and 47
       is ``ψ``
   * - 0x214
     - ``SNAP_DATA``
     - RO
     - 0
     - snapshot entry ``SNAP_INDEX`` in the ``TAP_WDATA`` format (the
       ``KERNEL_DATA`` format from 32 on), zero when ``SNAP_INDEX`` is 26 to
       31 or above 47
   * - 0x230
     - ``CDC_INDEX``
     - RW
     - 0
     - [7:0] ``INDEX``, the bin (0 to ``CDC_N - 1``), [8] ``BANK``, the bank
       that ``CDC_DATA`` reads and writes (``CDC = 1`` only)
   * - 0x234
     - ``CDC_DATA``
     - RW
     - 0x400
     - [11:0] I, [27:16] Q of coefficient ``INDEX`` of bank ``BANK``, signed
       2.10 (0x400 is 1.0). A write loads it, a read returns it, and every
       accepted access then increments ``INDEX`` (``CDC = 1`` only)
   * - 0x240
     - ``KERNEL_INDEX``
     - RW
     - 0
     - [3:0] ``INDEX``, 0 to 14 a kernel coefficient, 15 the kernel phase
       ``ψ``, [8] ``BANK``, the tap bank that ``KERNEL_DATA`` reads and
       writes (``VOLTERRA = 1`` only)
   * - 0x244
     - ``KERNEL_DATA``
     - RW
     - 0
     - for ``INDEX`` 0 to 14, [15:0] I and [31:16] Q of the coefficient,
       signed 6.10 (0x0400 is 1.0); for 15, [31:0] ``ψ``, unsigned
       fraction of a turn times 2^32. A write loads the entry of bank
       ``BANK``, a read returns it, and every accepted access then
       increments ``INDEX`` (``VOLTERRA = 1`` only)
   * - 0x300
     - ``CLIP_COUNT``
     - RO
     - 0
     - samples at an ADC rail or saturated by the gain
   * - 0x304
     - ``FLOOR_COUNT``
     - RO
     - 0
     - samples clamped at the log floor
   * - 0x308
     - ``LOST_VALID_COUNT``
     - RO
     - 0
     - gaps in ``i_adc_valid``
   * - 0x30C
     - ``DROP_COUNT``
     - RO
     - 0
     - blocks dropped at the full output buffer
   * - 0x310
     - ``SLIP_COUNT``
     - RO
     - 0
     - symbol slips made by the tap guard
   * - 0x314
     - ``MODE_CHANGE_COUNT``
     - RO
     - 0
     - LMS mode changes, automatic and forced
   * - 0x380
     - ``AGC_GAIN``
     - RO
     - 0x100
     - [11:0] gain in use, unsigned 4.8
   * - 0x384
     - ``CARRIER_EST``
     - RO
     - 0
     - [9:0] carrier level in use, signed 3.7
   * - 0x388
     - ``MSE``
     - RO
     - 0xFFFF
     - [15:0] running MSE
   * - 0x38C
     - ``SNR_DB``
     - RO
     - 0
     - [15:0] SNR estimate in dB, signed 8.8
   * - 0x390
     - ``CPR_PHASE``
     - RO
     - 0
     - [11:0] phase tracker angle, fraction of a turn
   * - 0x394
     - ``LMS_Z2``
     - RO
     - 0
     - [23:0] long-span running mean of ``|z|^2`` of the FFE output
       (format in the LMS notes)
   * - 0x398
     - ``LMS_Z4``
     - RO
     - 0
     - [31:0] long-span running mean of ``|z|^4`` of the FFE output
       (format in the LMS notes)

Counters count only events of accepted, valid blocks, saturate at
``2^32 - 1``, and are cleared together by ``CMD.CLEAR_COUNTERS``. The
monitors at 0x380 and above are updated once per valid block.

Tap bank access
~~~~~~~~~~~~~~~

The FFE has two tap banks, each of 25 complex taps and the window phase ``p``
that the taps were trained with. ``FFE_CTRL.BANK_SEL`` chooses the active
bank, which the FFE and the LMS engine use. Firmware writes the inactive bank:
set ``TAP_INDEX`` and write ``TAP_WDATA``. The tap accumulator is loaded with
the 16-bit value in its most significant bits and zero below. The new active
bank is used from the tagged block of the apply that changes ``BANK_SEL``,
with the taps and ``p`` it holds at that block, and it adapts from there.

``CMD.SNAPSHOT`` sets ``SNAP_BUSY``. At the next block boundary the active
bank's taps (the 16 most significant bits of each accumulator) and ``p`` are
copied into the snapshot, ``SNAP_BUSY`` clears and ``IRQ_STATUS.SNAP_DONE``
is set. The snapshot is read through ``SNAP_INDEX`` and ``SNAP_DATA`` and
stays until the next snapshot or ``i_rst_n``.

Low-CSPR build
--------------

The low-CSPR build (``LOW_CSPR = 1``) has the same ports, widths and register
map as the 2-sps build, and ``i_adc_data`` still carries ``LANES`` samples
at 2 samples per symbol. A 2x interpolator after the AGC raises the field
reconstruction (log, Hilbert FIR, field synthesis, carrier removal and NCO)
to ``RLANES = 2·LANES`` samples per block, and a 2x decimator brings the
baseband field back to ``LANES`` samples before the FFE. The FFE, LMS
engine, phase tracker, demapper and output buffer are those of the 2-sps
build. The differences seen at the ports and registers are:

* ``BUILD`` reads ``LOW_CSPR = 1``, and ``BUILD.LANES`` is the ADC lane count
  ``LANES``, not ``RLANES``.
* ``LOG_FLOOR`` is compared with the interpolated intensity, and
  ``FLOOR_COUNT`` counts every clamped reconstruction sample, up to
  ``RLANES`` per block, interpolated samples included. ``CLIP_COUNT`` and the
  AGC still work on the ``LANES`` ADC samples.
* ``NCO_FREQ`` keeps its meaning, turns per ADC sample times ``2^32``, so one
  word gives the same frequency offset in both builds. Each reconstruction
  lane steps the phase by half of it.
* The interpolator and the decimator each reach one block before and one
  after the block they compute, so more blocks around a reset or a gap are
  dropped inside the pipeline. The rule of ADC input holds unchanged.
* The latency and the time ``APPLY_BUSY`` stays set are longer by the
  interpolator and the decimator. Both figures are in the design notes,
  section Latency.

The loop gains of ``AGC_CTRL`` and ``CARRIER_CTRL`` are normalized per
sample and are the same in both builds.

Dispersion compensator builds
-----------------------------

A build with ``CDC = 1`` places an overlap-save dispersion compensator
between the baseband field at ``LANES`` lanes (the NCO output, or the
decimator output in the low-CSPR build) and the FFE. The FFE and the LMS
engine both take the compensated field, so the LMS normalization is measured
after the compensator. Ports and the rest of the register map are those of
the build without it.

For each block the compensator forms a window of ``CDC_N`` samples, the last
``CDC_N - LANES`` baseband samples before the block followed by the
``LANES`` samples of the block, oldest first. It takes the forward FFT of the
window, multiplies bin ``k`` by the coefficient ``H[k]`` of the bank in use,
takes the inverse FFT and keeps window samples ``CDC_N - LANES - CDC_DELAY``
to ``CDC_N - 1 - CDC_DELAY`` as the output block. Bin ``k`` is at the
frequency ``k·fs/CDC_N`` in the baseband frame of the compensator input,
where ``fs`` is the rate of the baseband field (2 samples per symbol), and
bins ``CDC_N/2`` to ``CDC_N - 1`` hold the negative frequencies
``(k - CDC_N)·fs/CDC_N``.

When ``H`` is the ``CDC_N``-point DFT of an impulse response ``h[m]``,
``H[k] = sum h[m]·exp(-j2πkm/CDC_N)`` with ``m`` taken modulo ``CDC_N``, and
``h`` is zero outside ``-CDC_DELAY <= m <= CDC_N - LANES - CDC_DELAY``, the
output is exactly

``y[n] = sum h[m]·x[n - CDC_DELAY - m]``

apart from the rounding of the FFTs. The span is -24 to 26 samples at 14
lanes and -58 to 58 samples at 140 lanes. A response that reaches further
wraps around the window. The reset bank (every bin ``1 + 0j``) gives
``y[n] = x[n - CDC_DELAY]``, and every bank delays the stream by the same
``CDC_DELAY`` samples, so a bank swap neither repeats nor skips a sample.

An output block is valid only when the block itself and every earlier block
that its window reaches into, ``ceil((CDC_N - LANES)/LANES)`` blocks (4 at
14 lanes, 1 at 140 lanes), were valid at the compensator input with no reset
in between. Other blocks are dropped inside the pipeline as described under
ADC input.

A product with ``H`` that exceeds the range of the inverse FFT input
saturates. ``IRQ_STATUS.CDC_SAT`` is set at the edge after the compensator
delivers a valid block in which any product saturated. The widths are given
in the compensator notes.

Coefficient bank access
~~~~~~~~~~~~~~~~~~~~~~~

The compensator has two banks of ``CDC_N`` complex coefficients.
``CDC_CTRL.BANK_SEL`` chooses the bank in use, which ``STATUS.CDC_BANK``
shows. Like ``FFE_CTRL.BANK_SEL`` it takes effect at the tagged block of an
APPLY. The tagged block and every later block are computed with the new
bank, and every earlier block with the old one. An APPLY that changes both
``FFE_CTRL`` and ``CDC_CTRL`` swaps both on the same block.

Firmware loads the bank not in use: it writes ``CDC_INDEX`` with the first
bin and the bank, then writes ``CDC_DATA`` once per bin. Each accepted
``CDC_DATA`` write or read increments ``INDEX``, wrapping from
``CDC_N - 1`` to 0, so ``CDC_N`` writes load a whole bank and ``CDC_N``
reads return it in bin order. Reads of either bank are allowed at any time.
A write merges its strobed bytes into the coefficient it replaces. Neither
access takes a wait state.

A soft reset clears the history valid bits of the compensator and keeps both
banks, ``CDC_CTRL``, ``CDC_INDEX`` and the bank in use. An APPLY during a
soft reset swaps the bank as usual.

The latency from the ADC port to ``o_tdata`` and the time ``APPLY_BUSY``
stays set are longer by the compensator. Both figures for each CDC build are
in the design notes, section Latency.

Volterra kernel builds
----------------------

A build with ``VOLTERRA = 1`` adds a second-order kernel beside the FFE.
For every symbol it forms the 15 products ``x[c+a]·conj(x[c+b])``,
``-2 <= a <= b <= 2``, around the sample ``c`` under the centre tap,
subtracts from each a running mean of its lag, weights them with 15 complex
coefficients, rotates the sum by the phasor the NCO applied to sample ``c``
(turned by the kernel phase ``ψ``) and adds it to the FFE sum before the
soft symbol is rounded. The arithmetic, term order, widths and timing are
in the Volterra kernel notes. Ports are those of the build without the
kernel. ``VOLTERRA = 1`` needs ``CDC = 0``, and a build with both set stops
at elaboration with an error.

The kernel adds three cycles to the FFE. The latency from the ADC port to
``o_tdata`` and the time ``APPLY_BUSY`` stays set are three cycles longer
than in the same build without the kernel, and the LMS loop delay
``D_LMS`` is 20 blocks, so ``GUARD_CTRL.HOLDOFF`` is stored as at least 20.
The figures are in the Volterra kernel notes, section Loop delay and
latency. The 2-sps build with the kernel keeps the 64-cycle limit.

``KERNEL_CTRL.ENABLE`` turns the kernel on. While it is clear for a block,
the block's soft symbols are those of the FFE alone and the kernel does not
adapt from it. The kernel adapts in the LMS engine from the same errors as
the taps, with its own step ``2^-STEP``, only in decision-directed mode.
``KERNEL_CTRL.FREEZE`` suppresses the kernel's writes alone, and
``LMS_CTRL.FREEZE`` suppresses those of the taps and the kernel. Leakage
(``LMS_CTRL.LEAK_SHIFT``) applies to both. ``ENABLE`` takes effect at the
FFE on the tagged block, and ``STEP`` and ``FREEZE`` in the update
computed from the tagged block.

Kernel bank access
~~~~~~~~~~~~~~~~~~

Each tap bank also holds 15 kernel coefficients and the kernel phase
``ψ``. They swap with ``FFE_CTRL.BANK_SEL`` together with the taps and
``p``, move with the taps on a guard shift, and reset to zero with
``i_rst_n``, so a VOLTERRA build starts as the linear receiver. A soft
reset keeps them.

Firmware writes ``KERNEL_INDEX`` with the first entry and the bank, then
accesses ``KERNEL_DATA`` once per entry. Entries 0 to 14 are the
coefficients in the term order of the kernel notes, and entry 15 is ``ψ``.
Each accepted ``KERNEL_DATA`` write or read increments ``INDEX``, wrapping
from 15 to 0 with ``BANK`` unchanged, so 16 writes load a whole kernel. A
write merges its strobed bytes into the entry's current image and loads
it. A coefficient accumulator is loaded with the 16-bit I and Q in its most
significant bits and zero below, as a tap. A read returns the entry of bank
``BANK`` as it stands at the start of the cycle, in the same format, from
either bank at any time. A write to the active bank (``KERNEL_INDEX.BANK``
equal to ``STATUS.ACTIVE_BANK``) or any write while ``APPLY_BUSY`` is set
ends with ``o_pslverr``, changes nothing and does not increment ``INDEX``.

``CMD.SNAPSHOT`` also copies the active bank's kernel and ``ψ`` at the same
block boundary as the taps. ``SNAP_INDEX`` 32 to 46 select coefficients 0
to 14 and 47 selects ``ψ``, in the ``KERNEL_DATA`` format.

A kernel update whose exact sum leaves the accumulator range saturates and
sets ``STATUS.KERNEL_SAT`` and ``IRQ_STATUS.KERNEL_SAT``.

Events that meet on the kernel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tap bank handles the events of one cycle in a fixed order, and the
kernel and ``ψ`` follow the taps:

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - apply that swaps the banks, with a guard shift or a kernel update
     - the swap wins: the other bank's taps, ``p``, kernel and ``ψ`` become
       active, and the shift and both updates are discarded
   * - guard shift with a kernel update
     - the shift wins: the kernel moves, ``ψ`` steps by ``s·F`` and the
       update is discarded
   * - apply that changes ``KERNEL_CTRL`` with a swap, shift or update
     - independent: ``ENABLE`` is used from the tagged block at the FFE with
       the kernel that block sees, ``STEP`` and ``FREEZE`` from the update
       of the tagged block
   * - ``KERNEL_DATA`` write to the inactive bank with a guard shift or a
       kernel update
     - independent, the write changes the inactive bank and the shift or
       update the active one. A write never meets a swap, because writes
       are refused while ``APPLY_BUSY`` is set
   * - ``KERNEL_DATA`` read of the active bank in the cycle of an update or
       a shift
     - returns the value before the cycle's events
   * - snapshot with a swap or a guard shift
     - the snapshot shows the kernel and ``ψ`` after the swap or shift

Gradients in flight at a swap or a shift are discarded for the kernel as for
the taps.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``KERNEL_DATA`` write to the active bank, or any ``KERNEL_DATA``
       write while ``APPLY_BUSY`` is set
     - refused with ``o_pslverr``, no entry changes and
       ``KERNEL_INDEX.INDEX`` does not increment
   * - ``KERNEL_DATA`` read, also of the active bank or while
       ``APPLY_BUSY`` is set
     - completes without an error and ``KERNEL_INDEX.INDEX`` increments
   * - ``KERNEL_CTRL.STEP`` written outside 6 to 16
     - stored clamped to 6 or 16
   * - ``SNAP_INDEX`` written with bit 5 set in a build with
       ``VOLTERRA = 0``
     - bit 5 is stored as 0
   * - ``KERNEL_CTRL``, ``KERNEL_INDEX`` or ``KERNEL_DATA`` accessed in a
       build with ``VOLTERRA = 0``
     - unmapped, ends with ``o_pslverr`` and read data zero
