Release notes
=============

Changes after version 1.8
-------------------------

These changes mend faults of version 1.8 and are gathered here for the
version that takes them. The ``ID`` register still reads 0x454D0108. What
changed at the ports:

* The scheduler sees a downstream pause only once ``egress_xoff_i`` has been
  sampled high for eight cycles in a row (``PD``, interface specification,
  Eligibility), and the issue step and the multicast issue use the pause that
  their engine's snapshot used, with the output flush fence of the issue
  cycle. A class whose pause is low at least once a slot is therefore never
  held from its snapshots, and a pair matched for an open class is never
  refused at its issue by a pause raised after the snapshot. Its cells wait
  at the egress instead. Before, a pause high in one cycle in eight, at the
  issue's sample, kept a class from ever leaving.
* The egress starts a cell of a class in an even cycle unless both pause
  samples since the last even cycle are high, so a pause high in every odd
  cycle no longer stops the class.
* The promoted queues of each class at an output take the last free credit
  of their class in turn (the credit turn per output and class), and the
  classes whose owners wait in a bank take the last credit of that bank
  that they can use in turn (the pool turn per output and bank, interface
  specification, Credit turn). While a queue has the credit turn, the other
  inputs' queues of its class take that class's last credit in the bank of
  the owner's head only where room for two is left. While a class has the
  pool turn of a bank, the queues of other classes take a credit there only
  where that class keeps room for one. A queue stops contending while its
  class is paused at the output or its input is held by multicast, so a
  turn is held only by a queue that can be matched, and an owner whose
  class cannot take a credit holds back no credit from any other class. A
  promoted queue is therefore served when its output frees one credit at a
  time, within the second service bound of the specification (Age
  promotion), which depends only on the credits of the queue's own class.
  Before, the engine that issued first after each return could give the
  credit to the same input every time, and another promoted input was never
  served. The first service bound now asks for room for two credits.
* ``a_held_while_waiting`` of the control block checked that ``pwdata_i``
  holds through the wait states of a read, which APB does not ask. The check
  (``a_write_data_held``) now covers writes only.
* The deficit round robin search of the egress scheduler indexed its class
  vector with a signed sum, which a standard simulator reads as x for
  classes 2 and 3. It now wraps unsigned. Nothing changes in a Verilator
  build, which read the sum as meant.

Inside the core:

* The request builder counts each pause's run of high cycles (3 bits per
  output and class), keeps three samples of ``PD`` taken in phase 5 for the
  issue steps, and gives every reader its own registered copy of the output
  flush fence beside its copy of the pause mask. The slice registers the
  issue pause of the matched output in phase 7 with the rest of that
  output's state, so the issue path keeps the depth it had. About 1,950
  flip-flops at 32 ports.
* The constraints charge the 20 ps skew between two units' clock trees to
  setup as well as hold. The credit unit subtracts its returns ahead of the
  issue, so the issue only selects a counter value or that value plus one.
* The credit unit keeps the credit turn of every output and class and the
  pool turn of every output and bank (960 flip-flops at 32 ports) and a
  copy of the pause mask, searches the contending inputs of each output and
  class from one past the owner and the waiting classes of each output and
  bank from one past the pool turn's class, and registers a credit check of
  its own for each slice, from both turns, the owners' head banks and the
  checks for one credit, for two and for the pool turn's class. Each slice
  exports its committed head banks and clears them in a flush, as the
  interface specification resets them. The multicast scheduler keeps the plain check and
  gives the credit unit the inputs its newest step granted. Each credit
  counter keeps the issue's take in a flop of its own and adds it a cycle
  later, which takes the late issue decode off the counter's adder and
  leaves the count in use the same in every cycle.
* The multicast issue applies the output flush fence after its bank and
  class select, decides the last copy from the residue and the open outputs
  in parallel, and drives the bank and plane of its combinational issue
  with every grant, which the registered transfer clears when nothing is
  sent. The path through the multicast scheduler from ``window_i`` to
  ``issue_o`` met the clock in layout only with these.
* ``make gls`` also runs the reset check, now with deficit round robin
  traffic, on a word-level netlist that keeps x (``make gls-xprop``).

Known issues added or changed by these changes:

* Eight units have no layout against the new setup uncertainty (README,
  Layout).
* No test reaches the coverage bin of an output whose class queues are the
  last condition of its drain, which ``random_port_discard`` reached before
  the credit turn.
* ``.ci/run`` took 240.7 minutes on two CPUs, over its 100-minute limit.
  The machine ran slower that day than for the earlier figure of 102.0
  minutes, and the credit and pool turns make a loaded 32-port run about
  12% slower (README, CI run time).

Runs on the RTL of the credit turn per output and class and the pool turn
per output and bank (commits 865af40 and b15fa50, whose RTL is the same;
later commits change tests, documents and scripts): ``make test-top`` (the
32-port list, 108 runs with every target met at the same figures as before,
every test on the 8-port build, 191 runs, and the lean list, 33 runs, and
the 8-port list again with ``turn_owner_strict_one_window``, 192 runs, in
the coverage run),
``make test-rb`` (104 runs), ``make test-model``, ``make test-top-model``,
``formal-credit-turn``, ``formal-band2``, ``formal-class-rotation``,
``formal-service-bound`` and ``formal-valid-matching``, ``make lint`` and
``make elab``, ``make synth`` of the credit unit, the slice, the multicast
scheduler and the request builder, ``make pnr`` of the credit unit and the
slice, ``make gls`` on the lean 4-port netlist, ``make coverage`` without the
32-port build, and the planted faults that the change moved or drew.
``.ci/run`` passed on commit a3a9fe8, whose RTL is the same, with every
planted fault of the table (README, CI run time). Not run: the other units'
layouts, the default build's gate-level run and the whole-core synthesis.

Version 1.8
-----------

Version 1.8 completes run-time port disable and takes the input buffer's
pop off the queue select. The ``ID`` register reads 0x454D0108. The
interface specification gives every cycle of port disable (Port disable),
and nothing else changes at the ports or in the slot timing. What changed:

* ``PORT_DISABLE`` (0x040) disables both directions of a port at once,
  outside the shadow set. Input ``p`` stops at its next cell boundary, with
  ``s_axis_tready_o[p]`` low and ``ingress_xoff_o[p]`` high in every class.
  No input admits a new cell to output ``p``: a unicast cell for it is a
  destination drop, and a multicast cell loses ``p`` from its fanout,
  counted once per removed copy in ``DISABLED_DROP[i]`` (0x380 + 4i, every
  build) and, with statistics, in counters 32 to 35 of the input, read
  through a second window at 0xA00. Cells already queued for or from the
  port are delivered as usual.

The discard actions of ``PORT_DISCARD`` (0x044), which act only on a
disabled port:

* At the input, the cell in progress is ended from the seventh cycle after
  its beat 0. An allocated cell goes through the input flush's cancel path: it is
  released in the next cycle, so its buffer cell, ``occ`` and its queue's
  next-bank bit are as before its allocation, and it is counted once as a
  flush drop of its class. The rest of the cell is discarded up to the next
  ``tlast``, also after the port is enabled again. The ingress counts as
  between cells at once, so an upstream device stopped inside a cell no
  longer holds up a drain.
* At the output, the port is a sink. A cell that reaches it is dropped
  where it would be queued, with its credit returned at once as for a
  poisoned cell, the queued cells are dropped in phases 1, 5 and 7 (up to
  three per slot), and each drop is counted in statistics counters 20 to 23
  in the class chosen at issue. Nothing new is started, and a cell already
  started is sent in full. The downstream pause of the port is ignored by
  the egress and, a cycle later, by every reader of the pause mask, so the
  queues for the port drain at the rate they are issued.
* The discard changes no unit on the scheduler's long paths. Each unit
  registers its port's discard, and the pause is masked at the one
  register that every reader copies.

The drain status and the counts behind it:

* ``PORT_IN_DRAINED`` (0x048) and ``PORT_OUT_DRAINED`` (0x04C) give, per
  disabled port, whether it has no cell left in each direction, and
  ``IRQ_STATUS.PORT_DRAINED`` (bit 8, enable reset 0) is set once both are.
  Each bit is set at a cycle that the interface specification states (Port
  disable, Drain status) from the port's stop flag, its buffer occupancy,
  the issues of the last 20 cycles, the unicast cells held for it, the
  multicast copies owed to it and the cells at its egress.
