Registers
=========

``bqk_regs`` is the APB4 slave of the block. It holds every register of the
map in the interface specification, the shadow and pending settings, the
apply tag source, the interrupt status and the event counters. It also
drives the tap write port of the tap bank and starts the tap snapshot. The
shadow and pending settings, with their write clamps and read images, sit
in ``bqk_regs_shadow`` and the counters in ``bqk_regs_counters``.

Unit boundary
-------------

Parameters are ``LANES``, ``LOW_CSPR``, ``CDC`` and ``VOLTERRA``. ``D_LMS``
(the LMS loop delay in blocks, the lower limit of ``GUARD_CTRL.HOLDOFF``) is
17, or 20 when ``VOLTERRA = 1``, from ``d_lms`` of ``bqk_volterra_pkg``. We use ``CLIP_INC_W = clog2(LANES+1)`` and
``FLOOR_INC_W = clog2(RLANES+1)``, which are 4 and 4 at 14 lanes and 8 and 8
at 140 lanes in the 2-sps build. The coefficient port uses
``CDC_INDEX_W = log2(CDC_N)`` (6 at 14 lanes, 8 at 140 lanes) and
``CDC_COEF_W = 12`` from ``bqk_cdc_pkg``. It exists in every build and is
idle, with its outputs at zero, when ``CDC = 0``.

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
     - synchronous reset, active low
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
     - APB4 byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_soft_rst``
     - out
     - 1
     - datapath soft reset, the ``CTRL.SOFT_RST`` flop
   * - ``o_apply``
     - out
     - 1
     - apply tag into the ingress, high for one cycle
   * - ``o_cfg``
     - out
     - ``cfg_t``
     - pending settings, stable while ``APPLY_BUSY`` is set
   * - ``i_apply_done``
     - in
     - 1
     - apply tag at the output of the last unit that carries it
   * - ``o_tap_wr``
     - out
     - 1
     - tap write strobe, one cycle
   * - ``o_tap_bank``
     - out
     - 1
     - bank of the tap write
   * - ``o_tap_index``
     - out
     - 5
     - tap index of the write, 25 is ``p``
   * - ``o_tap_wdata``
     - out
     - 32
     - tap write data in the ``TAP_WDATA`` format
   * - ``i_active_bank``
     - in
     - 1
     - active tap bank
   * - ``o_snap_req``
     - out
     - 1
     - snapshot request, held until ``i_snap_done``
   * - ``i_snap_done``
     - in
     - 1
     - snapshot taken, one cycle
   * - ``o_snap_index``
     - out
     - 5
     - snapshot read index, the ``SNAP_INDEX`` register
   * - ``i_snap_data``
     - in
     - 32
     - snapshot entry ``o_snap_index``, combinational
   * - ``i_clip_count``
     - in
     - ``CLIP_INC_W``
     - clipped samples in this block
   * - ``i_floor_count``
     - in
     - ``FLOOR_INC_W``
     - samples clamped at the log floor in this block
   * - ``i_lost_valid``
     - in
     - 1
     - one pulse per gap
   * - ``i_drop``
     - in
     - 1
     - block dropped at the output buffer
   * - ``i_slip``
     - in
     - 1
     - tap guard slip
   * - ``i_mode_change``
     - in
     - 1
     - LMS mode change
   * - ``i_tap_sat``
     - in
     - 1
     - tap accumulator saturated
   * - ``i_agc_gain``
     - in
     - 12
     - AGC gain in use, unsigned 4.8
   * - ``i_carrier_level``
     - in
     - 10
     - carrier estimate in use, signed 3.7
   * - ``i_mse``
     - in
     - 16
     - running MSE
   * - ``i_snr_db``
     - in
     - 16
     - SNR estimate, signed 8.8
   * - ``i_cpr_phase``
     - in
     - 12
     - phase tracker angle
   * - ``i_dd_mode``
     - in
     - 1
     - LMS in decision-directed mode
   * - ``i_lms_z2``
     - in
     - 24
     - long-span running mean of ``|z|^2`` from the LMS engine
   * - ``i_lms_z4``
     - in
     - 32
     - long-span running mean of ``|z|^4`` from the LMS engine
   * - ``o_cdc_coef_wr``
     - out
     - 1
     - coefficient write strobe, one cycle
   * - ``o_cdc_coef_bank``
     - out
     - 1
     - bank of the coefficient write
   * - ``o_cdc_coef_index``
     - out
     - ``CDC_INDEX_W``
     - bin of the coefficient write
   * - ``o_cdc_coef_wdata_i``, ``o_cdc_coef_wdata_q``
     - out
     - 12 each
     - coefficient written, signed 2.10
   * - ``o_cdc_coef_rd_bank``
     - out
     - 1
     - read bank, the ``CDC_INDEX.BANK`` flop
   * - ``o_cdc_coef_rd_index``
     - out
     - ``CDC_INDEX_W``
     - read bin, the ``CDC_INDEX.INDEX`` flop
   * - ``i_cdc_coef_rdata_i``, ``i_cdc_coef_rdata_q``
     - in
     - 12 each
     - coefficient at the read address of the previous cycle, from a flop
   * - ``i_cdc_active_bank``
     - in
     - 1
     - coefficient bank in use
   * - ``i_cdc_sat``
     - in
     - 1
     - an H product of the valid block leaving the compensator saturated
   * - ``o_irq``
     - out
     - 1
     - interrupt, registered

