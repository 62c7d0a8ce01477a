Bryozoan-NNEQ microarchitecture
===============================

This note gives the internal contracts between the units. What is visible at
the ports and registers is in the interface specification, and the two must
agree.

.. code-block:: text

   s_axis ──> bnq_in ──> bnq_mimo ──> bnq_cpr ──> bnq_mlp ──> bnq_out ──> m_axis
              cutter      window        NCO, FD      window      add, 10-bit
              AGC         2x2 taps      BPS, unwrap  96 tiles    release after L
                            ^  │ regressor  │ decisions   ^
                            │  v            v             │
                           bnq_adapt <──────┘          bnq_wmem (2 banks)
   APB ──> bnq_csr (shadow, pending, two settings sets) ──> every unit
           bnq_mon (counters, estimates in bnq_mon_est, snapshots in bnq_mon_snap)

Slot bus
--------

Units pass slots with ``<unit>_valid``, ``<unit>_tag`` and data. There is no
back-pressure anywhere, and every unit emits at most one slot per clock. Each
unit emits exactly one output slot for each input slot, data or pad, in order,
with the tag unchanged. Nothing is lost or duplicated.

=====  ===========  ===========================================================
Bit    Name         Meaning
=====  ===========  ===========================================================
0      ``PAD``      Drain slot after a ``tlast`` or at the start of the drain
                    of the datapath reset. Data is zero, it never reaches an
                    output beat and no loop counts it
1      ``EPOCH``    Epoch parity, selects ``csr_cfg0`` or ``csr_cfg1``
2      ``SEG``      Segment parity. The windows of ``bnq_mimo`` and ``bnq_mlp``
                    mask values whose parity differs from their centre's.
                    ``bnq_cpr_bps`` counts segments from ``SSTART`` and
                    ``ESTART`` instead
3      ``SOF``      First slot of a beat with frame start
4      ``BEAT``     First slot of an input beat
5      ``LAST``     Last slot of an honoured ``tlast`` beat
6      ``ESTART``   First data slot of an epoch, and the first data slot after
                    either reset
7      ``SSTART``   First data slot of a stream
8      ``SNAP``     First slot of the beat that takes the armed snapshot
=====  ===========  ===========================================================

Data layouts, with lanes past the mode's width zero:

- ``in_data`` (AGC output): sample ``k`` (0..7), polarization ``p``, component
  ``c`` (0 I, 1 Q) at ``[((2k + p) 2 + c) 10 +: 10]``.
- ``mimo_data``, ``cpr_data``, ``mlp_lin``, ``mlp_corr``: symbol lane ``i``
  (0..3), polarization ``p``, component ``c`` at ``[((2i + p) 2 + c) 12 +: 12]``.
- ``mimo_regr``: tap ``k`` (0..14), polarization ``p``, component ``c`` of the
  lane-0 regressor ``x_p[2m + 7 - k]`` at ``[((2k + p) 2 + c) 10 +: 10]``.
- ``adapt_taps``, ``csr_taps0``, ``csr_taps1``: filter ``f`` (0 XX, 1 XY, 2 YX,
  3 YY), tap ``k``, component ``c`` at ``[((15f + k) 2 + c) 12 +: 12]``.
- ``cpr_fb_ref``: polarization ``p``, component ``c`` at ``[(2p + c) 12 +: 12]``.

Settings sets
-------------

``bnq_csr`` keeps two settings sets. Each has a settings word (``csr_cfg0``,
``csr_cfg1``) laid out by the ``BNQ_CFG_`` offsets, and the sixty taps
(``csr_taps0``, ``csr_taps1``). Every pipeline stage selects the set named by
the ``EPOCH`` bit of the slot it holds. At acceptance the pending set, taps
included, is written into the set of the other parity. Acceptance needs
``BUSY`` low, which means every slot of that parity has left the engine, so a
set never changes under a slot that uses it.

The taps are carried in the sets although the shadow taps are locked while
``BUSY`` is set. The lock covers a landing, but the first data slot after
either reset loads the taps at any later time, and it must get the taps of its
epoch and not taps written since. Both sets reset to the reset taps, which are
therefore in force after ``rst_n`` until a commit lands.

``bnq_top`` drives ``mode_rate`` from the ``RATE`` field of the set named by
``csr_epoch``, so it changes in the cycle after the landing beat arrives.

``RESTART`` of a set applies at its ``ESTART`` slot. Each unit with loop state
also keeps a flag that either reset clears. At the first data slot after a
reset the unit loads its loop state from the settings as for ``RESTART``.

Landing
  ``csr_land_ok`` is high while a commit is pending and no change is in
  flight. ``bnq_in`` decides the landing when a frame-start beat arrives, tags
  that beat with the new parity (``~csr_epoch``) and pulses ``in_land`` in the
  same cycle. ``bnq_csr`` flips ``csr_epoch`` at that edge. If the beat is
  later replaced by a newer frame-start beat, the newer one carries the mark.

Epoch done
  ``bnq_mlp`` raises ``mlp_done`` on the slot that completes an epoch change:
  the ``ESTART`` slot when it does not reload, otherwise the last slot of the K
  window. ``bnq_out`` pulses ``out_epoch_done`` when it releases the beat
  holding that slot. ``bnq_csr`` clears the in-flight state at that pulse.
  The first data slot after either reset carries ``ESTART`` too, so it reports
  done when the network does not reload, although it ends no change.
  ``bnq_csr`` ignores that one report unless ``in_fresh`` showed that the first
  beat after the reset landed a change.

Taps
----

``bnq_mimo`` pulses ``mimo_take`` with ``mimo_take_tag`` in the cycle ``t`` in
which a slot's window is complete, and gives ``mimo_regr`` for it in the same
cycle. The multiply of that slot uses ``adapt_taps`` as it is in cycle ``t+1``.
``bnq_adapt`` changes ``adapt_taps`` only at the edge that ends a cycle with a
take, when that slot is due a load or an update. A Y rebuild after a
singularity lands as part of its block's update. Pads are taken and ignored by
``bnq_adapt``.

``bnq_adapt`` pairs each data slot's ``mimo_data`` lane 0 with its regressor in
slot order. A slot of an epoch with ``DD.EN`` first waits for its
``cpr_fb_ref``, which gives the DD error. ``cpr_fb_ref`` of a pad or of an
epoch without ``DD.EN`` is not used.

Release
-------

``bnq_out`` keeps a free-running 16-bit cycle count ``out_time``. ``bnq_in``
records ``out_time`` when a beat arrives and gives it on ``in_stamp`` when the
beat enters the cutter and can no longer be dropped. ``bnq_out`` queues the
stamps, assembles beats from data slots (``BEAT`` starts one, 4/S slots make
one), and releases a beat when ``out_time`` reaches its stamp plus 128. A beat
not complete by then leaves when it is, with ``out_late``.

The 16-bit wait wraps after 2^15 cycles, which a source that pauses in
mid-stream can exceed while the beats before the pause wait for their
look-ahead. Each stamp-queue entry therefore has two age bits that follow a
tick every 2^14 cycles. A stamp clears its entry's bits, and an entry that has
seen two ticks is released as late as soon as it is complete, whatever its
wrapped wait says.

Weight reload
-------------

``bnq_mlp`` pulses ``mlp_load_req`` with ``mlp_load_bank``. ``bnq_wmem`` then
holds ``wmem_load_busy`` and streams the 64 words in address order, one per
clock, on ``wmem_load_valid``, ``wmem_load_addr`` and ``wmem_load_data``. APB
reads of that bank wait meanwhile.

Register side ports
-------------------

``bnq_csr`` decodes APB and forwards:

- bank accesses to ``bnq_wmem``: ``csr_wm_req`` for one cycle with
  ``csr_wm_write``, ``csr_wm_addr`` (bit 11 bank, 10:5 word, 4:2 lane) and
  ``csr_wm_wdata``, answered by a one-cycle ``wm_ack`` with ``wm_rdata``. Lock
  checks are made in ``bnq_csr`` before the request;
- counter and monitor accesses to ``bnq_mon``: ``csr_mon_addr`` is the word
  index from 0x100 and ``csr_tap_word`` the word index in the tap snapshot
  page. ``mon_rdata`` (counters, estimates and snapshot fields) and
  ``mon_tap_rdata`` (tap snapshot) follow them combinationally.
  ``csr_mon_write`` marks the completing write with ``csr_mon_wdata``, and
  ``csr_snap`` is high in the cycle after a ``CTRL`` write with ``SNAP`` set.

``bnq_csr`` is built of ``bnq_csr_apb`` (transfers, decode, read data, bank
requests), ``bnq_csr_regs`` (control, shadow, shape, tap and error registers,
the commit checks and the two settings sets) and ``bnq_csr_epoch`` (acceptance,
pending and in-flight changes, bank locks and the datapath reset status).

Units report clipped values per cycle on their ``*_sat_*`` ports (count of
clipped real values that cycle, data slots only). ``bnq_mon`` adds them into
the counters. Each port is as wide as the largest count of one cycle (120 tap
clamps at a block end on ``adapt_sat_loop``, the hidden and output layers of
the whole array on ``mlp_sat_hid`` and ``mlp_sat_out``), so no count is
carried into a later cycle.

Monitor
-------

``bnq_mon`` holds the counters and two sub-units, ``bnq_mon_est`` for the
estimates and ``bnq_mon_snap`` for the snapshot. Each part returns 0 for the
words it does not hold, and ``bnq_mon`` ORs the three into ``mon_rdata``.

``bnq_out`` gives, with each beat on ``m_axis``, its ``out_beat_epoch`` and
``out_beat_estart`` (the beat holds an ``ESTART`` slot). ``bnq_mon_est`` takes
the beat in the cycle it leaves, slices it with the constants of that epoch's
set, and keeps a 40-bit block sum per polarization. The results of a block
are in the registers 7 cycles after its last beat: slicing, squares, two
adder stages, normalization, the ratio ``R`` and the SNR and EVM step.

A snapshot follows its slot through the engine. ``bnq_mon_snap`` holds
``mon_snap_arm`` while armed, and ``bnq_in`` pulses ``in_snap`` when an arriving
beat takes the mark, which it keeps as the ``SNAP`` tag of the beat's first
slot. Each unit raises a strobe when that slot passes the point where the
interface specification defines a field: ``mimo_snap`` with ``mimo_taps_used`` (the masked taps of
multiply stage 1), ``cpr_snap_nco`` with ``cpr_snap_theta`` and
``cpr_snap_freq`` (NCO stage 1), and ``cpr_snap_unw`` with ``cpr_snap_u``
(the unwrapping state before the slot updates it). ``SNAP_DONE`` is set at the
edge that stores the last of the three.

Resets
------

