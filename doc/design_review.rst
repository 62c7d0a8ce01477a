Design review
=============

The plan was reviewed before design work by engineers who had no part in it.
They were given only the requirements and the plan, worked concrete cases
through it, and reported faults they could show. A second review of the plan
found five more cases. Every fix below is part of the interface specification
and the microarchitecture note.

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
       L = 128 cycles after its input beat for any source above a stated
       minimum rate, and counts a late beat. ``tlast`` drains the windows.
     - ``tb_e2e_m4``, ``tb_e2e_m2`` and ``tb_e2e_m1`` (random gaps down to the
       minimum rate, every beat checked at exactly L), ``tb_late``, ``tb_drain``
   * - Mode 4, W = 3, hidden widths 12 and 15: 384 weights, exactly at budget,
       but 25 tiles (400 MACs) in the 4x4 mapping, so the commit is refused.
     - high
     - The tile mapping is kept and the cost rule is stated as a deviation in
       the specification and the README. A MAC-exact mapping needs a select of
       about 132 inputs in front of each MAC.
     - ``tb_budget`` in each mode, ``tb_corner_budget`` (one, two and three
       hidden layers at and over the budget in each mode), ``csr_seed1``
   * - A commit with a swap lands, a second commit is accepted one clock later
       and lands eight clocks later, before the first boundary has reached the
       output. Old-epoch symbols get new settings and a half-loaded array.
     - high
     - One epoch change in flight. ``BUSY`` holds until the boundary, or the
       last beat of the K window, has left the output; a commit meanwhile is
       refused with ``ERR.CMT_BUSY``.
     - ``tb_commit``
   * - After a swap is accepted and before its frame start, software rewrites
       the target bank's shape to 80 tiles, and the swap loads it into 24-tile
       copies with no error.
     - high
     - A bank named by a pending or landed change is locked, and writes to it
       get ``PSLVERR``.
     - ``tb_commit``, ``csr_seed1``
   * - A datapath reset in the middle of a reload leaves half of each bank in
       the array, and after ``rst_n`` the array holds unknown weights.
     - high
     - After ``rst_n`` no bank is loaded and the MLP is disabled. After a
       datapath reset the active bank is reloaded under the K window.
     - ``tb_resets``, ``tb_corner_dp_reset`` (a datapath reset during a
       weight load and during a K window), ``mlp_seed1``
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
     - ``cpr_slips``, ``acc_snr``, ``tb_corner_slip_m4``, ``tb_corner_slip_m2``
       and ``tb_corner_slip_m1`` (pi/2 steps on a beat boundary)
   * - Test-chip compare: blind recovery locks each polarization in any
       quadrant and CMA may swap X and Y, so a working engine reports an error
       rate near 1.
     - medium
     - The comparator scores every quadrant rotation and both polarization
       assignments during the skip and locks the best, for each polarization
       on its own.
     - ``tc_cmp_rot`` (each of the eight rotation and assignment cases at the
       test-chip top), ``tc_cmp_clean``, ``tcunit_seed1``
   * - A 32-bit accumulator plus a 32-bit bias wraps: 0x7FFFFFFF + 16,384.
     - medium
     - Bias is 24 bits. The worst sum is 36 x 16,384 + 2^23, well inside
       32 bits.
     - ``tb_saturation``, ``mlp_seed1``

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
     - ``tb_review_shadow``
   * - A datapath reset while an epoch change is in flight left ``BUSY`` set
       forever and the settings of each unit undefined.
     - fixed
     - A landed epoch is current in every unit after the reset. Loops restart,
       the MLP reloads under the K window, and ``BUSY`` then falls. A commit
       still waiting for its frame start stays pending.
     - ``tb_review_dp_reset``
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
     - ``tc_cmp_loop`` (a quadrant change between passes), ``tc_cmp_slip``
   * - Padding after ``tlast`` was undefined when the next stream follows in the
       next cycle: zero slots would add delay, and masking alone was not
       specified.
     - fixed
     - Windows never mix segments, so data from another stream counts as zero
       in both directions. Drain slots are sent only in cycles with no data
       slot, so they never add delay.
     - ``inout_pads``, ``cpr_freq_loop_pads``, ``tb_review_streams``