``i_pprot`` of the top is not connected to the unit, because the register
map does not depend on it.

APB timing
----------

A transfer completes in its access cycle, the cycle with ``i_psel``,
``i_penable`` and ``o_pready`` high. We call that cycle ``A`` below. A write
takes effect at the rising edge that ends cycle ``A``, so the new value is
seen from cycle ``A+1``. ``o_prdata`` and ``o_pslverr`` are combinational and
valid only in cycle ``A``. A read returns the register state of cycle ``A``,
which is the state left by the edge that ended cycle ``A-1``. Outside an
access cycle both are zero.

``o_pready`` is ``pready_r & i_rst_n``, where ``pready_r`` is cleared by every
edge that samples ``i_rst_n`` low and set by every other edge. It is
therefore low in every cycle with ``i_rst_n`` low and in the first cycle
after ``i_rst_n`` rises.

Byte strobes apply to every writable register. A byte whose strobe is low
keeps its old value in RW and SH registers, takes no action in ``CMD``, and
clears nothing in ``IRQ_STATUS``. A clamped field is clamped only when a
byte that holds it is written, and the clamp acts on the field value after
the byte merge.

The transfer ends with ``o_pslverr`` high, read data zero and no state
change in these cases:

* the address is not in the register map (reads and writes)
* a write to an RO register (``ID``, ``BUILD``, ``STATUS``, ``SNAP_DATA``,
  the counters and the monitors)
* a refused tap write (see Tap writes)
* a refused coefficient write (see Coefficient access)
* ``CDC_CTRL``, ``CDC_INDEX`` or ``CDC_DATA`` in a build with ``CDC = 0``

A read of a WO register (``CMD``, ``TAP_WDATA``) returns zero without an
error. Reserved bits read as zero.

Settings and apply
------------------

Each SH register is a shadow that a write changes at once. On a write to
``CMD`` with ``APPLY`` set in an accepted byte 0 in cycle ``A``, and with
``APPLY_BUSY`` clear in cycle ``A``:

* the pending set ``o_cfg`` takes the shadow values of cycle ``A`` and
  changes at the edge that ends cycle ``A``
* ``o_apply`` is high in cycle ``A+1`` and low in every other cycle, so the
  ingress joins the tag to the ADC block slot it samples at the edge that
  ends cycle ``A+1``
* ``STATUS.APPLY_BUSY`` reads 1 from cycle ``A+1``

``APPLY_BUSY`` clears at the edge that ends the cycle with ``i_apply_done``
high. Let ``T_TAG`` be the number of cycles from ``o_apply`` high to
``i_apply_done`` high. It is the sum of the unit latencies from the ingress
input to the demapper output, with the reconstruction units at ``RLANES``
lanes:

.. list-table::
   :header-rows: 1

   * - Unit
     - Latency (cycles)
   * - ingress
     - 4
   * - interpolator (low-CSPR build only)
     - ``ceil(3/LANES) + 4``
   * - log
     - 5
   * - Hilbert
     - ``ceil(31/RLANES) + 4``
   * - field
     - 5
   * - carrier
     - 1
   * - NCO
     - 8
   * - decimator (low-CSPR build only)
     - ``ceil(3/(2·LANES)) + 4``
   * - compensator (CDC builds only)
     - ``cdc_latency(LANES, 48)`` of ``bqk_cdc_pkg``
   * - FFE
     - 7
   * - phase tracker
     - 4
   * - demapper
     - 4