``bnq_rst_sync`` releases ``rst_n``. ``bnq_csr``, ``bnq_wmem`` and ``bnq_mon``
run on that reset. ``bnq_mon_snap`` watches ``csr_dp_rst_n`` to disarm a
snapshot when the datapath reset starts. ``csr_dp_rst_n`` is a flop in
``bnq_csr``, low while the synchronized reset is low, in the first cycle after
it rises, and while ``CTRL.DP_RESET`` is 1.

``bnq_rst_drain`` turns it into the reset of the datapath units,
``drain_dp_rst_n``. Take ``t`` as the cycle of the write that sets
``CTRL.DP_RESET``, so that ``csr_dp_rst_n`` falls in cycle ``t+1``, and ``c`` as
the cycle of the write that clears it. The unit raises ``drain_hold`` in cycle
``t+1``, lets the datapath run to cycle ``t+256``, and holds ``drain_dp_rst_n``
low from cycle ``t+257`` until ``csr_dp_rst_n`` is high again, for at least
two cycles. ``drain_hold`` falls with that reset, in cycle
``max(t+259, c+2)``. Meanwhile ``bnq_in`` takes no beat, drops the waiting
beat and a beat whose first slot would leave the cutter in a hold cycle, and
sends the drain pads of a ``tlast`` once the cutter is free, and ``bnq_out``
releases no beat. The 256 cycles cover L for the last beat plus the decision
delay, update and singularity check of the adaptation. ``bnq_wmem`` watches
``drain_dp_rst_n`` to abandon a reload.

A new set that comes while ``drain_hold`` is still high restarts the count from
its own write, so the rule above holds for the latest set. During the drain it
moves the reset to ``t+257`` of the new write. During the reset, the datapath
stays in reset until the new ``max(t+259, c+2)``, since nothing is left to
drain. After ``rst_n`` there is nothing to drain either, and the datapath
leaves reset two cycles after ``csr_dp_rst_n`` rises. A set in the first
cycle after ``rst_n`` comes during that reset and is handled as above.

``s_axis_tready`` is a flop in ``bnq_rst_drain`` on the synchronized reset.
Its input is the value that ready will have in the next cycle: the drain
machine idle in its next state, and ``csr_input_open_next`` from
``bnq_csr``, which is high when ``CTRL.ENABLE`` will be set and
``CTRL.DP_RESET`` clear after the write of the current cycle. Ready is
therefore high exactly when ``CTRL.ENABLE`` and ``drain_dp_rst_n`` are high
and ``drain_hold`` is low, in the same cycles as a decode of those flops
would give, and never while ``bnq_in`` is in reset. ``bnq_in`` takes it as
``drain_ready`` and uses its reset only on its own flops.

``bnq_csr_epoch`` shows the hold as ``STATUS.DP_RESET``. A flag is set by the
write that sets ``CTRL.DP_RESET`` and cleared in the first cycle with
``drain_hold`` low, and the status bit is the flag and ``drain_hold``. The
input is also held in the first cycles after ``rst_n``, and the flag keeps
that hold out of the status.

The write that clears ``CTRL.DP_RESET`` decides the in-flight state of
``bnq_csr_epoch``. When the current set enables the MLP, the state becomes the
reload, which ``out_epoch_done`` ends. Otherwise the state is kept, because
slots of the epoch before a landed change can still be in the drain, and an
acceptance would overwrite their settings set. It ends in the first cycle
with ``drain_hold`` low while the flag is still set. ``csr_busy`` masks the
flop in that cycle, so that ``BUSY`` and ``STATUS.DP_RESET`` fall together and
a commit can be accepted in that cycle. This puts ``drain_hold``, a decode of
flops, on the path to ``csr_accept``. A commit that
is pending at the clearing write cannot land before the input takes beats
again, and no change is in flight with it, so ``csr_land_ok`` needs no term
for the drain.

Control copies
--------------

A control register that would drive the registers of many copies in other
units is registered again next to them, once per group. The copies of a group
carry the ``keep`` attribute, because synthesis would otherwise merge the
equal registers back into one.

.. list-table::
   :header-rows: 1

   * - Registers
     - Copies
     - Timing
   * - ``mlp_copy_q``, ``mlp_we_q``, ``mlp_data_q``, ``mlp_position_q``,
       ``mlp_chunk_q``
     - one per group of 8 tiles (``bnq_mlp_array``)
     - The copy number is decoded from the next rate (``mlp_rate_next``), so
       the group register changes with ``mlp_rate_q`` and the register in
       each tile one cycle later. A tile takes its weights a cycle after the
       word arrives, well inside the K window.
   * - ``mlp_group_output_q``, ``mlp_group_shift_q``, ``mlp_group_round_q``,
       ``mlp_group_tanh_q``, ``mlp_group_mask_q``
     - one per group of 4 neurons, in front of its post unit
       (``bnq_mlp_array``)
     - Decoded from the next shape (``mlp_shape_next``) and registered twice,
       so the post units see the settings in the same cycle as with one
       register.
   * - ``mlp_copy_q`` of each tile
     - one per tile (``bnq_mlp_tile``)
     - Loaded every cycle from its group's copy number, so the copies of a
       group are equal and would otherwise be merged.
   * - ``adapt_grad_valid_q``, ``adapt_grad_first_q``
     - one per group of 4 gradient taps (``bnq_adapt``)
     - Loaded from stage 7 of the control word, equal to its stage 8.

Units
-----

Each unit is given below with its stages, memories and the slots it emits, in
the order of the slot stream.

Input to carrier recovery
~~~~~~~~~~~~~~~~~~~~~~~~~

bnq_top
^^^^^^^

``bnq_top`` connects the units and holds no state of its own. Its only logic
is ``mode_rate``, which selects the ``RATE`` field of ``csr_cfg0`` or
``csr_cfg1`` by ``csr_epoch``, so it is a decode of flops. ``csr_enable`` of
``bnq_csr`` is left open, and the enable reaches ``bnq_rst_drain`` as
``csr_input_open_next``. The defaults of every unit's size parameters build
the full design, and ``bnq_top`` overrides none of them.

The units run on four resets:

====================  =========================================================
Reset                 Units
====================  =========================================================
``rst_keep_n``        The bank request registers of ``bnq_csr_apb``, and the
                      streamer and register access flops of ``bnq_wmem``. In
                      the test-chip build a second synchronizer gives
                      ``tc_keep_n`` to ``bnq_tc_axi``, ``bnq_tc_play``,
                      ``bnq_tc_cap`` and the settings and run state of
                      ``bnq_tc_ctrl``
``rst_sync_n``        ``bnq_csr``, ``bnq_rst_drain``, ``bnq_wmem``, ``bnq_mon``
``drain_dp_rst_n``    ``bnq_in``, ``bnq_mimo``, ``bnq_adapt``, ``bnq_cpr``,
                      ``bnq_mlp``, ``bnq_out``, and ``bnq_wmem`` on its
                      ``dp_rst_n``
``csr_dp_rst_n``      ``bnq_rst_drain``, and ``bnq_mon`` on its ``dp_rst_n``
====================  =========================================================

Reset units
^^^^^^^^^^^

``bnq_rst_sync`` is two flops that ``rst_n`` clears asynchronously and that
shift in a one. ``rst_sync_n`` is the second flop, so it rises at the second
clock edge after ``rst_n`` rises. The unit has no parameters.

``bnq_rst_sync_keep`` is two flops that shift in a one. ``rst_n`` clears the
first asynchronously, and the second has no reset. Its output ``rst_keep_n``
is the second flop, so it changes only at a clock edge. It falls at the first
or second edge after ``rst_n`` falls (the second when the first flop clears
inside the setup window of the first edge) and rises at the second edge after
``rst_n`` rises. The flops that drive the pins of the bank memories are reset
synchronously from it, so an ``rst_n`` fall at any point of a cycle changes no
pin before the next edge. The memories that the specification keeps through
``rst_n`` are the two banks and, in the test-chip build, the playback and
capture memories. The other memories (the ``bnq_ram_1r1w`` instances of
``bnq_adapt``, ``bnq_adapt_queue``, ``bnq_cpr_bps``, ``bnq_mlp`` and
``bnq_out``) hold datapath state that ``rst_n`` discards, so they stay on the
asynchronous resets.

In the cycles between an ``rst_n`` fall and ``rst_keep_n`` the bank logic goes
on by its own rules. A read-modify-write in ``OP_DATA`` at the fall writes its
merged word at the next edge, or is cut by ``rst_keep_n`` and writes nothing.
The request registers of ``bnq_csr_apb`` (``csr_wm_req_q`` and its address,
data and direction) are on ``rst_keep_n`` as well. A request that they catch
from the APB state as it clears asynchronously reaches ``OP_DATA`` three
edges after the fall, when ``rst_keep_n`` is low, and the bank ``ce`` and
``we`` are gated with ``rst_keep_n``, so that request writes nothing. At
release the two synchronizers sample the rising ``rst_n`` in separate first
flops, so ``rst_keep_n`` and ``rst_sync_n`` rise within one edge of each
other. The first bank request after ``rst_n`` is taken into ``csr_wm_req_q``
at the second edge after ``rst_sync_n`` rises, so ``rst_keep_n`` is high at
least one edge before it. In the test-chip build the slave's first
register read is in the fourth cycle after ``tc_keep_n`` rises (one edge for
``tc_axi_live_q``, then the AR handshake and the active burst register), when
``tc_rst_n`` has been high for at least two edges. A pulse of
``rst_n`` that spans no clock edge may clear the first flop too late to be
seen, which is why the specification asks for two edges.

The general rule follows from the gate. A state that a flop on ``rst_keep_n``
catches at the first edge after the fall, from logic that ``rst_n`` cleared
between edges, must pass one more such flop before it reaches a write pin. It
then reaches the pins at the second edge or later, when ``rst_keep_n`` is
already low, and the gated ``we`` blocks it.

``bnq_rst_drain`` is a machine of three states (idle, drain, reset) with an
age count. The timing it gives is stated under Resets above. Its flops are:

==========================  ===================================================
Flop                        Contents
==========================  ===================================================
``drain_state_q``           Idle, drain or reset
``drain_age_q``             Cycles since the cycle after the latest set,
                            saturating at ``BNQ_DP_DRAIN + 1``. Reset
                            saturated, so nothing drains after ``rst_n``
``drain_armed_q``           ``csr_dp_rst_n`` of the last cycle. A set is a
                            fall of ``csr_dp_rst_n``
``drain_reset_seen_q``      The reset state held in the last cycle
``drain_dp_rst_n_q``        Next state other than reset, drives
                            ``drain_dp_rst_n``
``drain_ready_q``           Next state idle and ``csr_input_open_next``,
                            drives ``drain_ready``
==========================  ===================================================

``drain_hold`` is a decode of ``csr_dp_rst_n`` and the state flop, not a flop.
The machine leaves the reset state only after a cycle in which it already held
that state, so the datapath reset lasts at least two cycles and the bound
checkers of the datapath units see it at a sampling edge. The drain length is
``BNQ_DP_DRAIN`` in ``bnq_defs.vh``. The age count is 9 bits wide, and a
longer drain must widen it.

