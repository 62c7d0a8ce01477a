Design review
=============

The plan was reviewed before design work by engineers who had no part in it.
They were given only the requirements and the plan, worked concrete cases
through it, and reported faults they could show. A second review of the plan
found five more cases. Every fix below is part of the interface specification
and the microarchitecture note. The last column of each table names the
make target of every test or run that checks the case, and says so where no
test drives it.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run that covers it
   * - A 1.0 GBd subcarrier in mode 4 delivers 5 valid beats in 8 clocks. With
       look-ahead sized for mode 1 and windows that advance only on valid
       slots, latency moves with the gap pattern between 139 and 184 cycles,
       and the last held slots never leave at the end of a playback.
     - high
     - Look-ahead is sized per mode. A release buffer sends every beat exactly
       L = 128 cycles after its input beat for any source that delivers each
       beat's look-ahead within a stated bound, and counts a late beat.
       ``tlast`` drains the windows.
     - ``tb_e2e_m4``, ``tb_e2e_m2`` and ``tb_e2e_m1`` (random gaps, every beat
       checked at exactly L), ``tb_burst_bound_m4``, ``tb_burst_bound_m2``,
       ``tb_burst_bound_m1`` and ``tb_burst_bound_n32`` (bursts at the bound
       and one cycle past it), ``tb_min_rate_burst``, ``tb_stream_tail``,
       ``tb_late`` (late beats counted), ``tb_drain`` (windows drained by
       ``tlast``)
   * - Mode 4, W = 3, hidden widths 12 and 15: 384 weights, exactly at budget,
       but 25 tiles (400 MACs) in the 4x4 mapping, so the commit is refused.
     - high
     - The tile mapping is kept and the cost rule is stated as a deviation in
       the specification and the README. A MAC-exact mapping needs a select of
       about 132 inputs in front of each MAC.
     - ``csr_seed1`` (this shape, refused for its tiles), ``tb_budget`` in
       each mode (one tile over with fewer weights than the budget),
       ``tb_corner_budget`` (one, two and three hidden layers at and over the
       budget in each mode)
   * - A commit with a swap lands, a second commit is accepted one clock later
       and lands eight clocks later, before the first boundary has reached the
       output. Old-epoch symbols get new settings and a half-loaded array.
     - high
     - One epoch change in flight. ``BUSY`` holds until the boundary, or the
       last beat of the K window, has left the output; a commit meanwhile is
       refused with ``ERR.CMT_BUSY``.
     - ``tb_commit``, ``csr_seed1`` (commits while pending and in flight),
       ``formal`` (the ``accept_idle`` and ``busy_span`` proofs of
       ``bnq_csr``)
   * - After a swap is accepted and before its frame start, software rewrites
       the target bank's shape to 80 tiles, and the swap loads it into 24-tile
       copies with no error.
     - high
     - A bank named by a pending or landed change is locked, and writes to it
       get ``PSLVERR``.
     - ``tb_commit``, ``csr_seed1`` (bank and shape writes while a change is
       pending and landed), ``formal`` (the ``locked_bank`` proof of
       ``bnq_csr``)
   * - A datapath reset in the middle of a reload leaves half of each bank in
       the array, and after ``rst_n`` the array holds unknown weights.
     - high
     - After ``rst_n`` no bank is loaded and the MLP is disabled. After a
       datapath reset the active bank is reloaded under the K window.
     - ``tb_resets`` (``rst_n`` and a datapath reset in a K window),
       ``tb_corner_dp_reset`` (a datapath reset during a weight load and
       during a K window), ``mlp_seed1`` (datapath resets in the middle of a
       reload)
   * - Mode 1 to mode 4 at a frame start: the last mode-1 beat holds the cutter
       for four clocks, the third new beat overruns and a 3-cycle backlog stays.
     - medium
     - The first beat of a faster mode must come 4/S_old clocks after the last
       old beat. An earlier beat can overrun as specified.
     - ``tb_commit`` (legal spacing, and one clock early), ``tb_corner_modes``
       (all six rate changes with a bank swap)
   * - 16QAM at a linewidth-symbol-period product of 1e-4 leaves +-pi/4 about
       every 1,000 symbols, and a slip flag on every quadrant correction would
       give about 65 false slips per 65,536 symbols.
     - medium
     - Unwrapping is silent. A slip is flagged only when a step between
       consecutive estimates reaches the programmable threshold near pi/4.
     - ``tb_corner_slip_m4``, ``tb_corner_slip_m2`` and ``tb_corner_slip_m1``
       (steps of pi/2 on a beat boundary raise no flag, steps past the
       threshold do), ``cpr_slips`` (flags against the model under strong
       phase noise), ``acc_slip`` (no flag in the 65,536 measured symbols of
       the ``acc_snr`` channel, with the counters in line with the flagged
       beats)
   * - Test-chip compare: blind recovery locks each polarization in any
       quadrant and CMA may swap X and Y, so a working engine reports an error
       rate near 1.
     - medium
     - The comparator scores every quadrant rotation and both polarization
       assignments during the skip and locks the best, for each polarization
       on its own.
     - ``tc_cmp_rot`` (each of the eight rotation and assignment cases at the
       test-chip top), ``tc_cmp_clean``, ``tcunit_seed1`` (all 16 lock cases
       against a reference comparator)
   * - A 32-bit accumulator plus a 32-bit bias wraps: 0x7FFFFFFF + 16,384.
     - medium
     - Bias is 24 bits. The worst sum is 36 x 16,384 + 2^23, well inside
       32 bits.
     - ``tb_saturation`` and ``mlp_seed1`` (full-scale weights, and biases of
       +-2^23 with junk in bits 31:24)

