Bryozoan-NNEQ interface specification
=====================================

Bryozoan-NNEQ equalizes one dual-polarization digital subcarrier of up to
1.6 GBd. Samples arrive at two samples per symbol on a 256-bit stream. They
pass a per-polarization AGC, a 2x2 T/2-spaced MIMO equalizer with blind and
decision-directed adaptation, an NCO driven by a frequency loop, blind phase
search (BPS) with quadrant unwrapping, and an INT8 multilayer perceptron (MLP)
whose outputs are added to the linear symbol. Symbols leave on a 160-bit
stream exactly ``L`` cycles after the beat that carried them arrived.

Everything runs on one clock ``clk`` of 400 MHz. This document states every
behaviour visible at the ports and registers. A bit-exact reference model
follows it, and the testbench checks every output bit against that model.

.. contents::
   :local:
   :depth: 1

Ports
-----

Stream build (``bnq_top``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  =====  =====  ====================================================
Port               Dir    Width  Description
=================  =====  =====  ====================================================
``clk``            in     1      Clock, 400 MHz
``rst_n``          in     1      Asynchronous reset, active low, released through a
                                 two-flop synchronizer
``s_axis_tvalid``  in     1      Input beat valid
``s_axis_tready``  out    1      High whenever the engine is out of both resets and
                                 ``CTRL.ENABLE`` is set; the source is never stalled
``s_axis_tdata``   in     256    Eight samples per polarization, see below
``s_axis_tuser``   in     1      Frame start
``s_axis_tlast``   in     1      Last beat of a stream
``m_axis_tvalid``  out    1      Output beat valid; there is no ``tready``
``m_axis_tdata``   out    160    Four symbols per polarization, see below
``m_axis_tuser``   out    4      Per-beat flags, see below
``m_axis_tlast``   out    1      Output of the input beat that carried ``tlast``
``psel``           in     1      APB select
``penable``        in     1      APB enable
``pwrite``         in     1      APB write
``paddr``          in     16     APB byte address; bits 1:0 are ignored
``pwdata``         in     32     APB write data
``prdata``         out    32     APB read data
``pready``         out    1      APB ready; low inserts wait states
``pslverr``        out    1      APB error, valid with ``pready``
``irq``            out    1      Level interrupt, ``ERR & IRQ_EN`` not zero
``mode_rate``      out    2      ``MODE.RATE`` of the epoch in force, see below
=================  =====  =====  ====================================================

An input transfer happens in a cycle with ``s_axis_tvalid`` and
``s_axis_tready`` high. This cycle is the beat's arrival cycle.

``mode_rate`` lets a source pace itself by the mode. It shows ``MODE.RATE`` of
the current epoch, and changes in the cycle after the arrival of the beat that
lands an epoch with another rate. A frame start that later replaces that beat
does not move the change. ``rst_n`` returns the settings to their reset values,
so ``mode_rate`` reads 0 (mode 4) after it. The datapath reset keeps the
current epoch and ``mode_rate``.

Test-chip build (``bnq_tc_top``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test-chip build has the ports of ``bnq_top`` and a 64-bit AXI4 slave on
the same ``clk`` and ``rst_n``. The slave has no lock, cache, protection or QoS
signals.

=================  =====  =====  ====================================================
Port               Dir    Width  Description
=================  =====  =====  ====================================================
``s_axi_awid``     in     4      Write burst ID
``s_axi_awaddr``   in     20     Write byte address
``s_axi_awlen``    in     8      Write burst length less one
``s_axi_awsize``   in     3      Write beat size, log2 of the bytes
``s_axi_awburst``  in     2      Write burst type: 0 FIXED, 1 INCR, 2 WRAP
``s_axi_awvalid``  in     1      Write address valid
``s_axi_awready``  out    1      Write address ready
``s_axi_wdata``    in     64     Write data
``s_axi_wstrb``    in     8      Write byte strobes
``s_axi_wlast``    in     1      Last write beat, not checked
``s_axi_wvalid``   in     1      Write data valid
``s_axi_wready``   out    1      Write data ready
``s_axi_bid``      out    4      Write response ID
``s_axi_bresp``    out    2      Write response: 0 OKAY, 2 SLVERR, 3 DECERR
``s_axi_bvalid``   out    1      Write response valid
``s_axi_bready``   in     1      Write response ready
``s_axi_arid``     in     4      Read burst ID
``s_axi_araddr``   in     20     Read byte address
``s_axi_arlen``    in     8      Read burst length less one
``s_axi_arsize``   in     3      Read beat size, log2 of the bytes
``s_axi_arburst``  in     2      Read burst type, as ``s_axi_awburst``
``s_axi_arvalid``  in     1      Read address valid
``s_axi_arready``  out    1      Read address ready
``s_axi_rid``      out    4      Read data ID
``s_axi_rdata``    out    64     Read data
``s_axi_rresp``    out    2      Read response, as ``s_axi_bresp``
``s_axi_rlast``    out    1      Last read beat of a burst
``s_axi_rvalid``   out    1      Read data valid
``s_axi_rready``   in     1      Read data ready
=================  =====  =====  ====================================================

The engine's ``s_axis`` and ``m_axis`` are driven from the playback memory and
into the capture memory as described under `Test-chip build`_. The stream
ports stay and are used when playback is off.

Beat formats
------------

Values are two's complement. Time runs from sample or symbol 0 upward.

Input ``s_axis_tdata``
  Sample ``k`` (0 to 7) occupies bits ``32k+31:32k``: X I in ``[7:0]``, X Q in
  ``[15:8]``, Y I in ``[23:16]``, Y Q in ``[31:24]`` of that field. A beat
  carries four symbols at two samples per symbol. Sample ``2i`` of a beat is
  the symbol instant of the beat's symbol ``i``.

Output ``m_axis_tdata``
  Symbol ``i`` (0 to 3) occupies bits ``40i+39:40i``: X I in ``[9:0]``, X Q in
  ``[19:10]``, Y I in ``[29:20]``, Y Q in ``[39:30]`` of that field. Output
  beat ``n`` of a stream holds the symbols of input beat ``n``.

Output ``m_axis_tuser``

=====  ==============  ========================================================
Bit    Name            Meaning
=====  ==============  ========================================================
0      ``SOF``         The input beat carried frame start
1      ``SAT``         At least one value of the beat was clipped by the final
                       requantization
2      ``SLIP``        A slot of the beat raised the cycle-slip flag on either
                       polarization
3      ``NOCORR``      At least one symbol of the beat carries no MLP correction
=====  ==============  ========================================================

Rate modes and the slot stream
------------------------------

``MODE.RATE`` selects how many symbols per polarization the engine handles in
one clock: codes 0, 1 and 2 give S = 4, 2 and 1 (1.6, 0.8 or 0.4 GBd at 400 MHz). The datapath moves
at most one slot per clock. A slot holds S consecutive symbols (2S samples) of
each polarization. An input beat is cut into 4/S slots: slot ``q`` of a beat
holds samples ``2Sq`` to ``2Sq+2S-1``.

Input buffer and overrun
~~~~~~~~~~~~~~~~~~~~~~~~

The input holds at most two beats: the beat being cut into slots and one
waiting beat. Cutting takes 4/S clocks, one slot per clock, and starts in the
cycle after the beat arrives at the earliest. A beat that arrives while both
places are occupied is an overrun:

- normally the arriving beat is dropped;
- when the arriving beat carries frame start, it replaces the waiting beat,
  and the waiting beat is the one dropped.

Each dropped beat increments ``CNT_OVERRUN`` and sets ``ERR.OVERRUN``. A
dropped beat produces no output and is invisible to every algorithm. A
replaced beat leaves no trace either: its ``tlast`` is forgotten and not
counted, and a landing it carried passes to the beat that replaced it. The
replacement rule keeps a commit from waiting forever when every frame start
would otherwise meet a full buffer.

In mode 4 one beat per clock never overruns. After a frame start that raises
the rate, the first beat of the faster mode must arrive no earlier than 4/S_old
clocks after the last beat of the old mode, because that beat still occupies
the cutter. An earlier beat can overrun.

Streams, segments and drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stream is the sequence of accepted beats from a stream start to a beat with
``tlast``. A stream starts with the first accepted beat after ``rst_n``, after
the datapath reset, or after a ``tlast`` beat. That beat should carry frame
start. It starts the stream whether or not it does.

A ``tlast`` is honoured only on a beat that brings the current segment (see
below) to at least 16 beats. A ``tlast`` on an earlier beat is ignored (the
stream goes on), ``CNT_SHORT`` increments and ``ERR.SHORT`` is set. Beats are
counted when they arrive, and a beat dropped by an overrun does not count.

A segment is a run of data slots with one stream and one epoch. A new segment
starts at every stream start and at every epoch boundary. Every window
(MIMO taps, BPS window, MLP window) uses only values of its own segment:
positions that hold values of another segment, or lie before the first or
after the last slot of the segment, contribute zero as stated for each unit.
The output is therefore independent of gaps, of the timing of the next stream,
and of whether it has arrived.

After a ``tlast`` beat the engine drains its windows without waiting for the
next stream. This is internal and produces no output beats of its own.

Latency and release
~~~~~~~~~~~~~~~~~~~

Every output beat leaves exactly L = 128 cycles after its input beat arrived:
an input beat that arrives in cycle ``t`` gives ``m_axis_tvalid`` high with its
output in cycle ``t+128``. L is the same in every mode, for every setting and
for every network shape. It is readable in ``LATENCY``. Output
``m_axis_tlast`` is high on the output of an input beat whose ``tlast`` was
honoured.

Source rule
^^^^^^^^^^^

The output of a beat needs the slots that follow it, up to the look-ahead of
the MIMO window, the BPS window and the MLP window. L therefore holds only for
a source that sends those later beats soon enough. Take beat ``b`` arriving
in ``t_b`` and beat ``b+h`` of the same segment arriving in ``t_(b+h)``, with
``h = N/8 + 2`` for a BPS window of N symbols (10 for N = 64). Beat ``b``
leaves at L when

  ``t_(b+h) - t_b <= B``

with the bound B of its mode:

=====  ======  ===============  ======  ====  =====================================
Mode   Slots   Look-ahead       q       B     Example for N = 64
       a beat  MIMO, BPS, MLP
=====  ======  ===============  ======  ====  =====================================
4      1       1, N/8, 1        0       53    10 beats in 53 cycles
2      2       2, N/4, 2        1       52    10 beats in 52 cycles
1      4       3, N/2, 4        2       51    10 beats in 51 cycles
=====  ======  ===============  ======  ====  =====================================

The look-ahead of the three units adds up to ``(h-1) 4/S + q + 1`` slots after
the last slot of beat ``b``, which is slot ``q`` of beat ``b+h``. From the
latency table, that slot reaches ``m_axis`` ``4 + q + 6 + 18 + 43 + 4 = 75 +
q`` cycles after beat ``b+h`` arrives: arrival to the first slot, the cutter
spread to slot ``q``, and the fixed delays of ``bnq_mimo``, ``bnq_cpr``,
``bnq_mlp`` and ``bnq_out``. Leaving at ``t_b + 128`` needs ``t_(b+h) + 75 + q
<= t_b + 128``, so ``B = 53 - q``. B does not depend on N, because a longer
window moves beat ``b+h`` further out by whole beats.

The bound assumes that every beat starts its cutting in the cycle after it
arrives, which holds when beats are at least 4/S cycles apart. A beat that
waits in the input buffer for ``w`` cycles counts as arriving ``w`` cycles
later. Segment ends and changes of setting need more care:

- When an honoured ``tlast`` ends the stream at beat ``b+j`` with ``j < h``,
  the drain pads stand in for the missing beats at the mode rate. Beat ``b``
  then leaves at L when ``t_(b+j) - t_b <= B - (h-j) 4/S``, whatever follows
  the ``tlast``, as long as at least one pad is cut after it. When the next
  stream starts cutting in the cycle after the ``tlast`` beat, no pad is cut,
  and its first beats take the place of the missing look-ahead as at an epoch
  boundary.
- Before an epoch boundary, the first beats of the next epoch take the place
  of the missing look-ahead, and each unit passes them only when their own
  window in the new segment is complete.
- After a change of mode or BPS window that shortens a unit's look-ahead,
  that unit keeps the backlog of the old look-ahead for as long as the slots
  come back to back. A mode-1 epoch at full rate followed by mode 4 leaves
  2 + 24 + 3 = 29 slots of backlog, and each cycle in which no slot is cut
  removes one.

No bound is given for the last two cases, nor for a stream end without a pad.
There the readiness rule below alone decides which beats are late.

A source outside the rule can make an output beat late. A late beat leaves as
soon as it is ready, in order, with correct data. It increments ``CNT_LATE``
and sets ``ERR.LATE``.

Readiness
^^^^^^^^^

The cycle in which a beat is ready follows from the arrival cycles alone, and
the reference model computes it as below. All cycles are counted from the
same origin as the arrival cycles.

Cutting. Take the accepted beats in order (a dropped beat has no place, a
replacing beat has its own arrival cycle). Beat ``b`` with ``P_b = 4/S``
slots starts its cutting in

  ``s_b = max(t_b + 1, s_(b-1) + P_(b-1))``

and its slot ``q`` is cut in ``s_b + q``. The first beat after either reset
has no second term. After the last slot of a beat with
an honoured ``tlast`` is cut in cycle ``F``, one pad is cut in each cycle
from ``F+1`` to ``F+40`` until the first cycle in which a beat is cut, and no
pad after it. The pads that the datapath reset adds never affect a beat that
leaves, so they can be left out.

Slot stream. Number the data slots and pads ``k = 0, 1, ...`` in the order
they are cut, and call the cut cycle ``c_k``. Slot ``k`` enters ``bnq_mimo``
in ``e_0(k) = c_k + 3``.

Units. The three windowed units follow in order, U = 1 (``bnq_mimo``), 2
(``bnq_cpr``) and 3 (``bnq_mlp``), with a look-ahead ``A_U`` in slots and a
fixed delay ``D_U`` in cycles:

=====  ============  ===========================  ======
U      Unit          ``A_U`` in modes 4, 2, 1     ``D_U``
=====  ============  ===========================  ======
1      ``bnq_mimo``  1, 2, 3                      6
2      ``bnq_cpr``   N/(2S): N/8, N/4, N/2        18
3      ``bnq_mlp``   1, 2, 4                      43
=====  ============  ===========================  ======

``A_U`` and N are those of the epoch of slot ``k``. The slot that closes
slot ``k`` in unit U is

- ``n_U(k) = k`` when slot ``k`` is a pad;
- otherwise ``n_U(k)`` is the smaller of ``k + A_U`` and the first ``j > k``
  whose slot is a pad or belongs to another segment.

Unit U passes slot ``k`` in

  ``g_U(k) = max(e_(U-1)(n_U(k)), g_U(k-1) + 1)``

and presents it to the next unit in ``e_U(k) = g_U(k) + D_U``. The second
term of the maximum is absent for the first slot after either reset. It
carries the backlog from one slot to the next, so that a unit passes at most
one slot per cycle. A slot whose closing slot has not been cut waits without
a limit.

Release. The last slot of beat ``b``, slot ``k``, has its result at
``bnq_out`` in ``R_b = e_3(k)``. ``bnq_out`` needs four more cycles to add,
requantize and release it, so beat ``b`` leaves in

  ``o_b = max(t_b + 128, R_b + 4)``

and is late when ``R_b > t_b + 124``. Each late beat increments
``CNT_LATE`` once and sets ``ERR.LATE`` as it leaves. Beats leave in
order, because ``t_b`` and ``R_b`` both increase with ``b``. After the write
that sets ``DP_RESET`` in cycle ``t``, a beat with ``o_b > t`` is lost: it
neither leaves nor counts as late (see `Resets`_).

Latency table
~~~~~~~~~~~~~

L = 128 cycles covers the worst internal delay, mode 1 at full rate with a
64-symbol BPS window. The budget is what every unit must meet in every mode,
and the design column is the delay of the RTL as built, counted in its unit
tests. A look-ahead is counted at one slot per cycle.

=================================================  ==========  ==========
Stage, mode 1                                      Budget      Design
=================================================  ==========  ==========
``bnq_in``: arrival to first slot, AGC             4           4
cutter spread (last slot of the beat)              3           3
``bnq_mimo``: look-ahead 3 slots, multiply tree    3 + 6       3 + 6
``bnq_cpr``: NCO, look-ahead N/(2S) = 32, BPS,     52          32 + 18
unwrap, final rotation and decision
``bnq_mlp``: look-ahead 4, quantization, layers    52          4 + 43
padded to the worst legal shape, delay of the
linear symbol
``bnq_out``: add, requantize, pack                 4           4
total                                              124         117
=================================================  ==========  ==========

In mode 4 the look-ahead is 1 + 8 + 1 slots and in mode 2 it is 2 + 16 + 2
slots. This leaves room for the backlog that the windows carry after a change
from mode 1 at full rate, 29 slots into mode 4 and 19 slots into mode 2.
``bnq_cpr`` releases the tail of a segment as soon as a slot of the next
segment or a pad arrives, which shortens that backlog.

A shorter BPS window only shortens the look-ahead of ``bnq_cpr``, which is
N/(2S) slots for every multiple of 8 from 8 to 64 symbols (1 to 32 slots).
Its delay is then 18 + N/(2S) cycles in mode 1, and L stays 128 cycles.

Fixed delays
~~~~~~~~~~~~

The table gives every other delay that is visible at the ports and registers.
In the engine rows ``c`` is the cycle of an APB write (the cycle with
``pready`` high), ``t`` the arrival cycle of an input beat and ``o`` the cycle
in which an output beat leaves. In the test-chip rows ``w`` is the cycle in
which a write beat reaches the test-chip registers, ``e`` the cycle in which
the output beat of the last played beat is due and ``a`` the cycle of the
cause of an abort. A rule that needs conditions is given in the section named
in the table.

======================================  ===================================================
Event                                   Effect
======================================  ===================================================
Input beat arrives in ``t``             Its output beat leaves in ``t + L`` in every mode
                                        while the source keeps to the `Source rule`_
Register write in ``c``                 Reads return the new value from ``c+1``
``CTRL.ENABLE`` written in ``c``        ``s_axis_tready`` follows from ``c+1``, or just
                                        after ``rst_n`` as stated under `Resets`_
``CTRL.DP_RESET`` set or cleared        The sequence of `Resets`_
``CTRL.CNT_CLEAR`` in ``c``             Every counter reads 0 from ``c+1``
``CTRL.SNAP`` in ``c``                  ``MON_STATUS.SNAP_WAIT`` reads 1 from ``c+1``
W1C of ``ERR`` in ``c``                 The written bits read 0 from ``c+1``
``COMMIT.GO`` in ``c``                  ``BUSY`` and ``PENDING``, or the bits of the refusal
                                        in ``ERR``, from ``c+1``
Access with ``PSLVERR`` in ``c``        ``ERR.APB`` from ``c+1``
Landing beat arrives in ``t``           ``PENDING`` falls, ``EPOCH`` toggles and
                                        ``mode_rate`` changes in ``t+1``
Epoch change complete                   ``BUSY`` falls as stated under `Settings, commit
                                        and epochs`_
``ERR`` or ``IRQ_EN`` changes           ``irq`` follows in the same cycle
Counted event                           Counter and ``ERR`` bit a few cycles after the
                                        event, see `Counters`_
Last output beat of a monitor block     ``MON_X``, ``MON_Y`` and ``SEQ`` change, and
leaves in ``o``                         ``VALID`` is set, by ``o+8``
Snapshot beat arrives in ``t``          ``SNAP_WAIT`` falls and ``SNAP_DONE`` is set by
                                        ``t + L``, or by the cycle in which that beat
                                        leaves when it is late
Write beat reaches the test-chip        Reads return the new value from ``w+1``. A start
registers in ``w``                      or a refusal is made in ``w``, and ``RUNNING`` or
                                        ``REFUSED`` shows from ``w+1``
Run start in ``w``                      Stream input ports ignored from ``w+1``. The
                                        delay to the first played beat is not fixed
Output beat taken by capture or         Stored and counted within 8 cycles (the run
compare                                 tail)
End of a resolution window              The lock shows in ``TC_STATUS`` within the run
                                        tail after the window's last beat leaves
Last output beat due in ``e``           ``RUNNING`` falls and ``DONE`` is set in ``e+8``
Abort cause in ``a``                    Abort in ``a+1``, ``RUNNING`` falls and
                                        ``ABORTED`` is set in ``a+9``
AXI handshakes                          As stated under `AXI slave`_
======================================  ===================================================

The cycle in which ``STATUS.MLP_LOADED``, ``STATUS.ACTIVE_BANK`` and
``STATUS.DD`` change is not specified. Software reads ``MLP_LOADED`` and
``ACTIVE_BANK`` once ``BUSY`` is 0.


Arithmetic conventions
----------------------

These rules hold at every step below.

- ``x >>> s`` is an arithmetic shift right (floor division by 2^s).
- ``rnd(x, s)`` is ``(x + 2^(s-1)) >>> s`` for ``s > 0`` and ``x`` for
  ``s = 0`` (round half up).
- ``sat_w(x)`` clamps ``x`` to the two's complement range of ``w`` bits,
  ``[-2^(w-1), 2^(w-1)-1]``. Every ``sat`` below is a requantization point.
  Each clipped real value (an I or a Q counts as one) increments the point's
  counter ``CNT_SAT[p]``, and sets ``ERR.SAT``. Nothing else saturates, and
  no accumulator wraps.
- ``clamp(x, lo, hi)`` on loop state (AGC gain, tap accumulators, NCO
  frequency) is counted in ``CNT_SAT[LOOP]``, once per clamped real value, and
  also sets ``ERR.SAT``.
- Phases are modular: ``PH16`` has 2 pi = 2^16 and ``PH24`` has 2 pi = 2^24.
  Their sums wrap by design.
- ``TRIG`` is a 1024-entry table: ``COS[k] = round(2047 cos(2 pi k / 1024))``
  and ``SIN[k] = round(2047 sin(2 pi k / 1024))``, with round half away from
  zero. ``rot(z, k) = (rnd(zr COS[k] - zi SIN[k], 11), rnd(zr SIN[k] + zi
  COS[k], 11))`` rotates ``z`` by ``+2 pi k / 1024``. ``derot(z, k)`` rotates
  by ``-2 pi k / 1024``: ``(rnd(zr COS[k] + zi SIN[k], 11), rnd(zi COS[k] -
  zr SIN[k], 11))``. The index of a PH16 phase ``p`` is ``p >> 6``, and of a
  PH24 phase ``p >> 14``.
- ``angle(z)`` is the CORDIC below, giving a PH16 value. With ``x = zr``,
  ``y = zi`` as 16-bit signed values: if ``x < 0`` then ``x, y = -x, -y`` and
  ``a = 32768``, else ``a = 0``. Then for ``i = 0`` to 11, with ``T = [8192,
  4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5]``: if ``y >= 0`` then
  ``x, y, a = x + (y >>> i), y - (x >>> i), a + T[i]``, else ``x, y, a = x -
  (y >>> i), y + (x >>> i), a - T[i]``. The result is ``a mod 2^16``.
- ``slice(u)`` decides one component for a format with ``M`` levels per
  dimension (QPSK 2, 16QAM 4, 64QAM 8) and unit ``A = 2^DEC_SHIFT``:
  ``slice(u) = A * clamp(2 (u >>> (DEC_SHIFT+1)) + 1, -(M-1), M-1)``. A
  decision is never a saturation event.

Settings, commit and epochs
---------------------------

Software writes the shadow registers (``MODE`` to ``OUTP``, and the taps) and
then writes ``COMMIT.GO``. The commit is checked at once against the shadow
values and the bank shapes:

=================================================  =================================
Check                                              Error bit when it fails
=================================================  =================================
every field in its legal range (table)             ``ERR.CMT_RANGE``
MLP cost of the bank to be active within the       ``ERR.CMT_BUDGET``
new mode's budget, checked only when
``MODE.RATE`` and that bank's shape are in range
no epoch change in flight (``STATUS.BUSY``)        ``ERR.CMT_BUSY``
=================================================  =================================

A refused commit changes nothing but its error bits. Every check that fails
sets its own bit, so a commit can set several at once. An accepted commit copies
every shadow setting, together with ``COMMIT.RESTART``, into a pending set. The
checks are made on exactly that set. Shadow writes made after acceptance belong
to the next commit. The tap registers are locked from acceptance until
``STATUS.BUSY`` falls: writes to them get ``PSLVERR`` and change nothing.

The pending set lands on the first beat with frame start that arrives in a
cycle after the acceptance and is not dropped by an overrun, provided that beat starts a
stream or at least 16 beats of the current segment arrived before it
(otherwise on the next frame start that meets this). These two rules keep
every segment at least 64 symbols long, so no window ever spans more than two
segments.
The first slot of that beat opens a new epoch. Every unit uses the new settings
from exactly that slot, so no symbol is computed with a mix of two sets.

``STATUS.BUSY`` is set from acceptance. It falls in the cycle after the
output beat that completes the epoch change has left: the beat of the boundary
when the MLP does not reload, or the beat holding the last slot of the K window
when it does. While it is set, a further commit is refused.

Each feedback loop (AGC gain, tap accumulators, NCO frequency) keeps a
pending value and a value in use. At the end of block ``b`` the block's update
is added to the pending value, and the value in use takes the pending value of
the end of block ``b-1``. The update from block ``b`` is therefore in use from
the first slot of block ``b+2``. Clamps are counted when the pending value is
computed. At the first slot of every epoch each loop drops its partial block,
and its pending value returns to the value in use. When block ``b`` ends on
the epoch's last slot, the AGC gain in use still takes the pending value,
while the taps and the NCO keep the value in use and drop the pending one
with the epoch start. With ``RESTART`` set, each loop also reloads its
state: AGC gain from ``AGC.INIT``, taps from the settings set, NCO phase 0
and frequency from ``NCO_F0``, and the adaptation returns to CMA (or RDE).
The BPS unwrapping restarts too.

Weight banks and the K window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are two weight banks, each with its shape registers. ``OUTP.MLP_EN`` and
``OUTP.MLP_BANK`` of the pending set say which bank runs. The MLP array holds
one copy of the network. It reloads at an epoch boundary when the MLP is
enabled in the new set and either the bank differs from the loaded one, the
rate mode changes, or nothing is loaded. A change of ``MODE.FMT`` alone does
not reload. An epoch that disables the MLP unloads the array, so enabling it
again always reloads. A reload takes the array out of service for exactly
K = 128 data slots from the boundary slot. Those symbols get no correction,
and their beats carry ``NOCORR``.

A bank is locked when the current settings set enables the MLP with that
bank, and, while ``STATUS.BUSY`` is set, also when the other set (the pending
one, or the one being replaced) enables the MLP with it. From the write that
clears ``DP_RESET``, a set that was being replaced locks no bank, because the
datapath reset ends the replacement. Writes to a locked bank, its words or
its shape registers get ``PSLVERR`` and change nothing. The shape that was
checked at commit is therefore the shape that is loaded. Reads of either bank
are always allowed.

Resets
~~~~~~

``rst_n`` clears everything: registers to their reset values, counters, error
bits, both banks' shape registers, every datapath state. The bank memories keep
their contents but no bank is loaded, and ``OUTP.MLP_EN`` is 0, so no
correction is added until a commit enables a bank. While ``rst_n`` or its
synchronizer is active, ``s_axis_tready`` is low and APB transfers wait with
``pready`` low. An APB access set up in the first cycle after ``rst_n``
rises (cycle ``r``) waits until the synchronizer releases (two cycles) and
then completes normally (a write in ``r+3``). The datapath leaves its reset
one cycle after the registers, so ``s_axis_tready`` is high no earlier than
``r+5``, and a ``CTRL.ENABLE`` written before then opens the input in
``r+5``. In the test-chip build ``s_axi_bvalid`` and ``s_axi_rvalid`` fall
with ``rst_n``, the AXI ready signals fall at the first or second rising edge
of ``clk`` after ``rst_n`` falls, and all of them stay low until the
synchronizer releases, so no AXI transfer is accepted while the test-chip
registers and memory logic are in reset. A memory write whose response was
given before ``rst_n`` fell is kept in the memory through the reset. An AXI
burst in the first cycle after that completes normally. ``rst_n`` must stay low across at least two
rising edges of ``clk``, because a shorter pulse can reset the registers
while the logic at the kept memories misses it.

``CTRL.DP_RESET`` is the datapath reset. Take ``t`` as the cycle of the write
that takes it from 0 to 1. A write that leaves it at 1 changes nothing. From cycle ``t+1``, ``s_axis_tready`` is low and
``m_axis_tvalid`` stays low until new beats have come through, so beats whose
release time is not yet reached are lost. The waiting input beat, and a beat
whose cutting would start after cycle ``t``, are dropped. They count in
``CNT_BEATS_IN`` but not in ``CNT_OVERRUN``, and their ``tlast`` is neither
honoured nor counted in ``CNT_SHORT``. Every beat whose
cutting started by cycle ``t`` is finished as if it had carried an honoured
``tlast``. Its slots pass every unit, and their events are counted and set
their error bits, although their output beats never leave. In cycles
``t+257`` and ``t+258``, and after them for as long as ``DP_RESET`` is 1,
every slot in flight, every window, every loop state, the input buffer and
the release buffer are cleared. Registers, counters, error bits, banks and
the APB port keep working throughout.

We finish the accepted slots because the events of one slot are raised in
several units over up to L cycles. A reset that cut them where they happened
to be would leave counts that depend on internal timing, while finishing them
costs only 2L cycles of a held input.

The datapath reset ends the last segment wherever it stands, so that segment
can be shorter than 16 beats, down to a single beat. It is finished like any
other segment. Its windows use only its own slots, so when it holds no more
than N/(2S) slots, the BPS window of each of its slots covers the whole
segment and all of them get the same estimate. The ``tlast`` that the reset
supplies is never ignored, and it neither increments ``CNT_SHORT`` nor sets
``ERR.SHORT``. Every other segment end needs 16 beats (see `Streams, segments
and drain`_ and `Settings, commit and epochs`_), so only the drain follows a
shorter segment, and no window spans more than two segments.

While ``DP_RESET`` is 1, ``STATUS.BUSY`` keeps its value, and a commit
accepted then sets it. From the cycle after the write that clears
``DP_RESET``:

- the current epoch's settings stay in force; an epoch that had already landed
  is current in every unit;
- every loop starts as with ``RESTART``;
- if the MLP is enabled, the active bank is reloaded under the K window
  counted from the first data slot, and ``STATUS.BUSY`` stays set until that
  window's last beat has left. Otherwise ``BUSY`` keeps its value until
  ``STATUS.DP_RESET`` falls, because the drain can still hold slots of the
  epoch before, and reads 0 from the first cycle in which ``STATUS.DP_RESET``
  reads 0, unless a commit is pending, which keeps it set until its own epoch
  change completes;
- a commit still waiting for its frame start stays pending, and lands on a
  frame start once no epoch change or reload is in flight;
- the next beat starts a new stream.

The first beat after ``DP_RESET`` returns to 0 can arrive two cycles after the
write that clears it, and no earlier than cycle ``t+259``.

``STATUS.DP_RESET`` shows the whole datapath reset, drain included. It is 1
from cycle ``t+1`` and falls in the first cycle in which ``s_axis_tready`` can
be high again whatever ``CTRL.ENABLE`` is, that is in cycle
``max(t+259, c+2)`` for a clearing write in cycle ``c``. Software that clears
``DP_RESET`` polls this bit before the stream starts again.

A write that sets ``DP_RESET`` again while ``STATUS.DP_RESET`` is still 1
starts the count again: every rule above then holds with ``t`` taken as the
cycle of that write.

The table gives the effect of each reset on everything that software or a
port can see. In the test-chip build ``rst_n`` resets the engine and the test
chip together. An item that is kept goes on changing by its own rules.

=====================================  ============================  ==========================================
Item                                   ``rst_n``                     Datapath reset
=====================================  ============================  ==========================================
Shadow settings, taps, shape           Reset values                  Kept
registers, ``IRQ_EN``, ``MON_CTRL``
``CTRL``                               0                             As written
Bank memories                          Kept, no bank loaded          Kept
Settings in force, ``mode_rate``       Reset values (``mode_rate``   Kept
                                       reads 0)
Pending commit                         Dropped                       Stays pending
``STATUS.BUSY``, ``STATUS.DP_RESET``   0                             As stated above
``STATUS.PENDING``, ``STATUS.EPOCH``   0                             Kept
``STATUS.MLP_LOADED``,                 0                             0 by the end of the drain, then as after
``ACTIVE_BANK`` and ``DD``                                           ``rst_n``
``ERR`` and the counters               0                             Kept, and the drained slots still count
Loop states, BPS unwrapping and the    Start as with ``RESTART``     Cleared with the datapath as above, then
adaptation                                                           start as with ``RESTART``
Slots and windows in flight, input     Cleared                       Waiting beat dropped, cut beats drained
and release buffers                                                  without output, then cleared
Output beats not yet left              Lost                          Lost when ``o_b > t``
Monitor block in progress              Discarded                     Discarded
``MON_X``, ``MON_Y``, ``SEQ`` and      0                             Kept
``VALID``
Snapshot fields and ``SNAP_DONE``      0                             Kept
Armed snapshot (``SNAP_WAIT``)         Disarmed                      Disarmed at ``t`` (for a ``SNAP`` in
                                                                     the reset see `Requests that meet`_)
``s_axis_tready``                      Low while ``rst_n`` or its    Low from ``t+1`` until
                                       synchronizer is active        ``STATUS.DP_RESET`` falls
``m_axis_tvalid``                      Low                           Low from ``t+1`` until new beats come
                                                                     through
``pready``                             Low while ``rst_n`` or its    APB works throughout
                                       synchronizer is active
``irq``                                Low                           Follows ``ERR`` and ``IRQ_EN``
Test-chip registers                    0                             Kept, except that a run is aborted (see
                                                                     `Runs`_)
Playback and capture memories          Kept                          Kept
AXI slave                              Ready and valid signals low   Works throughout
                                       as above, bursts in progress
                                       dropped without a response
=====================================  ============================  ==========================================

AGC
---

Each polarization has a gain ``g`` (16 bits, unsigned, 1.0 = 256). An input
sample ``x`` (I and Q, 8 bits) becomes ``y = sat10(rnd(x g, 8))``
(point ``AGC``).

The AGC measures blocks of 64 samples per polarization, counted in data slots
from the epoch's first slot (8, 16 or 32 slots by mode). For each block the
power sum ``P = sum (yI^2 + yQ^2)`` over its 64 output samples is taken. At the
end of block ``b``:

- ``err = AGC_TARGET - (P >>> 6)``;
- the gain in use for block ``b+1`` becomes ``g_pend``;
- ``g_pend = clamp(g_pend + (err >>> AGC.SHIFT), 0, 65535)`` (counted as
  ``LOOP``), only when ``AGC.EN`` is set.

So the update from block ``b`` is used from block ``b+2``. At an epoch start
the partial block is dropped and ``g_pend`` is set to the gain in use. Both
start at ``AGC.INIT`` after either reset and at a ``RESTART``.

MIMO equalizer
--------------

The equalizer has four filters of 15 complex taps (``h_xx``, ``h_xy``,
``h_yx``, ``h_yy``; 12-bit I and Q, 1.0 = 1024). ``h_qp`` feeds output
polarization ``q`` from input polarization ``p``. With ``T = EQ.NTAPS`` (odd,
3 to 15), only taps ``k`` with ``|k - 7| <= (T-1)/2`` are used. The others are
zero in the datapath and are never adapted. For symbol ``m`` of the segment,
with ``x_p[n]`` the AGC output samples (``x_p[n] = 0`` outside the segment):

``acc_q = sum_p sum_k h_qp[k] x_p[2m + 7 - k]`` (complex),
``y_q[m] = sat12(rnd(acc_q, 10))`` (point ``MIMO``).

Every symbol of one slot uses the same taps. Tap updates land between slots.

Adaptation
----------

Adaptation works on gradient blocks of ``B = 2^(EQ.ADAPT_BLK + 5)`` data slots
(32 to 256), counted from the epoch's first slot at the MIMO. Each slot
contributes its first symbol (lane 0, symbol ``m = jS`` of slot ``j``). For that
symbol and each output polarization ``q``:

- CMA (acquisition for every format): ``r = |y_q|^2``,
  ``e_q = sat16(rnd(y_q (CMA_R - r), 2 DEC_SHIFT - 2))`` (point ``ERR``).
- RDE (16QAM and 64QAM, once ``16 EQ.CMA_BLOCKS`` gradient blocks have ended
  since the adaptation started): as CMA, with ``CMA_R`` replaced by the ring
  radius ``c A^2`` nearest to ``r``, where ``c`` runs over 2, 10, 18 (16QAM)
  or 2, 10, 18, 26, 34, 50, 58, 74, 98 (64QAM); a tie takes the smaller ring.
  ``CMA_BLOCKS`` of 0 starts RDE at once. QPSK stays on CMA. Blocks are
  counted while ``EQ.ADAPT_EN`` is set, and the count survives an epoch start
  without ``RESTART``.
- DD-LMS (after the switch): ``e_q = sat16(d_q - y_q)``, where ``d_q`` is the
  decision of the symbol rotated back into the MIMO output frame (see carrier
  recovery).

Errors are computed, and counted at point ``ERR``, only while
``EQ.ADAPT_EN`` is set. The block gradient is ``G_qp[k] = sum e_q conj(x_p[2m + 7 - k])`` over the
block. At the end of block ``b`` each used tap accumulator (28 bits, tap =
``acc >>> 16``) takes ``acc = clamp(acc + (G >>> mu), -2^27, 2^27 - 1)`` with
``mu = EQ.MU_CMA`` or ``EQ.MU_DD``, and the new taps are used from the first
slot of block ``b+2``. When ``EQ.ADAPT_EN`` is 0 the taps are frozen. A
``RESTART``, either reset, or an epoch start loads or keeps taps as stated under
epochs. A load sets each accumulator to ``tap << 16`` inside the NTAPS window
and to 0 outside it, so taps that a later, larger NTAPS brings in start at
zero.

The step must suit the block length. An update lands two blocks after the
block that produced it, so a step that is large against the block makes the
loop oscillate instead of settling. On QPSK at ``|y|^2 = CMA_R`` the model's
CMA settles for ``B / 2^MU_CMA`` up to 64 slots and oscillates at 128
(``ADAPT_BLK`` 2 with ``MU_CMA`` 0). Software should keep ``B / 2^MU_CMA`` at
64 or below. A larger step is legal and is not refused at commit.

Switch to DD
  With ``DD.EN`` set, each block also sums ``|d_q - y_q|^2`` over both
  polarizations. When that sum shifted right by ``log2(B)`` is below
  ``DD.THR`` for ``DD.HOLD`` consecutive blocks, adaptation uses DD from the
  next block on, and ``STATUS.DD`` is set. With ``DD.HOLD`` 0 the switch is
  made at the end of the first block tested, whatever its sum. It stays in DD
  until a ``RESTART`` or a reset. The adaptation starts (CMA, block count 0)
  at either reset and at a ``RESTART``. Blocks with ``EQ.ADAPT_EN`` clear
  neither count toward the switch nor break a run. A slot uses DD only while
  its own settings set has ``DD.EN``, so an epoch without it returns to CMA or
  RDE while ``STATUS.DD`` stays set. DD requires ``B >= 128``.

Epoch after DD
  When an epoch without ``DD.EN`` follows an epoch with it, the adaptation
  leaves out the new epoch's blocks that start before its slot 128. Their
  slots give no error and count no event, and these blocks make no update,
  are not counted toward RDE and are tested neither for the switch nor for a
  singularity. The adaptation of the epoch starts with the first block left
  in (slot 128, or slot 256 for ``B = 256``), and a ``RESTART`` returns the
  adaptation to CMA there. The taps still load at the epoch's first slot,
  and the first update lands two blocks after the first block left in. An
  epoch that ends before that block makes no update. The first data slot
  after either reset has no epoch before it. The old epoch's slots are
  adapted in full, including a block that ends among its last slots.

  We leave these blocks out because the old epoch's last slots still wait for
  their decisions when the new epoch begins, and the adaptation takes one slot
  per clock in slot order, so the new epoch's first slots make way for them.

Polarization singularity
  With ``SING.EN`` set, at each block end the unit computes
  ``C = sum_k (h_xx[k] conj(h_yx[k]) + h_xy[k] conj(h_yy[k]))``,
  ``Px = sum_k (|h_xx[k]|^2 + |h_xy[k]|^2)`` and ``Py`` likewise for the Y taps.
  When ``16 |C|^2 >= SING.THR Px Py`` with ``Px Py`` not zero, both outputs
  have locked to one tributary. The Y taps are then rebuilt as the orthogonal
  complement of the X taps, ``h_yx[k] = -conj(h_xy[14-k])`` and ``h_yy[k] =
  conj(h_xx[14-k])``, in place of that block's Y update, on the same schedule.
  ``CNT_SING`` increments and ``ERR.SING`` is set. The test uses the taps after
  the block's update. A rebuilt accumulator is its new tap shifted left by 16,
  except that a negated tap of -2048 clamps to 2047 and its accumulator to
  2^27 - 1 (counted as ``LOOP``). Clamps of the Y update that the rebuild
  replaces are still counted as ``LOOP``.

Carrier recovery
----------------

NCO
~~~

The NCO keeps a PH24 phase ``theta`` and a frequency ``F`` (24 bits signed, per
symbol). Lane ``i`` of slot ``j`` is derotated by ``theta_j + i F_j``:
``z = sat12(derot(y, (theta_j + i F_j) >> 14))`` (point ``NCO``). Between
data slots, ``theta_(j+1) = theta_j + S F_j`` with the S of slot ``j``.

Frequency detector
  For each data symbol ``m`` with a predecessor ``m-1`` in the same segment,
  ``a_m = (angle(z_m) << 2) mod 2^16`` (the fourth power) and ``D_m`` is
  ``a_m - a_(m-1)`` taken as a 16-bit signed value. Pairs are summed over both
  polarizations into ``E`` for each frequency block of ``2^(CPR.FD_BLK + 5)``
  data slots (32 to 4096, counted from the epoch's first slot). 16QAM and
  64QAM use the decision-aided detector instead: ``a_m = angle(z_m) -
  angle(d_m)``, with ``d_m`` the decision of symbol ``m`` after BPS, so that
  ``a_m`` follows the carrier phase that BPS removes. They require a block of
  at least 128 slots.

Loop
  At the end of frequency block ``b``, with ``CPR.FD_EN`` set, the update is
  computed as ``F' = clamp(F + ((64 E) >>> FD_KI), -2^23, 2^23 - 1)`` (counted
  as ``LOOP``) and a phase step ``(64 E) >>> FD_KP``. Both apply at the first
  slot of block ``b+2``: that slot uses ``F'`` and has the step added to its
  ``theta``.

Blind phase search
~~~~~~~~~~~~~~~~~~

BPS runs separately on each polarization. The P test phases (``CPR.BPS_P``:
16, 32 or 64) are the PH16 values ``phi_b = b (16384 / P) - 8192``,
``b = 0..P-1``, spanning ``[-pi/4, pi/4)``. For each symbol ``z`` of a data slot
and each test phase:

- ``w = rot(z, phi_b >> 6)`` (no saturation; it fits 13 bits);
- ``e = w - (slice(wr), slice(wi))``;
- ``dist = min((er^2 + ei^2) >> (2 DEC_SHIFT - 6), 1023)``.

The slot sum ``s_j[b]`` adds ``dist`` over the S symbols of slot ``j``. With
the window length N (``CPR.BPS_N``: a multiple of 8 from 8 to 64 symbols),
the window of slot ``j`` is the slots ``j - N/(2S) + 1`` to ``j + N/(2S)`` of the same segment.
Its sum ``W_j[b]`` adds ``s`` over those slots. The estimate of slot ``j`` is
``phi_j = phi_(b*)`` with ``b*`` the smallest index that minimizes
``W_j[b]``. All S symbols of the slot share it.

Unwrapping and slip
  ``U`` is a PH16 phase per polarization. On the first data slot of a segment
  that starts a stream, after a reset and at a ``RESTART``, ``U = phi_j``.
  Otherwise ``delta = ((phi_j - phi_(j-1) + 8192) mod 16384) - 8192`` and
  ``U = U + delta``. When ``|delta| >= SLIP.THR`` the slot raises the slip
  flag for that polarization, which sets ``tuser.SLIP`` on its beat,
  increments ``CNT_SLIP_X`` or ``CNT_SLIP_Y`` and sets ``ERR.SLIP``.

Output and feedback
  ``v = sat12(rot(z, U >> 6))`` (point ``CPR``) is the linear symbol, and
  ``d = (slice(vr), slice(vi))`` its decision. For lane 0 of each slot the
  decision rotated back into the MIMO frame, ``d_q = rot(derot(d,
  U >> 6), (theta_j) >> 14)``, feeds DD-LMS.

MLP post-equalizer
------------------

Shape
~~~~~

A bank's shape registers give the window ``W`` (3, 5, 7 or 9 symbols), the
number of hidden layers ``NL`` (1 to 3), the hidden widths ``H1..H3`` (4 to
32), a shift per layer, an activation per hidden layer (ReLU or hard-tanh) and
the input shift. Layer 1 has fan-in ``F = 4W``: position ``s`` of the window
(``s = 0`` oldest, symbol ``m - (W-1)/2 + s``) gives inputs ``4s`` to ``4s+3``
in the order X I, X Q, Y I, Y Q. Each hidden layer feeds the next, and the
output layer has four neurons: the corrections to X I, X Q, Y I and Y Q.

Cost rule
  The array is built of 4x4 tiles. A layer of fan-in F and width H occupies
  ``ceil(F/4) ceil(H/4)`` tiles of 16 MACs. A shape costs ``16 sum_l
  ceil(F_l/4) ceil(H_l/4)`` MACs, counting every layer including the output
  layer. The commit is refused when the cost exceeds the budget of the mode
  (384, 768 or 1,536 MACs for modes 4, 2 and 1). Widths that are multiples of
  4 cost exactly their weight count. Note that this is a deviation from a plain
  weight count: a hidden width that is not a multiple of 4 is rounded up and
  costs the padded MACs, so some shapes whose weight count is within budget are
  refused. A mapping that charges only the weights would need a select of about
  132 inputs in front of each MAC, so the tile rule was kept.

Arithmetic
~~~~~~~~~~

- Input: ``q = sat8(rnd(v, INSH))`` for each component of each window symbol
  (point ``MLP_IN``), and 0 for positions outside the segment.
- Hidden layer ``l``: ``a_h = act(sat8(rnd(sum_f w_hf a_f + bias_h, SH_l)))``
  (point ``MLP_HID``), where the sum is exact in 32 bits. ReLU gives
  ``max(a, 0)``. Hard-tanh gives ``clamp(a, -64, 64)`` with 1.0 = 64.
- Output: ``c = sat12(rnd(sum_f w_hf a_f + bias_h, SHO))`` (point ``MLP_OUT``).
- Padded neurons (``h >= H``) give 0 whatever the bank holds, so they add
  nothing to the next layer.

Input saturation of a symbol is counted once per component, when that symbol is
the window centre and gets a correction.

Bank layout
  A bank is 64 words of 256 bits. Tiles are stored in order of layer, then
  group ``c`` (neurons ``4c`` to ``4c+3``), then chunk ``r`` (inputs ``4r`` to
  ``4r+3``). Tile ``t`` fills bits ``128(t mod 2) + 127 : 128(t mod 2)`` of
  word ``t >> 1``, and its byte ``4o + i`` holds the INT8 weight from input
  ``4r+i`` to neuron ``4c+o``. Biases start at word 48: bias ``h`` of layer
  slot ``k`` (0 to 2 for hidden layers 1 to 3, 3 for the output layer) is
  element ``32k + h``, held in bits ``[23:0]`` of the 32-bit lane
  ``(32k+h) mod 8`` of word ``48 + ((32k+h) >> 3)``. Bits ``[31:24]`` are
  ignored.

Correction
  The corrected symbol is ``v + c``. Where no correction applies (MLP disabled,
  nothing loaded, or the K window) ``c = 0`` and the beat carries ``NOCORR``.

Output
------

Each component of ``v + c`` becomes ``o = sat10(rnd(v + c, OUTP.SHIFT))``
(point ``OUT``), and a clip sets ``tuser.SAT`` on the beat.

Monitor
-------

Quality estimates
~~~~~~~~~~~~~~~~~

The monitor estimates EVM and SNR per polarization from the output symbols.
Each component of an output symbol is sliced with the unit ``u = DEC_SHIFT -
OUTP.SHIFT`` of the beat's epoch (``u >= 2`` in every legal setting), ``d =
2^u clamp(2 (o >>> (u+1)) + 1, -(M-1), M-1)``, and ``e = o - d``. Over a block
of ``B = 2^(10 + MON_CTRL.BLK)`` symbols the error power ``E = sum (eI^2 +
eQ^2)`` is summed exactly (40 bits). At the end of the block:

- If ``E = 0``, ``SNR = 32767`` and ``EVM = 0``.
- Otherwise ``n = floor(log2 E)``, ``i`` is the six bits of ``E`` below its
  leading one (``(E << 6 >> n) mod 64``), and ``LE = 256 n + TLOG[i]`` with
  ``TLOG[i] = round(256 log2(1 + i/64))``.
- ``R = 256 (10 + BLK + 2u) + C - LE`` is the power ratio in 1/256 of a
  binary log, with ``C`` = 256, 850 and 1380 for QPSK, 16QAM and 64QAM
  (``256 log2`` of the mean symbol power 2, 10 and 42 in units of ``2^2u``).
- ``SNR = (771 R + 128) >>> 8`` in 1/256 dB.
- With ``z = -R``, ``k = z >>> 9`` and ``j = (z >>> 3) mod 64``,
  ``EVM = clamp(floor(TEXP[j] 2^(k+1)), 0, 65535)`` in 1/65536 (rms error
  over rms symbol), with ``TEXP[j] = round(2^15 2^(j/64))``.

The SNR needs no clamp, because R is bounded in every legal setting. No
slicing error exceeds 512 in magnitude (inside the decision range ``|e| <=
2^u <= 512``, outside it ``|e| <= 512 - (M-1) 2^u``), so ``1 <= E <= B 2^19
= 2^(29 + BLK)`` and ``0 <= LE <= 256 (29 + BLK)``. With ``u`` from 2 up to
9 (QPSK), 8 (16QAM) or 7 (64QAM) and ``BLK`` from 0 to 7, we get:

- ``R >= 256 (2u - 19) + C >= -3584`` (QPSK, ``u = 2``), so ``SNR >= -10794``;
- ``R <= 256 (10 + BLK + 2u) + C <= 9316`` (64QAM, ``u = 7``, ``BLK = 7``),
  so ``SNR <= 28057``.

Both lie well inside the 16-bit field, and ``SNR = 32767`` is reached only
with ``E = 0``.

Rounding in ``TLOG`` and ``TEXP`` is half away from zero. The estimate is
decision-directed, so it reads high where decision errors are frequent. It
tracks the output SNR of the double-precision path within 0.5 dB while that
SNR is at least 10 dB for QPSK, 17 dB for 16QAM and 23 dB for 64QAM.

A block counts the four symbols per polarization of every output beat. A new
block starts with the first output beat after ``rst_n``, after a datapath
reset, after a write of ``MON_CTRL``, and with the first output beat of a new
epoch; the block in progress is then discarded. A stream end does not affect
a block. At the end of a block ``MON_X``, ``MON_Y`` and ``MON_STATUS.SEQ``
change together and ``MON_STATUS.VALID`` is set (see `Fixed delays`_). Each
of ``MON_X`` and ``MON_Y`` holds a consistent pair. Software that needs both polarizations of one block reads
``SEQ`` before and after them. The effects of the resets are listed under
`Resets`_.

Snapshots
~~~~~~~~~

Writing 1 to ``CTRL.SNAP`` arms a snapshot and sets ``MON_STATUS.SNAP_WAIT``.
The snapshot is taken at the first slot of the first input beat that arrives
in a later cycle than the write and is not dropped. It holds the state that
slot meets:

- the sixty taps in use for its symbols (``0x600``), with 0 for taps outside
  ``NTAPS``;
- the unwrapped phase ``U`` of each polarization left by the previous data
  slot, or 0 after ``rst_n`` or a datapath reset (``SNAP_U``);
- the NCO phase ``theta_j`` and frequency ``F_j`` of the slot (``SNAP_THETA``,
  ``SNAP_FREQ``).

When every field has been stored, ``SNAP_WAIT`` falls and
``MON_STATUS.SNAP_DONE`` is set (see `Fixed delays`_). A new ``SNAP`` clears
``SNAP_DONE``, and the fields keep their old values until the new snapshot is
taken. The effects of the resets are listed under `Resets`_, and a ``SNAP``
that meets a datapath reset under `Requests that meet`_. Fields read while
``SNAP_WAIT`` is set, or after a datapath reset that disarmed a snapshot, can
hold a mix of old and new values.

Registers
---------

All registers are 32 bits. Unlisted bits read 0 and ignore writes. An access
to an unmapped address gets ``PSLVERR``, returns 0 and has no effect. Every
offset that the tables below do not list is unmapped, the words of tap 15 in
the tap and snapshot pages included. Every ``PSLVERR`` (unmapped address,
locked tap, bank or shape write) sets ``ERR.APB``. Writes to read-only
registers are ignored without an error. Register reads take one wait state.
Bank reads and writes go through the weight memory and take several (a bank
write is a read-modify-write of one 256-bit word). A read
returns the value the register holds in the first cycle of its access phase,
the cycle after the setup phase. A register write takes effect at the end of
the cycle in which ``pready`` is high, and that cycle is the cycle of the
write in every timing rule of this document.

Control and status
~~~~~~~~~~~~~~~~~~

========  ============  ======  ==========  ============================================
Offset    Name          Access  Reset       Fields
========  ============  ======  ==========  ============================================
0x000     ``ID``        RO      0x424E5101  [31:0] constant, the ASCII bytes "BNQ" in
                                            [31:8]
0x004     ``CTRL``      RW      0           see below
0x008     ``COMMIT``    WO      \-          see below, reads 0
0x00C     ``STATUS``    RO      0           see below
0x010     ``ERR``       W1C     0           see below
0x014     ``IRQ_EN``    RW      0           bit ``i`` enables ``ERR`` bit ``i`` onto ``irq``
0x018     ``LATENCY``   RO      128         [31:0] L in cycles
0x01C     ``VERSION``   RO      0x100       [7:0] MINOR (0), [15:8] MAJOR (1)
========  ============  ======  ==========  ============================================

=====  ==============  ===================================================================
Bit    ``CTRL``        Meaning
=====  ==============  ===================================================================
0      ENABLE          Lets ``s_axis_tready`` rise (see `Ports`_). Clearing it stops only
                       the input, and the beats already accepted finish and leave
1      DP_RESET        Datapath reset (see `Resets`_)
2      CNT_CLEAR       Write 1 to clear every counter. Reads 0
3      SNAP            Every write with SNAP set arms a snapshot unless one is armed (see
                       `Snapshots`_). Reads as last written, so a later write of ``CTRL``
                       that keeps it set arms another snapshot
=====  ==============  ===================================================================

=====  ==============  ===================================================================
Bit    ``COMMIT``      Meaning
=====  ==============  ===================================================================
0      GO              Write 1 to submit the shadow settings (see `Settings, commit and
                       epochs`_). A write with GO clear has no effect
1      RESTART         The loops reload their state at the landing
=====  ==============  ===================================================================

=====  ==============  ===================================================================
Bit    ``STATUS``      Meaning
=====  ==============  ===================================================================
0      BUSY            An epoch change or a reload is in flight, from the acceptance of
                       a commit (see `Settings, commit and epochs`_)
1      PENDING         An accepted set waits for its landing
2      EPOCH           Toggles at every landing
3      MLP_LOADED      The MLP array holds a bank, from the boundary slot of its reload
4      ACTIVE_BANK     The bank in the MLP array, 0 while ``MLP_LOADED`` is 0
5      DD              The adaptation has switched to DD (see `Adaptation`_)
6      DP_RESET        The datapath reset or its drain holds the input (see `Resets`_),
                       which can last longer than ``CTRL.DP_RESET`` is set
=====  ==============  ===================================================================

=====  ==============  ===================================================================
Bit    ``ERR``         Set by
=====  ==============  ===================================================================
0      OVERRUN         An input beat dropped by an overrun
1      LATE            A late output beat
2      CMT_RANGE       A commit refused for a field out of range
3      CMT_BUDGET      A commit refused for the MLP budget
4      CMT_BUSY        A commit refused while ``BUSY`` is set
5      SAT             A clip at a requantization point or a clamp of loop state
6      SLIP            A slip flag on either polarization
7      SING            A singularity rebuild
8      SHORT           An ignored ``tlast``
9      APB             An access that got ``PSLVERR``
=====  ==============  ===================================================================

The ``ERR`` bits stay set until a write of 1 clears them.

Shadow settings
~~~~~~~~~~~~~~~

Reads return the shadow value. Legal ranges are checked at commit.

========  ===============  ===========================================  ====================  =====================
Offset    Name             Fields                                       Reset                 Legal
========  ===============  ===========================================  ====================  =====================
0x020     ``MODE``         [1:0] RATE, [5:4] FMT                        0                     RATE 0..2, FMT 0..2
0x024     ``AGC``          [0] EN, [7:4] SHIFT, [31:16] INIT            EN 1, SHIFT 8,        any
                                                                        INIT 256
0x028     ``AGC_TARGET``   [15:0]                                       32768                 any
0x02C     ``EQ``           [3:0] NTAPS, [4] ADAPT_EN, [10:8]            NTAPS 15, MU_CMA 20,  NTAPS odd 3..15,
                           ADAPT_BLK, [15:12] CMA_BLOCKS, [20:16]       MU_DD 20, others 0    ADAPT_BLK 0..3,
                           MU_CMA, [28:24] MU_DD                                              others any
0x030     ``CMA_R``        [23:0]                                       32768                 any
0x034     ``DD``           [0] EN, [7:4] HOLD, [31:16] THR              0                     EN needs ADAPT_BLK
                                                                                              >= 2, others any
0x038     ``SING``         [0] EN, [7:4] THR                            THR 14, EN 0          any
0x03C     ``CPR``          [1:0] BPS_P, [6:4] BPS_N, [11:8] DEC_SHIFT,  P 1, N 3, DEC 7,      P 0..2, DEC 5..9
                           [12] FD_EN, [18:16] FD_BLK, [24:20] FD_KI,   KI 16, KP 31,         (QPSK), 5..8 (16QAM),
                           [29:25] FD_KP                                others 0              5..7 (64QAM). QAM
                                                                                              with FD_EN needs
                                                                                              FD_BLK >= 2. Others
                                                                                              any
0x040     ``SLIP``         [15:0] THR                                   0x1C00                any
0x044     ``NCO_F0``       [23:0] initial frequency, signed             0                     any
0x048     ``OUTP``         [1:0] SHIFT, [8] MLP_EN, [9] MLP_BANK        SHIFT 2, others 0     any, but MLP_EN needs
                                                                                              a legal shape in the
                                                                                              bank within budget
========  ===============  ===========================================  ====================  =====================

``MODE.FMT`` codes 0, 1, 2 give QPSK, 16QAM and 64QAM. ``BPS_P`` codes 0, 1,
2 give 16, 32, 64 phases. ``BPS_N`` code ``c`` gives ``N = 8 (c + 1)``
symbols, 8 to 64.

The test phases stay at 16, 32 and 64 because each test rotation is a
rotation by a constant, built of fixed shifts and adds for that phase set.
Another count would need a general multiplier per test point.

Bank shapes
~~~~~~~~~~~

Bank ``b`` has ``SHAPE0`` at ``0x080 + 0x10 b`` and ``SHAPE1`` at
``0x084 + 0x10 b``, both RW with reset 0, writable only when the bank is.

==========  ==================================================================
Register    Fields and legal values
==========  ==================================================================
SHAPE0      [3:0] WIN (3, 5, 7, 9), [5:4] NL (1..3), [13:8] H1, [21:16] H2,
            [29:24] H3 (4..32 each for the layers up to NL, any value above)
SHAPE1      [4:0] SH1, [9:5] SH2, [14:10] SH3, [19:15] SHO, [22:20] ACT (bit
            ``l-1`` set gives hard-tanh for hidden layer ``l``), [27:24] INSH,
            each any value
==========  ==================================================================

A shape with a field out of range is refused at commit with ``ERR.CMT_RANGE``
when the commit would make that bank active.

Counters
~~~~~~~~

Counters are 32 bits, read only with reset 0, saturate at 2^32 - 1, and clear
on ``CTRL.CNT_CLEAR`` and ``rst_n`` only. Every event is counted once and in
full, a few cycles after the unit raises it, and its ``ERR`` bit is set with
the count. The cycle is not specified, so a count is exact while no beat is in
flight, and a datapath reset keeps it exact once its drain is over. No part of
a count waits for a later cycle, so a datapath reset never loses part of a
count or carries it over.

========  ======================  ==============================================
Offset    Name                    Counts
========  ======================  ==============================================
0x100     ``CNT_OVERRUN``         input beats dropped by an overrun
0x104     ``CNT_LATE``            late output beats
0x108     ``CNT_SLIP_X``          slots with the X slip flag
0x10C     ``CNT_SLIP_Y``          slots with the Y slip flag
0x110     ``CNT_SING``            singularity rebuilds
0x114     ``CNT_SHORT``           ignored ``tlast``
0x118     ``CNT_BEATS_IN``        accepted input beats, dropped ones included
0x11C     ``CNT_BEATS_OUT``       output beats
0x120     ``CNT_SAT[0..9]``       clipped values at AGC, MIMO, NCO, CPR, ERR,
                                  LOOP, MLP_IN, MLP_HID, MLP_OUT, OUT, at
                                  ``0x120 + 4p``
========  ======================  ==============================================

Monitor
~~~~~~~

========  ===============  ======  =====  ===================================================
Offset    Name             Access  Reset  Fields
========  ===============  ======  =====  ===================================================
0x180     ``MON_CTRL``     RW      0      [2:0] BLK, block of ``2^(10+BLK)`` symbols (0..7)
0x184     ``MON_STATUS``   RO      0      [15:0] SEQ (blocks ended, wraps), [16] VALID,
                                          [17] SNAP_DONE, [18] SNAP_WAIT
0x188     ``MON_X``        RO      0      [15:0] SNR (signed, 1/256 dB), [31:16] EVM
                                          (1/65536), polarization X
0x18C     ``MON_Y``        RO      0      the same for polarization Y
0x190     ``SNAP_U``       RO      0      [15:0] ``U`` of X, [31:16] ``U`` of Y (PH16)
0x194     ``SNAP_THETA``   RO      0      [23:0] NCO phase (PH24)
0x198     ``SNAP_FREQ``    RO      0      [23:0] NCO frequency (signed, PH24 per symbol)
========  ===============  ======  =====  ===================================================

Taps and banks
~~~~~~~~~~~~~~

==================  ======  ====================================================
Offset              Access  Contents
==================  ======  ====================================================
0x400 + 4(16f + k)  RW      Shadow tap ``k`` (0..14) of filter ``f`` (0 XX, 1 XY,
                            2 YX, 3 YY): [11:0] I, [27:16] Q, signed, any value.
                            Reset 1024 (I) at XX and YY tap 7, else 0. Locked
                            while ``BUSY``.
0x600 + 4(16f + k)  RO      Tap snapshot, same layout, reset 0, written by the
                            snapshot (see `Snapshots`_)
0x1000 + 0x800 b    RW      Bank ``b``: word ``w`` (0..63) lane ``i`` (0..7),
  + 32 w + 4 i              32 bits, any value. Not reset (see `Resets`_)
==================  ======  ====================================================

Requests that meet
------------------

The table lists the cases of the engine where two requests meet on one
register, memory or beat. The test-chip cases are listed under `Runs`_ and
`AXI slave`_.

=========================================================  ==============================================
Case                                                       Outcome
=========================================================  ==============================================
Shadow write after a commit is accepted                    Goes to the next commit
Tap write while ``BUSY``                                   ``PSLVERR``, no effect
Write to a locked bank, its words or its shape registers   ``PSLVERR``, no effect (see `Weight banks and
                                                           the K window`_)
Bank read while that bank is being loaded                  Waits until the load ends
Commit while ``BUSY``                                      Refused, ``ERR.CMT_BUSY``
Commit that fails several checks                           Every failing check sets its ``ERR`` bit
Commit and a frame start in the same cycle                 The beat does not land the commit
Frame start that would land a commit is dropped by an      The commit waits for a later frame start
overrun
Frame start replaces a waiting beat that lands a commit    The landing passes to the replacing beat
Two frame starts compete for a full buffer                 The later replaces the waiting beat
Counter increment and ``CNT_CLEAR`` in the same cycle      The counter reads 0 afterwards
Error event and W1C of the same bit in the same cycle      The bit stays set, and ``irq`` with it
``SNAP`` written while a snapshot is armed                 Ignored
``SNAP`` write and a beat arrival in the same cycle        The snapshot is taken at a later beat
Snapshot beat replaced by a frame start                    The snapshot is taken at the replacing beat
``SNAP`` in the write that sets ``DP_RESET``, or while     Armed for the first beat after the datapath
``DP_RESET`` is 1                                          reset
``MON_CTRL`` write and an output beat in the same cycle    The beat belongs to the block before the write
``DP_RESET`` set in the arrival cycle of a beat            The beat is accepted and dropped. A commit
                                                           that it lands still lands, and its epoch is
                                                           current
``DP_RESET`` set again while ``STATUS.DP_RESET`` is 1      The count starts again (see `Resets`_)
Commit while ``DP_RESET`` is 1                             Checked as any commit. An accepted set lands
                                                           as stated under `Resets`_
``CTRL.ENABLE`` cleared while beats are in the datapath    They finish and leave
=========================================================  ==============================================

Test-chip build
---------------

The test-chip build wraps the engine with a 64 KiB playback memory, a 64 KiB
capture memory, a symbol comparator and a few registers behind a 64-bit AXI4
slave. Software loads a capture into the playback memory, starts a run, and
reads back either the output beats or the symbol error counts. The engine
itself is unchanged and keeps its APB port.

Address map
~~~~~~~~~~~

==============  ==================================================================
AXI address     Contents
==============  ==================================================================
0x00000         Playback memory, 2,048 input beats, beat ``n`` at ``32 n``
                (``s_axis_tdata`` layout, byte 0 at the lowest address)
0x10000         Capture memory, 2,048 words of 32 bytes. Capture: output beat
                ``k`` at ``32 k`` with ``tdata`` in ``[159:0]``, ``tuser`` in
                ``[163:160]``, ``tlast`` in ``[164]`` and 0 above. Compare:
                reference beat ``b`` at ``32 b``, see below
0x20000         Test-chip registers, up to 0x20023
others          Unmapped
==============  ==================================================================

The registers are 32 bits. A register at an address with bit 2 set sits in
bits ``[63:32]`` of the data bus, the others in ``[31:0]``, and a read of the
lane of ``TC_SLICE`` returns 0 in ``[63:32]``. Unlisted bits read 0 and ignore
writes.

========  ===============  ======  =====  =========================================================
Address   Name             Access  Reset  Fields
========  ===============  ======  =====  =========================================================
0x20000   ``TC_CTRL``      RW      0      see below
0x20004   ``TC_LEN``       RW      0      [11:0] beats in one pass, legal 16..2048
0x20008   ``TC_SKIP``      RW      0      [15:0] symbols per polarization excluded from the count
                                          at the start of every pass, any value (bits [1:0] are
                                          ignored)
0x2000C   ``TC_STATUS``    RO      0      see below
0x20010   ``TC_ERR_X``     RO      0      [31:0] symbol errors of output polarization X
0x20014   ``TC_ERR_Y``     RO      0      [31:0] symbol errors of output polarization Y
0x20018   ``TC_COUNT``     RO      0      [31:0] symbols compared per polarization
0x2001C   ``TC_CAPT``      RO      0      [31:0] output beats written by the capture
0x20020   ``TC_SLICE``     RW      0      [3:0] SHIFT, slicing unit ``2^SHIFT``, legal 1..8 with
                                          ``COMPARE``. [5:4] FMT, the ``MODE.FMT`` codes, legal
                                          0..2 with ``COMPARE``
========  ===============  ======  =====  =========================================================

The counters saturate at 2^32 - 1 and clear when a run starts.

=====  ===============  ==================================================================
Bit    ``TC_CTRL``      Meaning
=====  ===============  ==================================================================
0      RUN              Write 1 to start a run and 0 to abort one (see `Runs`_). Reads
                        ``RUNNING``
1      CAPTURE          The run stores its output beats (see `Capture`_)
2      COMPARE          The run counts symbol errors (see `Compare`_)
15:8   LOOPS            Passes of the playback, legal 1..255
=====  ===============  ==================================================================

=====  ===============  ==================================================================
Bit    ``TC_STATUS``    Meaning
=====  ===============  ==================================================================
0      RUNNING          A run is running
1      DONE             The last run ended normally
2      ABORTED          The last run was aborted
3      REFUSED          A start was refused since the last accepted one
4      FULL             The capture had more beats than the capture memory holds
5      RATE_CHANGE      ``mode_rate`` showed another rate in the cycle of the abort
9:8    ROT_X            Rotation of the lock for output polarization X
11:10  ROT_Y            Rotation of the lock for output polarization Y
12     SWAP             The lock pairs each output polarization with the other reference
=====  ===============  ==================================================================

AXI slave
~~~~~~~~~

The slave takes FIXED, INCR and WRAP bursts of 1 to 256 beats and every size
up to 8 bytes, with the usual AXI4 address and lane rules. The read and write
channels run at the same time. Each moves one data beat per clock where its
memory is free, and a new burst is accepted while the previous one finishes.
Reads return the whole 64-bit lane of the addressed word, whatever the size.
A read beat of a register returns the value that the register holds in the
cycle in which the slave reads it. For a read burst accepted in cycle ``a``
while the read channel is idle and no write burst to the registers is in
progress, the first beat is read in cycle ``a+2`` and each later beat one
cycle after the one before while ``rready`` stays high and no write beat
reaches the registers in the same cycle. A write beat reaches
a register in the cycle after its W handshake, while the B channel has room
for the burst's response. The response of a memory burst holds its place in
the B channel from its last beat until its last word is written, and only
then is it given. Software and the
testbench can therefore time a status bit to the cycle.

Both memories are built of one-port macros of 256-bit words. A write of fewer
than 32 bytes to a word is a read-modify-write. Consecutive beats of one burst
into the same word are merged, so an INCR burst of full beats writes each word
once and sustains one beat per clock. Writes honour ``wstrb`` per byte in the
memories and in the registers. The last write beat of a burst is the one that
``awlen`` gives, and ``wlast`` is not checked. Strobes outside the byte lanes of a
narrow beat (the bytes from the beat's address to the end of its size-aligned
container) are ignored.

================================================================  ==============================================
Case                                                              Response
================================================================  ==============================================
Beat to a memory in use by a run (see below)                      ``SLVERR``, no effect, reads return 0
Beat to an unmapped address                                       ``DECERR``, no effect, reads return 0
WRAP with a length other than 2, 4, 8 or 16                       ``SLVERR`` on every beat, no effect
Burst that crosses a 4 KiB boundary                               ``SLVERR`` on every beat, no effect
Size over 8 bytes                                                 ``SLVERR`` on every beat, no effect
Burst type 3 (reserved)                                           ``SLVERR`` on every beat, no effect
Write to a read-only register                                     ``OKAY``, no effect
Read and write beats that want one memory in the same cycle       The write beat goes first
Read and write beats that want the registers in the same cycle    The read beat waits a cycle
================================================================  ==============================================

The check against a run is made when the burst is accepted, and its answer
holds for every beat of the burst. A burst with one of the ``SLVERR`` cases
gets ``SLVERR`` on every beat, or ``DECERR`` on every beat when its first
address is unmapped. In all other bursts each beat's address is decoded on its
own, so a burst that runs from ``TC_SLICE`` into the rest of the register
region gets ``OKAY`` for the register beats and ``DECERR`` for the others.
Every beat gets a response in all cases, and a write burst gets one ``bresp``
that is the worst of its beats (``DECERR`` over ``SLVERR`` over ``OKAY``). A beat's
read or read-modify-write of a word is complete before any other beat touches
that word, so a read that follows a write to the same word in time returns the
written data.

Runs
~~~~

Writing ``TC_CTRL`` with RUN set starts a run when none is running. The cycle
of the start is the cycle in which that write reaches the registers. The start
is refused, ``TC_STATUS.REFUSED`` is set and no run starts, when
``TC_LEN`` is outside 16..2048, ``LOOPS`` is 0, ``CAPTURE`` and
``COMPARE`` are both set, ``COMPARE`` is set with a ``TC_SLICE.SHIFT`` outside
1..8 or a ``TC_SLICE.FMT`` of 3, or ``s_axis_tready`` is low. The checks see
the values of the write itself, including a ``TC_LEN`` written in the same
64-bit word, and the write stores ``CAPTURE``, ``COMPARE`` and ``LOOPS``
whether the start is accepted or refused. An accepted start
clears ``REFUSED``, ``DONE``, ``ABORTED``, ``FULL``, ``RATE_CHANGE``,
``ROT_X``, ``ROT_Y``, ``SWAP`` and the counters, and sets ``RUNNING``.

During a run the playback memory is in use, and the capture memory is in use
when ``CAPTURE`` or ``COMPARE`` is set. ``TC_CTRL``, ``TC_LEN``, ``TC_SKIP``
and ``TC_SLICE`` keep their values when written during a run (the write gets
``OKAY``), with one exception: a write of ``TC_CTRL`` with RUN clear aborts
the run. The stream input ports are ignored from the cycle after the start
until ``RUNNING`` falls, and ``s_axis_tready`` is low in those cycles.
``m_axis`` shows the engine's output as always.

Playback sends beats ``0`` to ``TC_LEN - 1`` once per pass, ``LOOPS`` passes
in all, with no gap between passes. The pace is that of the engine's mode:
one beat every ``4/S`` clocks for the ``S`` that ``mode_rate`` shows in the
cycle of the start (one a clock in mode 4, one in two in mode 2, one in four
in mode 1). The first beat of every pass carries frame start, and the last
beat of the last pass carries ``tlast``.

A commit can land during a run on the first beat of a pass. When it keeps
the rate, the run goes on and the new settings apply from that beat as in
the stream build. When it changes the rate, the playback pace no longer
matches the mode, so the run is aborted (see below) and
``TC_STATUS.RATE_CHANGE`` is set with ``ABORTED``. The output beats taken
before the abort all belong to the old rate. A commit that is pending when
the run starts lands on the first played frame start that the rules of
`Settings, commit and epochs`_ allow, with the same outcome. Software that
needs a whole run at one rate checks that ``STATUS.BUSY`` is 0 before the
start. On a test chip whose stream ports are
idle only played beats can land a commit, so a rate change is landed by a
run that aborts with ``RATE_CHANGE``, after which software issues a datapath
reset and starts the measured run.

Capture and compare take the output beats from the one that leaves L cycles
after the first played beat. Output beat ``k`` of the run is the output of
played beat ``k``. The run ends with the output beat of the last played beat,
in the cycle it is due (L cycles after that beat was played), even when the
engine dropped it. Each beat taken is stored and counted within the run tail
(see `Fixed delays`_), so ``RUNNING`` falls and ``DONE`` is set one run tail
after that cycle, and the memories stay in use until then.

A run is aborted by a write with RUN clear, when ``s_axis_tready`` falls (a
datapath reset, ``CTRL.ENABLE`` cleared), or when ``mode_rate`` changes. The
cycle of the cause is the one in which the write reaches the registers, the
first one with ``s_axis_tready`` low, or the first one after the start in
which ``mode_rate`` shows another rate than in the cycle of the start, also
while the run waits for its first memory read. The abort takes effect in the
next cycle, the cycle of the abort. No beat is played in the cycle of the
abort or after it. A beat due in the cycle of the cause is still played, and
the engine takes it as any other beat, so after a write or a rate change it
enters the engine, and after ``s_axis_tready`` fell it does not. Capture and
compare take no beat from the cycle of the abort on, and take a beat that
leaves in the cycle of the cause. The beats taken are stored and counted, and
one run tail after the abort ``RUNNING`` falls and ``ABORTED`` is set.
``RATE_CHANGE`` is set with it when ``mode_rate`` shows another rate in the
cycle of the abort, whatever the cause was, so a rate change in the cycle
after a write or a fall of ``s_axis_tready`` also sets it. A run is running
until ``RUNNING`` falls. With ``e`` the cycle in which the output beat of the
last played beat is due, a cause in cycles ``e`` to ``e+7`` still aborts the
run, and ``ABORTED`` is then set instead of ``DONE``. A cause in cycle
``e+8``, in which ``RUNNING`` falls with ``DONE``, or later changes nothing.
An abort other than by a datapath reset leaves the engine's stream open without
``tlast``, so the outputs of the last beats played can leave late and only once
later input arrives (see `Latency and release`_). Software issues a datapath
reset before the next run to discard them. The effect of ``rst_n`` on the test
chip is listed under `Resets`_.

The table lists the cases where a run meets another request.

=============================================================  ==============================================
Case                                                           Outcome
=============================================================  ==============================================
Write with RUN set while a run is running                      No start, and ``REFUSED`` is unchanged
Write of ``TC_CTRL`` that leaves out byte 0                    Neither starts nor aborts a run
Start and a beat on the stream ports in the same cycle         The beat enters the engine. When it lands a
                                                               rate change, the run aborts while it waits
                                                               for its first memory read
Start while a burst accepted before it, or in the same         The burst finishes normally, and the run's
cycle, is in progress                                          first memory read waits until the burst has
                                                               made its last memory access
Burst accepted in the cycle in which ``RUNNING`` falls         Served normally
Two causes of an abort in one cycle, or a cause after the      One abort. ``RATE_CHANGE`` follows the rule
first                                                          above, and the counters keep their values
Change of ``mode_rate`` while no run is running                No effect
=============================================================  ==============================================

Capture
~~~~~~~

With ``CAPTURE`` set, output beat ``k`` is written to capture word ``k`` while
``k < 2048``. Later beats are not stored, and ``TC_STATUS.FULL`` is set at the
first of them. ``TC_CAPT`` counts the stored beats.

Compare
~~~~~~~

With ``COMPARE`` set, the capture memory holds the reference: word ``b`` holds
the symbols of beat ``b`` of a pass in its bits ``[63:0]``, byte ``4p + i``
for symbol ``i`` of polarization ``p`` (0 X, 1 Y), with the level index of I
in ``[2:0]`` and of Q in ``[5:3]``. Level index ``m`` stands for level ``2m -
(M-1)``, with ``M`` = 2, 4 or 8 for ``TC_SLICE.FMT`` QPSK, 16QAM and 64QAM.
Bits ``[7:6]`` of each byte are ignored, and an index above ``M-1`` matches
no decision.

Each output component is sliced with ``A = 2^TC_SLICE.SHIFT`` to the level
``clamp(2 (o >>> (SHIFT+1)) + 1, -(M-1), M-1)``. Rotation ``r`` (0 to 3)
turns a decision by ``r`` quarter turns counter-clockwise, one quarter turn
mapping levels ``(lI, lQ)`` to ``(-lQ, lI)``. A decision matches a reference
symbol when both levels are equal.

The first ``TC_SKIP / 4`` beats of every pass (bits [1:0] of ``TC_SKIP``
ignored) form a resolution window. For every output polarization ``q``,
reference polarization ``p`` and rotation ``r`` the comparator counts the
mismatches ``e[q][p][r]`` of the window's symbols. At the end of the window it
locks the assignment with the smaller of ``min_r e[0][0][r] + min_r
e[1][1][r]`` (straight) and ``min_r e[0][1][r] + min_r e[1][0][r]``
(swapped), straight on a tie, and for each output polarization the rotation
that gives its minimum, the smallest ``r`` on a tie. ``TC_STATUS`` shows the
last lock chosen (see `Fixed delays`_). With ``TC_SKIP`` below 4 there is no
window, and each pass is locked straight with rotation 0.

Every beat outside a window is counted: ``TC_COUNT`` adds 4, and each
mismatch under the lock adds 1 to ``TC_ERR_X`` or ``TC_ERR_Y`` by output
polarization. A beat outside a window with ``tuser.SLIP`` opens a new window
of ``TC_SKIP / 4`` beats starting with itself, at whose end the lock is chosen
again. That beat belongs to the window and is not counted, unless
``TC_SKIP`` is below 4. A window still open at the end of a pass is dropped, and the next pass
opens its own. A slip inside a window changes nothing.