bnq_in
^^^^^^

``bnq_in`` takes the input beats, keeps the stream, segment and landing state,
cuts each beat into slots, tags them, adds the drain pads and scales both
polarizations in two ``bnq_agc``, one per polarization. It holds two beat
places in flops, the cutter place and the waiting place (256 data bits, 8 flag
bits and a 16-bit stamp each), and no memory. It has no size parameters.

=================  ======================  ====================================
Cycle              Registers               Work
=================  ======================  ====================================
arrival            stream state,           Accept, replace or drop, landing,
                   ``in_cut_*_q``,         segment count, ``tlast`` honoured or
                   ``in_wait_*_q``         short, beat record
cut                ``in_cut_slot_q``       One slot per cycle, tag, samples of
                                           the slot, lanes from 2S on zero
stage 1            ``in_*_s1``             Cut slot, 8-bit samples, and the
                                           ``RATE``, ``RESTART`` and AGC fields
                                           of its set
stage 2            ``agc_prod_*_s2``       Gain products
stage 3            ``agc_y_q``,            Rounded and saturated 10-bit
                   ``in_*_s3``             samples on ``in_valid``,
                                           ``in_tag``, ``in_data``
=================  ======================  ====================================

A slot leaves on ``in_valid`` 3 cycles after it is cut, in every mode. The
first slot of a beat is cut in the cycle after its arrival when the cutter is
free, and the beat takes 4/S cut cycles at the rate of its own set.

The waiting place can only be full while the cutter is busy, so it alone
decides an overrun. A replaced beat must leave no trace, so every accepted
beat saves the stream state it found (``in_snap_stream_q``,
``in_snap_count_q``, ``in_snap_seg_q``, ``in_snap_fresh_q``), and a replacing
beat starts from that saved state. The replacing beat also inherits the
landing and the snapshot mark of the beat it replaces. ``in_count_q`` counts
the beats of the segment and saturates at ``BNQ_MIN_STREAM``.

After the last slot of an honoured ``tlast`` beat the unit cuts up to
``BNQ_PADS`` pads, one in each cycle without a beat to cut, with the epoch and
segment parity of that beat. A beat taken into the cutter cancels the pads
left. ``drain_hold`` starts the same pads once per datapath reset
(``in_drained_q``), as soon as the cutter is free. The beats that a hold drops
are given under Resets above.

The events are:

================================  ===============  ============================
Port                              Cycle            Meaning
================================  ===============  ============================
``in_beat``                       arrival          Every transfer, dropped
                                                   beats included
``in_overrun``                    arrival          Transfer with the waiting
                                                   place full, one per dropped
                                                   beat
``in_land``                       arrival          The beat lands the pending
                                                   set
``in_fresh``                      arrival          No beat accepted since the
                                                   reset, from the state the
                                                   beat starts from
                                                   (combinational)
``in_snap``                       arrival          The accepted beat takes the
                                                   armed snapshot
``in_stamp_valid``, ``in_stamp``  first slot cut   ``out_time`` of the beat's
                                                   arrival
``in_short``                      first slot cut   The beat's ``tlast`` was not
                                                   honoured
``in_sat_agc``                    cycle after      Clipped AGC outputs of the
                                  ``in_valid``     slot, data slots only
``in_sat_loop``                   cycle after AGC  Gain clamps of the two
                                  stage 7          polarizations
================================  ===============  ============================

``s_axis_tready`` is ``drain_ready`` itself, so the ready is a flop and the
unit adds no term to it. Only the control flops of the unit are reset. The
beat data, stamps and samples are not.

``bnq_agc`` works on one polarization in the stages below. Stage 1 is the
cutter register of ``bnq_in``.

=======  ========================  ============================================
Stage    Registers                 Work
=======  ========================  ============================================
1        ``agc_gain_q``,           Block position (8, 16 or 32 slots by mode,
         ``agc_pend_q``,           from ``ESTART``), load, gain in use and
         ``agc_count_q``           pending gain written at the edge
2        ``agc_prod_gain_s2``,     Products with the gain in use and with
         ``agc_prod_init_s2``      ``AGC.INIT``, chosen by ``agc_load_s2``
3        ``agc_y_q``               Rounding, saturation, clip flags
4        ``agc_square_s4``         ``I^2 + Q^2`` of each sample
5        ``agc_half_s5``           Two sums of four samples
6        ``agc_power_s6``          Block power, 26 bits
7        ``agc_step_s7``           Error shifted by ``AGC.SHIFT``, new pending
                                   gain and clamp
=======  ========================  ============================================

Both products are formed and chosen in stage 2, which keeps the load decision
out of the multiplier path. At a block's last slot the gain in use takes the
pending gain, and the unit registers ``AGC.EN``, ``AGC.SHIFT``,
``AGC_TARGET`` and the pending gain for that block (``agc_block_*_q``),
because an epoch start may overwrite the pending gain before the update. The
update is written at the edge that ends stage 7 of the block's last slot,
which is before the next block ends. An epoch start marks every block end in
flight as dropped. A dropped update is still computed, so that its clamp is
counted, but it never reaches the pending gain.

bnq_mimo
^^^^^^^^

``bnq_mimo`` keeps the recent slots, takes each slot's window when it is
complete and runs the 2x2 butterfly in ``LANES`` copies of ``bnq_mimo_lane``,
one per symbol lane.

==========  ========  =========================================================
Parameter   Default   Meaning
==========  ========  =========================================================
``LANES``   4         Symbol lanes built
``TAPS``    15        Taps built per filter in each lane, the central ones
==========  ========  =========================================================

The history holds 7 slots in flops (``mimo_hist_*_q``), and the view is the
arriving slot and the history. The centre is the oldest slot not yet taken.
Its window is complete when the centre is a pad, when its look-ahead of 1, 2
or 3 newer slots (modes 4, 2 and 1) is present, or when a newer pad or a newer
slot of another segment is among them. At most three slots wait, because a
slot with three newer ones is always complete. The window holds
``2 LANES + 13`` sample instants (21), in which positions of another segment,
pads and slots not yet arrived read zero.

==========  ==========================  =======================================
Stage       Registers                   Work
==========  ==========================  =======================================
take        none                        ``mimo_take``, ``mimo_take_tag`` and
                                        ``mimo_regr`` of the centre slot,
                                        combinational from ``in_data`` and the
                                        history
1           ``mimo_win_s1``,            Window, tap mask, tag and lane mask.
            ``mimo_tapmask_s1``         ``adapt_taps`` masked to ``NTAPS``
                                        gives ``mimo_taps_used``
2 to 5      ``bnq_mimo_lane``,          Products and adder tree
            ``mimo_*_pipe_q``
6           ``mimo_*_s6``               Lanes past the mode's width zeroed,
                                        clip count, ``mimo_valid``
==========  ==========================  =======================================

The delay from the take to ``mimo_valid`` is 6 cycles in every mode. The take
is in the cycle in which the closing slot arrives on ``in_valid``, or later
while older slots wait. ``mimo_snap`` is stage 1 of a slot with ``SNAP``. The
unit reads ``RATE`` and ``NTAPS`` from the set of the centre slot.

The taps are not registered in the unit. The path runs from the live tap flops
of ``bnq_adapt`` through the tap mask into the product registers of stage 2
in one cycle. ``mimo_regr`` is written into the regressor memory of
``bnq_adapt`` in the take cycle.

``bnq_mimo_lane`` reads ``TAPS`` consecutive sample instants of the window,
starting at instant ``2 i`` for lane ``i`` at full size. For each output
polarization it forms ``2 TAPS`` complex products and adds them in 28 bits:

=======  ==================  ==================================================
Stage    Registers           Work
=======  ==================  ==================================================
2        ``lane_*_q``        Four real products per complex product
3        ``lane_*_s3``       Complex combine and sums of pairs
4        ``lane_*_s4``       Sums of four items (quads), the rounding half in
                             the last
5        ``lane_*_s5``       Sum of the quads, then shift by 10 and saturation
                             to 12 bits with clip flags
=======  ==================  ==================================================

A quad adds at least three items, so a lane built with fewer taps keeps both
adder levels of stages 4 and 5.

bnq_adapt
^^^^^^^^^

``bnq_adapt`` holds the live taps of the butterfly and adapts them from the
lane-0 symbols of the MIMO output. It works on two sides of ``bnq_mimo``. At
the take it loads or updates the live taps and writes the slot's regressor.
At the MIMO output it builds a control word for each data slot and runs the
error, gradient and accumulator pipeline. ``TAPS`` (default 15, odd) is the
number of taps built per filter, centred on tap 7. Taps left out read as zero,
as they do when ``NTAPS`` leaves them out.

====================  =========  ==============================================
Sub-unit              Copies     Work
====================  =========  ==============================================
``bnq_adapt_queue``   1          Wait queue of the slots of an epoch with
                                 ``DD.EN`` until their decision returns
``bnq_adapt_err``     2          Error of one output polarization, stages 1
                                 to 6
``bnq_adapt_switch``  1          Switch to DD, stages 4 and 5
``bnq_adapt_grad``    1          Gradient products and block sums, stages 8
                                 and 9
``bnq_adapt_tap``     1          Step, accumulators, Y rebuild and pending set,
                                 stages 10 and 11
``bnq_adapt_sing``    1          Singularity check after each block end
====================  =========  ==============================================

``bnq_adapt`` itself holds the take side, the regressor memory, the schedule
at the MIMO output (block flags, the epoch after DD and the RDE block count),
the control word pipeline, the gradient control copies and the hand-over of
updates.

Take side
  Each data-slot take counts its offset from the epoch start
  (``adapt_take_off_q``). The first data slot after a reset starts an epoch and
  loads, whatever ``RESTART`` says. A load writes every live accumulator
  (``adapt_live_q``, 28 bits, ``adapt_taps`` is bits 27:16) from the taps of
  the slot's set (``csr_taps0`` or ``csr_taps1`` by the ``EPOCH`` bit of the
  take) inside the ``NTAPS`` window and zero outside it. An update copies the
  pending set into the live taps at the take of the first slot of block
  ``b+2``, found by the block index modulo 4. An epoch start never applies an
  update, clears the pending set and steps the 4-bit epoch generation
  ``adapt_take_gen_q``.

Control word
  At the MIMO output each data slot gets a 21-bit control word, which moves
  through ``adapt_ctl_q[1]`` to ``adapt_ctl_q[10]``:

  ==========  ======  =========================================================
  Field       Bits    Meaning
  ==========  ======  =========================================================
  VALID       0       Data slot that adapts (not left out)
  ESTART      1       First slot the epoch's adaptation takes
  FIRST       2       First slot of a gradient block
  LAST        3       Last slot of a gradient block
  BLK         5:4     Block index modulo 4 from the epoch start
  EPOCH       6       Settings set
  LOAD        7       ESTART that restarts the adaptation
  RDE         8       Ring radius in place of ``CMA_R``
  DD          9       DD error, joins at stage 6
  IDX         16:10   Regressor memory entry
  GEN         20:17   Epoch generation
  ==========  ======  =========================================================