* Each input counts the multicast copies it still owes every output
  (``emb_input_drain``, 11 bits per input and output, 1,024 counters at 32
  ports) from the allocation, the issue, the release and the flush reset, fed
  from the input buffer's interface. The input buffer's queue unit registers
  one more vector, the outputs for which it holds a unicast cell.
  ``emb_port_drain`` forms the drained bits from registered vectors only.
* The reference model follows every new rule cycle for cycle, and new
  top-level tests cover the drain, the discard and the review findings 25
  to 28 (test plan).

The input buffer and the runs behind the figures:

* In the issue cycle the input buffer registers the next state of the
  heads of the four class queues of the output that the engine gives the
  input (``match_output``), and the pop of the next cycle selects among
  those registers by class, or among the four multicast heads. The pop
  address no longer passes the select of every queue, and the link
  memories' read ports follow from it. ``a_pop_head`` compares every popped
  address with the queue's head, and ``a_pop_matched_output`` the popped
  output with the registered one. The buffer's unit testbench now chooses
  each pop in the issue cycle.
* ``make synth SYNTH_UNITS=emb_voq_buffer`` gives +287 ps on that change
  (was +166 ps). The buffer's layout on it (commit c79abd3) met the pop
  path after global routing (+0.8 ps) with no free-list RAM pin failing,
  but 11 endpoints of the row path from ``row_data_next_i`` through the
  row's SECDED encoder missed by up to 316.5 ps, most of it wire from the
  input pins. Detailed routing was stopped at its start (known issues).
  This is the second layout of the registered RAM pins, and the miss is
  listed rather than attempted a third time.
* Measured on the RTL of this version (commit e45b6a6, and ad19169 with
  the last tests): every top-level test at 8 ports and the lean list, the
  port disable entries of the 32-port list, the unit testbenches,
  ``formal-conservation``, ``formal-order`` and the two new proofs
  ``formal-owed-copies`` and ``formal-drain-status``, ``make coverage`` of the
  8-port and lean builds, the 25 new planted-fault rows (23 killed, ``M209``
  killed by ``apb_held_across_reset``, ``M193`` waived as ``M31`` was),
  ``make synth`` of every unit that changed (all positive), ``make pnr`` of
  the ingress port, the egress scheduler, the control block and the two
  drain units (all meet), and ``make gls`` on the lean build at 4 ports. ``.ci/run`` on a
  fresh clone of commit ad19169 pinned to two CPUs with an empty HOME
  passed in 6,092 s (101.5 minutes), beside a gate-level run and two
  layouts on the other CPUs: 167 planted-fault rows, 117 in play, 111
  killed, 4 equivalent and 2 waived.

Known issues added or changed by this version:

* The input buffer's layout misses by 316.5 ps on the row path after global
  routing; the pop path of version 1.7 is met.
* The egress buffer and the statistics unit were not laid out again, and
  the whole core was not synthesized again, on this version. ``make gls`` ran on the lean build only.
* A discard does not end a wait on ``m_axis_tready_i`` inside a started
  cell, the lean build counts no drop at a discarding output, and the
  drain proofs take the neighbouring units' signals as free inputs.
* The coverage of this version was measured without the 32-port build, and
  before the last four port disable tests were written.
* ``.ci/run`` takes 101.5 minutes on two CPUs, over its 100-minute limit.

Version 1.7
-----------

Version 1.7 closes timing on the input buffer's free lists and on the
request slice, and times the whole core again. Nothing changes at the ports
or in the slot timing, and the ``ID`` register reads 0x454D0107. What
changed:

* Every pin of the input free lists' RAMs (write enable, write address,
  write data, read enable and read address) comes from a register loaded a
  cycle ahead. A stored cell is written one cycle late, and a read of that
  word in the cycle of its write takes it from a bypass register. The word
  after the head is read in every cycle that can take it, before the take
  is known, because no take follows a take. The check of the fetched word,
  the offered head and every cycle at the ports stay as they were. New
  assertions tie each pin register to the list (``a_ram_*_ahead``), and a
  copy of the list kept for simulation checks every fetched word and
  offered head (``a_fetch_matches_list``, ``a_head_matches_list``).
* The next address and row of a bank read are computed once, in the
  dequeue sequencer. A pop arrives only in the odd cycle ``y+1``, so the
  sequencer's read address and row change only at the end of odd cycles,
  and the input buffer loads its bank address from them in the even cycle
  before each read. ``rd_start`` is gone. The reason given in version 1.6
  for it, a pop in an even cycle, was wrong: ``a_read_held`` written with
  ``$stable`` fails under Verilator at the first read after reset with both
  registers unchanged, and now compares them with a history register.
* Each engine sends the result of its last iteration a cycle before it
  registers it (``match_output_next_o``), and the top level hands each
  slice that of the engine whose run ends in the slot. In phase 7 the slice
  selects the matched output's committed state (occupancy, head bank,
  stored band and promoted bit per class, and the class pointer), applies
  an enqueue notice or a flush of that cycle, and registers it, so the
  issue step no longer selects it. Pauses and credits are still read in
  the issue cycle. ``a_match_next`` and ``a_matched_state`` check the
  handover and the copy. The path from the engine through the select into
  the slice has logic on both sides of the boundary, so the two ports share
  one cycle in ``syn/constraints.sdc``. The slice's own synthesis row went
  from -3 to +277 ps.
* ``port_plus`` is defined once, in the package, and the commit-timing
  assumptions of three scheduler proof harnesses are kept in one include
  file.
* The planted faults whose lines these changes moved more than 50 lines or
  rewrote are placed again: ``M185`` to ``M187`` carry the faults of
  ``M08``, ``M16`` and ``M20`` in the engine, ``M188`` to ``M190`` those of
  ``M143``, ``M145`` and ``M148`` in the slice, and ``M191`` and ``M192``
  those of ``M02`` and ``M27`` in the control block.
* Measured on commit f3f9a47, which has this RTL and the first part of port
  disable: ``make synth`` of every unit, the request builder and the whole
  core at 8 ports (flat, +826 ps) and 32 ports (from unit models, +593 ps),
  every row with positive slack; ``make pnr`` of the slice (+84.7 ps), the
  dequeue sequencer (+140.4 ps) and the engine (+207.8 ps), each with hold
  met at the fast corner and no DRC error; ``make gls`` of the lean and the
  default build at 4 ports, both passing; every proof of ``make formal``
  but ``formal-service-engines``, all passing; and ``.ci/run`` on two pinned
  CPUs in 4,475 s (74.6 minutes) with every one of the 105 planted faults in
  play accounted for. The input buffer's layout passed global routing on
  commit 49de185 with one endpoint 68.1 ps short of setup, on the pop path,
  and its detailed routing was stopped (known issues). ``make coverage``
  was not run on this version, and the line exclusions of the slice and
  the engine were moved by hand with their lines.

Known issues added or changed by this version:

* The input buffer's pop path (``pop_output_i`` to ``pop_addr_o``) misses
  setup by 68.1 ps after global routing, and the unit has no routed layout
  on its current RTL.
* ``make coverage`` was not run.

Version 1.6
-----------

Version 1.6 registers the input buffer's RAM pins, lays out the input and
egress buffers to the end, and runs the gate-level check and coverage on the
current RTL. Nothing changes at the ports or in the slot timing, and the
``ID`` register reads 0x454D0106. What changed:

* Every input of the input buffer's cell banks, of its link memories' write
  ports and of its fanout RAMs comes straight from a register of the buffer,
  loaded one cycle ahead from the next state that the ingress port
  (``row_valid_next``, ``row_alloc_next``, ``row_index_next``, and
  ``row_data_next`` with ``row_load``) and the dequeue sequencer
  (``rd_valid_next``, ``rd_start``) send. Each register has an assertion
  with the suffix ``_ahead`` that compares it with the expression that drove
  the pin before. The row's SECDED encoder now sits before the row register.
* A cell popped in an even cycle is read in the odd cycle after, so the
  buffer takes the bank address of a starting transfer from its own pop
  address (``rd_start``). A first version that registered the sequencer's
  read address a cycle ahead failed ``a_read_held`` in
  ``random_uniform_full`` and ``wait_uniform_95`` at 8 ports.
* The ingress port computes the header CRC as the parity of each row of its
  matrix, which the serial definition of CRC-32 gives at elaboration, with
  an assertion against the serial form.