Cases from the second review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Case
     - Outcome
     - Fix
     - Test that covers it
   * - Shadow writes made after a commit is accepted (mode 4 written while a
       mode-1 commit with a 1,536-MAC network waits) could enter mode 4 with
       that network unchecked.
     - fixed
     - Acceptance copies every shadow setting into a pending set, which alone
       is checked and loaded. Tap registers are locked while ``BUSY``.
     - ``tb_review_shadow``, ``csr_seed1`` (the set copied at acceptance, and
       taps locked while ``BUSY``)
   * - A datapath reset while an epoch change is in flight left ``BUSY`` set
       forever and the settings of each unit undefined.
     - fixed
     - A landed epoch is current in every unit after the reset. Loops restart,
       the MLP reloads under the K window, and ``BUSY`` then falls. With the
       MLP off, ``BUSY`` falls with ``STATUS.DP_RESET``, once the drain holds
       no slot of the epoch before. A commit still waiting for its frame start
       stays pending.
     - ``tb_review_dp_reset``, ``csr_seed1`` (a change in flight and a
       pending commit through a datapath reset)
   * - In mode 1 with a source at one beat per clock in frames of 64 beats,
       every frame start meets a full buffer and is dropped, so a commit to
       mode 4 never lands.
     - fixed
     - A frame-start beat that meets a full buffer replaces the waiting beat,
       which is dropped and counted instead.
     - ``inout_rate1_overrun``, ``inout_landing``, ``tb_review_replace``
   * - Looped test-chip playback changes quadrant between passes without a
       slip flag, and the comparator keeps its old rotation.
     - fixed
     - The comparator resolves the rotation and polarization assignment again
       during the skip of every pass, and again after a slip flag.
     - ``tc_cmp_loop`` (a quadrant change between passes), ``tc_cmp_slip``,
       ``tcunit_seed1`` (slips, and a quadrant change at a pass start)
   * - Padding after ``tlast`` was undefined when the next stream follows in the
       next cycle: zero slots would add delay, and masking alone was not
       specified.
     - fixed
     - Windows never mix segments, so data from another stream counts as zero
       in both directions. Drain slots are sent only in cycles with no data
       slot, so they never add delay.
     - ``inout_pads``, ``cpr_freq_loop_pads``, ``tb_review_streams``

Review of the rate port, the reset status and the test-chip pace
----------------------------------------------------------------