Stage 0 is the cycle in which a slot enters the error pipeline. A slot of an
epoch without ``DD.EN`` enters in its ``mimo_valid`` cycle. A slot of an epoch
with ``DD.EN`` is pushed into ``bnq_adapt_queue`` then, with its lane-0
``mimo_data``, and enters in the cycle after its ``cpr_fb_valid``.

=======  ============================  ========================================
Stage    Registers                     Work
=======  ============================  ========================================
1        ``err_sq*_s1``,               Squares of ``y``, ``d - y``
         ``err_ddr_q[1]``
2        ``err_r_s2``                  ``|y|^2``, squares of ``d - y``
3        ``err_radius_s3``,            Ring radius or ``CMA_R``, ``|d - y|^2``
         ``err_dist_q``
4        ``err_d_s4``,                 Radius minus ``|y|^2``, block sum of
         ``switch_sum_q``              ``|d - y|^2``
5        ``err_p*_s5``,                Error products, shift, switch test and
         ``switch_below_s5``           state, DD flag of the slot
6        ``err_p*_s6``                 Rounding half, then shift and
                                       saturation, or ``d - y`` for DD.
                                       Regressor read issued
7        ``adapt_e_s7``                Error, regressor (``adapt_regr_s7``),
                                       error clip count
8        ``grad_*_s8``                 Error times conjugate regressor
9        ``grad_re_q``, ``grad_im_q``  Block sums, 36 bits
10       ``tap_delta_q``               Sum shifted by ``MU_CMA`` or ``MU_DD``
                                       and clamped to 30 bits. Block end
11       ``tap_cur_q``                 Accumulators, clamped to 28 bits
=======  ============================  ========================================

Memories
  The regressor memory is a ``bnq_ram_1r1w`` of 128 words of ``40 TAPS`` bits
  (600). It is written at every data-slot take at ``adapt_wr_ptr_q`` and read
  at stage 6 at the entry the control word carries, so a slot left out at an
  epoch change leaves no hole to skip. An entry is read many cycles after it
  is written, and the 128 entries cover the slots taken while a slot of an
  epoch with ``DD.EN`` waits for its decision. ``bnq_adapt_queue`` holds a
  ``bnq_ram_1r1w`` of 128 words of 69 bits (the control word and lane 0 of
  both polarizations). It pushes at the MIMO output and pops on
  ``cpr_fb_valid`` of a data slot of an epoch with ``DD.EN``, with no full or
  empty flag, because the decisions return in slot order. The popped word and
  the registered ``cpr_fb_ref`` enter stage 0 in the next cycle.

Update schedule
  A block end is stage 10 of a slot with VALID and LAST while ``ADAPT_EN`` is
  set. The accumulators take the update at the edge that ends it, and
  ``bnq_adapt_sing`` starts when ``SING.EN`` is set. The update passes to the
  pending set (``adapt_hand_over``) once the pending set is free, the check is
  done, and no epoch of a later generation has been taken. Without ``DD.EN``
  the pending set is valid 12 cycles after the block's last slot leaves the
  MIMO, or 24 with the check. The first take of block ``b+2`` comes at least
  ``B - 5`` cycles after that exit, so the check leaves 3 cycles of margin at
  ``B = 32``. With ``DD.EN`` stage 0 also waits for the look-ahead and the
  feedback of ``bnq_cpr``, which is why DD needs the long blocks of the
  interface specification (Adaptation). A pending set that misses its take
  waits for the next block of the same index modulo 4, four blocks later, and
  holds off every later hand-over meanwhile.

An epoch start at stage 10 reloads the accumulators from the live taps
(``adapt_cur_reset``). While a singularity check still reads them, the reload
waits for its end (``adapt_reset_wait_q``), which is safe because the next
block end is at least 32 slots away.

The unit takes these settings, each from the set of the slot at that point:

=====================  ========================================================
Point                  Fields
=====================  ========================================================
take                   ``NTAPS``, ``ADAPT_BLK``, ``RESTART``, and the
                       taps on a load
MIMO output            ``ADAPT_BLK``, ``ADAPT_EN``, ``RESTART``, ``DD_EN``,
                       ``FMT``, ``CMA_BLOCKS``
queue pop              ``DD_EN`` of ``cpr_fb_tag``
stage 0                ``FMT``, ``CMA_R``, ``DEC_SHIFT``
stage 4                ``DD_THR``, ``ADAPT_BLK``
stage 5                ``DD_EN``, ``ADAPT_EN``, ``DD_HOLD``
stage 6                ``ADAPT_EN`` for the error clip count
stage 9                ``MU_CMA`` or ``MU_DD``
stage 10               ``ADAPT_EN``, ``NTAPS``, ``SING_EN``, ``SING_THR``
=====================  ========================================================

Epoch after DD
  An epoch without ``DD.EN`` after one with it leaves out its slots before
  offset 128, or 256 for 256-slot blocks, at the MIMO output. The slot at that
  offset carries ESTART, and LOAD when the set has ``RESTART``. The direct
  entry and the queue cannot then deliver a slot in the same cycle, which the
  entry mux relies on. The offsets of both sides are 14 bits and wrap every
  2^14 data slots, which keeps the block index but not the offset. The
  leave-out flag (``adapt_skip_q``) therefore clears at the slot that ends
  the left-out stretch, so that the wrapped offset cannot start it again.

RDE count
  Blocks are counted as their last slot leaves the MIMO (``adapt_blocks_q``,
  8 bits, saturating), ahead of the error pipeline, so the error of a slot
  sees every block that ended before it. The count survives an epoch start
  without ``RESTART``.

``adapt_dd`` is the switch state, ``adapt_sing`` pulses in the cycle a check
ends with a hit, ``adapt_sat_err`` is registered at stage 7, and
``adapt_sat_loop`` counts the clamp flags that ``bnq_adapt_tap`` registers at
stage 10, so it shows in the cycle after the block end or the rebuild.

The sub-units are:

``bnq_adapt_err``
  A pipeline without reset. The CMA and RDE error is shifted by
  ``2 DEC_SHIFT - 2``, or not shifted for ``DEC_SHIFT`` of 0 or 1. The ring is
  found from the midpoints between rings, and a tie takes the smaller ring.
  The DD error ``d - y`` has 13 bits and never clips, so only the blind error
  counts clips. ``err_dist_s3`` goes to the switch.

``bnq_adapt_switch``
  ``switch_sum_q`` (36 bits) adds both distances over a block and is compared
  with ``DD.THR`` shifted left by ``log2(B)``. At the last slot of a block with
  ``DD.EN`` and ``ADAPT_EN``, while not yet in DD, the run count (5 bits,
  saturating) steps or clears, and the mode is set when the count reaches
  ``DD.HOLD``. The state moves with the slot at stage 5, so the slot after a
  block end already sees the new mode. LOAD clears it.

``bnq_adapt_grad``
  Parameters ``GRAD_W`` (36), ``TAPS`` (15) and ``GROUP_TAPS`` (4). Each of the
  ``4 TAPS`` complex taps has four 16 by 10 bit products and two block sums.
  The valid and first flags come as equal copies, one per group of
  ``GROUP_TAPS`` taps, listed under Control copies. The first slot of a block
  loads its own products through a select after the block-sum adder, so the
  fan-out of the first flag is not in front of the carry chain. No register
  is reset.

``bnq_adapt_tap``
  Parameters ``GRAD_W`` (36) and ``TAPS`` (15). It holds the accumulators
  ``tap_cur_q`` and the pending set ``tap_pend_q``. ``tap_cur_ntaps_q`` keeps
  ``NTAPS`` of the last block end and masks the taps given to the check. A
  rebuild writes the Y accumulators from the X taps, and the pending set takes
  the rebuilt values in the same cycle. A negated tap of -2048 does not fit,
  so it clamps to the top of the accumulator range and is counted.

``bnq_adapt_sing``
  Reads three tap positions of the four filters per cycle, in five groups, and
  decides in 8 stages: tap select, products, tap sums, sums over the groups
  (29 bits), partial products of 15 and 14 bits, squares and product, both
  sides of the test, decision. Each wide sum of stages 6 and 7 is formed as a
  lower and an upper part, the upper part once for every carry that the lower
  part can give, so that no carry runs through the full width of the sum.
  ``sing_done`` comes 13 cycles after
  ``sing_start``, and ``sing_busy`` is high from the cycle after ``sing_start``
  to that of ``sing_done``. The taps must not change while the groups are
  read, which the reload wait and the block length ensure. Each group is
  gathered with constant indices, so no read can leave the tap bus.

bnq_cpr
^^^^^^^

``bnq_cpr`` derotates the MIMO output by the NCO, runs the blind phase search
on each polarization, unwraps its estimate, rotates and decides the symbols,
and feeds the lane-0 decision back to ``bnq_adapt``.

===============  ========  ====================================================
Parameter        Default   Meaning
===============  ========  ====================================================
``PHASES``       64        Test phases built in the phase search
``LANES``        4         Lanes of a slot that reach the phase search
===============  ========  ====================================================

Phases past ``PHASES - 1`` never win the search, and lanes past ``LANES - 1``
add nothing to the slot sums, so a smaller build covers only part of the
settings. The NCO, the detectors and the output stage always handle 4 lanes.

=====================  ==========  ============================================
Sub-unit               Copies      Work
=====================  ==========  ============================================
``bnq_cpr_nco``        1           Phase and frequency state, derotation
``bnq_cpr_fd``         2           Frequency detector and loop update, with
                                   ``DECISION_AIDED`` 0 (fourth power, from
                                   the NCO output) and 1 (decision-aided,
                                   from ``bnq_cpr_out``)
``bnq_cpr_bps``        1           Phase search window, history and arg-min
``bnq_cpr_metric``     2 LANES     Distances of one symbol at every test phase
                                   (in ``bnq_cpr_bps``)
``bnq_cpr_out``        1           Unwrapping, final rotation, decisions and
                                   feedback
``bnq_cpr_angle``      24          CORDIC angle (8 in the fourth-power
                                   detector, 16 in the decision-aided one)
``bnq_cpr_requant``    32          Rounding by 11 bits and 12-bit saturation,
                                   combinational (16 in the NCO, 16 in
                                   ``bnq_cpr_out``)
``bnq_cpr_round``      40          Rounding by 11 bits, combinational (one in
                                   each ``bnq_cpr_requant``, 8 in the
                                   feedback)
=====================  ==========  ============================================