``T_TAG`` is therefore 43 cycles at 140 lanes and 45 at 14 lanes in the
2-sps build, and 53 at 140 lanes and 54 at 14 lanes in the low-CSPR build.
A CDC build adds the compensator latency, and the design notes give its
totals (section Latency).
``APPLY_BUSY`` is high for ``T_TAG + 1`` cycles, from cycle ``A+1`` to
cycle ``A+1+T_TAG``, and a read in cycle ``A+T_TAG+2`` or later sees it
clear.

An APPLY in a cycle with ``APPLY_BUSY`` set is ignored. It changes neither
the pending set nor the tag and sets ``IRQ_STATUS.APPLY_IGNORED``. This
includes an APPLY in the cycle that ``i_apply_done`` is high. ``i_apply_done``
while ``APPLY_BUSY`` is clear has no effect.

The shadows, the pending set, ``o_apply`` and ``APPLY_BUSY`` are reset by
``i_rst_n`` only. The pending set resets to the reset values of the shadows.

Write clamps
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Written value ``v``
     - Stored value
   * - ``AGC_CTRL.LOOP_SHIFT``
     - ``v < 3``
     - 3
   * - ``CARRIER_CTRL.LOOP_SHIFT``
     - ``v < 2``
     - 2
   * - ``CPR_CTRL.KP_SHIFT``
     - ``v < 3``
     - 3
   * - ``CPR_CTRL.KI_SHIFT``
     - ``v < max(KP_SHIFT + 4, 8)``, with the stored ``KP_SHIFT``
     - ``max(KP_SHIFT + 4, 8)``
   * - ``LMS_CTRL.STEP_K``
     - ``v < 6`` or ``v > 16``
     - 6 or 16
   * - ``GUARD_CTRL.THRESH``
     - ``v < 48``
     - 48
   * - ``GUARD_CTRL.HOLDOFF``
     - ``v < D_LMS``
     - ``D_LMS``
   * - ``LOG_FLOOR``
     - ``v = 0``
     - 1
   * - ``LOG_FLOOR``
     - ``v > 2047``
     - 2047

``LMS_K16``, ``LMS_K64`` and ``CDC_CTRL`` have no clamp. A threshold pair
with ``ENTER`` above ``EXIT`` is stored as written. ``CDC_CTRL`` exists only
when ``CDC = 1``. In the other builds its shadow bit stays at zero, so
``cfg.cdc.bank_sel`` is constant.

The stored value is what a read returns and what an APPLY copies. The loop
shift limits are the smallest values at which the gain and carrier loops are
stable with their loop delays of 7 and 5 blocks (see the Ingress and AGC and
the Carrier removal notes, section Loop gain and stability). The
``CPR_CTRL`` limits keep the phase tracker inside its stable region at a
loop delay of 12 blocks (see the Phase tracker notes, section Loop delay).
Both ``CPR_CTRL`` clamps act on every write to ``CPR_CTRL``, on the word
after the byte merge, and the ``KI_SHIFT`` limit uses the ``KP_SHIFT`` after
its own clamp. A write of byte 0 alone can therefore raise ``KI_SHIFT``,
which is the one exception to the rule that a field is clamped only when a
byte that holds it is written. The reset value ``0x0A04`` (``KP_SHIFT = 4``,
``KI_SHIFT = 10``) is inside the region. We clamp
``LOG_FLOOR`` at 2047 as well, because the log unit compares it with a
signed 12-bit intensity and a larger code would act as a negative floor.

Soft reset
----------

``o_soft_rst`` is the ``CTRL.SOFT_RST`` flop itself, so the datapath is in
soft reset from cycle ``A+1`` of the write that sets the bit to cycle ``A``
of the write that clears it. ``STATUS.SOFT_RST`` reads the same flop. Nothing
in the unit is reset by the soft reset.

Tap writes
----------

A write to ``TAP_WDATA`` in cycle ``A`` merges the strobed bytes into the
``TAP_WDATA`` holding register. It is accepted when all of these hold in
cycle ``A``:

* ``TAP_INDEX.BANK`` differs from ``i_active_bank``
* ``APPLY_BUSY`` is clear
* ``TAP_INDEX.INDEX`` is 25 or less

An accepted write drives ``o_tap_wr`` high in cycle ``A+1`` with
``o_tap_bank`` and ``o_tap_index`` from ``TAP_INDEX`` and ``o_tap_wdata``
equal to the merged word. A refused write ends with ``o_pslverr``, leaves the
holding register unchanged and raises no ``o_tap_wr``. A write with every
strobe low is still a tap write, with the old holding register as data.