* The input buffer is split into ``emb_voq_queues``, ``emb_voq_link_step``,
  ``emb_voq_banks`` and ``emb_voq_occupancy``. The planted faults whose
  lines moved to another file (``M17``, ``M18``, ``M81`` and ``M84``) are
  placed again on their new lines as ``M181`` to ``M184``, and all four are
  killed.
* The egress buffer's layout, with its macro clock step, was run to the
  end as the only layout on the machine: detailed routing reached no
  violation in its sixth iteration, and the unit meets setup at the slow
  corner with +61.5 ps and hold at the fast corner with +10.3 ps, with no
  DRC error (``make pnr PNR_UNITS=emb_egress_buffer``, commit 2b6ea17).
* ``make gls`` passed on the lean build at 4 ports and, for the first time,
  on the default build at 2 and 4 ports (``GLS_BUILD=default``), and
  ``make coverage`` ran with the 32-port build: every unit meets 90% of its
  line and branch points after the exclusions, and every covergroup bin is
  hit (README, Coverage).
* The input buffer was laid out to the end on its registered RAM pins. It
  routes with no DRC error and meets hold, and misses setup at the slow
  corner by 23.3 ps on a free list RAM's write data, which still takes
  logic from ``alloc_req_i`` (known issues).
* A planted-fault copy of the 8-port build whose fault changes the class
  layout of any module (the generated headers differ from the unchanged
  build's) is compiled as one file, because the precompiled header then
  changes and every one of its 197 files would compile again. Verilating
  each row's copy of commit 8b648ef shows 16 rows that change a generated
  header. In the ``.ci/run`` of that commit 14 of them compiled every file
  again, taking about 230 s each with their tests, and two found another
  row's objects in ccache.
* ``.ci/run`` on a fresh clone of commit 8b648ef, pinned to two CPUs beside
  the input buffer's layout, passed in 5,891 s (98 minutes) before that
  change: 2,323 s for lint, elab and test, 165 s for the fast proofs and
  3,403 s for the planted faults. With the change above it passed on a
  fresh clone of commit 67ddf1c in 5,008 s (83.5 minutes), still over the
  limit: 2,364 s, 113 s and 2,531 s.
* Measured on this RTL (commit 88103b9): every top-level test at 8 ports
  (134 runs), the 32-port list (88 runs) and the lean list (10 runs), all
  input buffer unit variants, ``formal-conservation`` and ``formal-order``,
  the 33 planted faults on the changed files (24 killed, ``M131`` proved
  equivalent, ``M31`` waived, 7 line gone), ``make synth`` of the
  ingress port (+200 ps), the input buffer (+176 ps) and the dequeue
  sequencer (+150 ps), and ``make pnr`` of the ingress port (+148.1 ps) and
  the dequeue sequencer (+175.5 ps) on commit ffa1e2b, both with no DRC
  error. The ``ID`` constant changed after these runs, and ``make gls`` was
  not run again on it.

Known issues added or changed by this version:

* The input buffer's layout misses setup at the slow corner by 23.3 ps on
  the free lists' RAM write data.
* ``.ci/run`` is over its 75-minute limit for two CPUs.
* The whole core was not synthesized again, and the netlist test sends
  unicast traffic only.

Version 1.5
-----------

Version 1.5 closes the timing of the request slice, splits the egress
buffer and the match engine into submodules and lays out the crossbar and
the egress buffer. Nothing changes at the ports or in
the slot timing, and the ``ID`` register reads 0x454D0105. What changed:

* Each request slice keeps its own copy of the threshold count, the
  thresholds, the weight, the wait thresholds and the plane fence, loaded at
  every edge from the control block's next state (``cfg_next_o``), so the
  copy equals the active set in every cycle and the issue step starts at a
  flop of the slice. The slice's layout now meets the clock with +4.2 ps at
  the slow corner, and its own synthesis row has -3 ps (was -127 ps).
* The egress buffer and the match engine are split along their seams, into
  ``emb_egress_read`` and ``emb_egress_link_check``, and
  ``emb_match_arbiters`` and ``emb_match_pointers``. The planted faults
  whose lines moved to another file or by more than 50 lines are placed
  again on their new lines (``M161`` to ``M170``).
* The egress buffer's layout buffers its macro clock wires after clock tree
  synthesis, before timing repair, with a Tcl file beside its configuration
  (``syn/pnr/emb_egress_buffer/cts_macro_clock.tcl``). The crossbar is laid
  out at 4 ports with no DRC error.
* The README is cut to the design, features, builds, make targets and the
  result tables. The history of each run is in the synthesis and timing
  guide (Results) and in these notes (Measured figures of version 1.4).
* Measured on this version: the request builder's unit testbench (60
  cases), the full ``make test`` on the slice change (commit f1aa630), the
  engine and input buffer unit tests, thirteen top-level tests at 8 ports on
  the final RTL, and the proofs ``formal-band2``, ``formal-class-rotation``,
  ``formal-service-bound``, ``formal-valid-matching``, ``formal-emm``,
  ``formal-conservation`` and ``formal-order``. ``.ci/run`` passed on a
  fresh clone of commit d78bb16 in 4,476 s on two pinned CPUs, with every
  one of the 105 planted faults in play accounted for. ``make synth`` and
  ``make pnr`` figures are in the README.

Known issues added or changed by this version:

* The slice's own synthesis row misses by 3 ps, where its layout meets the
  clock. The whole core was not synthesized again.
* The input buffer's RAM pins are still driven through logic, and it was not
  laid out again. The egress buffer's layout was stopped in detailed
  routing. The crossbar now has a finished layout at 4 ports.
* ``.ci/run`` takes 74.6 minutes on two CPUs, within half a minute of its
  limit.
* ``make gls`` was not run on this version, and ``make coverage`` was not
  run on it at all, so the new submodules of the egress buffer and the
  engine have no coverage row yet.

Version 1.4
-----------

Version 1.4 adds the head-of-line wait as an alternative weight for the
bands. The ``ID`` register reads 0x454D0104. What changed:

* ``WEIGHT`` (0x138) selects occupancy, the reset value, or wait, and
  ``WAIT_THRESH0`` to ``WAIT_THRESH3`` (0x13C to 0x148, reset 0, 4, 16 and
  48 slots) give the wait thresholds, which share the active threshold
  count. All five are in the shadow set, with active copies at 0x238 to
  0x248, and apply at a commit like every other setting.
* Under wait a queue's band is the number of active wait thresholds that
  the wait of its committed head reaches, 0 for an empty queue and the top
  band when promoted. The request slices keep it in the stored band, which
  the sweep rewrites for class ``p`` in phase ``p`` with the promotion
  check, sharing the threshold comparators and the promotion subtraction.
  The second band under wait is 0 when the drain of one pair empties the
  queue and otherwise the head's stored band. The interface specification
  states the stored band's write events, the settings of the issue at a
  commit boundary under each weight, the wrap of the wait at 1024 slots and
  the new head's stamp in cycle ``y+3`` (Bands, Committed state, Resources
  that meet).
* The input buffer takes a link's sublist test and tail in the cycle of the
  cell's last row, a cycle ahead of the link, which takes the queue select
  off the link memory's write enable. Its row has +189 ps, and the whole
  core at 8 ports built flat now meets the clock.
* The reference model predicts every wait band, second band and issue under
  both weights. Fourteen new top-level tests, ten of them also at 32 ports,
  new unit testbench cases for the request builder, the weight and wait
  thresholds free at every commit in the second band, class rotation and
  service bound proofs, four cover groups and eleven planted faults drawn
  over the new lines (``M143`` to ``M153``).
* ``make target-wait-weight`` measures the three throughput figures at 95%
  and the latency ratio at 80% at 32 ports under wait, for information:
  0.9998 uniform, 1.0000 nonuniform and 0.9951 bursty, with no admission
  drop, and 1.217 (79.54 against 65.36 cycles).
* Measured on this version: ``make test`` passed on the 32-port, 8-port and
  lean builds in the CI run of commit 711eeef, the slice's proofs passed one
  at a time (commit 77ef5a1), and ``make coverage`` without the 32-port
  build met the line and branch target in every unit (commit f778d1d).
  ``make synth`` and ``make pnr`` figures are in the README.

Known issues added or changed by this version:

* The slice's own synthesis row misses by 127 ps with the new share of
  ``weight_i`` (-53 ps before it). The whole core at 32 ports meets the
  clock with +11 ps, and at 8 ports with +297 ps.