The ``mode_rate`` port, the datapath reset status that covers the drain, and
the test-chip playback paced by the engine's mode changed the plan, so the
changed rules were reviewed in the same way. The reviewer read only the
requirements and the interface specification. No case was of high severity.
The medium cases changed rules, and the low ones changed wording only.

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run that covers it
   * - ``DP_RESET`` set, cleared and set again while ``STATUS.DP_RESET`` is
       still 1: the release cycle could be read from either set, and a write
       that keeps the bit at 1 (a ``SNAP`` write) was not defined.
     - medium
     - ``t`` is the write that takes the bit from 0 to 1, a later such write
       starts the count again, and a write that keeps it at 1 changes nothing.
     - ``csr_seed1`` and ``csr_seed2`` (sets again during the drain, and a
       write that keeps the bit at 1), ``drain_seed1``, ``tb_dp_reset_again``,
       ``tb_dp_reset_again_m2`` and ``tb_dp_reset_again_m1``, ``formal`` (the
       ``time`` and ``rules`` proofs of ``bnq_rst_drain``)
   * - A stream-port beat accepted in the cycle of a test-chip start lands a
       rate change, and the cycle of the start and the reach of the stream
       ports were not defined.
     - medium
     - The start is the cycle in which the ``TC_CTRL`` write reaches the
       registers (the cycle after its W handshake). The stream ports are
       ignored, with ``s_axis_tready`` low, from the next cycle until
       ``RUNNING`` falls. A rate change landed in the start cycle aborts the
       waiting run.
     - ``tc_play_m4``, ``tc_play_m2`` and ``tc_play_m1`` (junk on the stream
       ports during a run, and ``s_axis_tready`` checked low during every
       test-chip run), ``tc_regs_timed`` (the start cycle), ``tcunit_seed1``
       (a change of ``mode_rate`` in the cycle after the start aborts the
       waiting run), ``tc_start_landing`` (a stream-port beat in the start
       cycle that lands a rate change, for three rate changes, and the
       cycles of the abort that follows)
   * - A commit pending at a test-chip start need not land on the first played
       beat (a reload in flight after a datapath reset, or a segment under 16
       beats).
     - medium
     - It lands on the first played frame start that the landing rules allow,
       with the same outcome, and software checks ``STATUS.BUSY`` before a
       measured run.
     - ``tc_commit_pending`` (a pending commit of another rate and of the
       same rate), ``tc_commit_pending_dp`` (the same with a datapath reset
       after the abort), ``tc_commit_held_short`` (held by an open stream of
       5 beats until the first beat of pass 2) and ``tc_commit_held_reload``
       (held by the reload after a datapath reset until the first pass start
       after ``BUSY`` falls), each with a commit of the same rate and one of
       another rate
   * - A played beat that lands a rate change in the cycle of a ``DP_RESET``
       write is dropped by the reset, while the landing rule asked for a beat
       that is not dropped. ``CNT_OVERRUN`` did not say which drops it counts.
     - medium
     - The landing rule reads "not dropped by an overrun", as the table of
       requests that meet already gave, and ``CNT_OVERRUN`` counts overruns
       only.
     - ``tb_counter_dp_reset_1`` (``CNT_OVERRUN`` against the model after
       datapath resets under traffic), ``tb_review_dp_landing`` (a frame
       start that lands a rate change in the cycle of the ``DP_RESET`` write,
       at a stream start, after 20 beats of its stream and in place of a
       waiting beat, with ``mode_rate`` and ``CNT_OVERRUN`` checked)
   * - An abort cause in the 8 cycles after a run's last output beat was due
       gave both ``DONE`` and ``ABORTED``. A start written while a run runs
       was not defined.
     - medium
     - A run runs until ``RUNNING`` falls, so such a cause aborts it and only
       ``ABORTED`` is set. A cause after the cycle of an abort changes
       nothing. A start during a run neither starts a run nor sets
       ``REFUSED``.
     - ``tc_rst_abort`` and ``tc_commit_rate`` (exact ``ABORTED`` cycles),
       ``tcunit_seed1`` (a rate change after the cycle of an abort sets no
       ``RATE_CHANGE``), ``tc_regs`` (a start written during a run),
       ``tc_tail_abort`` (a write with RUN clear and a datapath reset whose
       cause is in each cycle from the one in which the last output beat is
       due to the last one before ``RUNNING`` falls), ``tc_tail_edge`` (the
       same with the cause in the cycle of the fall, which sets ``DONE``)
   * - A frame start that replaces the beat that landed a rate change could
       move the change of ``mode_rate``.
     - low
     - The change follows the first landing arrival and is not moved.
     - ``inout_landing`` (a replacing frame start inherits the landing and
       lands nothing again), ``tb_review_replace_landing`` (the same at the
       engine's top in modes 1 and 2, with ``mode_rate`` checked in the
       cycles around it and the replaced beat counted)
   * - The sentence on ``mode_rate`` after ``rst_n`` contradicted the reset
       rules, the ``MODE.RATE`` coding was not stated, and unlisted test-chip
       register bits were not defined.
     - low
     - Reworded. The coding and the rule for unlisted bits are stated.
     - ``model_regs`` and ``csr_seed1`` (register tables), ``tb_resets``
       (``mode_rate`` during and after ``rst_n``), ``tc_regs`` and
       ``tcunit_seed1`` (unlisted test-chip bits)
   * - Register read and write timing was not stated for APB and only loosely
       for AXI, so the status bits could not be timed to the cycle.
     - low
     - An APB read returns the value of the first access cycle and a write
       takes effect in its ``pready`` cycle. An AXI register read is read in
       cycle ``a+2`` on an idle read channel, and a write beat reaches the
       register in the cycle after its W handshake.
     - ``tb_dp_status`` and ``csr_seed1`` (APB reads aimed at their first
       access cycle, and writes timed by ``pready``), ``tc_regs_timed`` (AXI
       register writes under a timed read), and the timed ``TC_STATUS`` read
       at the end of every test-chip run (for example ``tc_play_m4``)
   * - On a test chip whose stream ports are idle, a rate change can only be
       landed by a run, and the text gave no procedure.
     - low
     - The procedure is stated: a run that aborts with ``RATE_CHANGE``, a
       datapath reset, then the measured run.
     - ``tc_commit_pending_dp`` (this procedure with the stream ports idle),
       ``tc_commit_rate`` (aborts with ``RATE_CHANGE``)

