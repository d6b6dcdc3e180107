Design review findings
======================

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show, and rows 1 to 12 come from that review. Later rows come from
these sources:

* R1 to R5, a second reading of the plan
* L1, the first latency measurement, which changed the engines
* R6 to R11, the review of the multicast, age promotion, deficit round robin
  and statistics rules before they were built
* R12 to R16, the review of the memory protection and flush rules
* R17 to R19, the output flush
* P1, the scheduler proofs
* D1 to D3, the review of the top-band diagonal, which is the fix of P1
* T1 and T2, the whole-core timing at 32 ports and the review of its fix,
  the registered credit check
* T3 to T6, the whole-core timing at 32 ports after that fix, and the review
  of the registered pause mask and of the port budgets of a unit laid out
  alone
* S1 to S4, the review of degraded single-plane operation
* W1 to W4, the review of the head-of-line wait weight
* B1 to B7, the layouts of the egress and input buffers, the registers
  in front of the input buffer's RAM pins and the slice's own synthesis row
* E1 to E6, the review of run-time port disable and the faults its tests
  and planted faults found
* V1 to V6, faults of version 1.8 found by top-level runs from random
  state, by reading the constraints and by synthesis with x kept

The table gives each failing case, its severity, the fix in the design or the
reason for none, and the test or run that covers it. Top-level tests are
named as ``tb_top --list`` prints them. Unit testbenches are named by their
targets (``test-voq``, ``test-rb``, ``test-engine``, ``test-mcast``,
``test-stats`` and the model self-test ``test-model``), with their scenes in
parentheses, and proofs by their ``formal-`` targets.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - The committed head bank drifts from the real one. A lone cell in bank 0
       leaves, the next lone cell to the empty queue also goes to bank 0, but
       the scheduler expects bank 1. Credits move to the wrong bank until one
       bank starves and the other overflows.
     - High
     - The enqueue notice carries the cell's bank, and the committed head bank
       loads it whenever the committed occupancy is 0 after any issue in the
       same cycle. Each transfer carries the head bank and the input buffer
       asserts that it pops that bank.
     - ``isolated_cells``, ``test-rb`` (isolated cells, credits back to 0),
       buffer assertion on every pop
   * - 2
     - Back-to-back cells to an empty queue break alternation. The second
       cell is allocated before the first is linked, sees an empty queue and
       takes bank 0 too, so the egress receives the flow out of order.
     - High
     - The bank is chosen at allocation from a per-queue next-bank bit and a
       count of allocated cells not yet linked. A queue is empty only with no
       linked and no pending cell. A cell dropped after allocation restores the
       bit.
     - ``burst_empty_queue``, ``burst_framing_error``, ``test-voq``,
       ``formal-order`` and ``formal-conservation`` (bank alternation of a
       queue's cells, framing releases included)
   * - 3
     - The issue step picks a paused or creditless class. A paused class with
       band 2 beside an eligible class with band 1 moves every slot while the
       eligible class starves and the egress fills.
     - High
     - The issue step chooses only among classes eligible in its own cycle.
     - ``pause_high_class``, ``test-rb`` (paused higher class)
   * - 4
     - A multicast issue does not recheck credits or pauses, so a copy can
       enter a full egress bank.
     - High
     - At issue the grant is intersected with the current residue, pauses and
       credits of the committed head's bank, and one credit is taken per copy.
     - ``mcast_no_credit``, ``mcast_paused_output``, ``random_mcast_*``,
       ``test-mcast``, credit unit assertion that no counter leaves its range
   * - 5
     - A multicast step that uses capped iterations breaks EMM at 4 ports with
       caps of 4.
     - High
     - The multicast step runs in the two cycles before each engine start, its
       ports enter the engine as matched, and caps count unicast iterations
       only.
     - ``formal-emm`` (EMM at every active band at 4 ports with caps of at
       least 4, on the ports multicast left free), ``formal-valid-matching``
       (multicast and unicast ports disjoint at issue), ``test-engine``,
       engine assertions ``a_maximal`` and ``a_emm``
   * - 6
     - An uncorrectable link error leaves transfers reading through a bad
       pointer, so cells are duplicated or invented.
     - High
     - The flush starts in the detection cycle: the issue gives the input
       nothing, its committed and multicast state is cleared, transfers whose
       reads have not started are cancelled with their credits returned, and
       the buffer is reset only after the started reads finish.
     - ``flush_full_load``, ``flush_mcast_residue``, ``flush_fanout``,
       ``flush_free_list``, ``test-rb`` (``flush_issue``), ``test-voq``,
       ``formal-conservation`` (flushes started by any queue word)
   * - 7
     - A full egress bank turns a per-class pause into a port-wide stop.
     - High
     - Credits are kept per output, egress bank and class, with a per-class
       reserve and a shared pool.
     - ``paused_class_pool``
   * - 8
     - Age promotion fails at its limits: an age limit of 0 never requests a
       lone cell, and a stamp wrap drops a waiting head out of the top band.
     - High
     - The age limit is at least 1 (0 acts as 1) and the promoted bit is
       sticky, cleared only when the committed head changes.
     - ``promo_lone_cell``, ``test-rb`` (``promotion_at_limit``, ``lone_cell``,
       ``sticky_wrap``)
   * - 9
     - Each matching misses two earlier matchings, its own and the other
       engine's, so a two-cell queue is matched three times.
     - High
     - Each request carries a second band, the band after the chosen class
       loses ``min(2, cocc)`` cells, and an engine uses it for pairs of its own
       previous matching.
     - ``two_cell_no_arrivals``, ``test-engine``, target runs
   * - 10
     - An ideal output-queued reference that is given the core's zero-load
       latency as a floor makes the latency ratio easy to meet.
     - Medium
     - The definition is kept, because an ideal with no pipeline would sit
       below the zero-load latency that the requirements allow. The harness
       also reports the ratio of queueing delays.
     - ``target_latency``
   * - 11
     - A band sweep that ends after the next snapshot mixes old and new
       thresholds in one snapshot.
     - Medium
     - The sweep covers every queue in phases 0 to 3, before the snapshot at
       the end of phase 7.
     - ``threshold_rewrite``, ``test-rb``
   * - 12
     - Linking a cell at its header lets a transfer read rows not yet written
       when ``tvalid`` stalls mid-cell.
     - Medium
     - A cell is linked only after its last row is written.
     - ``ingress_gaps``
   * - R1
     - A flush during cell reception frees a cell that the ingress port then
       links, so one buffer cell is both free and queued.
     - High
     - A flush cancels the cell in reception, counts it once as a flush drop
       and discards its beats up to its terminating beat. The buffer is reset
       only after the started reads finish.
     - ``flush_full_load`` (a cell in reception at ``D``), ``flush_reset``,
       ``formal-conservation``
   * - R2
     - Credit reserves raised at run time let the classes take more credits
       than the egress bank holds.
     - High
     - A class takes a credit only while the bank's credits in use are below
       its size, whatever its reserve.
     - ``reserve_raise``, ``test-rb`` (reserves raised at run time)
   * - R3
     - A double-bit error in a poisoned cell's class bits returns its credit
       to the wrong class.
     - High
     - The class chosen at issue travels beside every beat through the
       crossbar, and the egress buffer queues, drops and returns credits by it.
     - ``poison_header_class``, ``poison_payload``
   * - R4
     - Pointers advance on matches that move nothing, so a promoted queue can
       be passed over indefinitely.
     - High
     - First-iteration pointer moves are recorded and applied after the issue,
       and dropped for a pair that the issue finds drained (see R7). When the
       output returns one credit at a time, the credit and pool turns (V3, V7,
       V8, V10) keep the last credit for the promoted queues in turn.
     - ``test-engine`` (band-2 scenes: a pair matched with count 0 keeps the
       pointers where they were), ``promo_pointer`` (promoted cells issued
       within the service bound)
   * - R5
     - Multicast steps ignore grants not yet issued, which limits an input to
       one multicast cell per three slots.
     - High
     - The multicast step offers from a speculative head and residue after the
       two grants not yet issued, up to two cells beyond the committed head.
     - ``mcast_alternating`` (50% load, no drop), ``test-mcast``
   * - L1
     - At 80% uniform load the mean latency was 2.09 times that of the ideal
       output-queued switch (``target_latency``). A single-cell queue matched
       by one engine is matched again by the other, whose snapshot is older
       than the first match, so every cell costs its input two matchings and
       queues grow until pairs absorb the loss.
     - High
     - An engine also applies the second band to pairs that the other
       engine's older run holds when each iteration starts (its first ``4+k``
       iterations, all of them once it has ended). The same measurement with
       the change gave 1.17.
     - ``target_latency``, ``test-engine``, ``two_cell_no_arrivals``
   * - R6
     - The promoted-class pointer was kept per input. An input with promoted
       queues at two outputs, issued alternately, resets the pointer for one
       output at every issue of the other, so a promoted class-0 cell waited
       787 slots against a bound of 322 at 4 ports.
     - High
     - The pointer is kept per pair (input, output). The same case then
       issued the cell after about 64 slots.
     - ``test-rb`` (``top_band_ties`` and random runs against the per-pair
       model)
   * - R7
     - With moves kept only for pairs that moved a cell, a downstream pause
       raised only in issue cycles keeps every issue at count 0, so the
       output's pointers never move and another input's cell was not issued
       in 3,000 slots.
     - High
     - Moves are dropped only for a pair that the issue finds drained (no
       committed cell in any class). A pair held by a pause or a missing
       credit keeps its moves. The issue step now reads the pause of its
       snapshot (V1), so a pause no longer holds a matched pair at the issue.
     - ``test-engine`` (drained pair keeps the pointer, paused pair moves it)
   * - R8
     - The service bound, measured from the stamp, fails for a cell that
       becomes head long after it arrived, and it left out the two slots from
       engine start to issue.
     - Medium
     - The bound is measured from the slot in which the cell becomes the
       committed head, with two more slots.
     - ``promo_many_inputs``, ``promo_beside_heavy`` (worst wait against the
       bound)
   * - R9
     - Multicast queues are not aged and have precedence, so a low multicast
       class can wait without limit.
     - Medium
     - No change. The specification states that the bound covers unicast only.
       Listed in the release notes, section "Known issues".
     - None
   * - R10
     - Once poisoned cells are dropped at the egress, both credits of a
       poisoned pair can return in the cycle of a transmit credit, and the
       statistics block holds one credit per port.
     - Medium
     - The statistics block counts poison drops as a sum per class, taken
       from the drop credits of both banks.
     - ``test-stats``, ``poison_payload``
   * - R11
     - Three rules read two ways: whether a multicast cell with copies still
       to send leaves its queue, whether ports taken by multicast show as
       matched in ``issue_xfer``, and how far the speculative head may run.
     - Medium
     - Each rule was restated: only the last copy removes the cell, taken
       ports show as not matched, and the speculative head is at most two
       cells after the committed head.
     - ``mcast_broadcast``, ``mcast_vs_unicast``, lockstep comparison of
       ``issue_xfer`` and ``issue_mcast``
   * - R12
     - Where a cell is stored is not visible at the ports, so a model cannot
       tell which delivered cell a flipped bit in a bank row poisons, which
       output counts it, or which cell gets ``tuser``.
     - High
     - No change to the specification, which leaves the allocation order
       free. The testbench finds the cell's rows by reading the RAM model and
       tells the model which cell it hit. Where the word read cannot be known
       (free-list positions), the test checks the log fields itself. The
       flush, whose start depends on where queue words are stored, is given
       to the model by the ``flush_start`` observation point.
     - ``poison_payload``, ``egress_tuser``, ``ecc_single_free_list``,
       ``flush_free_list``
   * - R13
     - The window in which an error starts no new flush ended at ``D+8``,
       while reads in ``D+7`` report in ``D+9``. A lasting error in a word
       re-read during the flush starts a second flush.
     - Medium
     - Errors found from ``D`` to ``D+9`` start no new flush.
     - ``flush_free_list`` (every word of a free list in error),
       ``formal-flush-hold``
   * - R14
     - The statistics frame of five cycles cannot take the new sources (two
       poison drops per cycle, error counts every cycle, flush counts), and
       the read race stated for it no longer held.
     - Medium
     - Each port has an input and an output lane with a 16-cycle frame, held
       events and sums sized for the worst case, overflow asserted, and the
       read race restated in the specification.
     - ``test-stats``, ``stats_reads_in_traffic``
   * - R15
     - An uncorrectable error in an egress link memory or free list can send
       a cell twice, drive a credit count below zero and stop the output.
     - Medium
     - At first no fix, the error being fatal. Fixed since by the output
       flush (row R17).
     - ``ecc_single_egress_queue`` (corrected errors), and the tests of R17
   * - R16
     - Ten rules read two ways, among them the order of the logged error, the
       counting order of a flushed cell with a framing error, several credit
       returns on one counter, the class of a ``tuser`` cell's credit and the
       check of unused link words.
     - Medium
     - Each rule was restated in the specification.
     - ``irq_registers``, ``flush_full_load``, ``test-rb`` (``returns_meet``),
       lockstep comparison
   * - R17
     - An uncorrectable egress link or free-list word leaves the output running
       on the word as read, so its cells are lost, repeated or sent out of
       order and a credit count can fall below zero until the core is reset.
     - High
     - The output is flushed from the detection cycle ``E``: the scheduler
       takes it as paused in every class until ``E+19``, so a multicast
       residue keeps it, cells issued before ``E`` that arrive are dropped,
       and at the end of ``E+19`` its queues, free lists and credits return
       to reset in the cycle that counts the held cells as output drops.
       ``FLUSH_OUTPUTS`` and ``IRQ_STATUS.OUTPUT_FLUSH`` report it. Credit
       counters assert that they never go below zero or above the bank size.
     - ``output_flush_link``, ``output_flush_free_list``,
       ``output_flush_mcast_residue``, ``output_flush_two``,
       ``output_input_flush``, ``output_flush_reset``, ``output_flush_drr``,
       ``test-rb`` (``output_fence``), ``test-stats``, ``formal-flush-hold``
       (hold of ``E+1`` to ``E+20``), ``formal-conservation`` and
       ``formal-order`` (flushes started by a bad free-list word)
   * - R18
     - A cell being transmitted when the output flush starts returns its
       credit after the reset to full, so the count goes below zero, or the
       reset waits on ``tready`` without bound.
     - High
     - The egress scheduler withholds the credits of the cells started
       before ``E`` whose returns fall in ``E`` or later, and counts them as
       transmitted. The reset covers their credits.
     - ``output_flush_link`` (a started copy with backpressure), credit unit
       assertions on underflow and on the reset cycle
   * - R19
     - A bad free-list word allocates a cell already queued or being read, so
       the arriving cell overwrites rows of a cell still on its way out.
     - High
     - The output writes no row and allocates nothing from ``E`` on. The
       first row of a cell allocated at ``E-2`` is written no earlier than
       ``E``, so every cell on the wire is read intact.
     - ``output_flush_free_list``, egress buffer assertion that no row is
       written in a flush
   * - P1
     - The service bound fails for some request patterns. At 4 ports the
       inputs ahead of a promoted pair at its output's top-band grant pointer
       take turns refusing that output's first-iteration grant while the
       pair's input accepts another output, so the pointer never reaches the
       pair's input. The pattern repeats every 6 slots and the pair is never
       matched.
     - High
     - The first iteration of the top-band phase searches from a diagonal
       that turns with the slot number (``d = S mod NUM_PORTS``, from one
       counter beside the slot timer) in place of the top-band pointers, so a
       free diagonal pair with a top-band request is the first candidate of
       both its ports and is matched. Top-band ties at issue go to a per-pair
       class round robin. The interface specification builds the service
       bound from these steps.
     - ``formal-diag-step`` and ``formal-class-rotation`` (the steps,
       unbounded), ``a_diag_step``, ``a_top_moves`` and ``a_class_rotation``
       in every simulation. ``formal-service-bound`` proves the whole bound
       for every age limit by induction on the request slice, with the
       diagonal step assumed. The top-level
       tests ``promo_diag_pattern``, ``promo_hot_spot`` and
       ``promo_classes_one_pair`` check every wait against the bound at 8 and
       32 ports.
   * - D1
     - Top-band class ties kept as a round robin per input let a promoted
       class starve. At 4 ports the target is (0, 1, class 0), pair (0, 1)
       also has a class 1 backlog that is promoted again and again, and
       (0, 2) has a class 0 backlog. Input 0's issues alternate between
       (0, 2) and (0, 1), so every issue of (0, 1) finds the pointer at
       class 1.
     - High
     - The round robin is kept per pair and moves one past the chosen class,
       as the interface specification and the request slice have it.
     - ``formal-class-rotation``, ``a_class_rotation``,
       ``promo_classes_one_pair``
   * - D2
     - A diagonal counter in each engine gives half the rate. With no offset
       engines A and B use diagonal ``k`` in slots ``2k`` and ``2k+1``, and
       B then sees the pair at its second band. With an even port count no
       offset visits every diagonal in ``NUM_PORTS`` slots.
     - Medium
     - One modulo-``NUM_PORTS`` counter beside the slot timer gives
       ``S mod NUM_PORTS`` to both engines, and each takes the value of its
       own slot at its snapshot. At 2 ports both diagonals stay with one
       engine, and the specification's bound states that case on its own.
     - ``formal-diag-step``, ``a_diag_step``, ``a_slot_diag``, the diagonal
       cases of ``test-model`` and ``test-engine``
   * - D3
     - The diagonal breaks the engine's top-pointer step assertion, because
       a diagonal grant leaves a requesting input at the stored pointer
       without a grant, so the old age-bound proof, its planted fault and
       every promotion test would fail, and the bound's condition that a
       promoted pair matched in the top band moves a cell is no longer
       needed.
     - Medium
     - The step assertion is replaced by ``a_diag_step`` and ``a_top_moves``,
       the service-loop check by the bounded check of the whole bound, the
       planted fault ``M72`` is retargeted to ``formal-diag-step``, and the
       condition is dropped from the specification.
     - ``formal-diag-step`` (``M72`` and ``M119`` killed),
       ``formal-service-bound``
   * - T1
     - The whole core at 32 ports misses the clock by 233 ps in one loop:
       the credit counters and reserves, the credit check, 33 readers, a
       slice's issue step and back into the counters. The request builder
       alone misses by 640 ps from its configuration input on the same loop.
     - High
     - The credit check is registered in the credit unit, one copy per
       reader, and every reader (eligibility, the request masks, the
       multicast step, both issue steps) uses the registered value. Takes
       happen only in phase 0, so the check read then holds every earlier
       take and can only hide a credit returned in phase 7.
     - ``make synth`` rows ``emb_request_builder`` and ``emb_cioq_32p``,
       ``a_take_has_credit``, ``a_take_no_overflow``, ``a_reader_forms``,
       every top-level test against the model
   * - T2
     - The registered check moves more than the issue. The snapshot and the
       multicast step also see the counters one cycle older, so a return or
       an output credit reset in the last cycle before them is missed, and a
       reserve applied at the slot boundary reaches the phase-0 check one
       cycle late. The matching then differs from the one the earlier
       specification predicts.
     - Low
     - The interface specification states the credit horizon of the
       snapshot, the multicast step and the issue, and that the second issue
       after a commit is the first to use new reserves. The reference model
       follows it.
     - ``credit_check_horizon``, and every top-level test against the model
   * - T3
     - The whole core at 32 ports misses the clock by 100 ps on the pause
       mask. The fence of an output flush, combined with the registered
       downstream pause, drives all 32 slices and the multicast scheduler on
       one net and goes through a slice's issue step into the credit
       counters.
     - High
     - The combined mask is registered once per reader in the request
       builder, kept apart in synthesis, and every reader uses its own copy.
       The interface specification moves the downstream pause by one cycle
       for the scheduler (``PM`` under Eligibility) and the reference model
       follows it.
     - ``make synth`` rows ``emb_request_builder`` and ``emb_cioq_32p``,
       ``a_pause_registered``, ``a_pause_copies_agree``, ``make elab``,
       ``pause_flush_phases`` and every top-level test against the model
   * - T4
     - A fence copy registered from the flush itself is seen from ``E+1``,
       so a phase-0 issue in the first flush cycle ``E`` sends cells to the
       flushing output. They are linked in the reset cycle, miss the flush
       count and fire ``a_flush_reset_idle``.
     - Medium
     - The copies load from the flush unit's next state, which is known a
       cycle early, so they see the fence in exactly ``E`` to ``E+19``. Only
       the downstream pause moves.
     - ``pause_flush_phases`` (an output flush starting in each phase of a
       slot with a pair waiting), ``a_pause_registered``, ``a_fence_no_cell``
   * - T5
     - A unit laid out alone took one fixed figure for the clock of the
       blocks around it. Its own registers see the clock 300 to 500 ps after
       the edge, and differently at each corner (the crossbar's tree arrives
       about 190 ps later at the slow corner than at the fast one), so a
       fixed figure hides slow-corner setup or fast-corner hold and goes
       stale with every layout.
     - High
     - Port delays are referenced to the clock at one of the unit's own
       flip-flops (``-reference_pin``), which OpenSTA times per corner. Before
       clock tree synthesis that is the ideal edge, so ``make synth``
       figures stand.
     - ``make pnr`` of every unit with the new constraints, setup and hold
       at both corners
   * - T6
     - Inputs were credited with 130 ps of minimum delay while outputs
       guaranteed none, and a path that passes through a unit with no flop
       had a fifth of the cycle outside each unit on both of its ports, so
       the units on it could together use up to 2.2 cycles. Such paths pass
       each unit's own layout and fail on the chip.
     - Medium
     - One minimum delay, the fastest flip-flop clock-to-output at the fast
       corner, is credited to every input and required of every output, with
       a hold margin for the skew between two units' trees. The ports of
       paths that cross two unit boundaries in one cycle, which ``make synth``
       of the 32-port core lists, get budgets that sum to one cycle.
     - ``make synth`` unit ``emb_cioq_32p`` (``crossing.txt``), ``make pnr``
   * - S1
     - A faulty fenced plane can still write the egress banks. With plane 1
       fenced and its output register for output 5 stuck with valid high and
       bank low, its rows hit bank 0 in the same even cycles as a real plane 0
       cell (two writes to a single-port bank), a phantom cell is queued with
       no credit taken and sent, and its credit return drives ``used`` below
       zero, after which the class can stall for good.
     - High
     - Each egress buffer keeps, per plane, whether the issue that owns the
       arrival window used the plane (the fence at that issue), and discards
       every valid beat outside that use. The beat is counted per output and
       plane (``FENCED_BEATS``), logged as memory 7 and sets
       ``IRQ_STATUS.FENCED_BEAT``. The dequeue sequencer drives nothing on a
       fenced plane.
     - ``plane_fenced_beat`` (a testbench force of valid beats on the crossbar
       output of the plane not in use, on the 8-port and lean builds: no
       cell written, counters, log and interrupt as the model predicts, and
       exactly the credit limit issued to the output afterwards),
       ``formal-plane-isolation``, ``a_out_of_use_not_steered``
   * - S2
     - A reset puts a faulty plane back into service before software can
       fence it. A cell arriving in cycle 7 after reset is issued in cycle 32,
       and no register holds the ingress off meanwhile. Plane data has no
       SECDED, so corrupted cells would leave with ``tuser`` low.
     - High
     - A quasi-static input, ``plane_fence_i``, is loaded into the shadow and
       active fence at the end of cycle 0, before the first issue.
     - ``plane_fence_reset_load`` and ``plane_corner_reset_load`` (reset under
       load with ``plane_fence_i`` naming each plane), and the harness check
       in every test that no input drives a plane that every issue of the
       16 cycles before had fenced
   * - S3
     - The drained bit is set early when the fence moves from plane 0 to
       plane 1. Read as "the plane fenced before the change", it refers to
       plane 0, which carried nothing, while up to 32 cells are still on
       plane 1.
     - Medium
     - The bit refers to the plane fenced after the change. It is set at the
       end of cycle ``8S+10`` for a change copied at the end of ``8S-1``,
       after the last row of the last issue before the change has been
       written at the egress, and at once when the change removes the fence.
     - ``plane_fence_move`` (the fence moved in one commit under full load:
       ``DRAINED`` and the interrupt at the cycles the model gives, and no
       beat on the newly fenced plane from 12 cycles after the copy), and the
       hand-worked drain cases of ``test-model``
   * - S4
     - Every beat must carry its egress bank, but the crossbar carried only
       the plane, so with a plane fenced the egress buffer could not tell
       which bank a cell belongs to.
     - Low
     - The plane sideband and every pipeline stage that carries it, in the
       dequeue sequencer and the crossbar, widen by one bank bit, and the
       egress buffer writes each cell into the bank its beats name.
     - ``plane_single_every_output`` (every output fed on one plane from both
       input banks, also at 32 ports), ``formal-order`` (crossbar with the bank
       bit), and the cover group ``cg_single_plane_cell``
   * - W1
     - Under the wait weight, a second band taken as the band of a head that
       has just arrived is 0 whenever ``WT[0]`` is above 0. A pair held by the
       engine's own previous matching is then not matched again by the next
       two runs, so a single pair offered at 95% gets at most two cells in
       three slots and its input overflows.
     - High
     - Under wait ``band2`` is 0 when the drain of the pair (two cells, or one
       with a plane fenced) empties the queue, and otherwise the current
       head's stored wait band without promotion.
     - ``wait_hot_pair`` (one pair at 95% with ``WT[0]`` above 0: no admission
       drop, every matching as the model gives), ``wait_nonuniform_95``,
       ``formal-band2`` (the weight free at every commit)
   * - W2
     - The sweep and an issue, or a flush, write the band of one queue in one
       cycle with no stated outcome. A queue emptied by the phase-0 issue can
       keep band 2 from the sweep until the next slot, so an empty pair is
       requested and matched and both its ports are wasted.
     - Medium
     - Band 0 follows from ``cocc = 0`` and is never a stored value. The sweep
       writes the stored band from the state before the issue, and the issue
       and the flush win on ``cocc``, so the emptied queue has band 0 from the
       next cycle. The interface specification lists the case under Resources
       that meet.
     - ``wait_issue_empties`` (under both weights: the next snapshot shows
       band 0, as the model predicts), the hand-worked cases of
       ``test-model``, ``test-rb`` (``emptied_by_issue``), the cover group
       ``cg_wait_sweep_issue``
   * - W3
     - The first issue after a commit uses bands stored under the old weight
       while the specification said the new values apply: after a switch to
       wait with high thresholds, the core moves two cells where the model
       moves none.
     - Medium
     - The interface specification states the settings of the issue of cycle
       ``8S`` after a copy at the end of ``8S-1``: the new weight, bands
       computed from ``cocc`` with the new thresholds under occupancy, and the
       stored bands of the slot before under wait, which are occupancy bands
       of the old thresholds right after a switch to wait. The model follows.
     - ``wait_switch_mid_matching`` (switches in both directions and threshold
       rewrites of both kinds while both engines run, the issue at the
       boundary checked against the model), ``random_weight_switch``,
       ``test-rb`` (``weight_switch``), ``cg_weight_switch``
   * - W4
     - The wait is read modulo 1024 slots, so a head that becomes head with a
       stamp over 1023 slots old reads a short wait and sits below heads that
       waited less, until promotion.
     - Low
     - No change to the design. The interface specification states the limit
       (Bands), and the sticky promoted bit still bounds the wait.
     - ``wait_long_pause`` (an output paused for more than 1024 slots under
       wait: every cell delivered within the service bound),
       ``test-rb`` (``wait_wrap``), ``formal-service-bound`` (both weights)
   * - B1
     - The egress buffer's clock tree reaches its six bank macros about
       200 ps after the row registers that feed them: the flow builds a
       separate macro tree whose two buffers drive about 400 um of wire, and
       its latency balancing adds no delay. 1,461 write-data pins missed hold
       by up to 203 ps, and hold repair stopped at 10,022 buffers.
     - High
     - A Tcl step beside the unit's layout configuration buffers the macro
       clock wires after clock tree synthesis (``repair_clock_nets`` with a
       40 um limit) and then runs the flow's own timing repair. No RTL
       change.
     - ``make pnr PNR_UNITS=emb_egress_buffer``: 594 hold endpoints repaired
       with 2,057 buffers, then setup +61.5 ps and hold +10.3 ps after
       routing, no DRC error
   * - B2
     - The input buffer's bank, link and fanout RAM pins were driven through
       logic from its ports, and the clock tree reaches its registers about
       240 ps after its macros, so the path from ``row_data_i`` through the
       row's SECDED encoder to a bank's write data missed setup by 177 ps
       after global routing.
     - High
     - Every input of the cell banks, of the link memories' write ports and
       of the fanout RAMs comes from a register loaded a cycle ahead from the
       next state that the ingress port and the dequeue sequencer send, with
       an ``_ahead`` assertion per register. Nothing changes at the ports or
       in the slot timing. The link memories' read ports, the lane mask and
       the free lists' RAMs still take logic (known issues).
     - ``make synth`` of the ingress port, input buffer and dequeue sequencer,
       the ``_ahead`` assertions in every test, ``test-voq``,
       ``formal-conservation``, ``formal-order``,
       ``make pnr PNR_UNITS=emb_voq_buffer`` (routed with no DRC error and
       hold met; 18 endpoints miss setup at the slow corner, see B4)
   * - B3
     - The first version of B2 registered the bank address of a read from
       the sequencer's read address and row. ``a_read_held``, written with
       ``$stable``, failed in ``random_uniform_full`` seed 3 and
       ``wait_uniform_95`` seed 1 at 8 ports, which was read as a bank
       reading the row of the transfer before.
     - Low
     - No fault in the design. A pop arrives only in cycle ``y+1``, which is
       odd, so the sequencer's read address and row load only at the end of
       odd cycles and hold a read's cell and row from the even cycle before
       it. The ``$stable`` form fails under Verilator at the first read
       after reset with both registers unchanged, so ``a_read_held``
       compares them with a history register. The buffer registers its bank
       address from them, and the next read address is computed in the
       sequencer alone.
     - ``random_uniform_full`` seed 3 and ``wait_uniform_95`` seed 1 at 8
       ports with ``a_read_held`` and ``a_bank_addr_ahead`` on, every
       top-level test, ``test-voq`` (the testbench holds the sequencer's
       registers between reads and checks them at each read)
   * - B4
     - The input buffer's layout on the B2 RTL misses setup at the slow
       corner by 23.3 ps (TNS -187.7 ps) from ``alloc_req_i`` through the
       free list's write-data select to a free list RAM's write data. The
       macro's clock arrives about 83 ps before the register that the port
       delays are referenced to, and hold repair put 16 buffers (562 ps)
       on the path. 18 endpoints miss, and only the worst path was read.
     - Medium
     - Every pin of each free list's RAM comes from a register loaded a
       cycle ahead: the write is stored a cycle late with a bypass, and the
       word after the head is read before the take is known. Nothing
       changes at the ports. After global routing of the new RTL no
       free-list RAM pin misses setup, and the one failing endpoint is on
       the pop path (known issues). Its detailed routing was stopped, so
       the fix has no routed figure yet.
     - ``a_ram_*_ahead`` and ``a_fetch_matches_list`` in every test,
       ``test-voq``, ``formal-conservation``, ``formal-order``,
       ``make pnr PNR_UNITS=emb_voq_buffer`` to global routing (commit
       49de185)
   * - B5
     - The slice's own synthesis row missed by 3 ps on the path from
       ``match_output_i`` through the select of the matched output's state,
       which ABC buffers as a chain of 11 stages, the band comparison and the
       class choice to ``grant_o``. A one-hot select and ranks of the
       promoted classes taken ahead of it mapped to -42 to -89 ps.
     - Medium
     - Each engine sends its last iteration's result a cycle before it
       registers it, and the slice selects and registers the matched
       output's state in phase 7, applying an enqueue notice or a flush of
       that cycle. The issue step reads only pauses and credits through the
       match. The engine's output and the slice's input share one cycle in
       the constraints. Nothing changes at the ports.
     - ``make synth SYNTH_UNITS=emb_rb_slice`` (+277 ps), ``a_match_next``
       and ``a_matched_state`` in every test, ``test-rb`` (a flush ending in
       the phase 7 before an issue, with a notice in that cycle)
   * - B6
     - After global routing of the input buffer on its registered RAM pins,
       the path from ``pop_output_i`` through the select of the popped
       queue's heads (36 queues at 8 ports, 132 at 32) to ``pop_addr_o``
       misses setup by 68.1 ps. It is combinational through the buffer and
       shares one cycle with the dequeue sequencer on both sides.
     - Medium
     - In the issue cycle the buffer registers the next state of the heads
       of the four class queues of the output that the engine names, and the
       pop of the next cycle selects among those registers by class, or
       among the multicast heads. Nothing changes at the ports. After global
       routing the path meets (+0.8 ps from ``pop_cls_i``).
     - ``a_pop_head`` and ``a_pop_matched_output`` in every test,
       ``test-voq`` (pops chosen in the issue cycle), ``formal-conservation``,
       ``formal-order``, ``make pnr PNR_UNITS=emb_voq_buffer`` to global
       routing (commit c79abd3)
   * - B7
     - In the same layout 11 endpoints miss setup after global routing, worst
       by 316.5 ps, from ``row_data_next_i`` through the row's SECDED encoder
       to the row code register, of which about 760 ps is buffered wire
       from the input pins to the encoder.
     - Medium
     - None yet. A register between the ingress port and the encoder would
       move the row write of a beat accepted in an odd cycle by two cycles,
       which changes the enqueue timing of the interface specification.
       Listed in the known issues.
     - ``make pnr PNR_UNITS=emb_voq_buffer`` to global routing (commit
       c79abd3)
   * - E1
     - A per-input marker of freed multicast cells ends an output's drain
       early or never. Output ``p`` is disabled while input 3's head cell
       still owes ``p`` a copy behind a pause; a multicast cell at input 3
       fails its CRC after allocation and is released, the freed count meets
       the marker, and the output reads as drained while the copy is owed.
     - High
     - Owed-copy counters per (input, output), plus one per fanout bit at
       allocation, minus one per copy issued, minus the whole fanout at a
       release (a CRC or framing drop, or a cell that a discard ends),
       cleared by an input flush's reset. An output is drained only when no
       input owes it a copy, holds a unicast cell for it or has one on the
       way, and its own queues and transmit path are empty. The counters sit
       beside the input buffer, fed from its interface, and assert that
       they never leave their range.
     - ``drain_owed_copy`` (the case above, the bit clear until the copy
       leaves), ``random_port_drain`` against the model, ``a_owed_in_range``
       and ``a_owed_needs_cell`` in every test
   * - E2
     - An upstream device that stops in the middle of a cell keeps that
       input's cell in progress for ever, so neither the input nor the
       cell's output can drain.
     - High
     - ``PORT_DISCARD`` on a disabled port ends the cell in progress from
       the seventh cycle after its beat 0. An allocated cell is cancelled through the
       input flush's cancel path, released in the next cycle with its
       queue's next-bank bit restored and its owed copies removed, and
       counted once as a flush drop of its class. The rest of the cell is
       discarded up to the next ``tlast``, also after the port is enabled
       again, and the ingress counts as between cells at once, so the input
       stops and can drain.
     - ``discard_stopped_upstream`` (upstream stopped at beat 3 of a
       unicast cell, the port disabled and discarded: the cell counted once,
       both drained bits set, the late beats discarded after the port is
       enabled again), ``random_port_discard``, ``disable_cell_states``,
       and ``a_discard_release_next``, ``a_discard_counted`` and
       ``a_discard_ends_cell`` in every test
   * - E3
     - Copies removed from a multicast fanout at admission are counted
       nowhere. A cell for outputs 5 and 9 with output 5 disabled reaches
       only 9, and per-output conservation fails.
     - High
     - Every removed copy of a multicast cell that enters the input buffer
       is counted once, per input, in ``DISABLED_DROP`` and, with
       statistics, per input and class in counters 32 to 35. A cell that
       does not enter the buffer is counted once as a whole in its own drop
       counter.
     - ``disable_mcast_copies``, ``random_port_disable``, the harness's
       per-output balance of offered, delivered and dropped copies after
       every drained run, ``test-model``
   * - E4
     - An input drained bit set when the buffer empties claims a drain while
       the input's last cell is still on a plane.
     - Medium
     - An input is drained only when its buffer is empty and no issue in the
       last 20 cycles moved a cell of it, so its last cell has been written
       into, or dropped at, its output's egress buffer (cycle ``y+19``). Its
       bit is set at the end of cycle ``y+22`` of its last issue, whatever
       the output's pause does to the cell afterwards.
     - ``drain_last_cell_paused``, ``drain_loaded_input``,
       ``a_drained_input_sends_nothing`` in every test
   * - E5
     - A discard that ends a cell in progress two cycles after its beat 0
       counts that cell one or two cycles after the enqueue notice of the
       cell before it. The statistics unit holds one input event per port
       for 6 cycles, so the second event overwrote the first, and the
       enqueued count lost a cell (``a_held_kept`` fired).
     - High
     - A discard ends a cell only once its beat 0 is 7 cycles old
       (``n = max(a+2, t0+7)``), so its count comes 6 cycles or more after
       the previous notice. The interface specification states the rule.
     - ``discard_back_to_back`` (both phases of the first cell),
       ``random_port_discard`` at 32 ports, ``a_held_kept`` in every test
   * - E6
     - An APB write whose setup phase falls in the last cycle of internal
       reset and whose access phase ends in cycle 0 was dropped by the
       control block and applied by the model, and the specification said
       neither. A planted fault that resets the write mark of
       ``PORT_DISABLE`` to 1 survived every port disable test.
     - Medium
     - The specification states that such an access has no effect and ends
       in cycle 0 with ``pready_o`` high, ``pslverr_o`` low and
       ``prdata_o`` 0, and the model follows it.
     - ``apb_held_across_reset``, ``make mutants`` row ``M209``
   * - V1
     - The snapshot and the multicast step read the pause mask of cycle
       ``8S-2``, the issue step and the multicast issue that of cycle
       ``8S+16``. A class whose pause is low at the first and high at the
       second is matched in every slot and moves nothing, and its pointer
       moves are kept (R7), so with ``egress_xoff_i[2][1]`` high in one cycle
       in eight (``n mod 8 = 6``) none of 16 class-1 cells for output 2 left in
       1,500 cycles, a multicast cell for {2, 5} kept output 2 in its residue
       for ever, and a pause of 20 cycles in 40 starved the class at most
       phase offsets.
     - High
     - The issue step and the multicast issue use the pause that their
       engine's snapshot used, with the output flush fence of the issue
       cycle. The scheduler also sees a downstream pause only once it has
       been sampled high for eight cycles in a row, so a pause low at least
       once a slot never keeps a class from its snapshots.
     - ``pause_issue_phase``, ``pause_square_waves``,
       ``pause_pattern_sweep``, ``test-rb`` (``pause_window``,
       ``pause_after_snapshot``, ``pause_pulse``), ``a_issue_pause`` in every
       test
   * - V2
     - A cell starts only in an even cycle, and the start rule read only the
       pause sampled at the end of the odd cycle before it. A pause high in
       every odd cycle and low in every even one started no class-2 cell at
       output 1 in 1,500 cycles, while the scheduler kept issuing them, so
       the class's credits filled and stayed in use.
     - Medium
     - A class is paused at the egress only when both samples since the last
       even cycle are high.
     - ``pause_odd_cycles``, ``pause_pattern_sweep``, ``a_start_when_open``
       in every test
   * - V3
     - A promoted queue is never served when its output returns one credit
       at a time. Both engines' snapshots see the returned credit and match
       the output on their own diagonals; the first issue takes the credit
       and the second moves nothing. With the credit back every 8 slots the
       engine that issues first always has the same diagonal at 8 ports, so
       of two promoted inputs one was served 124 times in 1,000 slots and the
       other never. R4 does not cover this case.
     - High
     - The promoted queues of each class at an output take the last free
       credit of their class in turn (interface specification, Credit turn;
       V7, V8 and V10 give its present form). The credit unit keeps one
       turn per output and class and gives each input its own registered
       credit check, in which the other inputs' queues of the class see its
       last credit in the owner's head bank only with room for two. The
       specification states a second service bound for scarce credits.
     - ``promo_scarce_credit`` and the ``turn_`` tests, ``test-rb`` (turn
       cases), ``formal-credit-turn``, ``a_class_turn_take``,
       ``a_turn_holds``, ``a_turn_first_in_order``, ``a_reader_forms``
   * - V4
     - ``a_held_while_waiting`` required ``pwdata_i`` to hold through the wait
       states of every access, and stopped the simulation on a legal read of
       the statistics window whose write data changed.
     - Low
     - The check applies to writes only (``a_write_data_held``), because a
       read ignores ``pwdata_i`` and ``pstrb_i``.
     - ``apb_read_wait_data``
   * - V5
     - The constraints applied the 20 ps skew between two units' clock trees
       to hold only. Every unit-to-unit setup check loses the same skew, and
       the shared port budgets of such paths add up to exactly one cycle, so
       no unit's run charged it. The credit unit's layout row of +17.9 ps
       was -2.1 ps with it.
     - Medium
     - The skew is charged as 20 ps of setup uncertainty as well as hold. The
       credit unit subtracts its returns ahead of the issue, so the issue
       only selects a counter value or that value plus one, and the
       multicast scheduler's issue no longer reads the pause mask (V1).
     - ``make synth`` of every unit (synthesis and timing guide, Results);
       ``make pnr`` of the five units that the repairs changed and of the
       match engine (README, Layout), each met at both corners
   * - V6
     - The deficit round robin search indexed the class vector with a signed
       2-bit sum, so classes 2 and 3 were indices -2 and -1, which read x in
       a standard simulator. The lean build synthesized to generic cells
       with x kept and run in Icarus from unknown state made ``drr_cls``, the
       class counts, ``m_axis_tvalid_o`` and ``ingress_xoff_o`` unknown for
       good once a class of the group was served.
     - High
     - The candidate class is an unsigned sum that wraps, and no other index
       of the RTL mixes a signed value into a narrow index.
     - ``make gls-xprop`` (the reset check with deficit round robin traffic on
       a word-level netlist that keeps x), part of ``make gls``
   * - V7
     - A turn per output and class orders the promoted queues of one class,
       but the shared pool is taken by every class. Classes 1 and 2 with no
       reserve share a pool of two credits per bank at output 5, which takes
       one cell every 8 slots. A promoted class 1 queue of input 1 and a
       promoted class 2 queue of input 2 each own the turn of their class.
       After each return the engine that issues first matches input 1, so in
       1,500 slots input 1 was served 186 times and input 2 once, at 8 and 32
       ports.
     - High
     - A pool turn per output and bank orders the classes whose owners
       wait in that bank. A unicast queue of another class takes a credit
       there only where the pool turn's class keeps room for one after the
       take (``CTO``) or has no credit there at all. The scarce-credit bound
       no longer asks that no other class take from the pool.
     - ``turn_classes_share_pool`` (8 ports, lean, 32 ports), ``test-rb``
       (``turn_two_classes``, ``turn_other_reserve``, ``pool_turn_pass``),
       ``formal-credit-turn``, ``a_pool_turn_take``,
       ``a_checks_follow_rule``
   * - V8
     - An owner whose input the multicast step takes in every slot is never
       matched, yet it kept the turn while promoted. With one credit per
       bank for class 2 and no pool, input 3's promoted class 2 queue for
       output 5 owned the turn while input 3 sent back-to-back multicast, and
       none of input 1's 16 class 2 cells for output 5 left in 1,000 slots.
     - High
     - A queue contends for the turn only while its class is not paused at
       the output and its input is not held by multicast (the slot after a
       multicast step grants it), so the turn passes from an owner that
       cannot be matched. The scarce-credit bound no longer excludes
       multicast at an owner's input.
     - ``turn_mcast_held_owner`` (8 and 32 ports), ``test-rb``
       (``turn_mcast_held``, ``turn_paused``), ``formal-credit-turn``
       (covers of a turn passed from a paused and from a held owner),
       ``a_turn_owner_contends``
   * - V9
     - With the turn per output, a promoted queue of a class that has no
       reserve while the reserves fill the bank can never be given a credit,
       yet it would own the turn for good, and the other classes' queues at
       that output would take their last credits with no turn among them, as
       in V3. Found by reading the rule against the configuration limits.
     - Medium
     - Such a class does not contend for the turn.
     - ``turn_unfunded_class``, ``test-rb`` (``turn_unfunded``),
       ``formal-credit-turn`` (cover of a turn left by an unfunded owner)
   * - V10
     - With one turn per output over every class, an owner whose class
       could not take a credit kept the turn for as long as that lasted,
       and the other classes' queues took their last credits with no turn
       among them, as in V3. The wait had no bound when the credits it
       waited for were held by cells that the output did not send: a class
       paused downstream filling the pool that the owner's class needed
       (input 2's class 2 queue at output 5 never served in 1,979 slots at
       8 ports and 18,395 at 32), or the owner's own class waiting at the
       egress behind a strict class.
     - High
     - One credit turn per output and class, and one pool turn per output
       and bank over the classes whose owners wait there (V7). A class's
       turn never waits on another class, and an owner whose class cannot
       take a credit holds none back from any other class. The
       scarce-credit bound depends only on the queue's own class and the
       pool.
     - ``turn_owner_pool_paused`` and ``turn_owner_strict_wait`` (lean and
       32 ports), ``turn_owner_strict_one_window`` (8 ports and lean),
       ``test-rb`` (``turn_pool_full``, ``turn_reserve_used``),
       ``formal-credit-turn`` (cover of a take beside a pool turn whose class
       has no credit)