A slot passes ``bnq_cpr_nco`` in 5 cycles, enters the window of
``bnq_cpr_bps`` 5 cycles later, leaves the phase search 4 cycles after its
release, and leaves ``bnq_cpr_out`` 4 cycles after that. A slot is released in
the cycle in which its closing slot enters the window, or later while older
slots wait, so the unit's delay is 18 cycles from the ``mimo_valid`` of the
closing slot to ``cpr_valid``. The closing slot is the one N/(2S) slots later
in the same segment, or the first later pad or slot of another segment. A pad
closes itself. ``cpr_fb_valid`` follows ``cpr_valid`` by 5 cycles.

``bnq_cpr_nco``
  The loop state changes at the arriving slot (``nco_theta_q``,
  ``nco_freq_q``, the FD block position and number). A data slot with
  ``ESTART`` reloads phase 0 and ``NCO_F0`` when its set has ``RESTART`` or
  nothing is loaded yet. A queued update applies at the first data slot of
  block ``b+2``, found by the block number modulo 4, and adds its step to that
  slot's theta. Pads leave the state alone.

  =======  ===================  ===============================================
  Stage    Registers            Work
  =======  ===================  ===============================================
  1        ``s1_*_q``           Theta and F of the slot (snapshot point)
  2        ``s2_idx_q``         Lane phases theta + i F, top 10 bits
  3        ``s3_trig_q``        Sine and cosine from the table
  4        ``s4_*_q``           Four products per symbol
  5        ``s5_*_q``           Rounding and saturation, clip count
  =======  ===================  ===============================================

  Updates wait in a two-entry queue, because the update of block ``b`` can
  arrive before block ``b+1`` has started when the source pauses. An update
  carries its block number and a 1-bit epoch generation. One of the ending
  epoch is dropped, and an epoch start clears the queue. An update that misses
  its block waits in its entry for the next block of the same number modulo 4,
  four blocks later. The unit reads ``RATE``, ``FD_BLK``, ``NCO_F0`` and
  ``RESTART`` from the set of the arriving slot.

``bnq_cpr_fd``
  Both copies run the same 13-cycle pipeline from their source slot to
  ``fd_upd_valid``:

  =======  =====================  =============================================
  Cycle    Registers              Work
  =======  =====================  =============================================
  1 to 7   ``bnq_cpr_angle``,     Angle of each symbol (fold, then six stages
           ``dly_*_q``            of two iterations), and of the decision in
                                  the decision-aided copy
  8        ``pair_diff_q``        Detector phase and its difference from the
                                  previous symbol
  9, 10    ``sum2_part_q``,       Slot sum over both polarizations
           ``sum3_slot_q``
  11       ``upd1_*``,            Block sum E (32 bits)
           ``acc_err_q``
  12       ``upd2_*``             ``(64 E) >>> FD_KI`` and ``>>> FD_KP``
  13       ``upd3_*``,            Clamped frequency and phase step
           ``loop_freq_q``
  =======  =====================  =============================================

  ``loop_freq_q`` starts each epoch from the frequency in use at its
  ``ESTART`` slot and integrates every block from there, one block ahead of the
  NCO. A copy computes an update only for the formats of its detector with
  ``FD_EN``. Two updates meet only at an epoch change, and then the
  decision-aided one belongs to the earlier epoch, so ``bnq_cpr`` takes the
  fourth-power one. The fourth-power update is ready 18 cycles after the
  block's last slot leaves the MIMO. The decision-aided one waits for the
  window and the decision, which is why it needs the long blocks of the
  interface specification (Carrier recovery, NCO). The copies read ``RATE``,
  ``FD_EN`` and ``FMT`` at cycle 7 and ``FD_KI`` and ``FD_KP`` at cycle 11.

``bnq_cpr_bps``
  ``bnq_cpr_metric`` registers the symbol and its settings once per group of
  8 phases (kept apart with ``keep``), rotates it by each constant test phase,
  takes the error from the centre of its decision cell, scales it and squares
  it, in 4 cycles. It handles ``DEC_SHIFT`` 5 to 9. The slot sums of all
  ``2 PHASES`` test points (``sum_q``) follow in the next cycle, zero for pads.

  ==============  =========================  ==================================
  Cycle           Registers                  Work
  ==============  =========================  ==================================
  arrival         ``ctl_q``, data memory     Position control and slot data
                                             stored at the arrival position
  1 to 4          ``bnq_cpr_metric``         Test-point distances
  5               ``sum_q``                  Slot sums, written into both
                                             history memories (entry)
  release         ``rel_*_q``                History reads at the entering and
                                             leaving positions
  release + 1     ``win_*_q``                Window sums, base + enter - leave
  release + 2     ``sums_*_q``               Arg-min over groups of 8 phases
  release + 3     ``min1_*_q``               Arg-min over the groups, data
                                             read issued
  release + 4     ``min2_index_q``           ``bps_valid`` with the phase
                                             index of each polarization
  ==============  =========================  ==================================

  Positions count every slot, pads included, modulo 128. The segment of a slot
  is a 3-bit count that steps at ``SSTART`` or ``ESTART`` on arrival, not the
  ``SEG`` tag. ``ctl_q`` is 128 words of 12 bits in flops (look-ahead,
  segment, pad, start and epoch). The memories are three ``bnq_ram_1r1w`` of
  128 words:

  ================  ==============  ===========================================
  Memory            Word            Contents
  ================  ==============  ===========================================
  ``u_data_ram``    240 bits        Slot data, tag, theta index and loop
                                    context, read at release + 3
  ``u_enter_ram``   ``32 PHASES``   16-bit entry value of each test point,
                                    read at the position N/(2S) ahead
  ``u_leave_ram``   ``24 PHASES``   12-bit slot sum of each test point, read
                                    at the position N/(2S) behind
  ================  ==============  ===========================================

  A read of the entry written in the same cycle returns the old word, so the
  entering value is also registered (``ent_byp_q``) and used when the closing
  slot is the one entering. The slot that completes the first window of a
  segment is stored with the sum of the slots before it (``pre_sum_q``), so
  that window is a single read. A segment that the datapath reset ends before
  its first window is complete takes its sum from ``pre_sum_q``. The leaving
  position of a released slot and the newest position written must stay
  within the 128 positions, which bounds the window and the slots waiting for
  release together. Phases outside the grid of ``BPS_P`` carry the top bit, so
  they never win, and a tie keeps the lower index. The unit reads ``RATE``,
  ``BPS_N``, ``DEC_SHIFT`` and ``FMT`` on arrival and ``BPS_P`` at the
  arg-min.

``bnq_cpr_out``
  =================  ==================  ======================================
  Cycle              Registers           Work
  =================  ==================  ======================================
  ``bps_valid``      ``unw_*_q``         Unwrapping and slip test, state
                                         written at the edge
  1                  ``o1_*_q``          Slip flags, ``U >> 6``
  2                  ``o2_*_q``          Tables for U and for the NCO theta of
                                         lane 0
  3                  ``o3_*_q``          Rotation products
  4                  ``o4_*_q``          Rounding and saturation,
                                         ``cpr_valid``
  5                  ``f1_*_q``          Decisions, source of the
                                         decision-aided detector (``da_*``)
  6, 7               ``f2_*``, ``f3_*``  Lane-0 decision derotated by U
  8, 9               ``f4_*``, ``f5_*``  Rotated by the NCO theta,
                                         ``cpr_fb_valid``
  =================  ==================  ======================================

  The unwrapping restarts at ``SSTART``, and at ``ESTART`` when the set has
  ``RESTART`` or nothing is loaded yet. ``cpr_snap_unw`` gives ``U`` before
  the slot updates it. A pad keeps the phase it finds and feeds back a zero
  reference. The decisions are bounded, so the feedback is rounded without
  saturation. The unit reads ``RESTART`` and ``SLIP_THR`` at the unwrapping
  and ``DEC_SHIFT`` and ``FMT`` at the decisions.

``cpr_sat_nco`` and ``cpr_sat_out`` are registered with the slot in NCO stage
5 and output cycle 4. ``cpr_sat_loop`` adds the registered clamp flags of both
detectors.

RAM wrappers
^^^^^^^^^^^^

Every RAM macro of the engine and the test chip sits in a ``bnq_ram_sp`` (one
port) or a ``bnq_ram_1r1w`` (one write port and one read port). Both have one
cycle of read latency and no reset, and ``rdata`` holds between reads.

===================  =====================  ===================================
Wrapper              Parameters             Port rule
===================  =====================  ===================================
``bnq_ram_sp``       ``DEPTH`` 64,          One access per cycle on ``ce``. A
                     ``WIDTH`` 256          write cycle also reads, and
                                            ``rdata`` then shows the old word
``bnq_ram_1r1w``     ``DEPTH`` 128,         One write and one read per cycle.
                     ``WIDTH`` 640          A read of the address written in
                                            the same cycle returns the old word
===================  =====================  ===================================

A memory of at most 4096 bits is built of flops. A larger one is tiled from
one ASAP7 macro, chosen by ``DEPTH``:

=================  =========================  =================================
Wrapper            ``DEPTH``                  Macro
=================  =========================  =================================
``bnq_ram_sp``     up to 64                   ``fakeram7_64x256``
``bnq_ram_sp``     65 to 128                  ``fakeram7_128x64``
``bnq_ram_sp``     129 to 256                 ``fakeram7_256x256``
``bnq_ram_sp``     above 256                  ``fakeram7_2048x39``
``bnq_ram_1r1w``   multiple of 128            ``fakeregfile_128x64``
``bnq_ram_1r1w``   other multiple of 64       ``fakeregfile_64x64``
``bnq_ram_1r1w``   other                      ``fakeregfile_32x46``
=================  =========================  =================================

The tile has as many columns as the macro word needs to cover ``WIDTH``, with
the spare bits written as zero, and as many rows as the macro depth needs to
cover ``DEPTH``. The top address bits select the row. The row of a read is
registered with the read and selects the row output after the macro, so the
latency stays one cycle, and rows past the last read as zero. The register
file's write mask is held at all ones. ``bnq_ram_sp`` is used by
``bnq_wmem``, ``bnq_tc_play`` and ``bnq_tc_cap``, and ``bnq_ram_1r1w`` by
``bnq_adapt``, ``bnq_adapt_queue``, ``bnq_cpr_bps``, ``bnq_mlp`` and
``bnq_out``.

Network, output and control
~~~~~~~~~~~~~~~~~~~~~~~~~~~

bnq_mlp
^^^^^^^

``bnq_mlp`` takes the slots of ``bnq_cpr`` and passes each one on to
``bnq_out`` with its linear symbol and the network's correction, which
``bnq_out`` adds. The unit also decides which slots the network serves, runs
the reload (see Weight reload) and reports the three MLP saturation points.

==================================  ===================================================
Signal                              Meaning
==================================  ===================================================
``mlp_valid``, ``mlp_tag``          The slot, tag unchanged
``mlp_lin``, ``mlp_slip``           ``cpr_data`` and ``cpr_slip`` of the slot
``mlp_corr``                        Correction, zero for a slot without one and in the
                                    lanes past the rate of the loaded network