* The slice's layout with the 1.4 budgets misses setup at the slow corner by
  64.5 ps, on the path of its synthesis row. It was laid out once on this
  version.
* The egress buffer's layout with one router thread stopped in clock tree
  synthesis on hold repair.
* ``.ci/run`` took 96 minutes on two pinned CPUs of a loaded machine, over
  the 75-minute limit, and was not measured on an idle machine.
* ``make gls`` was not run on this version, and ``make coverage`` was run
  without the 32-port build.

Version 1.3
-----------

Version 1.3 adds degraded single-plane operation. The ``ID`` register reads
0x454D0103. What changed:

* ``PLANE_FENCE`` (0x134, shadow set, active copy 0x234) fences crossbar
  plane 0 or plane 1 at a commit, and a write that would fence both is
  refused with ``pslverr_o``. The new input ``plane_fence_i`` gives the fence
  from reset on, loaded at the end of cycle 0. ``PLANE_STATUS`` (0x030) gives
  the active fence and ``DRAINED``, ``IRQ_STATUS`` gains ``PLANE_DRAINED``
  (bit 6) and ``FENCED_BEAT`` (bit 7), and ``FENCED_BEATS`` (0x900 + 8*p)
  counts the beats discarded per output and plane. The error log takes a
  discarded beat as memory 7.
* With a plane fenced every matched pair moves at most one cell, the second
  band drops one cell, and every cell crosses the plane in use into the
  egress bank it was read from. Every issued transfer names the plane of
  each cell (``issue_xfer`` is now 13 bits per input and ``issue_mcast`` 70
  bits). The crossbar and the dequeue sequencer carry the egress bank on
  every beat. Each egress buffer discards every beat on a plane that the
  issue owning its arrival window did not use. The interface specification
  describes the mode in Single-plane operation.
* The reference model predicts every single-plane transfer, departure,
  status bit and counter. Fourteen new top-level tests, the forced-beat test
  through a Verilator ``forceable`` configuration of the testbench, new unit
  testbench cases for the request builder and the multicast scheduler, the
  proofs ``formal-plane-isolation`` and ``formal-band2``, the fence free at
  every commit in the matching, EMM, service, conservation and order
  harnesses, cover groups for fence changes, single-plane cells and
  discarded beats, and twelve planted faults drawn over the new lines
  (``M131`` to ``M142``), ten killed and two proved equivalent from reset by
  a new sequential check of ``dv/mutants/run.sh``.
* ``make target-plane-fenced`` measures the delivered fraction with a plane
  fenced at 32 ports, for information: 0.9998 at 95% and 1.0000 at 50%
  uniform load, with no admission drop.
* Measured on this version: ``make test`` passed on the 32-port, 8-port and
  lean builds (commit 66d2aa1), ``make formal`` passed as a whole in about
  20 minutes with two jobs (commit 2d14f87), and ``make coverage`` without
  the 32-port build met the line and branch target in every unit (commit
  2d14f87). ``make synth`` and ``make pnr`` figures are in the README.

Known issues added or changed by this version:

* The whole core at 8 ports, built flat, misses by 28 ps before placement
  on an input buffer path whose RTL did not change. The slice's own row now
  misses by 62 ps.
* The input buffer's layout was run twice more and stopped both times in
  detailed routing by the machine's memory. The control block, the dequeue
  sequencer, the slice and the multicast scheduler were laid out again on
  this version's RTL and meet setup and hold at both corners with no DRC
  error.
* ``make gls`` was not run on this version, and ``make coverage`` was run
  without the 32-port build.

Version 1.2
-----------

Version 1.2 registers the scheduler's pause mask once per reader and
changes the port budgets of a unit laid out alone. The ``ID`` register reads
0x454D0102. What changed:

* The request builder registers the combined downstream pause and output
  flush fence once per reader (32 slices and the multicast scheduler), kept
  apart in synthesis like the credit check copies. The copies load the
  registered downstream pause and the next state of each output's flush
  unit (``flush_next_o``, new), so a downstream pause reaches the scheduler
  one cycle later than before and a flush still fences its output in exactly
  cycles ``E`` to ``E+19``. The interface specification names the
  scheduler's mask ``PM`` (Eligibility, Requests, Issue step, Multicast,
  Output flush, Resources that meet). The reference model and the request
  builder testbench's model follow it.
* New top-level test ``pause_flush_phases`` and three planted faults
  (``M128`` to ``M130``), each killed by a top-level test. ``make elab``
  checks that synthesis keeps every pause mask copy.
* ``syn/constraints.sdc`` references port delays to a flip-flop of the
  unit (``-reference_pin``), credits inputs with the minimum delay that
  outputs guarantee (33 ps) with a hold uncertainty of 20 ps, and gives the
  86 ports of paths that cross two unit boundaries in one cycle their share
  of one cycle, from the whole-core timing at 32 ports (``crossing.txt`` and
  ``budgets.txt`` of ``make synth``). The crossbar's hook that raised the
  hold buffer limit is gone, and the layouts repair hold to 15 ps
  (``HOLD_SLACK_MARGIN``).