Coefficient access
------------------

This section applies when ``CDC = 1``. ``CDC_INDEX`` holds ``INDEX``
(``CDC_INDEX_W`` bits, the upper bits of the field are not stored) and
``BANK``. Both drive the read address of the compensator banks directly, and
the bank returns the coefficient at that address one cycle later from a
flop. The address changes only at the edge that ends an access cycle, and
the next access cycle is at least two cycles later, so the read data seen
in any access cycle belongs to the current address. No wait state is
needed.

A ``CDC_DATA`` access in cycle ``A`` is accepted when it is a read, or a
write with both of these in cycle ``A``:

* ``CDC_INDEX.BANK`` differs from ``i_cdc_active_bank``
* ``APPLY_BUSY`` is clear

An accepted write merges the strobed bytes into the coefficient read at the
current address, so a byte with its strobe low keeps the stored value. It
drives ``o_cdc_coef_wr`` high in cycle ``A+1`` with ``o_cdc_coef_bank``,
``o_cdc_coef_index`` and the two halves of the merged word, and the bank
takes them at the edge that ends cycle ``A+1``. Every accepted access
increments ``INDEX`` at the edge that ends cycle ``A``, wrapping from
``CDC_N - 1`` to 0. A refused write ends with ``o_pslverr`` and changes
neither the bank nor ``INDEX``.

The write lands one cycle after the index has moved on, so a read of the
bin just written is at least ``CDC_N`` accesses or one ``CDC_INDEX`` write
later, and always sees the new value. An assertion checks that no access
meets a write to its own address in the cycle before.

``i_cdc_active_bank`` cannot change between the check in cycle ``A`` and
the write in cycle ``A+1``. The compensator changes the bank in use only in
the cycle after the apply tag enters it, which happens while ``APPLY_BUSY``
is set, and a write is refused then.

Kernel bank access
------------------

This section applies when ``VOLTERRA = 1``. ``KERNEL_INDEX`` holds ``INDEX``
(4 bits) and ``BANK`` and drives ``o_kernel_rd_bank`` and
``o_kernel_rd_index``. The tap bank returns the entry on ``i_kernel_rdata``
from its registers in the same cycle, and a ``KERNEL_DATA`` read returns it.
A ``KERNEL_DATA`` write in cycle ``A`` is accepted when ``KERNEL_INDEX.BANK``
differs from ``i_active_bank`` and ``APPLY_BUSY`` is clear. It merges the
strobed bytes into ``i_kernel_rdata`` and drives ``o_kernel_wr`` high in cycle
``A+1`` with ``o_kernel_bank``, ``o_kernel_index`` and the merged word. Every
accepted access increments ``INDEX`` at the edge that ends cycle ``A``,
wrapping from 15 to 0. A refused write ends with ``o_pslverr`` and changes
neither the bank nor ``INDEX``. The active bank changes only with a swap,
which needs ``APPLY_BUSY``, so it cannot change between the check and the
write.

``i_kernel_sat`` sets ``IRQ_STATUS.KERNEL_SAT`` and ``STATUS.KERNEL_SAT``.
The status bit is a flop that only ``i_rst_n`` clears. ``SNAP_INDEX`` has six
bits in this build, and ``SNAP_DATA`` returns ``i_ksnap_data`` for 32 to 47,
with ``o_ksnap_index`` the low four bits. ``KERNEL_CTRL`` is a shadow like
the others, and its pending copy leaves on ``o_vol_cfg``. When
``VOLTERRA = 0`` the three registers are unmapped, the port outputs are zero
and ``IRQ_STATUS`` and ``IRQ_ENABLE`` have eight bits.

Snapshot
--------

A write to ``CMD`` with ``SNAPSHOT`` set in cycle ``A`` while ``SNAP_BUSY``
is clear raises ``o_snap_req`` from cycle ``A+1``. ``o_snap_req`` and
``STATUS.SNAP_BUSY`` stay high up to and including the cycle with
``i_snap_done`` high, and clear at the edge that ends it. The same edge sets
``IRQ_STATUS.SNAP_DONE``. A ``SNAPSHOT`` while ``SNAP_BUSY`` is set is
ignored, and so is ``i_snap_done`` while it is clear.

``o_snap_index`` is the ``SNAP_INDEX`` register. A read of ``SNAP_DATA``
returns ``i_snap_data`` in the access cycle, or zero when ``SNAP_INDEX`` is
above 25.