Review of the kept-memory reset and the tap sets
------------------------------------------------

The synchronous reset of the logic at the memories that ``rst_n`` keeps, and
the taps carried in the two settings sets, changed the plan, so they were
reviewed in the same way. The reviewer read only the requirements, the
interface specification and the microarchitecture note. We worked ``rst_n``
falls in each cycle of a bank read-modify-write, an AXI write burst, a
capture, a compare and a weight reload, pulses of several widths, the
release with accesses waiting, and the tap loads after either reset with a
commit pending, a landed epoch still ``BUSY`` and back-to-back epochs. Those
cases hold, except the ones below.

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run that covers it
   * - A one-byte write to the playback memory got its ``OKAY`` before its
       read-modify-write reached the memory. An ``rst_n`` fall in between
       left the old word, although the master had been told the write was
       done.
     - medium
     - The response of a memory burst waits in the B channel until the
       burst's last word is on the memory pins, so a write whose response
       was given is kept through ``rst_n``.
     - ``tc_keep_axi_partial`` (``rst_n`` falls 0 to 10 cycles after the W
       handshake at four points of the cycle, and the word is read back)
   * - With the MLP off, ``BUSY`` fell at the write that cleared
       ``DP_RESET`` while slots of the replaced epoch still drained. A commit
       accepted then rewrote the settings set those slots used, so their
       counted events differed from the model.
     - medium
     - ``BUSY`` holds until ``STATUS.DP_RESET`` falls, when the drain is
       over.
     - ``tb_busy_drain`` (commits right after the clearing write and at the
       fall, with the landing 6 to 70 cycles before the reset),
       ``model_busy``, ``csr_seed1``, ``formal`` (``busy_span`` of
       ``bnq_csr``)
   * - The list of what happens when ``DP_RESET`` returns to 0 let ``BUSY``
       fall without the MLP even with a commit pending, and a model written
       from it would take a second commit over the pending set.
     - low
     - Wording. A pending commit keeps ``BUSY`` set until its own epoch
       change completes, as the design and the model already did.
     - ``tb_busy_pending``, ``model_busy``
   * - ``s_axi_bvalid`` and ``s_axi_rvalid`` stayed high for one or two
       cycles after ``rst_n`` fell, against the AXI reset rule. The master's
       own inputs may change between edges when ``rst_n`` falls.
     - low
     - Both valids are gated at the ports with the synchronized reset, which
       falls with ``rst_n``. Every master input passes at least two flops on
       ``tc_keep_n`` before a memory write enable, so none can write in the
       cycle after the fall, and that needed no change.
     - ``tc_axi_rst_valid`` (both valids held high by the master, checked
       just after the fall and around four edges). The stage count rests on
       the microarchitecture note, not on a test
   * - Two statements of the microarchitecture note were wrong, with harmless
       outcomes: the two synchronizers can release one edge apart, and the
       reason that no memory write is pending when a run takes a memory.
     - low
     - Corrected. The bank request and the first test-chip register read
       come at least one edge after both releases.
     - none, wording only