* Measured on this version: ``.ci/run`` passed in 3,476 s on two CPUs
  (commit 7584bbd), with every top-level list, the fast proofs and the
  planted faults (81 of 85 in play killed, the rest equivalent or waived as
  before). ``make formal`` passed as a whole in 660 s with two jobs (commit
  72d0838, whose RTL is this version's). ``make synth`` and ``make pnr``
  figures are in the README. Eight units were laid out again with the new
  budgets and meet setup and hold at both corners. The crossbar does not
  fit in memory at 8 ports and did not finish at 4.

Known issues added or changed by this version:

* The slice misses by 104 ps in its own ``make synth`` row under the new
  budgets. The statistics unit, the input buffer and the egress buffer were
  not laid out again. See the known issues table.
* ``make coverage`` and ``make gls`` were not run on this version.

Version 1.1
-----------

Version 1.1 registers the egress credit check. The ``ID`` register reads
0x454D0101. What changed:

* ``emb_rb_credit`` registers ``can_take`` in every cycle, one copy per
  reader (32 slices and the multicast scheduler). The interface
  specification states the new credit horizon of the snapshot, the multicast
  step and the issue (Eligibility, Requests, Multicast, Credit return,
  Resources that meet) and that the second issue after a commit is the first
  to use new credit reserves (Configuration timing). The reference model and
  the request builder testbench's model follow it.
* New top-level test ``credit_check_horizon``. It passes on the 8-port build
  against the model. It was not shown to fail on a model that reads the
  unregistered check.
* ``syn/model.tcl`` writes the unit timing models with OpenSTA's
  ``write_timing_model``.
* Measured on this version: ``.ci/run`` passed in 3,413 s on two CPUs
  (commit 746306f, before the new test), with every top-level list, the
  fast proofs and the planted faults. ``formal-valid-matching`` passed
  (207 s, commit 9703c95). ``make synth`` rows as in the README. ``make pnr``
  of ``emb_rb_credit`` met setup and hold at both corners.

Known issues added or changed by this version:

* The whole core at 32 ports misses the clock by 100 ps (``make synth``,
  unit ``emb_cioq_32p``) on the output flush pause net described in the
  README. Registering it per reader would move the cycle at which a pause or
  flush is seen and was not done.
* The crossbar at 4 ports (reduced size) met hold after clock tree synthesis
  with a hook that raises the resizer's buffer limit, but its detailed
  routing was stopped unfinished after 71 minutes (1,200 violations after
  four iterations). The input buffer and egress buffer layouts were not run
  again.
* ``make coverage``, ``make formal`` as a whole and ``make gls`` were not
  run on this version.

Version 1.0
-----------

Embrun-CIOQ 1.0 is the first release of the core. The ``ID`` register reads
0x454D0100 (identifier 0x454D, version 1.0), and ``sw/emb_cioq_regs.h`` gives
the same fields.

The release contains:

* the RTL in ``rtl/``, with one file list per supported build:
  ``emb_cioq.f`` (32 ports), ``emb_cioq_8p.f`` (8 ports) and
  ``emb_cioq_8p_lean.f`` (8 ports without multicast, statistics and SECDED);
* the interface specification, the microarchitecture guide, the test plan and
  the design-review findings in ``doc/``, and the C register header in
  ``sw/``;
* the testbench in ``dv/``: the transaction-level reference model and its
  self-test, the top-level tests, the unit testbenches, the SymbiYosys proofs,
  the coverage collection and the planted faults;
* the synthesis, layout and gate-level scripts in ``syn/``, the ``Makefile``
  and the CI entry point ``.ci/run``.

Every feature of the README's feature list is in the top level, wired, and
driven by top-level tests against the reference model. No test fails, and no
known issue corrupts data or hangs the core.

Build options
-------------

The top level ``emb_cioq`` takes these parameters. The three builds of the
file lists are linted and simulated against the reference model, and the
32-port and 8-port builds are synthesized. The proofs and the netlist test
run at 4 ports, and the unit testbenches at their own small sizes. No other
combination was checked for this release.

================ ======= ======================================================
Parameter        Default Meaning
================ ======= ======================================================
``NUM_PORTS``    32      Ports, a power of two from 2 to 32
``VOQ_CELLS``    1024    Cells per input buffer
``EGRESS_CELLS`` 128     Cells per egress buffer
``MCAST_EN``     1       Multicast queues, scheduler and replication
``STATS_EN``     1       Statistics counters
``ECC_EN``       1       SECDED on the cell and queue memories, poisoned cells,
                         input and output flushes and the error log
================ ======= ======================================================

Tools
-----

The release was checked with these tools. ``make lint``, ``make elab`` and
``make test`` need Verilator 5.040 or newer, slang and Yosys with
``read_slang``. The proofs need SymbiYosys with Yices and Bitwuzla.

=================================== ===================================
Tool                                Version
=================================== ===================================
Verilator                           5.052
slang                               11.0.0
Yosys (with ``read_slang``)         0.69
SymbiYosys                          0.68
Yices                               2.7.0
Bitwuzla                            0.8.2
Icarus Verilog                      13.0
OpenROAD                            26Q2
OpenSTA                             3.1.0
OpenROAD flow scripts, ASAP7        2026-06-09 (commit time of the
                                    installed flow)
GCC                                 12.4.0
GNU make                            4.4.1
Python                              3.11.7
=================================== ===================================

Measured figures of version 1.4
-------------------------------

The README gives the figures of version 1.4 in tables, each with the make
target that measured it and the commit it was measured on. This section
gives the conditions of those runs and how each figure came about. The
synthesis and timing guide (section Results) does the same for synthesis, layout and the
gate-level checks.

Targets
~~~~~~~

The target figures of two-plane operation under the occupancy weight are the
same as those of versions 1.1 and 1.2. The rows with plane 0 fenced and the
rows under the wait weight were measured over the same 20,000 slots after
2,000 of warm-up as the other targets.

Formal proofs
~~~~~~~~~~~~~

``make formal`` ran as a whole on 2026-12-22 on commit 2d14f87, whose RTL is
that of version 1.3. It ran as ``make -j2 formal`` on two CPUs beside
syntheses, coverage and CI on the machine's other CPUs, and took about 20
minutes. The proofs of the request slice were run again one at a time on
2026-12-23. ``formal-band2``, ``formal-class-rotation``,
``formal-service-bound`` and ``formal-valid-matching`` ran on commit 77ef5a1,
which has the RTL of version 1.4, and ``formal-emm`` and
``formal-diag-step``, whose engines the wait weight does not change, ran on
commit 7ad440b. The README gives the depths and times of those runs.

The matching, EMM, class rotation, service bound, conservation and order
harnesses leave the plane fence free to change at every commit (at every
issue in the buffer harnesses), never naming both planes. The second band,
class rotation and service bound harnesses also leave the weight and the four
wait thresholds free to change at every commit. Every property is also a
concurrent assertion in its unit or in the request builder, which the
top-level tests run at 8 and 32 ports. The test plan describes the harnesses
and their assumptions. The proofs that CI does not run take too long for its
two-CPU budget.

Planted faults
~~~~~~~~~~~~~~

A row's test is the smallest check that catches it: a unit testbench at 4
ports, the 64-cell input buffer testbench, ``test-top-mutant`` (a list of
top-level tests on the 8-port build), ``test-top-case-NAME`` (the one
top-level test ``NAME`` on the 8-port build) or a proof. A proof row runs the
proof itself where it finishes in a few minutes (``formal-secded``,
``formal-flush-hold``, ``formal-diag-step``, ``formal-class-rotation``,
``formal-service-bound``). For the others it runs a bounded check from reset
of the same harness and assertions, deep enough to reach its fault.

=============================== ==============================================
Bounded check                   Depth
=============================== ==============================================
``formal-valid-matching-bmc``   30 cycles
``formal-emm-bmc``              30 cycles
``formal-conservation-bmc``     8 cycles of the input buffer, 24 of the egress
                                buffer, with SECDED
``formal-order-bmc``            22, 24 and 4 cycles of the input buffer,
                                egress buffer and crossbar
=============================== ==============================================

The rows come from three draws with ``shuf``, each committed before its first
run: ``M01`` to ``M33`` over every unit, ``M85`` to ``M88`` over the output
flush unit, and ``M89`` to ``M118`` over the eleven files that had no rows or
were written after the first draw (see the test plan). The faults of the
proofs (``M70`` to ``M72``, ``M77`` to ``M84``, ``M119`` to ``M122``,
``M126``) were chosen by hand, one or more per proof. ``M123`` to ``M125``
and ``M127`` put the faults of first-draw rows whose lines were rewritten on
the lines that now do their jobs. ``M128`` to ``M130`` were chosen by hand
for the registered credit check and pause mask, each against the top-level
test written for it. In them every reader takes the credit check
unregistered (``credit_check_horizon``), every reader takes the pause mask
unregistered, and the fence copies load a cycle late (both
``pause_flush_phases``).

``M131`` to ``M142`` are the rows of single-plane operation and ``M143`` to
``M153`` those of the wait weight, each set drawn over its feature's new
lines (see the test plan). ``M153`` survived its first run against the wait
tests and runs against ``random_uniform_full``, which kills it. The wait
weight moved the lines of seven earlier rows more than the 50 lines that
``run.sh`` searches, or rewrote them (``M01``, ``M10``, ``M30``, ``M120``,
``M121``, ``M123``, ``M126``), so CI counted them as line gone. ``M154`` to
``M160`` put the same faults on the lines that now hold that text or do that
job, each against the test of the row it replaces.

The table has changed since the draws only in its tests, never in its
faults:

* Until version 1.4 the proof rows ran only outside CI, against the unbounded
  proofs, where a failed induction step counted as a kill. ``M79`` (a read
  that frees an input buffer cell counts the free cells down) and ``M84``
  failed only that way. A bounded run of ``M79`` reached step 24 of the 27 it
  needs in 31 minutes, so no proof trace shows it, and ``M79`` now runs
  against ``test-voq-cells64``, where the free-list assertion
  ``a_free_matches_parts`` fails on it. ``M84`` gives a counterexample at
  step 5 of ``formal-conservation-bmc``.
* ``M121`` (the age sweep never promotes) ran against the bounded check of
  the whole service bound with both engines (now ``formal-service-engines``),
  which is undecided on the unchanged tree, so it could not be killed there.
  It now runs against ``test-rb-p4``, whose ``promotion_at_limit`` case fails
  on it against the request builder's model.
* ``M70`` first stuck the engine's record of inputs taken by multicast at
  zero. That row was moved to the multicast scheduler's taken outputs before
  it had been run against its proof. ``M122`` adds the first fault back on
  its line and is killed.
* ``M72`` moved from the age-bound proof to ``formal-diag-step`` when that
  proof replaced it, and the simulation rows moved to the 4-port testbenches
  when those were added.
* ``M07``, ``M24`` and ``M29`` were killed before the error path rewrote
  their lines. They stay in the table as line-gone, and ``M31`` to ``M33``
  were drawn in their place. ``M123`` to ``M125`` now put the same faults on
  the lines that do those jobs today: the reset value of the statistics
  request (now ``stats_wait_q`` in ``emb_ctrl``), the counter row of a held
  statistics event (now ``held_row_q`` in ``emb_stats``) and the multicast
  window output (now in ``emb_voq_mcast_window``). All three are killed. No
  row has been removed.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

The CI run of version 1.4 was made on 2026-12-23 on a fresh clone of commit
711eeef with an empty HOME, pinned to two CPUs (``taskset -c 6,7``, so
``nproc`` gives two jobs). A whole-core synthesis, two layouts, coverage and
planted-fault runs shared the machine's other six CPUs and its memory. The
same steps took 3,970 s on 2026-12-22 for version 1.3 under the same kind of
load, and the landing CI of version 1.3 ran them in 1,554 s. Version 1.4 adds
ten 32-port tests (about 280 s of CPU), eleven planted-fault rows that each
rebuild the slice, and the seven rows added after this run (``M154`` to
``M160``), which were not in it. How much of the rise is the load beside it
was not measured, and ``.ci/run`` was not run again on an idle machine or on
the final commit.

The top-level builds split Verilator's generated functions at 3,000
statements (``--output-split-cfuncs``), because GCC spends far longer on its
evaluation functions of up to 24,000 lines than on the same code in smaller
functions. The 32-port build took 506 s with the split and 1,118 s without
it, each on two otherwise idle CPUs. Its runs took no longer than those of
the previous version's 32-port build (``promo_hot_spot`` and
``stats_counters``, each run twice beside the other on two CPUs).

