NCO mixer
=========

The NCO (``bqk_nco``) shifts the field to baseband by the programmed
frequency ``F``, in turns per ADC sample times 2^32. The lanes of the unit
are the reconstruction lanes, so in the low-CSPR build a lane is half an ADC
sample apart from the next and steps the phase by ``F/2``. We keep that step
exact with ``X`` extra fraction bits (``X = 0`` in the 2-sps build and 1 in
the low-CSPR build), so the phase word has ``W = 32 + X`` bits in units of
2^-W turn. ``F`` is a signed offset from -0.5 to just under 0.5 turn per
ADC sample, and sign-extended to ``W`` bits it is the step per
reconstruction lane in those units. Zero extension would be wrong for a
negative ``F``, because it adds half a turn to every odd lane.

The unit keeps one block phase ``θ``. Lane ``r`` of a block uses ``θ +
r·F``, where every ``r·F`` is a constant shift-and-add of ``F``, and ``θ``
advances by ``LANES·F`` in every block slot, with ``LANES`` the unit's own
lane count (``RLANES`` in the top). In turns that is ``LANES·F·2^-W``, which
is ``L_ADC·F·2^-32`` per block in both builds, with ``L_ADC = LANES/2^X``
the ADC lane count of the top. The rotation by ``e^(-j2π·phase)`` uses three
real multiplies per lane.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_valid``, ``i_apply``
     - in
     - 1
     - block valid and tag
   * - ``i_i``, ``i_q``
     - in
     - ``LANES·10``
     - field without carrier, signed 3.7
   * - ``i_cfg``
     - in
     - ``nco_cfg_t``
     - pending settings (``freq``, 32 bits)
   * - ``o_valid``, ``o_apply``
     - out
     - 1
     - block valid and tag of the block on ``o_i``
   * - ``o_i``, ``o_q``
     - out
     - ``LANES·10``
     - baseband, signed 3.7

The latency is 8 cycles: the lane products, the lane phase, three stages of
``bqk_sincos``, the pre-adds, the three products and the final sums with
rounding. The lane products ``r·F`` and the block step ``LANES·F`` are held
as a sum and a carry word, so the first stage has no carry chain and the
carry-propagate add is done once, with ``θ``, in the lane phase stage.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LANES``
     - multiple of 14
     - lanes of the unit, ``RLANES`` in the top
   * - ``LOW_CSPR``
     - 0 or 1
     - the build, sets ``X``

Phase
-----

All phase arithmetic is modulo 2^W. For the block slot at the input in
cycle ``t``:

* ``F(t)`` is the pending ``freq``, sign-extended from 32 to ``W`` bits, if
  the slot carries the tag, and else ``F(t-1)``. ``F`` resets to 0 with ``i_rst_n``, and ``F(t) = 0`` in every
  cycle where ``i_rst_n`` is low.
* ``θ(t) = 0`` if ``i_rst_n`` is low or ``i_soft_rst`` is high in cycle
  ``t``, and else ``θ(t) = θ(t-1) + LANES·F(t-1)``.
* Lane ``r`` uses ``φ_r = θ(t) + r·F(t)`` and the rounded phase ``p_r =
  floor((φ_r + 2^(W-15)) / 2^(W-14)) mod 2^14``.

In the low-CSPR build lane ``r = 2l`` is ``l·F·2^-32`` turns from ``θ``,
the phase step of ``l`` ADC samples, and lane ``2l + 1`` lies exactly
halfway to the next one. ``θ`` itself is not the angle that the 2-sps
build would use for the same block, because ``θ`` restarts at a soft reset
and the block reaches the NCO at a different latency after it in the two
builds.

``θ`` advances in every slot, valid or not, so the phase follows time through
a gap. A new ``F`` applies to every lane of the tagged slot, and the phase
step from lane ``LANES-1`` of the slot before to lane 0 of the tagged slot is
the old ``F``, so the phase is continuous.

Rotation
--------

``bqk_sincos`` runs with ``PHASE_W = 14`` and ``OUT_W = 14`` (1.0 = 4096, see
the field synthesis notes for the exact table arithmetic) and gives ``c =
cos(2π p_r / 2^14)`` and ``s = sin(2π p_r / 2^14)``. With ``a = i_i`` and
``b = i_q``:

#. ``k1 = c·(a + b)``, ``k2 = a·(-s - c)``, ``k3 = b·(c - s)``, exact, in
   units of 2^-19.
#. ``o_i = min(max(floor((k1 - k3 + 2^11) / 2^12), -512), 511)``.
#. ``o_q = min(max(floor((k1 + k2 + 2^11) / 2^12), -512), 511)``.

The sums are exact, so ``k1 - k3 = a·c + b·s`` and ``k1 + k2 = b·c - a·s``,
which is ``(a + jb)·e^(-j2πp/2^14)``.

Settings
--------

``freq`` resets to 0 with ``i_rst_n`` and is kept through a soft reset. The
tagged slot is the first to use the new value.