``mlp_nocorr``                      The slot gets no correction (pads included)
``mlp_done``                        The slot completes an epoch change (Settings sets)
``mlp_loaded``, ``mlp_bank``        ``STATUS.MLP_LOADED`` and the bank loaded or being
                                    loaded
``mlp_sat_in``                      ``MLP_IN`` clips of a slot with a correction, in the
                                    cycle of that slot
``mlp_sat_hid``, ``mlp_sat_out``    ``MLP_HID`` and ``MLP_OUT`` clips of one layer
                                    position, three cycles after its result
==================================  ===================================================

The work is split among the sub-units as follows:

==================  =============================================================
Unit                Work
==================  =============================================================
``bnq_mlp``         Service decision and K window count, reload sequence, count
                    enables, linear symbol store, correction store, output
                    registers
``bnq_mlp_window``  Input quantization (point ``MLP_IN``), a look-ahead queue of
                    five slots, the last four symbols taken, the window of each
                    copy
``bnq_mlp_array``   The tiles and their links, load walker, bias registers,
                    control groups, layer settings, gathers, post units, skewed
                    layer buses and the saturation trees
``bnq_mlp_tile``    One 4x4 INT8 tile with its input select, weights and
                    partial-sum link
``bnq_mlp_post``    Bias, rounding shift, saturation and activation of the four
                    neurons of one group
``bnq_mlp_count``   Adder tree that counts the set bits of a vector
==================  =============================================================

The array holds one copy of the network for each symbol lane of the loaded
rate. In mode 4 copy ``c`` sits on tiles ``24c`` to ``24c+23``, in mode 2 the
two copies take 48 tiles each and in mode 1 one copy takes all 96. A tile
takes one chunk, the four INT8 values of one window symbol or of one group of
the layer before, and adds its four products for each of its four neurons to
the partial sums that the tile before it passes on ``mlp_link``. The tiles of
one group form a run with one tile per input chunk, in the order of the bank
layout, so a run is W tiles long in layer 1 and ``ceil(H/4)`` tiles in a
layer fed by a layer of width H. Each group of each layer position and copy has a gather, which
ORs the link of the tile that ends its run and feeds one ``bnq_mlp_post``.
Chunk ``r`` reaches its tile through ``r`` registers (``mlp_skew_q``), in step
with the partial sum.

Only the selects and gathers that some legal shape reaches are built. The
generated ``bnq_mlp_map.vh`` (``rtl/gen/gen_mlp_map.py``) lists them in
``BNQ_MLP_SOURCE_OK`` and ``BNQ_MLP_END_OK``, with ``BNQ_MLP_ARRAY_MAX``, the
longest sum over the layers of a legal shape of run length plus 3.

Each tile word of a bank holds two tiles. The load walker steps twice per
tile word and gives every tile its layer position, its chunk and the start of
its run. A tile takes the word whose address is its local index (tile modulo
24, 48 or 96 at the loaded rate) halved, so all copies load from the same
word, and the tile that ends a run sets the select flop of its gather. The
bias words go into 16 registers of 256 bits.

Pipeline
  A slot is quantized and written into the queue and the linear symbol store
  in the cycle it arrives. The window takes it (``mlp_emit``) in the first
  later cycle in which it is at the head and either its look-ahead is in the
  queue (one, two or four slots in modes 4, 2 and 1), or a slot within that
  look-ahead is a pad or of another segment, or the slot is a pad itself. Counted from that cycle ``e``,
  with ``f_l = 1 + sum over l' <= l of (run_l' + 3)`` the result cycle of
  layer position ``l`` and ``L`` the output position:

  =================  ===============================  ==============================
  Cycle              Registers                        Work
  =================  ===============================  ==============================
  ``e``              ``mlp_window_s1``                Window from the queue and the
                                                      history, masked by segment
                                                      and pad
  run                ``mlp_chain_q``                  One tile a cycle
  post ``_s1``       ``mlp_sum_s1``                   Gather
  post ``_s2``       ``mlp_acc_s2``                   Sum, bias and rounding
                                                      constant in 32 bits
  post ``_s3``       ``mlp_act_s3``, ``mlp_corr_s3``  Shift, saturation to 8 or 12
                                                      bits, activation, clip flags
  ``e + f_L``        correction store                 Result written
  ``e + 40``         ``mlp_valid_pipe``               Both stores read
  ``e + 42``         ``mlp_*_q``                      Output registers
  =================  ===============================  ==============================

  The delay is thus 43 cycles from the arrival of the slot that closes the
  window, in every mode and for every shape. At one slot per cycle it is 44,
  45 and 47 cycles from the slot itself in modes 4, 2 and 1.

Memories
  =====================  ================  ==========  =========================  ==============================
  Store                  Wrapper           Words x     Macros                     Rule
                                           bits
  =====================  ================  ==========  =========================  ==============================
  Linear symbol store    ``bnq_ram_1r1w``  64 x 219    4 ``fakeregfile_64x64``    Written on arrival, read in
  (symbols, tag, slip,                                                            slot order at ``e + 40``, with
  16 clip flags)                                                                  fewer than 64 slots between
                                                                                  the pointers
  Correction store       ``bnq_ram_1r1w``  64 x 192    3 ``fakeregfile_64x64``    Written every cycle at
                                                                                  ``mlp_time_q``, read 1 to 29
                                                                                  words behind it
  =====================  ================  ==========  =========================  ==============================

  The correction store pads every shape to the longest legal one. It is read
  at ``mlp_time_q - mlp_corr_back_q`` with ``mlp_corr_back_q = 40 - f_L``, so
  the longest legal shape (``f_L = BNQ_MLP_ARRAY_MAX + 1``) leaves one cycle
  between write and read. The tile weights, the bias registers, the gather
  selects and the window queue are flops.

Service and reload
  At an ``ESTART`` data slot the unit reloads or unloads as the interface
  specification (Weight banks and the K window) requires, from ``MLP_EN``,
  ``MLP_BANK`` and ``RATE`` of that slot's set and the loaded bank and rate.
  ``mlp_kwin_count_q`` counts the data slots of the K window from the boundary
  slot. A data slot is live when its set enables the network, a network is
  loaded or loading and the slot is past the K window. The reload runs
  through three states:

  ==============  ==============================================================
  State           Action
  ==============  ==============================================================
  ``RL_DRAIN``    43 cycles after the take of the boundary slot, so that every
                  slot taken before it has left the array and the stores
  ``RL_REQUEST``  Waits for ``wmem_load_busy`` low, takes the bank's shape and
                  the rate (``mlp_shape_q``, ``mlp_rate_q``) and pulses
                  ``mlp_load_req``
  ``RL_STREAM``   Passes the words to the array, ``mlp_loaded`` at the last
  ==============  ==============================================================

Settings
  ``RATE`` of the set of each arriving slot sets its look-ahead and window
  layout. ``MLP_EN``, ``MLP_BANK`` and ``RATE`` of the set of a taken
  ``ESTART`` slot decide the reload. W and INSH of the loaded shape drive the
  window, and the other shape fields the array.

Size parameters
  ``TILES`` (default 96) builds tiles 0 to ``TILES - 1`` in ``bnq_mlp`` and
  ``bnq_mlp_array``, and ``bnq_mlp_tile`` finds its wired inputs in the map by
  its index ``TILE`` (default 0). ``bnq_mlp_count`` counts ``2^LEVELS`` bits
  into ``COUNT_W`` bits (defaults 7 and 8). ``bnq_mlp`` uses it with 4 and 6
  for the clip flags of a slot and ``bnq_mlp_array`` with 7 and 8 for each
  layer position.

We note these rules for a designer who reuses the unit:

- The loaded shape and rate change 45 cycles after the take of the boundary
  slot, when slots of the new epoch are already quantized with the old INSH.
  This is exact only because those slots lie in the K window, and the first
  live slot and the symbols its window reaches back to arrive later.
- With the weight memory free at the request, the last word arrives 110
  cycles after the take of the boundary slot, well inside the K window, which
  lasts at least K cycles. Anything that keeps ``bnq_wmem`` busy at the
  request eats into that margin.
- The select maps, the network timing and the budget of ``bnq_csr_check``
  assume 96 tiles. A smaller ``TILES`` is for trial layouts and gives no
  result for a shape that reaches a missing tile.
- ``mlp_sat_hid`` and ``mlp_sat_out`` are not aligned with the slot on
  ``mlp_valid``. Each layer position is counted in its own tree in the cycle
  its result is ready for a live slot, which the counters accept because no
  count of one cycle is split.

bnq_wmem
^^^^^^^^

``bnq_wmem`` holds the two weight banks and serves the register port of
``bnq_csr`` and the reload of ``bnq_mlp`` (see Register side ports and Weight
reload). Each bank is one ``bnq_ram_sp`` of 64 words of 256 bits, built of one
``fakeram7_64x256``. The macro has one port and no lane enable, so in any
cycle a bank is read for the streamer or accessed for the register port, and
every register write is a read-modify-write of one word. The unit has no
parameters, and the bank contents are kept through both resets. The streamer
and the register access flops are reset synchronously from ``rst_keep_n``
(see Reset units), and ``wm_ack`` with its data stays on ``rst_sync_n``.

The register port takes one access at a time:

============  ==================================================================
State         Action
============  ==================================================================
``OP_IDLE``   Takes ``csr_wm_req`` with bank, word, lane and data
``OP_READ``   Waits while the streamer reads that bank, then reads the word
``OP_DATA``   The old word is on the RAM output. A write merges its 32-bit lane
              and writes the word back in this cycle
============  ==================================================================

``wm_ack`` follows ``OP_DATA`` by one cycle, so an access is answered 3 cycles
after ``csr_wm_req`` at the earliest, with the lane read or 0 for a write.

The streamer has priority over the register port, except over a write that is
already in ``OP_DATA`` on the same bank. A request sets a pending flag, and the
next cycle reads word 0, or the cycle after when such a write finishes first.
Words then follow one per cycle. ``wmem_load_valid`` and ``wmem_load_addr``
are flops of the read cycle and ``wmem_load_data`` comes straight from the RAM
output, so word 0 is on the bus two cycles after ``mlp_load_req``. A request
during a stream restarts it from word 0. ``wmem_load_busy`` covers the pending
flag, the reads and the last word on the bus.

bnq_out
^^^^^^^

``bnq_out`` adds the correction to the linear symbol, requantizes (point
``OUT``), packs the data slots into beats and releases them at L (see
Release). It raises ``out_beat``, ``out_late`` and ``out_epoch_done`` in the
cycle a beat is on ``m_axis``, gives ``out_beat_epoch`` and ``out_beat_estart``
with it, and reports the clips of a slot on ``out_sat`` two cycles after the
slot. Counted from the cycle ``R`` of a slot on ``mlp_valid``:

=========  ======================================  ===================================
Cycle      Registers                               Work
=========  ======================================  ===================================
``R``      ``out_o_s1``, ``out_clip_s1``, ``_s1``  ``v + c`` with the rounding
           slot flags                              constant, shift by ``OUT_SHIFT``,
                                                   saturation to 10 bits
``R+1``    ``out_beat_data_q``, ``out_pos_q``      Merge into the beat, write of a
                                                   complete beat into the release
                                                   buffer
``R+2``    release buffer                          Read of the next beat when the
                                                   head is free
``R+3``    ``out_head_valid_q``                    Head beat and its release decision
``R+4``    ``out_valid_q``, ``m_axis_*``           Output registers
=========  ======================================  ===================================

A beat leaves 4 cycles after its last slot at the earliest and otherwise
waits in the release buffer for its stamp. A slot with ``BEAT`` starts a beat,
and the beat is complete at slot ``4/S - 1`` of the slot's rate. ``SOF`` and
``ESTART`` of the beat come from its first slot, ``SAT``, ``SLIP``, ``NOCORR``
and the done mark from any of its slots. Pads are never packed.

=================  ================  ==========  ==========================  ================================
Store              Wrapper           Words x     Macros                      Rule
                                     bits
=================  ================  ==========  ==========================  ================================
Release buffer     ``bnq_ram_1r1w``  128 x 168   3 ``fakeregfile_128x64``    Read only while a beat is
(tdata, tuser,                                                               stored, so never the word being
tlast, done,                                                                 written
epoch, estart)
Stamp queue        flops             128 x 16                                Holds the cycle before the beat
                                                                             is due, read combinationally at
                                                                             the head
=================  ================  ==========  ==========================  ================================

Both stores cover L at one beat per cycle. ``OUT_SHIFT`` and ``RATE`` come
from the set of each slot, and the unit has no parameters. ``drain_hold``
gates ``m_axis_tvalid`` and the three events combinationally (see Resets), and
the datapath reset then empties both stores.

bnq_mon
^^^^^^^

``bnq_mon`` holds the event and saturation counters and the sub-units
``bnq_mon_est`` (quality estimates) and ``bnq_mon_snap`` (snapshot). None of
them has parameters or memories. Each counter adds its increment at the end of
the cycle in which the unit raises it and saturates at the top.
``csr_cnt_clear`` is high in the cycle after the ``CTRL`` write that sets
``CNT_CLEAR``. In that cycle the counter loads its increment of the same cycle
in place of the sum, so only the increment of the write cycle is dropped. The
counters still hold their old values in that cycle, but none is read then. A
read samples its counter in its first access cycle, which is two cycles after
the write at the earliest, so it returns the events from the cycle after the
write on.

==============================  =============================================
Counter                         Increment
==============================  =============================================
``CNT_OVERRUN``                 ``in_overrun``
``CNT_LATE``                    ``out_late``
``CNT_SLIP_X``, ``CNT_SLIP_Y``  ``cpr_slip[0]``, ``cpr_slip[1]`` of a data
                                slot on ``cpr_valid``
``CNT_SING``                    ``adapt_sing``
``CNT_SHORT``                   ``in_short``
``CNT_BEATS_IN``                ``in_beat``
``CNT_BEATS_OUT``               ``out_beat``
``CNT_SAT[p]``                  The ``*_sat_*`` port of the point. ``LOOP``
                                adds ``in_sat_loop``, ``adapt_sat_loop`` and
                                ``cpr_sat_loop``
==============================  =============================================

``mon_sat_evt`` (any clip) and ``mon_slip_evt`` are registered once on their
way to ``ERR``. The counters read from a table of 32 words indexed by
``csr_mon_addr``.

``bnq_mon_est`` works on each beat that leaves, in the stages below. The
constants of the slicer (the unit ``u``, its mask and limit, the outer level
and the offset of R) are registered from each settings set, one cycle behind
the set. This is safe because a set never changes under a beat that uses it
(see Settings sets).

=============  ==========================================================
Stage          Work
=============  ==========================================================
``_s0``        Block position, slicing error of the 16 components
``_s1``        Error registers
``_s2``        Squares
``_s3``        Sum of four squares per polarization and half beat
``_s4``        40-bit block sums, copied at the last beat of the block
``_s5``        Leading one and the six bits below it
``_s6``        ``R = K - LE``
result         SNR and EVM into ``MON_X``, ``MON_Y``, ``SEQ`` and ``VALID``
=============  ==========================================================

The block position ``est_count_q`` counts beats and restarts at a beat with
``out_beat_estart`` and at the first beat after ``rst_n`` or a ``MON_CTRL``
write (``est_restart_q``). ``TLOG`` and ``TEXP`` are the functions of the
generated ``bnq_mon_tables.vh`` (``rtl/gen/gen_mon_tables.py``).

``bnq_mon_snap`` is armed by ``csr_snap`` and busy from the beat that takes
the mark until the last field is stored, and it stores a field only while
busy. ``mon_snap_arm`` is also high in the cycle of ``csr_snap``, so a beat of
that cycle takes the mark. The start of the datapath reset is the first cycle
with ``dp_rst_n`` low, and a ``csr_snap`` of that cycle arms again. The
fields are 60 taps of 24 bits, the NCO phase and frequency and the two
unwrapped phases. The tap page maps word ``16f + k`` to tap ``15f + k`` of the
stored bus and reads 0 at ``k = 15``. The three strobes come from three units
in no fixed order, and the unit does not depend on it.

bnq_csr
^^^^^^^

``bnq_csr`` is the register file. It keeps the shadow settings, the two
settings sets and the epoch state, and drives the side ports described under
Register side ports. The split among ``bnq_csr_apb``,
``bnq_csr_regs`` and ``bnq_csr_epoch`` is given there, and ``bnq_csr_check``
sits inside ``bnq_csr_regs``. ``bnq_csr`` itself only forms ``irq``,
``csr_mon_addr`` and ``csr_tap_word``. There are no parameters and no
memories, and the widths and offsets are those of ``bnq_regs.vh``.

``bnq_csr_apb`` decodes the address in the setup phase into a kind (local,
tap, tap snapshot, monitor, bank or unmapped). ``VERSION`` at 0x01C decodes as
a local register, and ``bnq_csr_regs`` returns ``BNQ_VERSION_MAJOR`` and
``BNQ_VERSION_MINOR`` for it, as it returns ``BNQ_ID_VALUE`` and
``BNQ_LATENCY`` for ``ID`` and ``LATENCY``. The access phase then takes, from
its first cycle:

==========================================  ==============  ======================
Access                                      Wait states     Read data
==========================================  ==============  ======================
Write other than ``COMMIT`` and bank words  0
Locked bank or shape write, tap write       0
while ``BUSY``, unmapped write
(``PSLVERR``)
Read other than bank words                  1               ``csr_prdata_q`` from
                                                            the first access cycle
``COMMIT`` write                            3
Bank read or write                          5, more while   ``wm_rdata``
                                            that bank
                                            streams
==========================================  ==============  ======================