Counters
--------

Each of the six counters is 32 bits and adds its increment input at every
edge:

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment
     - Driven by
   * - ``CLIP_COUNT``
     - ``i_clip_count``
     - ingress ``o_clip_count``
   * - ``FLOOR_COUNT``
     - ``i_floor_count``
     - log ``o_floor_count``
   * - ``LOST_VALID_COUNT``
     - ``i_lost_valid``
     - ingress ``o_lost_valid``
   * - ``DROP_COUNT``
     - ``i_drop``
     - output buffer ``o_drop``
   * - ``SLIP_COUNT``
     - ``i_slip``
     - LMS engine ``o_slip``
   * - ``MODE_CHANGE_COUNT``
     - ``i_mode_change``
     - LMS engine ``o_mode_change``

Each increment input is the unit's output port in the same cycle, with no
register between them.

With ``inc`` the increment in cycle ``c``, the counter after the edge that
ends cycle ``c`` is ``inc`` when ``CMD.CLEAR_COUNTERS`` is written in cycle
``c``, and ``min(count + inc, 2^32 - 1)`` otherwise. A read in cycle ``c``
returns the count before that edge. The units gate their increments, so the
counters need no valid or soft reset input.

Interrupts
----------

The sources of ``IRQ_STATUS`` are, bit by bit: ``i_lost_valid``, ``i_drop``,
``i_slip``, ``i_snap_done`` while ``SNAP_BUSY`` is set, ``i_tap_sat``,
``i_mode_change``, an ignored APPLY, ``i_cdc_sat`` and ``i_kernel_sat``.
Each source input is the unit's output port in the same cycle, with no
register between them: ``i_tap_sat``, ``i_kernel_sat`` and ``i_snap_done``
are ``o_tap_sat``, ``o_kernel_sat`` and ``o_snap_done`` of the tap bank,
``i_cdc_sat`` is ``o_sat`` of the compensator, and ``i_lost_valid``,
``i_drop``, ``i_slip`` and ``i_mode_change`` are the ports of the counter
table above. The ignored APPLY is formed in the register file. Bit
7 is masked out of ``IRQ_STATUS`` and ``IRQ_ENABLE`` when ``CDC = 0`` and bit
8 when ``VOLTERRA = 0``, so they can never be set there. Each byte of the
written data acts only with its strobe. At the edge that ends cycle ``c`` each bit becomes

``status = (status & ~clear) | source``

where ``clear`` is the written data of a W1C write to ``IRQ_STATUS`` in cycle
``c``, byte by byte with its strobe, and ``source`` is the source in cycle ``c``.
A source therefore wins over a clear in the same cycle. ``o_irq`` is a flop
loaded from the next values of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so in every
cycle ``o_irq`` equals ``|(IRQ_STATUS & IRQ_ENABLE)`` of the same cycle.

Monitors
--------

``AGC_GAIN``, ``CARRIER_EST``, ``MSE``, ``SNR_DB``, ``CPR_PHASE``, ``LMS_Z2``,
``LMS_Z4``, ``STATUS.DD_MODE``, ``STATUS.MODE_HOLD``, ``STATUS.ACTIVE_BANK``
and ``STATUS.CDC_BANK`` return their inputs in the access cycle,
zero-extended. ``STATUS.CDC_BANK``
reads zero when ``CDC = 0``. The units update these once per valid block and
set their reset values.

Each monitor input is the unit's output port in the same cycle, with no
register between them, so a read in cycle ``A`` returns the port as it is
in cycle ``A``:

.. list-table::
   :header-rows: 1

   * - Register
     - Driven by
   * - ``AGC_GAIN``
     - ingress ``o_gain``
   * - ``CARRIER_EST``
     - carrier ``o_level``
   * - ``MSE``, ``SNR_DB``
     - MSE ``o_mse``, ``o_snr_db``
   * - ``CPR_PHASE``
     - phase tracker ``o_theta``
   * - ``LMS_Z2``, ``LMS_Z4``
     - LMS engine ``o_z2_mean``, ``o_z4_mean``
   * - ``STATUS.DD_MODE``, ``STATUS.MODE_HOLD``
     - LMS engine ``o_dd_mode``, ``o_mode_hold``
   * - ``STATUS.ACTIVE_BANK``
     - tap bank ``o_active_bank``
   * - ``STATUS.CDC_BANK``
     - compensator ``o_active_bank``