Profiles of 32-port runs (``perf record`` on ``stats_counters`` and
``promo_hot_spot``) put about 91% of their CPU time in the Verilated core and
5% in Verilator's runtime, mostly the assertion controls that every
concurrent assertion reads and the queued writes to unpacked arrays. The
harness and the reference model took 4% to 5% before they were made to skip
empty queues and to build failure messages only on a failure, and take about
3% now. Measured in pairs on two CPUs at once, that change and dropping the
evaluation at the falling clock edge made 32-port runs 3% to 7% faster (2%
for a target run), and the model-only list runs in 60 s against 98 s.
Compiling the generated code at ``-Os`` instead of ``-O2`` ran
``promo_hot_spot`` 23% slower in the same kind of pairs. The four target runs
take about half of the 32-port runs' CPU time.

Coverage
~~~~~~~~

The 32-port build was left out of the coverage run of version 1.4 to save its
hour of build and runs. A point is one place in an RTL source, hit when any
run hit it. The report fails on an unhit point that no exclusion names. In
that run the report stopped on exclusions whose lines the wait weight had
moved in the package, the control block, the request builder and the egress
scheduler. Those entries were moved to the lines that now hold their text,
entries were added for two assertion helpers of the slice, and the report was
run again on the same merged data.

The raw figures of ``emb_pkg``, ``emb_secded_enc``, ``emb_secded_dec``,
``emb_stats``, ``emb_request_builder`` and ``emb_egress_buffer`` sit below
the target because of constant functions that run only at elaboration,
``if`` arms whose only statement is ``return`` (which Verilator does not
count), blocks that Verilator counts only before reset, and assertion helpers
that are set only when their assertion fails.

The tests and the report took 469 s, and the whole run about 11 minutes of
wall time with ``JOBS=2`` on CPUs shared with synthesis, layout and mutants,
builds included. ``make coverage`` runs outside CI, because it does not fit
CI's budget for two CPUs beside the other checks.

Measured figures of version 1.0
-------------------------------

The README of version 1.0 gave every figure of that release with the make
target that measured it. They were measured on 2026-12-22 on these commits. The RTL of
93bf61f and fb7420e differs from the release only in comments and in the
defaults of the control block's build enables, which the top level sets,
and every later commit has the release RTL.

=================================== ============================ ===============
Figures                             Target                       Commit
=================================== ============================ ===============
Throughput, latency ratio and       ``make test`` (``test-top``, e768fcc
zero-load latency at 32 ports       in ``.ci/run``)
Planted faults, 78 of 82 killed     ``make mutants`` (in         e768fcc
                                    ``.ci/run``)
CI run time on two CPUs             ``.ci/run``                  e768fcc
Proofs, depths and run times        ``make formal``              93bf61f
Coverage per unit and functional    ``make coverage``            5f413fb
bins
Synthesis of every unit and of the  ``make synth``               93bf61f, fb7420e
whole core at 8 and 32 ports
Layout of seven units               ``make pnr``                 93bf61f, fb7420e,
                                                                 5f413fb
Layout of the statistics unit at 4  ``make pnr``                 52eeab8
ports
Netlist test, lean build at 4 ports ``make gls``                 5f413fb
=================================== ============================ ===============

The layout of the egress scheduler is from 2026-12-21, on commit 0634647,
whose unit RTL is the release's but for comments. It was timed again at
both corners on 2026-12-22. The runs that missed (input
buffer, crossbar, egress buffer) and the bounded check
``formal-service-engines`` were not repeated.

Known issues
------------

