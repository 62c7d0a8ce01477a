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
           bnq_mon (counters, estimates, snapshots)

Slot bus
--------

Units pass slots with ``<unit>_valid``, ``<unit>_tag`` and data. There is no
back-pressure anywhere, and every unit emits at most one slot per clock. Each
unit emits exactly one output slot for each input slot, data or pad, in order,
with the tag unchanged. Nothing is lost or duplicated.

=====  ===========  ===========================================================
Bit    Name         Meaning
=====  ===========  ===========================================================
0      ``PAD``      Drain slot after a ``tlast``. Data is zero, it never reaches
                    an output beat and no loop counts it
1      ``EPOCH``    Epoch parity, selects ``csr_cfg0`` or ``csr_cfg1``
2      ``SEG``      Segment parity; a window masks values whose parity differs
                    from its centre's
3      ``SOF``      First slot of a beat with frame start
4      ``BEAT``     First slot of an input beat
5      ``LAST``     Last slot of an honoured ``tlast`` beat
6      ``ESTART``   First data slot of an epoch, and the first data slot after
                    either reset
7      ``SSTART``   First data slot of a stream
=====  ===========  ===========================================================

Data layouts, with lanes past the mode's width zero:

- ``in_data`` (AGC output): sample ``k`` (0..7), polarization ``p``, component
  ``c`` (0 I, 1 Q) at ``[((2k + p) 2 + c) 10 +: 10]``.
- ``mimo_data``, ``cpr_data``, ``mlp_lin``, ``mlp_corr``: symbol lane ``i``
  (0..3), polarization ``p``, component ``c`` at ``[((2i + p) 2 + c) 12 +: 12]``.
- ``mimo_regr``: tap ``k`` (0..14), polarization ``p``, component ``c`` of the
  lane-0 regressor ``x_p[2m + 7 - k]`` at ``[((2k + p) 2 + c) 10 +: 10]``.
- ``adapt_taps``, ``csr_taps``: filter ``f`` (0 XX, 1 XY, 2 YX, 3 YY), tap
  ``k``, component ``c`` at ``[((15f + k) 2 + c) 12 +: 12]``.
- ``cpr_fb_ref``: polarization ``p``, component ``c`` at ``[(2p + c) 12 +: 12]``.

Settings sets
-------------

``bnq_csr`` keeps two settings sets, ``csr_cfg0`` and ``csr_cfg1``, laid out by
the ``BNQ_CFG_`` offsets. Every pipeline stage selects the set named by the
``EPOCH`` bit of the slot it holds. At acceptance the pending set is written
into the set of the other parity. Acceptance needs ``BUSY`` low, which means
every slot of that parity has left the engine, so a set never changes under a
slot that uses it.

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
take, when that slot is due an update, a load or a rebuild. Pads are taken and
ignored by ``bnq_adapt``.

``bnq_adapt`` pairs each data slot's ``mimo_data`` lane 0 (the CMA or RDE
error) and each ``cpr_fb_ref`` (the DD error) with its regressor in slot order.

Release
-------

``bnq_out`` keeps a free-running 16-bit cycle count ``out_time``. ``bnq_in``
records ``out_time`` when a beat arrives and gives it on ``in_stamp`` when the
beat enters the cutter and can no longer be dropped. ``bnq_out`` queues the
stamps, assembles beats from data slots (``BEAT`` starts one, 4/S slots make
one), and releases a beat when ``out_time`` reaches its stamp plus 128. A beat
not complete by then leaves when it is, with ``out_late``.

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
- counter and monitor reads to ``bnq_mon``: ``csr_mon_addr`` is the word index
  from 0x100, and ``mon_rdata`` follows it combinationally.

Units report clipped values per cycle on their ``*_sat_*`` ports (count of
clipped real values that cycle, data slots only). ``bnq_mon`` adds them into
the counters.

Resets
------

``bnq_rst_sync`` releases ``rst_n``. ``bnq_csr``, ``bnq_wmem`` and ``bnq_mon``
run on that reset. ``csr_dp_rst_n`` is a flop in ``bnq_csr``, low while the
synchronized reset is low or ``CTRL.DP_RESET`` is 1, and resets every datapath
unit. ``bnq_wmem`` also watches it to abandon a reload.

Latency budget
--------------

Every unit meets its share of the latency table in the interface
specification (Rate modes and the slot stream, Latency table) in every mode.