The ``COMMIT`` write waits for ``bnq_csr_check``, which judges the shadow
registers in three stages (tile groups per layer, tiles per layer, total
against the mode's budget of 24, 48 or 96 tiles), with the range checks
carried alongside. The access holds until the checks of its own first cycle
reach the end, and ``COMMIT_LAST_STEP`` must follow that depth.

``csr_shape0`` and ``csr_shape1`` are the shape registers themselves, not
copies made at acceptance. A bank is locked whenever the current set enables
it, and while ``BUSY`` also when the other set does. The array reads the
shape only during a reload, which starts at the first slot of the current
epoch and ends before ``BUSY`` falls, so it always reads the shape that was
checked. That holds for the reload after the datapath reset too, because the
current set's bank stays locked for the whole epoch. A design that drops the
bank locks must capture the shapes at acceptance.

The shadow taps are read only by the APB port and at acceptance. Their lock
ends when ``BUSY`` falls while the epoch is still current, so ``bnq_adapt``
loads from the taps of the settings sets (see `Settings sets`_).

Latency budget
--------------

Every unit meets its share of the latency table in the interface
specification (Rate modes and the slot stream, Latency table) in every mode.

Test-chip build
---------------

``bnq_tc_top`` holds the engine ``bnq_top`` unchanged and the test-chip units,
which run on their own ``bnq_rst_sync``:

- ``bnq_tc_axi``, the AXI4 slave. Two ``bnq_tc_axi_addr`` hold one waiting and
  one active burst per address channel, make the burst checks and generate the
  beat addresses. ``bnq_tc_axi_wr`` merges write beats and answers on B, and
  ``bnq_tc_axi_rd`` reads beats and queues them for R;
- ``bnq_tc_ctrl``, the registers and the run control;
- ``bnq_tc_play``, the playback memory and sequencer;
- ``bnq_tc_cap``, the capture memory, the capture writer and the reference
  reader, with the comparator ``bnq_tc_cmp``.

The engine's input comes from ``bnq_tc_play`` while ``tc_play_busy`` is high,
and from the ``s_axis`` ports otherwise. The engine's ``mode_rate`` goes out on
the port of the same name and into ``bnq_tc_ctrl`` as ``tc_mode_rate``. The
test-chip units have no parameters, and their widths, address map and register
fields are the localparams of ``bnq_tc_defs.vh``.

Each ``bnq_tc_axi_addr`` takes a burst when either of its two places is free,
and samples ``tc_<m>_busy`` for it at that handshake. The burst checks are
made on the waiting burst as it becomes active, and the response they give
holds for every beat. The active burst steps its address inside its 4 KiB
page by its type and gives each beat its word, lane and byte lanes, with the
marks that the write side uses for merging.

Run control
~~~~~~~~~~~

``bnq_tc_ctrl`` holds the registers and a four-state run machine: idle, wait
(accepted, the memories still finish the bursts accepted before the start),
run, and drain (aborted, the beats taken still being counted).
``tc_play_busy`` is high in every state but idle and is ``RUNNING``.

================  ======================================================================
Signal            Timing
================  ======================================================================
``tc_rate``       The run's rate: ``tc_mode_rate`` in the cycle of the accepted start
                  write, held until the next accepted start. ``TC_CTRL[5:4]`` has no
                  flop and reads 0.
``tc_run_start``  One cycle, the first of the run state, when the playback memory is
                  idle and, for a run that uses it, the capture memory as well
``tc_run_abort``  A flop, high for one cycle, the cycle after the cause. The cause is
                  decoded in the wait and run states only: a ``TC_CTRL`` write with
                  byte 0 and RUN clear, ``s_axis_tready`` of the engine low, or
                  ``tc_mode_rate`` other than ``tc_rate``
================  ======================================================================

The machine decides the abort in the cycle of the cause, so a cause wins over
``tc_cap_done`` and over the move from wait to run in that cycle, and no
``tc_run_start`` follows it. It enters drain for 8 cycles in the next cycle,
the cycle of ``tc_run_abort``, so ``RUNNING`` reads 0 and ``ABORTED`` reads 1
in the 8th cycle after ``tc_run_abort``. ``tc_rate_abort_q`` takes whether
``tc_mode_rate`` differs from ``tc_rate`` in the cycle of ``tc_run_abort``,
whatever caused it, and becomes ``RATE_CHANGE`` together with ``ABORTED``. A change of ``tc_mode_rate`` in drain or idle has no
effect. An accepted start clears ``RATE_CHANGE`` with ``DONE``, ``ABORTED``
and ``REFUSED``. ``tc_cap_done`` from ``bnq_tc_cap`` ends a run that was not
aborted, and the machine is idle with ``DONE`` in the next cycle.

A register read reaches ``bnq_tc_ctrl`` as ``tc_reg_rd`` with its word
address. ``bnq_tc_ctrl`` registers the word at the end of that cycle from its
flops as they are in it, and the slave takes the word one cycle later. A
single read accepted on AR in cycle ``a``, with the read side idle and no
register write waiting, raises ``tc_reg_rd`` in cycle ``a+2``, so it returns
the registers as they are in cycle ``a+2``.

Playback
~~~~~~~~

``bnq_tc_play`` issues one memory read every ``4/S`` cycles for the ``S`` of
``tc_rate``, from the cycle after ``tc_run_start`` until the last beat of the
last pass, with no gap at a pass end. The word is in the read register two
cycles after the read, and the beat is presented in that same cycle, with
``tdata`` straight from the read register and ``tvalid``, frame start and
``tlast`` from flops. Frame start is set on beat 0 of every pass and ``tlast``
on the last beat of the run. ``tc_run_start`` comes two cycles after the
accepted start write at the earliest, so the first beat reaches the engine
five cycles after that write at the earliest.
``tc_play_tvalid`` is the ``tvalid`` flop gated by ``!tc_run_abort``, so no beat
reaches the engine in the cycle of an abort, while the beat of the cycle of
the cause is still presented. The abort also stops the reads and drops the
beats in flight. Both terms of the gate are flops, so no path runs from the
engine's ``mode_rate`` or ``s_axis_tready`` to its ``s_axis_tvalid`` within a
cycle.
``tc_play_first`` and ``tc_play_last`` mark the first and last played beats of
the run, in the cycle they are presented to the engine.

Capture and compare
~~~~~~~~~~~~~~~~~~~

``bnq_tc_cap`` arms L cycles after ``tc_play_first`` and takes every output
beat from then on (``tc_taken``), and ends the run L cycles after
``tc_play_last``, whether or not that beat left the engine.
``tc_run_abort`` masks ``tc_taken`` in its own cycle and disarms the unit, so
no beat is taken from the cycle of the abort on, and a beat of the cycle of
the cause is taken. A taken beat is written to
the capture memory two cycles later, or enters ``bnq_tc_cmp``. The engine's
``m_axis`` ports clear between edges at an ``rst_n`` fall, so the store passes
``tc_write_s1`` and ``tc_write_s2`` before the pins, and a beat caught as they
clear reaches the pins only after ``tc_keep_n`` has fallen. ``tc_cap_done``
is raised 7 cycles after the end, and the state register of ``bnq_tc_ctrl``
adds the eighth. By then every taken beat is stored and counted. An abort in
the wait state clears the results as the start would have. An abort that
follows the end of the run (a cause up to the cycle of ``tc_cap_done``, seen
by ``bnq_tc_cap`` up to one cycle later) keeps them.

The units clear their results at ``tc_run_start``, or at the abort in the wait
state, and the cleared values show one cycle later. ``bnq_tc_ctrl`` therefore
reads the lock fields, ``FULL`` and the counters as 0 from a flag that is set
in the cycle after the accepted start and falls one cycle after the wait
state ends. The old results never show between the start and the clear.

With ``COMPARE`` set, the reference reader runs ahead of the output beats
through a four-entry queue of level indices, so the one-port memory keeps up
with one beat a clock across the pass wrap. ``bnq_tc_cmp`` registers the beat
and its reference word, slices every component in the next stage and matches
the 16 cases (output polarization, reference polarization, rotation) in the
third. Its counters show the beat 8 cycles after it was taken. The lock chosen
at the close of a window shows in ``ROT_X``, ``ROT_Y`` and ``SWAP`` 7 cycles
after the beat that closes it was taken, in time for the next beat counted.

The comparator takes component ``c`` (0 I, 1 Q) of polarization ``p`` of
symbol ``i`` from bit ``i * SYMBOL_W + p * POL_W + c * BNQ_OUT_W`` of the
output beat, with ``POL_W = 2 * BNQ_OUT_W`` and
``SYMBOL_W = BNQ_POLS * POL_W``. The number of symbols in a beat is
``BNQ_M_TDATA_W / SYMBOL_W``.

Memory ports
~~~~~~~~~~~~

Each memory is 2,048 words of 256 bits, built of eight ``bnq_ram_sp`` of 256
words, one ``fakeram7_256x256`` each, selected by word address bits 10:8. The
macros have one port, so a memory does one read or one write per cycle.

Each memory has one port from ``bnq_tc_axi`` to its owner, which connects it
to the RAM whenever the run does not hold the memory. ``bnq_tc_play`` holds it
from the cycle after ``tc_run_start`` through its last read, and
``bnq_tc_cap`` from the cycle after ``tc_run_start`` through the cycle of
``tc_cap_done`` or of the abort, for a run with ``CAPTURE`` or ``COMPARE``,
and for the stores still in its two write stages after an abort. The port has
no access then, because ``RUNNING`` stays high for the run tail.

The test-chip logic at the memories runs on ``tc_keep_n`` from its own
``bnq_rst_sync_keep``, with a synchronous reset: the whole slave, the
sequencer and read register of ``bnq_tc_play``, everything in ``bnq_tc_cap``
but the comparator, and the settings and run state of ``bnq_tc_ctrl``. The
``ce`` and ``we`` of both memories are gated with ``tc_keep_n``. The read view
of ``bnq_tc_ctrl`` (``tc_reg_rdata`` and the cleared flag) and ``bnq_tc_cmp``
reach no memory pin and stay on ``tc_rst_n``. The slave gates its ready and
valid outputs with ``tc_keep_n``, so they fall when it does, one edge before
its flops reset. ``s_axi_bvalid`` and ``s_axi_rvalid`` are also gated with
``tc_rst_n`` at the ports, so they fall with ``rst_n`` as AXI requires. The
slave's own pops still use the valids before that gate, so no path to a
memory pin passes it.

The signals that change between edges at an ``rst_n`` fall and enter this
logic are the engine's ``s_axis_tready``, ``mode_rate`` and ``m_axis`` ports.
Each reaches a write pin only as follows:

- ``m_axis`` sets a store, which passes two flops on ``tc_keep_n`` before the
  capture memory's pins.
- ``s_axis_tready`` and ``mode_rate`` reach the run machine, then
  ``tc_run_abort`` and ``tc_run_start``, the sequencer and ``tc_own_q``. These
  move the selects of the memory ports, but ``tc_own_q`` moves one edge after
  ``tc_run_start``, which already requires the memory to be idle, so the write
  pins still follow the slave. They reach the slave only through
  ``tc_<m>_busy``, which is sampled when a burst is accepted, several edges
  before its first beat can reach the word buffer.

AXI lets the master drop its valid signals between edges when reset is
asserted, so its inputs can also change at an ``rst_n`` fall. They pass at
least two flops on ``tc_keep_n`` before a write pin:

- A W handshake sets the beat stage, whose beat enters the word buffer at the
  next edge, and only the word buffer drives ``we`` and the write address and
  data.
- An AW or AR handshake sets the pending burst register, then the active
  burst register. An AR burst reaches ``we`` only through the early write of
  a buffered word that it reads.
- ``bready`` reaches the B queue count, which acts through the beat stage.
  ``rready`` reaches the read credit, which starts only reads.

A state caught at the first edge after the fall can start a read of the old
word in the next cycle, but ``we`` in that cycle comes from the word buffer
alone, and the buffer is valid whenever it writes, so the read's address
select is then clean.

The slave gives the response of a memory burst only once its last word is on
the memory pins. The last beat leaves the beat stage into ``tc_b_wait_q``,
which is pushed into the B queue in the cycle of the word buffer's closing
write (``tc_b_wake``). That write is taken at the edge that ends its cycle,
from flops that were loaded while ``rst_n`` was high, so a write whose
response the master has taken is in the memory. The held response counts
against the B queue's two entries, and a later last beat goes no earlier than
the cycle in which the held response is pushed, so responses leave in burst
order. A burst of full words still moves one beat a clock, and its response
comes one cycle later than it would from the beat stage. A partial word
waits for its read-modify-write, three cycles more.

==================  =====  ======================================================
Signal              Width  Timing
==================  =====  ======================================================
``tc_<m>_ce``       1      Access this cycle
``tc_<m>_we``       1      Write this cycle, else read
``tc_<m>_addr``     11     256-bit word address
``tc_<m>_wdata``    256    Word to write
``tc_<m>_rdata``    256    Word read, valid exactly 2 cycles after a read cycle
                           (macro cycle, then the register after the row select)
==================  =====  ======================================================

The slave drives the port in the cycle of the access, from its own flops
through the arbitration, and the owner adds no register in front of the RAM.
The write side always wins the port, and the read side uses a cycle it leaves
free.
``tc_<m>_busy`` from ``bnq_tc_ctrl`` is sampled when a burst is accepted.
``tc_<m>_idle`` is low while an accepted burst to the memory is unfinished,
including an address handshake in the same cycle, so a run starts its first
access only after the last burst accepted before the start.

Write merging
~~~~~~~~~~~~~

A write beat is registered once, with its strobes masked to the byte lanes
that the address unit gives for the beat (from its address to the end of its
size-aligned container), then enters a 256-bit word buffer with a byte
mask. The beats of a burst that fall in one word, one after another, share the
buffer. The buffer is written when the burst leaves the word. The old word is
read when the first beat enters, or in the next cycle when the buffer was
still being written, unless the run of beats covers the word by address
(8-byte beats from lane 0 with at least four beats left). It is read at the
end when the strobes left a gap. The old word fills the bytes that no
beat wrote, and the write waits for it, so an INCR burst of full aligned beats
needs no read and moves one beat per clock. A run that needs the old word costs
about three cycles.

A read beat to a word with beats not yet written waits. If the write burst is
stalled inside that word, the buffer is written early, so a master that waits
for read data before it sends more write data cannot lock the slave. A read
beat to the register region waits while a register write is pending. The B
response is queued when the last beat leaves the beat register, into the
buffer or to the registers. The B queue holds two responses, and a last beat
waits in the beat register while it is full.

Reads
~~~~~

Every read beat reads its word, so a read always sees the latest write. Beats
wait two cycles for the word, take their lane and go into a four-entry queue
that drives R. A beat is issued only when the queue has room for it and for the
beats in flight, which sustains one beat per clock with ``rready`` high.