Each known issue gives its reason and the test, proof or run that shows it.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Issue
     - Reason
     - Shown by

   * - **Function and statistics**
     -
     -

   * - Output flush drops share counters 20 to 23 with poison drops
     - Each output keeps 11 counter rows, and its counter frame has no free sum turn for four more, so the cells an output flush counts are added to the output drop counters of their class. Software tells the two apart by ``IRQ_STATUS.POISONED`` and ``IRQ_STATUS.OUTPUT_FLUSH``.
     - The output flush tests (``output_flush_link`` and the others) check each class's output drop counter against the cells the output lost and against the model

   * - No test reaches an output drain whose last condition is the class queues
     - ``random_port_discard`` reached this bin of ``cg_out_drained`` by chance until the credit turn changed the timing of its traffic. No directed test sets up an output whose class queues empty after every other condition of its drain.
     - ``make coverage`` on commit 803dfa0 (README, Coverage)
   * - Two cases of the credit turn have no directed test
     - No top-level test is written for the second cell of a pair withheld from an input that does not own the turn, or for an owner whose head is in the other bank from the last free credit. Both are checked only where the random top-level runs meet them, in lockstep with the model.
     - The random top-level tests
   * - Multicast queues have no service bound
     - They are not aged, and multicast has precedence over unicast and higher multicast classes over lower ones, so a low multicast class can wait without limit under higher-class multicast load.
     - The interface specification states it (Age promotion); no test bounds a multicast wait

   * - Per-queue descriptors are flip-flops
     - About 51 bits per queue in every input buffer and 29 bits per queue in the request builder (10 of them the arrival stamp), which costs area.
     - ``make synth``, unit rows ``emb_voq_buffer`` and ``emb_rb_slice``

   * - Three later features of the requirements are not built
     - In-band queue-depth telemetry, variable-length packet segmentation and reassembly at the ports, and the multi-chip fabric mode with cell resequencing are not in the RTL.
     - None

   * - **Tests and proofs**
     -
     -
   * - Parts of port disable are checked only through the model
     - No test sends a multicast cell with disabled outputs that is then cut short by a framing error, cancelled by an input flush or dropped at admission, each of which must count no copy drop. The statistics unit's own testbench ties the copy drop input to 0, so counters 32 to 35 are checked only by the top-level tests.
     - ``disable_mcast_copies``, ``random_port_disable``, ``test-model``

   * - The free list's write bypass is reached rarely
     - A read of the word still in the write register of an input free list takes it from a bypass register. With the bypass disabled in a copy of the tree, ``test-voq-cells64`` failed only at cycle 281,507, through ``a_fetch_matches_list``, a simulation-only check. No directed test or cover point reaches the case, and the buffer proofs use a RAM stand-in that returns any word, so they do not look at the pin registers.
     - ``test-voq``, ``a_fetch_matches_list``

   * - The slice's handover checks are simulation only
     - ``a_match_next`` and ``a_matched_state`` are not compiled into the proof models, which instead assume that the issued output equals the one handed over the cycle before. The engine's unit testbench does not compare ``match_output_next_o`` with the next cycle's ``match_output_o``.
     - ``a_match_next`` in every top-level test, ``test-rb``

   * - ``$stable`` in a consequent can fail falsely under Verilator 5.052
     - ``a_read_held`` written with ``$stable`` failed at the first read after reset with both registers unchanged. It now compares with a history register. Other assertions that use ``$stable`` or ``$past`` in a consequent were not reviewed for the same effect.
     - ``random_uniform_full`` seed 3 at 8 ports


   * - The holds that keep a second input flush from starting in ``D+1`` to ``D+9``, and a second output flush in ``E+1`` to ``E+20``, are not exercised in simulation
     - No queue word of the port is read in those cycles, so no test can reach either hold without forcing a report.
     - ``formal-flush-hold`` proves both holds on the flush units with free reports, and ``emb_voq_flush`` asserts the input hold in every simulation

   * - Some output flush corners are reached only in the model self-test or by chance
     - The top-level tests start every output flush from a held queue or a free list with a known arrival, so a poisoned cell arriving in the flush and a ``FLUSH_OUTPUTS`` bit set and cleared in one cycle are not forced. The model does not predict when a free-list word is read, so the cycle ``E`` of a free-list flush is taken from the core, and for an egress link entry the harness checks only that ``E`` comes no later than two cycles after the start of its copy. The harness fails a test in which the core flushes a port where no error was planted.
     - ``make test-model`` works the poisoned arrival by hand; ``output_flush_free_list`` and ``output_flush_link``

   * - Some error-log and status checks are loose
     - The model treats the error log and the corrected-error status as unknown where the specification leaves the order of queue-word reads to the design (free-list positions, the egress link word of a started cell), and the tests check those fields themselves.
     - The order of errors found in one cycle is checked only by ``make test-stats``

   * - No top-level test looks at a cell with a bad CRC while it is allocated
     - Such a cell is allocated before its CRC result and released one cycle later, so it counts in the occupancy and the free cells for one cycle. No top-level test checks its effect on ``ingress_xoff_o``, its release in the first cycle of a flush, or a free-list error found at its allocation.
     - ``make test-model`` checks the allocation and release in the model; ``header_errors`` sends such cells with the input buffer's assertions on

   * - The buffer proofs do not release a cell right after its allocation
     - The input buffer harness releases a cell only when none was allocated in the cycle before, which is the framing-error release, so the release of a cell that fails its CRC is not in ``formal-conservation`` or ``formal-order``.
     - Only the top-level tests run that path (``header_errors`` and the statistics tests), with the conservation assertion on

   * - The drain proofs take their neighbours' signals as free inputs
     - ``formal-drain-status`` takes the registered vectors of the ingress ports, input buffers and egress buffers as free inputs, and ``formal-owed-copies`` proves the owed counts of one input with 3-bit counters (``VOQ_CELLS`` 4). The buffer's ``holds_unicast`` vector and the three signals of the discard units are checked only by simulation (``a_holds_unicast`` and the top-level tests), and the egress buffer proofs run with the discard tied off, so no proof covers the output sink.
     - ``formal-drain-status``, ``formal-owed-copies``; the drain and discard tests

   * - Cell order is proved to a depth, not unbounded
     - No induction lemmas were written for the order properties. The input buffer's order proof runs without multicast.
     - ``formal-order``: 32 cycles of the input buffer, 40 of the egress buffer; ``a_pop_in_order`` checks multicast order in simulation

   * - The 512-bit SECDED width is proved in steps
     - The solver proves clean words of any data and single and double errors of the zero word. The step to any data rests on the linearity of the syndrome and parity, argued from the decoder's exclusive-OR sums and not proved.
     - ``formal-secded``, task ``w512``

   * - The service bound proof rests on an argued step
     - The proof replaces the engines with a free matching limited by the assumption ``l_diag_issue``, which the test plan derives from ``a_diag_step`` and ``a_work_kept`` and the top level's wiring without a tool. The bounded check with both engines stays undecided at cycle 161 of 200 after 43 minutes. The proof covers 4 ports with the reset thresholds and caps.
     - ``formal-service-bound``, ``formal-diag-step``; ``formal-service-engines`` (undecided)

   * - Output flushes in odd phases are reached only in the model-only build
     - ``pause_flush_phases`` starts each output flush from a held egress link entry, which is read when a cell starts, in an even cycle, so on the RTL the first flush cycle ``E`` falls in phases 0, 2, 4 and 6 only. The model-only build starts flushes itself in the odd phases too. Copies of the model that see the pause a cycle early or late, or load the fence a cycle late, each failed the test on the RTL build.
     - ``pause_flush_phases``, ``make test-model``

   * - The promotion tests do not reach the old starvation pattern
     - With the diagonal taken out of a copy of the model, no promotion test exceeded the bound, so traffic was not shown to drive the engines into the pattern that the diagonal removes. Only ``promo_classes_one_pair`` comes near the bound (126 of 133 slots at 32 ports).
     - ``promo_diag_pattern``, ``promo_classes_one_pair``

   * - The 48-bit counter wrap is not tested
     - Reaching it takes 2^48 events, and no register presets a counter.
     - None

   * - The reset synchronizer has no assertion
     - An assertion on its stages fired at time 0 on the random initial state before any reset, so it was removed.
     - ``reset_under_load``, ``power_up_reset`` and every reset test check it at the ports

   * - Four assertions restate the logic they check
     - ``a_drop_own_bank`` and ``a_queue_valid_count`` of ``emb_egress_buffer``, ``a_flush_reset_in_flush`` of ``emb_egress_flush`` and ``a_report_counts`` of ``emb_voq_flush`` compare signals that are built from the same source, so they fail only if that logic is edited. Two of them serve as induction lemmas of the buffer proofs.
     - Reading of the RTL; ``formal-conservation`` and ``formal-flush-hold`` use them

   * - Some unit testbench checks read only their model
     - Directed checks in the request builder testbench (``reserve_raise``, ``single_cell_twice``, ``flush_promoted``, ``sticky_wrap``) and the engine testbench's scene check look at the model's state. The design is compared with the model in every cycle of the same runs.
     - ``make test-rb``, ``make test-engine``

   * - The register header check leaves out field masks
     - The top-level testbench compares every offset, reset value, interrupt bit, statistics constant and ``ID`` field of the header with its register map at compile time, but not the masks and shifts of the other fields.
     - ``apb_registers`` and the header's static checks in the top-level testbench

   * - The request builder and multicast unit testbenches draw their seeds through ``std::hash``
     - The seed of a named test depends on the C++ library, so a run is repeatable only with the same library.
     - ``make test-rb``, ``make test-mcast``

   * - The harness's check that nothing is driven on a fenced plane is loose
     - It fails a beat on a plane that every issue step of the 16 cycles before had fenced, a window wider than the pipeline needs. Only ``plane_fence_move`` checks the tight rule (no beat on the newly fenced plane from 12 cycles after the copy). The dequeue sequencer asserts that a plane carries beats only when its transfer named it.
     - ``plane_fence_move``; ``a_plane_named`` in every test

   * - The strong egress isolation property is proved, not simulated
     - That every bank write is a real cell's row on its schedule, with no bit of a discarded beat, is checked by ``formal-plane-isolation`` with the fence free at every issue. In simulation the egress buffer asserts the discard at the bank steering only (``a_out_of_use_not_steered``). A plane in use that carries a wrong beat is outside single-plane operation and no check covers it.
     - ``formal-plane-isolation``; ``plane_fenced_beat``

   * - A branch arm of the slice that its assertion rules out is counted by the request builder's unit testbench
     - The arm of ``emb_rb_slice`` that sets ``wait_band2_apart`` counted 3,483 evaluations in ``make test-rb``'s coverage build, while ``a_wait_band2_follows``, which fails when that flag is high at a clock edge, never failed there or in any top-level run. The evaluations are ones that the assertion does not sample; which inputs of the unit testbench cause them was not found out.
     - ``make coverage`` (merged data, ``emb_rb_slice`` line 625)

   * - The gate-level check runs no single-plane test
     - A netlist build keeps neither ``plane_valid`` nor a forceable ``egress_beat``, so the harness fails any fenced test on it, and ``make gls`` runs two tests of two-plane operation.
     - ``make gls``

   * - Two planted faults are proved equivalent under stated conditions
     - ``M131`` is checked without SECDED (its register does not feed the decoder, and with SECDED the check times out), and both ``M131`` and ``M135`` start both copies from the same power-up state of their registers without reset, which the RTL does not rely on.
     - ``dv/mutants/equiv/M131.sby`` and ``M135.sby`` through ``make mutants``

   * - Some port disable checks rest on the model alone
     - In the random tests the drained bits are checked cycle for cycle against the model and against the harness's rules (a bit only while disabled, sticky, nothing sent after it), not against a due cycle of the test's own. ``discard_flush_same_cycle`` depends on a run repeating exactly after a reset. The harness's path for a cell that a discard ends in the cycle of its framing-error beat is reached by no test.
     - ``random_port_drain``, ``random_port_discard``, ``discard_flush_same_cycle``

   * - A checker of the slice is evaluated where its assertion does not fail
     - The helper of ``a_class_rotation`` in ``emb_rb_slice`` is reached 630 times in the request builder's unit testbench, which passes with assertions on; the cause was not traced.
     - ``make coverage`` (``test-rb``)

   * - A discard does not end a wait on ``m_axis_tready_i`` inside a started cell
     - A discarding output sends a cell it has already started in full, so a downstream device that holds ``m_axis_tready_i`` low keeps up to two started cells, and the output's drain, waiting.
     - The interface specification states it (Port disable, Discard at the output); no test holds ``tready`` low at a discarding output

   * - The lean build counts no cell dropped at a discarding output
     - Those drops go to statistics counters 20 to 23, which the lean build does not have, and no direct register counts them.
     - The register map of the lean build (interface specification, Registers)

   * - A discard ends a cell in progress no sooner than 7 cycles after its beat 0
     - The statistics unit takes one input event per port in 6 cycles, so the count of an ended cell must come 6 cycles or more after the previous cell's enqueue notice. The specification states the rule (Port disable, Discard at the input).
     - ``discard_back_to_back``

   * - **Timing and layout**
     -
     -

   * - The input buffer has no routed layout on its current RTL, and its row path misses after global routing
     - Every pin of the cell banks, of the link memories' write ports, of the free lists' RAMs and of the fanout RAMs comes from a register of the buffer loaded a cycle ahead, and the pop selects among registers. On commit c79abd3 the layout passed global routing with the pop path met (+0.8 ps) and no free-list RAM pin failing, but 11 endpoints missed setup at the slow corner, worst by 316.5 ps (TNS -1,615.4 ps), on the path from ``row_data_next_i`` through the row's SECDED encoder to the row code register. About 760 ps of that path is buffered wire between the input pins and the encoder, and the input carries its share of a cycle that crosses the ingress port and the buffer. Detailed routing was stopped at its start, because it needs about 21 GB. This was the second layout of the registered pins (the first, on commit 49de185, missed by 68.1 ps on the pop path after global routing), so the miss is listed. A register between the ingress port and the encoder would move the row write of a beat accepted in an odd cycle by two cycles, which the interface specification and the model would have to follow. Pin constraints were not tried. The last routed layout (commit 8b648ef) missed by 23.3 ps.
     - ``make pnr PNR_UNITS=emb_voq_buffer`` (commits c79abd3, 49de185 and 8b648ef)

   * - Units that version 1.8 changed keep layouts of earlier RTL, and the whole core was not synthesized on it
     - The egress buffer (the output sink) needs about 20 GB for its detailed routing and could not run beside the other work of the version. The statistics unit was not laid out in the time left. The top level gained the drain units, but ``make synth`` of the whole core at 8 and 32 ports was not run, so the shared port budgets of the new top-level signals were not derived again; the new units have no path from input to output.
     - ``make pnr`` (README, Layout), ``make synth SYNTH_UNITS=emb_cioq_8p`` and ``emb_cioq_32p`` (not run)

   * - Eight units have no layout against the setup uncertainty
     - The constraints charge the 20 ps skew between two units' clock trees to setup since the changes after version 1.8. The egress scheduler, the multicast scheduler, the control block, the credit unit, the slice and the match engine were laid out against them and meet setup and hold at both corners. The other rows of the README were timed with the skew charged to hold alone, so each has 20 ps less setup slack on the current constraints than it shows: the input port, the dequeue sequencer, the two drain units, the crossbar and the statistics unit at 4 ports, the input buffer and the egress buffer. The whole core was not synthesized again.
     - ``make pnr`` (README, Layout)
   * - The shared budgets come from an approximate build
     - The budgets of the 84 ports on paths that cross two unit boundaries are taken from the whole core at 32 ports timed from unit models, with nets between units unbuffered. The slow edges of those nets are counted in the parts before and after a unit, and the models ignore input slew.
     - ``make synth SYNTH_UNITS=emb_cioq_32p`` (``budgets.txt``), ``syn/constraints.sdc``

   * - The 32-port timing is approximate
     - The whole 32-port core is timed from a Liberty model of each unit. Nets between units are unbuffered, the model delays ignore input slew, and hold is not checked at the top level.
     - ``make synth SYNTH_UNITS=emb_cioq_32p``

   * - The whole core is not laid out
     - At 8 ports the core is about 1.15 million cells with 336 RAM macros, beyond what the machine used can route, so ``make pnr`` lays out units, the crossbar and the statistics unit at 4 ports. The input buffer has no routed layout on its current RTL (the entry above).
     - ``make pnr``; the README's Layout section gives each unit's best figures

   * - The statistics unit keeps a layout made with the 1.1 budgets
     - The statistics unit was not laid out again with the reference pin, the shared minimum delay and the budgets of paths that cross two unit boundaries, which cost the eight units laid out again between 90 and 1,100 ps of setup slack.
     - ``make pnr``; the README's Layout table, column Port budgets

   * - The netlist test sends unicast traffic only
     - ``make gls`` passes on the lean build and the default build (multicast, statistics and SECDED) at 4 ports on version 1.7, and on the default build at 2 ports on version 1.6, but its two tests send unicast cells and write no ``PORT_DISABLE``, so the multicast logic of the default netlist is not exercised, and no netlist run has SDF timing. The 8-port and 32-port builds were not run as gates.
     - ``make gls``, ``make gls GLS_BUILD=default GLS_PORTS=2`` and ``GLS_PORTS=4``; on version 1.8 only the lean build at 4 ports

   * - **Flow**
     -
     -

   * - ``make formal`` and ``make coverage`` are not in CI
     - They took 26 and 34 minutes with two jobs, beyond CI's budget beside the other checks. CI runs the four fast proofs and bounded checks of the other harnesses for the planted faults.
     - ``.ci/run``

   * - ``.ci/run`` is over its 100-minute limit for two CPUs
     - On a fresh clone of commit 77ffa9f pinned to two CPUs, with nothing else running, it took 6,121 s (102.0 minutes): 3,180 s for lint, elab, test and the fast proofs and 2,941 s for the planted faults. The earlier runs, on commits 82ede98 (6,261 s) and 9c78225 (6,434 s) and on version 1.8 (6,092 s), were measured beside other jobs. This is the fourth measured miss and the best figure, so it is listed. Most of the remaining time is simulation and proof that each check needs: the reads of every statistics counter at the end of many 32-port tests (about 21 s a test, six wait states per read), the four 20,000-slot target runs (about 250 s of CPU each on that day, and 773 s for ``target_uniform`` alone on one CPU on 2026-12-26), the builds of the planted-fault copies and the unchanged-tree baselines of the proof rows (417 s for ``formal-service-bound``). After the credit turn per output and class and the pool turn per output and bank, a run on a fresh clone of commit a3a9fe8 pinned to two CPUs passed in 14,439 s (240.7 minutes): 8,611 s and 5,828 s for the two steps, with the proof baselines at 651 s and 623 s. The machine ran slower than for the 77ffa9f run (the 32-port test binary of commit bfc4a9b ran ``zero_load_latency`` in 17 s that afternoon and in 24.1 s that night), and side by side on one CPU each the new RTL took 270 s against 240 s for ``target_uniform`` with 4,000 measured slots. Every top-level run now has a wall-clock limit of one hour, because two of the target runs took longer than the earlier 900 s.
     - ``.ci/run``; README, CI run time

   * - ``.ci/run`` does not install the EDA tools
     - It installs make, g++, Python, Perl and ccache when they are missing, but Verilator 5.040 or newer, slang, Yosys with ``read_slang``, SymbiYosys, Yices and Bitwuzla are not packaged at those versions by the distribution, so it stops with a message when one is missing.
     - ``.ci/run``

   * - The coverage report does not fail on a missing functional bin
     - ``dv/coverage/report.py`` fails on line and branch points below the target but only lists covergroup bins that no test hit, so ``make coverage`` passes with bins missing. Version 1.8's figures were measured without the 32-port build.
     - ``make coverage``; README, Coverage

   * - A layout started again after a configuration change reuses the old floorplan
     - ``syn/pnr.mk`` runs a unit again when its configuration changes but does not clear the unit's folder, and the flow then takes its earlier floorplan results. The second start of ``emb_port_drain`` failed the same way as the first until its folder was deleted by hand.
     - ``make pnr PNR_UNITS=emb_port_drain``

   * - A layout is not redone after an RTL change
     - ``make pnr`` keeps a unit's layout until its configuration or the flow scripts change. The results table gives the RTL commit of each row.
     - ``make pnr``
