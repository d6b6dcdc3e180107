Top-level test plan
===================

The top-level testbench runs the Verilated core and the reference model in
lockstep. In every cycle the same inputs go to both, and every output that the
model predicts is compared: ``s_axis_tready_o``, ``m_axis_tvalid_o`` and, while
it is high, ``m_axis_tdata_o``, ``m_axis_tlast_o`` and ``m_axis_tuser_o``,
``ingress_xoff_o``, ``prdata_o``, ``pready_o`` and ``pslverr_o`` in access
phases, both interrupts, and the issued matching at the ``issue_valid``,
``issue_xfer`` and ``issue_mcast`` observation points. The first mismatch ends the test with its
cycle, slot, phase, signal, expected value and seen value.

A scoreboard written without the model checks the same run again:

* every delivered cell was accepted, is bit for bit the cell that was sent,
  and is delivered once, on the port its header names, and a multicast cell
  once on every port of its bitmap;
* the cells of every flow (input, output, class) leave in order;
* every issued matching pairs each output with at most one input, moves at
  most two cells, and is issued exactly in phase 1 of every slot from slot 2;
* no flow delivers more cells than were issued to it, and after a drained run
  issued and delivered counts are equal;
* after a drained run every accepted cell was delivered or counted as an
  admission drop, and every drop counter read over APB equals the errors the
  testbench injected and the admission drops the model reported;
* after a drained run the copies offered to every output (each bitmap bit
  of a cell, or its unicast output) equal those delivered there plus those
  removed from a fanout, dropped for a disabled output, dropped at
  admission, dropped in an input flush, cancelled with their cell by a
  discard at its input, dropped at a discarding output or lost to a flush
  or a poisoned row. The destination drop counter also holds the cells dropped for a
  disabled output, ``DISABLED_DROP`` holds the removed copies of its input,
  and, with statistics, counters 32 to 35 of every input hold them per
  class;
* egress beats stay stable until accepted, and ``tlast`` is on beat 7 only;
* every issued cell names the plane that the fence of its issue cycle gives
  it (the bank it is read from in two-plane operation, the plane in use while
  a plane is fenced), no pair moves two cells while a plane is fenced, and a
  transfer that moves nothing names no plane;
* no input drives a valid beat into a plane (``emb_cioq.plane_valid``) that
  every issue step of the 16 cycles before had fenced. A transfer issued in
  cycle ``y`` puts its beats on a plane after ``y`` and before its arrival
  window ends in ``y+16``, so the window holds every issue that can own a
  beat whatever the depth of the dequeue pipeline. Before the first issue
  after a reset no plane is in use, and any beat fails.

The harness keeps its own record of ``PORT_DISABLE`` from the writes that
complete without ``pslverr_o``, each holding from the cycle after its access
phase, and notes the value of the cycle in which each cell's beat 0 is
accepted. It checks every verdict of the model against that value: a
unicast cell for a disabled output, or a multicast cell whose every output
is disabled, is a destination drop, and an accepted multicast cell loses
exactly its disabled outputs. It fails a run in which an input accepts a
beat 0 in the cycle after one in which its bit was set, because the input
stops at the cell boundary before that beat.

The harness keeps a record of ``PORT_DISCARD`` in the same way. A port
discards in a cycle when both of its bits were set in the cycle before, and
the harness fails a run in which the model ends a cell at an input, or drops
a copy at an output, that does not discard by that record. A cell that a
discard ends before its terminating beat is paired with the model's verdict
in its counting cycle, and its remaining beats up to ``tlast`` are sent as
beats of no cell. The testbench can stop an upstream device before a chosen
beat of a cell, so that the cell stays in progress. The harness also checks
that a discard ends a cell in the first cycle in which its input discards and
its beat 0 is seven or more cycles old.

Every read of ``PORT_IN_DRAINED`` and ``PORT_OUT_DRAINED`` is checked
against the rules of Drain status that need no model. A bit reads 1 only
while its port is disabled, and once it has read 1 it reads 1 until the port
is enabled again. When a read set up in cycle ``s`` finds a bit set, no issue
step from cycle ``s-22`` on has issued a cell of that input, or a cell or
copy to that output, and that output has had no beat 7 accepted and dropped
no copy from cycle ``s-3`` on. None of these may happen later while the port
stays disabled.

The harness keeps its own record of the fence for these checks. It loads
``plane_fence_i`` (3 as none) at the end of cycle 0, follows the
``PLANE_FENCE`` and ``CTRL.COMMIT`` writes that complete without
``pslverr_o``, and copies the shadow value at the end of the first phase-7
cycle after the commit write, as Configuration timing states. A write of 3
that completes without ``pslverr_o`` fails the run.

A watchdog fails a test when a cell stays inside the core longer than its
bound or when a run does not drain. The bound is 20,000 cycles, 200,000 in the
target and deficit round robin runs, and off in the tests that pause or stop an
output.

Running the tests
-----------------

``make test-top`` builds the 32-port core with the testbench and the model
into ``build/top/obj`` and the same core at 8 ports into
``build/top/obj_8p``. Every test runs on the 8-port build, with results in
``build/top/8p``. The 32-port
build runs the tests listed in ``TOP_32_TESTS`` (``dv/top/build.mk``), with
results in ``build/top``, as many at a time as ``JOBS``. The core starts from
random initial state (``+verilator+rand+reset+2``) with assertions on. Each
test prints its progress and ends with ``PASS`` or ``FAIL``. The run prints one
line per test with its time, the target figures (also written to
``build/top/targets.txt``) and a final ``N passed, N failed`` line. Tests
choose their ports so that they use the same ports at 32 ports and distinct
ports at 8, and the harness fails a test that names a port outside the build.

The 32-port list holds the target runs, which the requirements measure on the
32-port build, and every test whose outcome depends on the port count:

* the random runs, which load every input and output and so exercise the
  32-input grant and accept arbiters, their pointers, every request builder
  slice and every crossbar lane;
* the multicast tests whose bitmaps use bits 8 to 31 (``mcast_broadcast``,
  ``mcast_vs_unicast``, ``mcast_no_credit`` and the random multicast runs);
* the age promotion runs whose bound grows with the port count
  (``promo_many_inputs``, ``promo_beside_heavy``, ``promo_diag_pattern``,
  ``promo_hot_spot``, ``promo_classes_one_pair``) and the runs that compare
  every matching with the model while caps and thresholds change
  (``threshold_rewrite``, ``promo_threshold_rewrite``), since caps cut phases
  short more often at 32 ports;
* ``turn_credits_plentiful``, whose bound grows with the port count and whose
  inputs, every one of the build, are promoted together and share one turn;
* the register, statistics and error tests, which read per-port registers and
  counters of ports above 7 and log ports above 7 (``apb_registers``,
  ``apb_read_strobes``, ``apb_read_wait_data``, ``header_errors``, the ``stats_`` tests but
  ``stats_build_off``, and every memory-error, poison, input flush and output
  flush test but ``pause_flush_phases``, which uses its flushes only as a
  fence);
* the coverage tests that toggle every port bit, send multicast fanouts of up
  to 32 copies, place errors at the first, a middle and the last port, or
  drive every engine iteration in every band (``cov_port_toggles``,
  ``cov_mcast_fanout``, ``cov_memory_positions``, ``cov_free_list_positions``,
  ``cov_engine_iterations``, ``cov_bands_iterations``);
* ``reset_under_load`` and ``power_up_reset``, which check every port's ready
  in the first cycle after reset;
* ``plane_single_every_output``, which sends cells of both input banks
  through the plane in use to every output, so that every crossbar lane, the
  bank bit of every lane and the egress isolation of every output are run,
  and ``random_plane_fence``, which changes the fence under random load on
  every port, for the same reason as the other random runs. It runs 300
  slots on each seed to keep the 32-port run short;
* the wait weight runs that load every port (``wait_uniform_95`` to
  ``wait_bursty_80``, ``random_weight_switch``), for the same reason as the
  random runs, ``wait_switch_mid_matching``, which checks the issue at each
  commit boundary on every pair that the engines matched, as
  ``threshold_rewrite`` does, and ``wait_promotion`` and
  ``wait_service_bound``, whose bound grows with the port count;
* the port disable tests whose outcome depends on the port count:
  ``disable_mcast_copies``, whose bitmaps use bits 8 to 31,
  ``disable_all_but_two`` and ``drain_all_but_two``, which write every bit
  of ``PORT_DISABLE``, read every input's drop counters and, in the second,
  every drained bit, ``random_port_disable``, ``random_port_drain`` and
  ``random_port_discard``, for the same reason as the other random runs, and
  ``drain_corner_link_residue``, which flushes input 7 and logs it, as the
  flush tests do.

The other tests check one queue, one output or a few low ports, and their
outcome is the same at any port count, because no timing in the interface
specification depends on it:

====================================================== ===========================================
Tests run at 8 ports only                              What they check, and why 8 ports suffice
====================================================== ===========================================
``single_cell``, ``pair_in_order``,                    One queue between one input and one output.
``burst_empty_queue``, ``burst_framing_error``,        The engines see a single request, and bank
``single_cell_two_engines``, ``two_cell_no_arrivals``, alternation, pairs and zero-count matches are
``one_credit_left``                                    per queue.
``ingress_gaps``, ``egress_stalls``                    Handshakes of each port (``tvalid`` gaps,
                                                       ``tready`` stalls), the same logic on every
                                                       port. Wide arbiters under load are run at 32
                                                       ports by the random runs.
``isolated_cells``, ``pause_high_class``,              Credits, reserves and pauses of one output,
``paused_class_pool``, ``reserve_raise``               which are per output and class.
``mcast_paused_output``, ``mcast_alternating``,        Residues and multicast order on outputs below
``mcast_reset_residue``, ``mcast_build_off``           8. Bitmap bits 8 to 31 are run at 32 ports by
                                                       the tests listed above.
``promo_pointer``, ``promo_lone_cell``                 Promotion of lone cells of inputs 1 to 3 and
                                                       of one queue, against a bound computed for the
                                                       build.
``promo_scarce_credit``, ``turn_three_inputs``,        The turn and the credit check of one output
``turn_pool_one``, ``turn_pool_two``,                  and class with inputs below 8. The turn is
``turn_owner_flushed``, ``turn_promoted_ahead``,       kept per output and class, its search from
``turn_mcast_last_credit``                             ``t+1`` meets the same inputs in the same order
                                                       at 32 ports, and the bounds are computed for
                                                       the build. ``promo_scarce_credit`` takes about
                                                       two minutes at 32 ports.
``drr_shares``, ``drr_strict``, ``drr_xoff``,          Class scheduling inside one egress port, which
``drr_weight_rewrite``                                 has no port-count parameter.
``stats_build_off``                                    Eight cells and the statistics registers of
                                                       the build without statistics.
``apb_held_across_reset``                              An access set up in reset is not decoded,
                                                       whatever the port count.
``cov_commit_cycles``, ``cov_config_limits``           Commit timing against the engines' cycles and
                                                       register values out of range, which no port
                                                       count changes.
``cov_free_list_skid``                                 Framing releases meeting read frees in one
                                                       input's free list.
``cov_pause_at_issue``                                 Credits and a pause of one output and class.
``pause_issue_phase``, ``pause_square_waves``,         A pause of one output and class against cells
``pause_pattern_sweep``, ``pause_odd_cycles``          of inputs below 8. The pause mask, the issue
                                                       pause and the egress samples are kept per
                                                       output and class and count cycles of the
                                                       slot, which no port count changes.
``plane_fence_full_load``, ``plane_fence_move``,       The fence is one field for the whole core, and
``plane_fence_threshold_rewrite``,                     the drain and its status bit follow fixed
``plane_fence_register``,                              cycles of the slot. Load on 8 ports fills
``plane_fence_reset_load``                             both planes as it does on 32.
``plane_fence_mcast_residue``                          A residue held at output 4 below 8.
``plane_fence_input_flush``,                           The flush tests they run at 32 ports already
``plane_fence_output_flush``                           cover the per-port logging and counters, and
                                                       the fence changes they add are global.
``plane_fenced_beat``                                  Egress isolation of one output and its two
                                                       planes. Every output's isolation is run at
                                                       32 ports by ``plane_single_every_output``.
``plane_corner_two_engines``,                          The corner cases of the requirements, which
``plane_corner_one_credit``,                           run at 8 ports as their two-plane forms do,
``plane_corner_reset_load``                            except that the ready check in cycle 0 of
                                                       every port runs at 32 in ``reset_under_load``.
``wait_hot_pair``, ``wait_issue_empties``              One pair, whose bands and second band are kept
                                                       per queue.
``wait_long_pause``                                    Five low inputs and one output, against a bound
                                                       computed for the build, as ``promo_lone_cell``.
``wait_plane_fenced``                                  The fence is global and the single-plane second
                                                       band is per queue. The wait bands under load on
                                                       every port of the 32-port build are run by the
                                                       wait load runs.
``pause_flush_phases``                                 The pause mask and the flush fence are kept
                                                       per output and class, and the horizons it
                                                       checks are cycles of the slot, so no number it
                                                       expects depends on the port count. It drives
                                                       one input and one output below 8 and reads no
                                                       per-port register.
``disable_idle_port``, ``disable_loaded_input``,       One or two ports below 8. The stop flag, the
``disable_loaded_output``, ``disable_cell_states``,    header check's mask and the copy drop count
``disable_own_traffic``                                are per port and follow the same cycles at
                                                       every port, and every bit of the register is
                                                       written at 32 ports by the three tests listed
                                                       above.
``disable_input_flush``,                               The flush tests they wrap run at 32 ports,
``disable_output_flush``                               and the disable they add is per port.
``drain_idle_port``, ``drain_loaded_input``,           One to three ports below 8. The drain
``drain_loaded_output``, ``drain_xoff_discard``,       conditions, the owed copies of one input and
``drain_reenable``, ``discard_stopped_upstream``,      output, the discard of one input and one
``discard_back_to_back``, ``drain_owed_copy``,         output and the drained bits follow the same
``drain_last_cell_paused``,                            cycles at every port, and every bit of the
``discard_missing_tlast``, ``drain_enable_edge``,      registers is run at 32 ports by the tests
``discard_after_flush``, ``discard_flush_same_cycle``  listed above.
``drain_input_flush``, ``drain_output_flush``          One flushed port below 8, disabled in its
                                                       flush. The flush tests at 32 ports cover the
                                                       logging of ports above 7.
``drain_corner_two_engines``,                          The corner cases of the requirements, which
``drain_corner_one_credit``,                           run at 8 ports as their forms with a plane
``drain_corner_reset_load``                            fenced do.
====================================================== ===========================================

A third build leaves out multicast, statistics and SECDED (``MCAST_EN``,
``STATS_EN`` and ``ECC_EN`` 0). ``make test-top`` builds it into ``build/top/obj_lean`` and
runs the tests listed in ``TOP_LEAN_TESTS`` on it, with results in
``build/top/lean``. The harness gives the model the same build options, and
every test prints them on its first line. ``plane_fenced_beat`` is in that
list, because a build without SECDED counts a discarded beat and logs
nothing. ``disable_idle_port`` and ``disable_cell_states`` are in that list
too, because ``PORT_DISABLE`` and ``DISABLED_DROP`` are in every build, and
``apb_registers`` checks both there. So are ``drain_idle_port``,
``drain_loaded_output``, ``drain_xoff_discard``,
``discard_stopped_upstream``, ``discard_back_to_back``,
``discard_missing_tlast``, ``drain_enable_edge``,
``drain_last_cell_paused`` and ``random_port_discard``, because the drain,
its interrupt and both discards are in every build, and
``apb_held_across_reset``, because the rule it checks holds in every build.
So are ``pause_issue_phase`` (without its multicast cells),
``pause_square_waves``, ``pause_pattern_sweep`` and ``pause_odd_cycles``,
because the downstream pause works the same in every build. ``apb_registers`` and ``irq_registers`` check the new
registers and the ``PORT_DRAINED`` bit there. ``make test-top-lean`` runs the lean
build alone.

``make test-top-model`` runs every test at 32 ports and the lean list on the
lean build with the model standing in for the core, with results in
``build/top/model-only`` and ``build/top/model-only-lean``. The generators,
the scoreboard and the model then check each other without the RTL.

A single test is run as ``tb_top --test NAME --seed N``. The options
``--slots``, ``--warmup``, ``--load``, ``--gap`` and ``--backpressure`` resize
or reshape a run, and ``--list`` prints the test names.
``--assertions-off`` turns the core's assertions off, to look past a failed
assertion while triaging a run. No test list uses it.

Traffic
-------

Cells carry a unique id in payload bytes 16 to 23, pseudo-random user bits
and payload derived from the id, and a valid header CRC. Arrivals are decided
once per slot and input on fixed seeds.

================= ==========================================================
Generator         Arrivals
================= ==========================================================
Uniform           Bernoulli with probability ``rho``, output uniform.
Nonuniform        Bernoulli with probability ``rho``. Output ``i`` with
                  probability ``w + (1-w)/N``, any other output with
                  ``(1-w)/N``, ``w = 0.6``.
Bursty            On/off. Geometric bursts of mean 10 cells, one per slot,
                  all to one uniformly chosen output, and geometric idle gaps
                  sized for a mean load of ``rho``. The class is drawn for
                  each cell of a burst.
================= ==========================================================

Classes are drawn uniformly from all four unless a test sets its own. A
generator can also make a share of its cells multicast. Such a cell keeps the
output its traffic model chose and adds others drawn uniformly, for a fanout
of 2 to 6 outputs in the random multicast tests.

Tests
-----

======================== ================================================ ===============================================
Test                     Stimulus                                         Checks beyond lockstep and scoreboard
======================== ================================================ ===============================================
single_cell              One cell, idle core                              Delivered once, drop counters zero
zero_load_latency        Isolated cells ending at each of the 8 phases,   Latency equals the model's zero-load figure and
                         four port pairs                                  lies in 46 to 53 cycles. Worst case against 56.
pair_in_order            Six cells into one queue                         A two-cell transfer is issued, order kept
burst_empty_queue        32 cells at line rate into one empty queue       Bank alternation keeps order
burst_framing_error      The same burst with short and long framing       Order kept, framing counter
                         errors, including ``tlast`` on beat 0
header_errors            CRC, destination, multicast with an empty        Every drop counter over APB
                         bitmap and both framing errors beside good
                         cells on many ports
ingress_gaps             50% load, ``tvalid`` gaps of up to 40 cycles     Drains, nothing read before it is written
egress_stalls            60% load, random ``tready`` stalls mid-cell      Drains, beats stable while stalled
single_cell_two_engines  One cell in one queue                            One cell moves, zero-count matches as the model
one_credit_left          Class 1 given one credit per bank and no pool,   The head moves alone from bank 0, the second
                         a pair held at a stopped egress, then a          cell follows from bank 1 in order
                         two-cell queue with a credit in one bank only
credit_check_horizon     Class 2 given one credit per bank, a held pair   Credit returns fall in all 8 phases, every issue
                         released in each of the 8 phases in turn with a  and departure as the model predicts, including
                         pair waiting, then 16 reserve commits at random  the issue at each reserve commit
                         phases under 90% load and 50% backpressure
pause_flush_phases       Sixteen cells of one class wait behind a pause   Every issue step of the pair as the pause of
                         at an output, released in each of the 8 phases   its snapshot gives it: the first request from
                         in turn and raised again in the same phase a     the snapshot two or more cycles after the
                         slot after the first issue. Then 12 cells wait   release, two cells from every snapshot before
                         behind a pause released 34 cycles before an      the raise reaches PD nine cycles after it, the
                         output flush, started by an egress link entry    issues after the raise included, and none
                         read at the start of a held copy, with E in      from a later snapshot. For each flush, the
                         phases 0, 2, 4 and 6 (and, in the model-only     issue before E sends, none from E to E+19
                         build, started by the test in phases 1, 3, 5     reaches the output, no snapshot in E to E+19
                         and 7)                                           requests it, and the first snapshot after E+19
                                                                          is issued with two cells
pause_issue_phase        Class 1 of output 2 paused when ``n mod 8`` is   Every copy leaves within the bound below
                         6. At cycle 0, 16 unicast cells of that class
                         for output 2 from the seven inputs below 8 but
                         3, and with multicast a cell of input 3 for
                         outputs 2 and 5 followed by 8 cells for output
                         6
pause_square_waves       The 16 unicast cells of ``pause_issue_phase``    Every cell leaves within the bound below
                         under a pause high when ``(n + 4) mod 40 < 20``,
                         then 16 cycles in every 32 (offsets 0, 2, 4, 6)
                         and 48 in every 64 (offsets 1, 3, 5, 7)
pause_pattern_sweep      The same cells under a pause high in one cycle   Every cell leaves within the bound below
                         of every slot, at each of the 8 phases, then in
                         every odd cycle and in every even cycle
pause_odd_cycles         Class 2 of output 1 paused in every odd cycle,   Every cell leaves within the bound below
                         16 unicast cells for output 1 from the seven
                         inputs below 8 but 1
apb_read_wait_data       Statistics window reads of ports 1 and           Each read returns the CRC drops the test sent
                         ``NUM_PORTS-1`` with new ``pwdata_i`` and        and clears them, ``STATS_PORT`` and
                         ``pstrb_i`` values in every cycle of their       ``THRESH0`` keep their values, and no assertion
                         setup and access phases (wait states included)   of the core fails
two_cell_no_arrivals     Two cells, then nothing                          Two cells move, zero-count matches as the model
isolated_cells           2,000 single cells to one output, idle, then     Everything drains, no credit leaks
                         160 cells to fill both banks again
pause_high_class         Class 2 paused at an output beside class 0       Class 0 delivered in full, class 2 never issued
paused_class_pool        Class 0 fills its reserve and the pool at a      Class 1 delivers 20 cells while class 0 stays
                         stopped output, then is paused                   paused (at most 2 cells already started)
reserve_raise            As above, then reserves raised to 16 and         No loss, model agrees
                         committed while class 0 holds the pool
threshold_rewrite        70% load, thresholds, count and caps rewritten   Every matching equals the model's
                         and committed at random phases
apb_registers            Reset values, field masks, strobes, commit       Values from the register table, error and
                         completing at phases 0, 3 and 7, each with       interrupt registers, ``BUILD.ECC_EN``,
                         ``THRESH0``, ``WEIGHT`` and ``WAIT_THRESH3``,    ``WEIGHT`` and ``WAIT_THRESH0`` to ``3``
                         unmapped and read-only accesses, access in       included, and every ``ID`` field as the model
                         cycle 0                                          gives it. Shadow and active copies of
                                                                          ``THRESH0``, ``WEIGHT`` and ``WAIT_THRESH3``
                                                                          change exactly as written and at the slot
                                                                          boundary. pslverr on unmapped addresses
                                                                          (0x14C and 0x24C past the wait thresholds)
                                                                          and read-only registers (``DROP`` + 0x1C,
                                                                          ``ERR_ADDR`` and the active ``WEIGHT`` and
                                                                          ``WAIT_THRESH3`` among them).
                                                                          ``PORT_DISABLE`` keeps the bits of the
                                                                          build's ports by byte. pslverr on the word
                                                                          after it, past the last counter of each
                                                                          window, on writes to ``DISABLED_DROP`` and
                                                                          on its block past the build's ports.
                                                                          ``PORT_DISCARD`` likewise, the drained
                                                                          registers read-only and 0 on enabled
                                                                          ports, pslverr at 0x050
apb_held_across_reset    Three resets, each with a write of all ones set  Each write ends in cycle 0 with ``pready_o``
                         up in the last cycle of internal reset and its   high and no pslverr. ``PORT_DISCARD``,
                         access phase in cycle 0: to ``PORT_DISCARD``,    ``PORT_DISABLE`` and every register of the
                         ``PORT_DISABLE`` and ``THRESH0``                 shadow set and its active copy read their
                                                                          reset values, and every port takes and
                                                                          delivers a cell
apb_read_strobes         Reads of every register and statistics window    No register changes, no commit starts
                         word with every strobe set and all-ones data
reset_under_load         Full load, reset mid-slot, traffic again         Every port ready and APB served in cycle 0
power_up_reset           Reset from random initial state, then one cell   Outputs compared from the first cycle of the
                         from every input                                 run, every port ready and ``ID`` read in
                                                                          cycle 0
mcast_broadcast          One multicast cell to every output               One copy on each output
mcast_paused_output      A cell to outputs 2, 4 and 6 with class 1 paused Copies to 2 and 6 leave, the residue waits for
                         at output 4, then a cell to 2 and 6 behind it    the pause to end, the next cell waits behind it
mcast_no_credit          Class 0 left one credit per bank, both taken at  Copies go only where a credit is, the residue
                         a stopped output 5, then a cell to 5, 9 and 12   copy follows when credits return
mcast_alternating        One input, 50% load, cells alternating between   No drop, every copy within three slots of its
                         outputs {1, 2} and {3, 4}                        zero-load latency
mcast_vs_unicast         One input at full load alternating a multicast   Both kinds keep up during the run, no loss
                         cell to outputs 8 to 11 and unicast cells to
                         them, four other inputs at 30% to the same
mcast_reset_residue      Reset while a residue is held at a paused output Multicast and unicast traffic through the same
                                                                          queue and output afterwards, counters zero
mcast_build_off          Valid multicast cells beside unicast cells       Delivered with MCAST_EN 1, destination drops
                                                                          with MCAST_EN 0
promo_pointer            Thresholds (2, 4), age limit 2, class 1 two      Each match at output 4 goes to the first input,
                         credits per bank and no pool, lone cells of      searching from the run's diagonal start, whose
                         inputs 1 to 3 to output 4 with one stamp         cell waits and whose pair the two matchings
                                                                          issued before it do not hold. At least one
                                                                          match moves nothing for want of a credit
promo_many_inputs        Thresholds (2, 4), every input keeps a lone cell Worst wait as head within the age bound
                         for output 0, one arrival per slot there
promo_beside_heavy       A lone class 0 cell every 100 slots beside 90%   Never issued before promotion, worst wait
                         uniform load in classes 1 to 3                   within the age bound
promo_lone_cell          A lone cell under thresholds (2, 4), then one    Issued after its age limit and within the bound,
                         held by a pause for 1032 slots past its stamp    the held head within 8 slots of the pause end
promo_threshold_rewrite  70% load, thresholds, caps and age limit         Every matching equals the model's
                         rewritten and committed at random phases
promo_diag_pattern       Thresholds (4, 8), age limit 2. Lone class 0     Every target cell issued within the service
                         cells of input 5 to output 2, input 5 kept busy  bound. At least one target issue comes from
                         towards output 7, the other low inputs queued    a run on the pair's diagonal
                         towards output 2 in classes 1 to 3 and towards
                         a second output. Before each snapshot the
                         classes of those inputs are paused at output 2
                         at random, except that of the first one with a
                         cell found searching from the run's diagonal
                         start before input 5
promo_hot_spot           Thresholds (4, 8), age limit 3. Every input      Every hot-spot cell issued within the service
                         keeps a lone class 1 cell for output 2, beside   bound
                         40% uniform load in classes 0, 2 and 3 to the
                         other outputs
promo_classes_one_pair   Thresholds (4, 8), age limit 2. Input 6 keeps a  Every cell of each class issued within the
                         lone cell of every class for output 1 and is     service bound. At least four cells per class
                         kept busy towards output 3, the other low inputs and one pair issue from a run on the pair's
                         queued towards output 1                          diagonal
drr_shares               Every class in the group, quanta 1 to 4, output  Shares of starts within 0.02 of the quanta
                         0 congested in every class, ingress pause obeyed
drr_strict               Class 3 strict at 0.3 cells per slot, classes 0  Class 3 gets its load, the group shares the
                         to 2 congested with quanta 1, 1, 2               rest by quanta
drr_xoff                 Four congested group classes, class 1 paused for No class 1 start while paused, the others
                         2,000 slots, then resumed                        share by quanta, then four ways again
drr_weight_rewrite       Equal quanta, then class 3 quantum 5 committed   Shares follow each set of quanta
                         in mid-traffic
stats_counters           50% uniform load, 10% multicast, drops of every  Sum of reads equals the model's total and the
                         kind, class 2 admission limited                  testbench's count for every counter, then zero
stats_same_cycle         CRC drops on one port, the read placed from      Reads plus a final read equal the drops sent
                         eight cycles before to eight after each count
stats_reads_in_traffic   As stats_counters at 60% load, with counters     Sum of all reads plus a final read equals the
                         read at random during traffic                    model's total and the testbench's count
stats_reset              Full load with drops, reset with the core full   Every counter of every port reads zero
stats_build_off          Eight cells                                      Counter readable with STATS_EN 1, pslverr on the
                                                                          statistics registers with STATS_EN 0
random_mcast_*           Uniform, nonuniform and bursty at 50%, 20%       Drains, counters agree, every copy delivered,
                         multicast, gaps and backpressure, seeds 1 to 3   no flush
random_*                 Uniform 50% and 100%, nonuniform 90%, bursty     Drains, counters agree, no flush
                         90%, with backpressure, with gaps except at
                         uniform 100%, seeds 1 to 3
target_*                 See below                                        Figures against the requirements
======================== ================================================ ===============================================

The pause pattern tests (``pause_issue_phase``, ``pause_square_waves``,
``pause_pattern_sweep`` and ``pause_odd_cycles``) check that a class left open
a good share of the time moves. For each pattern the testbench computes, from
the pattern alone and the rules of Eligibility and Class queues and
transmission, two shares: the snapshots (phase 6) whose ``PD`` is low, and the
even cycles in which the egress does not find ``P`` high both then and in the
cycle before. With ``f`` the smaller share and ``k`` copies sent, every copy
must have left ``16k/f`` cycles after the send, plus two periods of the
pattern and 160 cycles for the path through the core.

Credit turn
-----------

These tests give a class few credits at one output, so that the credit turns
of the interface specification (Scheduling, Credit turn) decide which
promoted queue takes the last free credit. Each is compared with the model in
every cycle. Each but ``promo_scarce_credit`` and ``turn_mcast_held_owner``
also runs a watch of the turns in the testbench, written from the
specification without the model. Every unicast cell for the watched output
must come from a queue that the watch follows. From the cells it sends, the
watch gives each cell its input bank by the bank rule at the header check,
and keeps the committed occupancy, head bank, stamp and ``promoted`` bit of
each queue, which the sweep sets, and the class pointer of each input. From
the issues and the beats accepted at the output it counts the credits in use
per bank and class. Cells of one class leave the output in the order they
were issued, the first of a pair first, so each departure returns the credit
of a known bank. From these counts it computes ``CT``, ``CT2`` and ``CTO``,
the credit turn ``O[j][c]`` of every class and the pool turn ``K[j][e]`` of
both banks cycle by cycle. A queue contends while it is promoted, its class
is not paused at the output and its class has a reserve or a shared pool. A
class waits in a bank while the owner of its credit turn contends and has its
committed head there.

At every issue step the watch checks that a watched input matched to the
output moves the class, count and head bank that the issue rule gives from
its eligible queues. An input can take a credit when ``CT`` is high, the
class turn lets it (free, its own, owner's head in the other bank, or
``CT2`` high) and the pool turn of that bank lets it (free, its own class,
``CT`` of the named class low, or ``CTO`` high), all read from the cycle
before. Every multicast copy to the output must find ``CT`` high. A match
that a turn keeps from a credit is counted as withheld. Every test that runs
the watch but ``turn_mcast_last_credit`` also checks that the model's credit
and pool turns of the output equal the watch's in every cycle.

The watch also times every turn, from the first cycle ``O[j][c]`` names its
owner to the issue of the owner's head, and the first cycle of the turn with
``CT`` high in the bank of that head, which gives ``F``. The tests bound
``F`` from their own ``tready`` pattern: a cell issued as a turn starts is
queued at the egress 19 cycles later and started within 2 more, its beats
are ready 5 to 12 cycles after the start, the output sends one cell per open
slot, and ``CT`` sees the credit 3 cycles after beat 7. For ``h`` cells that
can leave ahead of the credit and an output open in ``o`` slots of every
``p``, ``F`` is at most ``(36 + 8 * p * ceil(h / o)) / 8`` slots rounded up,
13 slots for one credit and one open slot in eight. A test then checks that
the measured ``F`` is within that figure, and that every turn ends within
``s * (F + 4P + 3)`` slots of its start, where ``s`` is one spell for a class
alone in its bank and one more for each other class that can hold the pool
turn there before it (48 slots at 8 ports and 144 at 32 for one spell). It
also checks that every head is issued within the bound under scarce credits,
``age_limit + 1 + 4 * NUM_PORTS * (F + 4P + 3)`` slots (1,539 at 8 ports,
18,435 at 32).

========================== ============================================= ============================================
Test                       Stimulus                                      Checks beyond lockstep and scoreboard
========================== ============================================= ============================================
promo_scarce_credit        Age limit 2 and ``CREDIT_RESERVE``            From slot 40 on, each input is served in
                           0x15011515, so class 2 has one credit per     every window of age limit + 3 + 4 *
                           egress bank and there is no shared pool.      ``NUM_PORTS`` slots (37 at 8 ports, 133 at
                           Inputs 1 and 2 each keep one class 2 cell     32) and gets at least a third of the cells.
                           queued for output 5 and send the next once    Output 5 must take a cell in all but two of
                           the last is issued. Output 5 takes beats in   its open slots, or the case was not reached
                           one slot of every eight. The run takes 1,000
                           slots at each of the 8 positions of that
                           slot, with a reset before each
turn_three_inputs          As ``promo_scarce_credit`` with inputs 1, 2   From slot 40 on, every issue goes to the
                           and 3, thresholds (2, 4) and 300 slots at     input after the one served before it (1, 2,
                           each position                                 3, 1, ...), the inputs' cells differ by at
                                                                         most one, output 5 takes a cell in all but
                                                                         two of its open slots, and some issue takes
                                                                         the last credit. The watch and its bounds
turn_pool_one              As ``turn_three_inputs`` with                 As ``turn_three_inputs``
                           ``CREDIT_RESERVE`` 0x15001515 (class 2 has no
                           reserve and a pool of one, so ``CT2`` is
                           never high), at positions 0, 3 and 6
turn_pool_two              ``CREDIT_RESERVE`` 0x14001515 (no reserve and Every cell issued. At least one input other
                           a pool of two). In 24 rounds of 25 slots,     than the owner takes a credit by room for
                           inputs 1, 2 and 3 send a class 2 cell at once two while a turn is held, at least one owner
                           to an idle output 5, which takes beats in     takes the last credit, and at least one
                           every cycle in even rounds and in one slot of match is withheld. The watch and its bounds
                           every three in odd rounds                     (``F`` at most 11)
turn_owner_flushed         ``turn_three_inputs`` at one position for 100 The turn passes to the input after the one
                           slots. Output 5 is stopped just after an      served, and at the end of ``D+1`` to the
                           issue, so that the cell holds the credit, and input after the flushed one, which the first
                           the owner of the turn is flushed by a         issue after the output starts again serves.
                           double-bit error in the link entry of a class The flushed input is served again. The
                           1 queue of its own to output 6, read at its   watch, and its bounds counted from the
                           pop. Output 5 then takes beats again for 160  restart. In the second run ``D`` is ``8K+4``
                           slots, and the flushed input sends again from (or ``8K+5`` for a bitmap read a cycle
                           ``D+10``. A second run stops output 5 with    later), the snapshot of ``8K+6`` still reads
                           input 1 owning the turn and input 2 waiting,  the flushed owner, and input 2 is issued in
                           lets the held cell leave in cycles ``8K-7``   cycle ``8K+32``
                           to ``8K`` and flushes input 1 by a bitmap
                           error of a multicast cell whose last row is
                           written in ``8K+2``
turn_promoted_ahead        Output 5 stopped. A class 2 cell of input 4   Issues in the order 4, 3, 1, 2: the turn
                           takes the credit, input 3 is promoted alone   holds while inputs ahead of its owner are
                           and takes the turn, then inputs 1 and 2 are   promoted, and passes in order. The watch
                           promoted. The output then takes beats
turn_mcast_last_credit     As ``turn_promoted_ahead`` with input 3 alone The copy to output 7 leaves while output 5
                           owning the turn, then a class 2 multicast     is stopped. Once output 5 takes beats, the
                           cell of input 6 for outputs 5 and 7           copy to it takes the last credit while input
                                                                         3 owns the turn, and input 3 is issued after
                                                                         it. The watch
turn_credits_plentiful     Age limit 8 and the reset reserves. In four   Every issue has room for two, at least one
                           rounds of age limit + 4 + 4P slots, every     input other than the owner of a held turn is
                           input sends a lone class 1 cell for output 2  served, and every head is issued within age
                           at once                                       limit + 3 + 4P slots (43 at 8 ports, 139 at
                                                                         32). The watch
turn_classes_share_pool    Age limit 2, ``CREDIT_RESERVE`` 0x1F00001F    Each queue is served, with no gap longer
                           (classes 1 and 2 have no reserve and share a  than ``F + 4P + 3`` slots (``F`` = 21, so
                           pool of two) and ``EGRESS_MODE`` 0x9. Input 1 56 at 8 ports and 152 at 32), and each gets
                           keeps one class 1 cell and input 2 one class  at least a third of the cells. The watch
                           2 cell queued for output 5, which takes beats and its bounds, with two spells per turn
                           in one slot of every eight. 40 slots of
                           warm-up and ``2 * (F + 4P + 3) + 8`` more
turn_mcast_held_owner      Age limit 2, ``CREDIT_RESERVE`` 0x15011515    Input 3 is granted by multicast in every
                           and class 2 of output 5 paused in cycles 0 to slot and its unicast cell is never issued.
                           399. Input 3 sends one class 2 cell for       Each issue of input 1's cells follows the
                           output 5, then back-to-back multicast class 3 one before, or its head's notice, within
                           cells for output 6 alone. From cycle 400      ``F + 3`` slots (``F`` = 7), and all 16
                           input 1 sends 16 class 2 cells for output 5   leave by cycle 1,729. The run stops once
                                                                         they have left
turn_unfunded_class        Age limit 2, thresholds (2, 4) and            The model's ``O[5][1]`` is never valid, and
                           ``CREDIT_RESERVE`` 0x2001001F, so class 1 has its credit and pool turns equal the watch's
                           no reserve and the reserves fill the bank.    in every cycle. The class 1 cell stays
                           Input 0 sends one class 1 cell for output 5.  promoted and is never issued. From slot 40
                           Inputs 1 and 2 each keep one class 2 cell     on, inputs 1 and 2 are each served with no
                           queued for it, and output 5 takes beats in    gap longer than ``F + 4P + 3`` slots (48 at
                           one slot of every eight, for 200 slots after  8 ports, 144 at 32), output 5 takes a cell
                           40 of warm-up (296 at 32 ports). The reserves in all but two of its open slots, and some
                           then return to their reset values             issue takes the last credit. The watch and
                                                                         its bounds. The class 1 cell leaves once the
                                                                         reserves return
turn_owner_pool_paused     Age limit 2 and ``CREDIT_RESERVE`` 0x0001003C Inputs 1 and 2 take class 2's credit in
                           (class 0 keeps 60, class 2 one, classes 1 and strict alternation from cycle 1048, each
                           3 none, a pool of three), active from cycle   gets at least a third of the cells and
                           8. Output 5 stops taking beats in cycle 8,    output 5 takes a cell in all but four of its
                           when input 4 sends two class 0 cells that     open slots. ``F`` is at most 29 slots (the
                           fill its transmit buffer. In cycle 208 input  class 2 cell and the two class 0 cells ahead
                           4 sends six class 3 cells, which take the     of it), and every head of inputs 1 and 2 is
                           pool of both banks, and class 3 is paused at  issued within ``age_limit + 1 + 2 * 4 * (F +
                           output 5 from cycle 808. In cycle 848 input 0 4P + 3)`` slots, 515 at 8 ports and 1,283 at
                           sends two class 1 cells, whose promoted queue 32, checked in every slot. The watch and its
                           holds ``O[5][1]`` with no credit. From cycle  bounds with four spells per turn, and the
                           1048 output 5 takes beats in cycles with ``(n model's turns equal the watch's
                           + 48) mod 64 < 8``, and inputs 1 and 2 each
                           keep one class 2 cell queued. The run ends at
                           slot 654 at 8 ports and 1,422 at 32, then the
                           pause is lifted and the core drains
turn_owner_strict_wait     Age limit 2, ``CREDIT_RESERVE`` 0x041E1D01    The third class 0 cell owns the turn of its
                           (class 0 keeps one, class 1 29, class 2 30,   class without a credit within 100 slots.
                           class 3 four, no pool) active from cycle 8,   Inputs 1 and 2 are each served from cycle
                           ``EGRESS_MODE`` at reset. From cycle 8 output 808 and get at least a third of the cells,
                           5 takes beats in cycles with ``(n + 24) mod   output 5 takes a cell in all but four of its
                           64 < 8`` or ``(n + 16) mod 64 < 8`` at 8      open slots, and some issue takes the last
                           ports and ``(n + 32) mod 64 < 8`` at 32, and  credit. ``F`` is at most 29 slots at 8 ports
                           inputs 1 and 2 each keep one class 3 cell     and 53 at 32 (four class 3 cells and two
                           queued. In cycle 808 input 0 sends three      class 0 cells that can be in the transmit
                           class 0 cells. The first two take class 0's   buffer), and every head is issued within 515
                           credit of each bank and wait behind class 3,  slots at 8 ports and 1,475 at 32. The watch
                           and the third holds ``O[5][0]`` with no       and its bounds with four spells per turn,
                           credit. The run ends at slot 624 at 8 ports   and the model's turns equal the watch's
                           and 1,584 at 32
turn_owner_strict_one_     As ``turn_owner_strict_wait``, with output 5  As ``turn_owner_strict_wait``, with ``F`` of
window                     taking beats in cycles with ``(n + 32) mod    the one open slot. Run on the lean and 8-port
                           64 < 8`` on every build, so that inputs 1     builds
                           and 2 compete for every freed credit
========================== ============================================= ============================================

Before the credit turn, ``promo_scarce_credit`` failed at every position of
its window at 8 ports: the engine that issued first after each return had the
same diagonal every time and kept picking the same input. Run against the
core before the credit turn with the new model (RTL of commit dbc08e5), every
test of the table up to ``turn_credits_plentiful`` but ``turn_mcast_last_credit``
and ``turn_credits_plentiful`` fails at its first issue that the turn changes. Run with the model before the
credit turn standing in for the core, the watch fails the same tests at their
first issue to an input that the turn keeps from the last credit, and
``promo_scarce_credit`` fails its own checks. ``turn_mcast_last_credit`` and
``turn_credits_plentiful`` guard the other side of the rule: a model or core
that bound multicast copies to the turn, or that ignored ``CT2``, fails them.
A model whose readers saw ``O`` of their own cycle rather than of the cycle
before fails the second run of ``turn_owner_flushed`` and no other top-level
test.

``turn_classes_share_pool`` and ``turn_mcast_held_owner`` fail on the core
with a turn per output and class (RTL of commit ff3ea52), at cycles 169 and
433 on every build they run on, where the core leaves the model: it matches
input 2 to output 5 where the model does not, and it issues none of input 1's
cells where the model issues two. Run against the model of that rule, the
watch rejects input 1's last-credit take in cycle 224 of the first, and the
second ends with none of the 16 cells sent by cycle 1,729.

``turn_unfunded_class`` came with the rule that keeps a class with no reserve
and no shared pool out of the turn, and was not run on that older RTL. With the
rule taken out of the model, which then stands in for the core, the test fails
in cycle 42, where the model first gives the turn to input 0's class 1 queue.
With the comparison of ``O`` also taken out, the watch fails it at the issue of
cycle 160, which gives the last credit to input 1 while input 2 owns the turn.

``turn_owner_pool_paused`` and ``turn_owner_strict_wait`` came with the credit
turn per class and the pool turn per bank. Run on the core with one turn per
output (commit bfc4a9b, with the comparison of the model's turns taken out,
because that model keeps one turn), ``turn_owner_pool_paused`` fails on the
lean and 32-port builds at the issue of cycle 1,264. There the core gives
class 2's credit to input 1 while ``O[5][2]`` names input 2. Under the old
rule the one turn of the output stays with input 0's class 1 queue, which can
take no credit, so class 2's credit goes to whichever input is issued first. ``turn_owner_strict_wait`` fails
on the 32-port build at the issue of cycle 1,088, where the core gives class
3's last credit of bank 0 to input 1 while ``O[5][3]`` names input 2. On the
lean build it passes on that core: two credits return in each period of the
``tready`` pattern, each input takes one, and every head is issued within 7
slots, so the case does not tell the two rules apart at 8 ports.
``turn_owner_strict_one_window`` does: on that lean core with one open slot
in eight it fails at every one of the eight offsets of the window tried, at
the issues of cycles 976 to 1,096, and on the new core it passes (44 and 45
cells, worst head wait 15 slots).

On the RTL of the credit turn (merged at commit 05d228f) every test of the
8-port list passed (186 runs, 4.6 minutes with three jobs), and so did the
lean list (28 runs) and the 32-port list (103 runs, the four target runs
included). The second run of ``turn_owner_flushed`` reached
``D = 8K+4`` there. The times below are from runs of three tests at a time,
with the 32-port build running each test of the table once.

========================== ============= =============
Test                       8 ports       32 ports
========================== ============= =============
promo_scarce_credit        24 s          119 s
turn_three_inputs          9 s           60 s
turn_pool_one              4 s           22 s
turn_pool_two              2 s           10 s
turn_owner_flushed         1 s           14 s
turn_promoted_ahead        1 s           5 s
turn_mcast_last_credit     1 s           4 s
turn_credits_plentiful     below 1 s     9 s
turn_unfunded_class        1 s           9 s
turn_owner_pool_paused     2 s           51 s
turn_owner_strict_wait     3 s           59 s
========================== ============= =============

On the RTL of the credit turn per class and the pool turn per bank (commit
865af40) every test of the table passed on the 8-port and 32-port builds, and
so did the ten that the lean build can run (``turn_owner_flushed`` and the two
multicast tests need SECDED or multicast). On the lean build
``turn_owner_pool_paused`` and ``turn_owner_strict_wait`` take about 1 s each.
Their times in the table were measured with two tests running at a time. At
32 ports ``promo_scarce_credit`` then took 278 s, against 119 s in the table,
and ``turn_three_inputs`` 153 s on a loaded machine. Neither is in the 32-port
list, and the cause of the slower runs was not looked into, so the older
figures of the table need a new measurement.

Single-plane operation
----------------------

These tests fence a crossbar plane. Each is compared with the model in every
cycle like the others, so every matching, departure, register read and
interrupt is checked against the model's single-plane rules, and the
harness's fence checks above run throughout.

============================= ============================================= ============================================
Test                          Stimulus                                      Checks beyond lockstep and scoreboard
============================= ============================================= ============================================
plane_fence_full_load         Full uniform load. Plane 0 fenced for 80      ``PLANE_STATUS`` read in every other cycle
                              slots and the fence removed, then the same    after each change: ``DRAINED`` clear from
                              for plane 1, each write and commit at a       the copy to 11 cycles after it and set from
                              random phase                                  the 12th, set at once on removal. The plane
                                                                            in use carries beats. No flush
plane_fence_move              Full load with plane 0 fenced, then the       ``DRAINED`` as above, ``irq_o`` (with
                              fence moved to plane 1 in one commit, then    ``PLANE_DRAINED`` enabled) rises exactly
                              removed                                       13 cycles after the copy, and 2 after the
                                                                            removal. Plane 1 carries beats after the
                                                                            move and none from 12 cycles after it
plane_fence_mcast_residue     A residue held by a pause at output 4, the    The residue copy crosses the plane in use
                              fence set to a random plane, then the pause   and is delivered, the next cell behind it
                              released
plane_fence_input_flush       ``flush_full_load`` with a fence change       Everything that test checks, and a fence
                              committed in every slot (plane 0, plane 1,    change copied in a cycle of the flush
                              none in turn)
plane_fence_output_flush      ``output_flush_link`` with the same fence     Everything that test checks, and a fence
                              changes                                       change copied in a cycle of the flush
plane_fence_threshold_rewrite ``threshold_rewrite`` with a random fence     Every matching equals the model's, at least
                              written into each commit beside thresholds    one commit changes the fence
                              and caps
plane_fence_reset_load        Full load, reset with ``plane_fence_i`` at    ``PLANE_STATUS``, ``PLANE_FENCE`` and its
                              1, then 2, 3 and 0, each after 120 slots      active copy hold the loaded fence, which
                                                                            sets no status bit. The named plane never
                                                                            carries a beat, the other does, every cell
                                                                            is delivered
plane_fence_register          ``plane_fence_i`` at 3, writes of 3, 7 and    Refused writes complete with ``pslverr_o``
                              all ones, a write without byte 0, commits of  and keep the shadow value. A commit that
                              a change, of the same fence and of a          keeps the fence changes no status. A removal
                              removal in the slot after a change            during a drain sets ``DRAINED`` at once.
                                                                            ``FENCED_BEATS`` and ``PLANE_STATUS`` refuse
                                                                            writes
plane_fenced_beat             One beat forced on plane 0 in cycle 5,        ``FENCED_BEATS`` equals the beats forced,
                              before the first issue. Plane 1 fenced, and   and 0 on the plane in use.
                              12 phantom cells (whole or from a random      ``IRQ_STATUS.FENCED_BEAT`` set. ``ERR_LOG``
                              beat, random bank, class, ``first`` and       holds memory 7, output 3, plane 0 with
                              ``poison``) forced onto it at output 5 while  ``OVERFLOW``, and stays empty in the build
                              real cells reach output 5 on plane 0          without SECDED. No phantom cell is
                                                                            delivered. Then, with output 5 stopped,
                                                                            class 1 is issued exactly its reserve and
                                                                            the shared pool (40 cells) into each
                                                                            egress bank
plane_single_every_output     With each plane fenced in turn, four cells    Every output receives cells read from both
                              and three cells of two inputs to every        input banks over the plane in use
                              output
plane_corner_two_engines      ``single_cell_two_engines`` with plane 0      As that test, with issue steps run fenced
                              fenced from reset
plane_corner_one_credit       ``one_credit_left`` with plane 1 fenced from  As that test, with issue steps run fenced
                              reset
plane_corner_reset_load       ``reset_under_load`` with plane 0 fenced      As that test, with issue steps run fenced
                              from reset
random_plane_fence            ``random_mcast_uniform`` at 60% for 300       Drains, counters agree, no flush, the fence
                              slots, with a random fence value (3, which    changed at least once
                              is refused, included) committed at random
                              slots, one in 16 on average, seeds 1 to 3
============================= ============================================= ============================================

Forced beats. The egress isolation is tested by forcing valid beats onto the
crossbar's output, ``emb_cioq.egress_beat``, never by a switch in the RTL.
``dv/top/forceable.vlt`` makes that signal forceable (Verilator's
``forceable``), and ``dv/top/build.mk`` passes the file on every Verilator
command line of the top-level builds. The harness sets the force enable and
value bits of one whole 263-bit entry (plane ``p`` of output ``j``) for one
cycle and releases them in the next, and calls ``Model::force_beat`` for the
same cycle. The model says whether the plane is out of use in that cycle's
arrival window. A test forces a beat only where it is, and fails otherwise,
because the outcome on a plane in use is not specified. A phantom cell
carries a valid header and the id of no sent cell, so a phantom written into
a bank and sent would fail the scoreboard. That credits are back at their
start value is checked from the issues, because the credit counters are not
visible at the ports: with the output stopped (``m_axis_tready_i`` low, because
``egress_xoff_i`` would stop the issues themselves), a class can take exactly its
reserve plus the shared pool in each bank (8 plus 64 less the four reserves
of 8, with the reset values), and a credit taken or returned by a phantom
changes that number.

Wait weight
-----------

These tests set ``WEIGHT`` to wait. Each is compared with the model in every
cycle, so every matching and departure is checked against the wait bands,
the second band, the stored bands at a commit and promotion, and each adds
the checks below. Unless a row says otherwise, the wait thresholds are their
reset values with two active (0 and 4 slots), so every queue that holds a
committed cell is in band 1 or 2.

========================= ============================================= ============================================
Test                      Stimulus                                      Checks beyond lockstep and scoreboard
========================= ============================================= ============================================
wait_uniform_95,          Uniform traffic in all classes at 95% and at  Drains, counters agree, no flush. No
wait_uniform_80           80% for 3,000 slots                           admission drop at 80%. The drops at 95% are
                                                                        printed
wait_nonuniform_95,       The nonuniform model at ``w = 0.6``, the same As above
wait_nonuniform_80        loads
wait_bursty_95,           Bursts of mean length 10, the same loads      As above
wait_bursty_80
wait_hot_pair             One pair (input 3 to output 5, class 0)       No admission drop. The largest backlog is
                          offered 95% of line rate for 4,000 slots,     printed. A second band of 0 for a held pair
                          wait thresholds (2, 8)                        would match it at most once in three slots
                                                                        and overflow its input within the run
wait_issue_empties        One and then two cells into one idle queue,   The issue that moves the last cell is the
                          in classes 0 and 3, under each weight         pair's last match. A match in the next two
                                                                        slots moves nothing, and none comes from an
                                                                        engine whose snapshot follows that issue,
                                                                        so the queue is at band 0 there. Class 0 is
                                                                        swept in the cycle of the issue
wait_switch_mid_matching  Four parts at 50% uniform load from an empty  See below
                          core, age limit 300. Occupancy to wait with
                          wait thresholds (100, 200). Wait to
                          occupancy with thresholds (8, 16). Wait
                          thresholds (0, 4) to (30, 60). Thresholds
                          (1, 2) to (8, 16) under occupancy. Each
                          written and committed at random phases
wait_long_pause           Class 1 paused at output 4 for 1,100 slots    Nothing issued during the pause. Every cell
                          past the first stamp with ten cells queued    delivered, each issued within the service
                          at each of five inputs, stamps spread over    bound counted from the later of its becoming
                          60 slots, then released at phase 0            head and the first slot in which its class
                                                                        is eligible again
wait_promotion            Age limit 20, wait thresholds (200, 300). A   Every lone cell issued after at least 20
                          lone class 0 cell from input 5 to output 3    slots, so through promotion, and within the
                          every 50 slots, beside 60% uniform load in    service bound
                          classes 1 to 3 on the other inputs
wait_service_bound        Age limit 4, wait thresholds (2, 8). Every    Every hot-spot cell issued within the
                          input keeps a lone class 1 cell for output 2, service bound
                          beside 40% uniform load in classes 0, 2 and 3
                          to the other outputs
wait_plane_fenced         60% nonuniform load, wait thresholds (1, 4),  Drains, counters agree, no flush, three
                          plane 0 fenced from reset, the fence moved to fence changes and issue steps run fenced
                          plane 1, removed in one commit with wait
                          thresholds (0, 6), then plane 0 fenced again
random_weight_switch      70% uniform load with gaps and backpressure,  Drains, counters agree, no flush, the weight
                          24 commits at random phases of a random       switched both ways
                          weight, wait thresholds, threshold count,
                          thresholds, caps and age limit, the weight
                          flipped at least every fifth commit, seeds 1
                          to 3
========================= ============================================= ============================================

Every commit is copied at the end of a phase-7 cycle ``8S-1``, while the
engine of slot ``S-1`` is halfway through its run and the matching of the
engine of slot ``S-2`` waits for the issue of cycle ``8S``.
``wait_switch_mid_matching`` follows the committed occupancy of every queue
from the cells sent and the issues seen (a cell counts from cycle ``W+2``)
and checks each part of that test against the rules of the interface
specification (Resources that meet, commit of the weight or thresholds):

* Occupancy to wait. The issue of cycle ``8S`` reads the occupancy bands
  stored before the commit and moves cells. The issues of the next two slots
  read the wait bands of the new thresholds, which are 0 because no cell has
  waited 100 slots, and move nothing, though they match pairs with cells.
  No issue from slot ``S+3`` to ``S+10`` matches a pair.
* Wait to occupancy, and the rewrite of the occupancy thresholds. From cycle
  ``8S`` on the issue computes bands from the committed occupancy and the new
  thresholds, so a matched pair whose queues hold fewer than 8 cells moves
  nothing, in the boundary issue and the six after it. The boundary issue
  has such a pair with at least one cell.
* Wait thresholds rewritten. The same as occupancy to wait, with every cell
  younger than 30 slots until the last issue checked.

A design that applied the new settings to the stored wait bands at the
boundary, or kept the old ones for a slot longer, fails the first and third
parts, and one that read stored bands under occupancy fails the second.

Port disable
------------

These tests write ``PORT_DISABLE``. Each is compared with the model in every
cycle, so every ``s_axis_tready_o`` and ``ingress_xoff_o`` of a stopped input,
every matching and departure and every drop counter read is checked against
the rules of the interface specification (Port disable), and each drains
with the checks of the scoreboard above, the balance of copies per output
included. A stopped input's driver keeps its cells until the input is
enabled again, and each test enables every port before it drains.

The ``drain_`` and ``discard_`` tests also set ``PORT_DISCARD`` and read
the drained bits. Each reads ``PORT_IN_DRAINED`` and ``PORT_OUT_DRAINED`` in
turn while a drain is under way, and follows ``irq_o`` with
``IRQ_ENABLE.PORT_DRAINED`` set. From the events that the harness saw, the
test computes the cycle at whose end each bit is due by the rules of Drain
status: the later of ``a+2``, the first cycle in which the input is stopped
and ``y+20`` of the input's last issue for the input bit, and the later of
``a+2``, ``y+20`` of the last issue to the output, the cycle after its last
beat 7 and the cycle after its last drop for the output bit, each plus 2,
and later still where a flush or a release says so. Every read must find
the bit clear when set up up to that cycle and set after it, and ``irq_o``
must rise exactly once, three cycles after the later bit (``PORT_DRAINED``
is set a cycle after it). The lockstep with
the model checks every read and every cycle of ``irq_o`` as well.

===================== ============================================= ============================================
Test                  Stimulus                                      Checks beyond lockstep and scoreboard
===================== ============================================= ============================================
disable_idle_port     Port 5 disabled while idle, a cell offered    Input 5 ready up to the write's access
                      to it from cycle ``a+2`` and one sent to      cycle ``a`` plus one and stopped, every
                      output 5, then the port enabled again         class paused, from ``a+2``. The waiting
                                                                    cell starts exactly in ``b+2`` of the
                                                                    enable. The cell for output 5 is a
                                                                    destination drop, one sent after the
                                                                    enable is delivered
disable_loaded_input  Input 2 with 24 unicast cells and 6           No cell accepted after the stop. Every
                      multicast cells behind two stopped outputs,   accepted cell leaves, in order, while the
                      disabled when half are accepted, then the     input stays stopped
                      outputs released
disable_loaded_output Output 5 stopped with 30 unicast cells and 4  Every held cell and copy is delivered.
                      multicast cells queued for it, disabled, then Every new unicast cell is a destination
                      sent 6 unicast and 3 multicast cells for 5    drop, the multicast cells lose exactly
                      and 2 and one for 5 alone, then released      output 5 (three copy drops of input 4,
                                                                    class 1) and the one for 5 alone is a
                                                                    destination drop. A cell after the enable
                                                                    reaches output 5
disable_cell_states   42 rounds of two back-to-back cells from      In every cycle of every round, ready and the
                      input 3: the bit set from each cycle of the   paused classes follow the stop flag, which
                      first cell (two before beat 0 to two after    the test computes from the bit's cycles and
                      ``tlast``) and cleared 40 cycles later, or    the beats accepted as the specification's
                      set from beat 0 and cleared after each beat.  rule gives it. Some rounds stop the input
                      Each set without and with random ``tvalid``   and some never do
                      gaps
disable_own_traffic   Port 6 disabled in both directions with its   The cell started in ``a`` reaches port 6,
                      write's access cycle ``a`` on beat 7 of a     the unicast cell started in ``a+1`` is a
                      cell from input 6 to 6, the next cell (once   destination drop and the multicast one
                      unicast to 6, once multicast to 6 and 1)      loses only its copy to 6. The third cell
                      starting in ``a+1`` and a third waiting       waits until the enable
disable_input_flush   ``flush_full_load``, with the flushed input   Everything that test checks, the ports
                      and output 3 disabled by a write posted in    disabled within the flush, and at least one
                      the flush's first cycle, and enabled 80       destination drop
                      cycles later
disable_output_flush  ``output_flush_link``, with the flushed       As above, within the output flush
                      output and input 2 disabled the same way
disable_all_but_two   50% uniform load with 20% multicast, every    Only the two kept inputs start cells or
                      port but 1 and ``NUM_PORTS-2`` disabled for   count drops for disabled outputs, and both
                      120 slots, then enabled                       kinds of drop occur
disable_mcast_copies  ``PORT_DISABLE`` set to ports 2, 5, 7, 21,    Each cell reaches exactly its bitmap less
                      23, 28 and 31 of the build, 48 multicast      the disabled ports. The copy drops per input
                      cells with random bitmaps from enabled        and class equal the disabled bits the test
                      inputs, one of them to disabled ports only    sent, and the cell to disabled ports only is
                                                                    a destination drop. Every statistics counter
                                                                    agrees with the model
random_port_disable   50% uniform load with 20% multicast, gaps     Drains, counters agree, no flush, drops of
                      and backpressure, a random ``PORT_DISABLE``   both kinds occur, every statistics counter
                      (each port with probability 1/4) written at   agrees with the model
                      random slots, one in 12 on average, for 500
                      slots, seeds 1 to 3
===================== ============================================= ============================================

========================== ============================================= ============================================
Test                       Stimulus                                      Checks beyond lockstep and scoreboard
========================== ============================================= ============================================
drain_idle_port            Ports 5, 3, 6 and 1 disabled while idle, one  Both bits set at the end of ``a+4``, read
                           at a time, with the reads of each register    as 0 set up in ``a+4`` and as 1 in ``a+5``,
                           falling on both cycles around ``a+4``, each   ``irq_o`` high from ``a+7``. Both bits read
                           enabled again. Then 13 cells through port 2   0 from ``b+1``, ``PORT_DRAINED`` stays set
                           with its ``PORT_DISCARD`` bit set while it is until cleared. No cell of the enabled port
                           enabled                                       with ``PORT_DISCARD`` set is dropped
drain_loaded_input         Input 2 with 24 unicast and 6 multicast cells Input bit clear while its cells wait, set
                           behind two paused outputs, disabled when half at ``y+22`` of its last issue after the
                           are accepted, then the outputs released       release, output bit at ``a+4``, no cell
                                                                         accepted after the stop
drain_loaded_output        Output 5 stopped by its ready with 30 unicast Output bit clear while stopped, set at
                           cells and 4 multicast cells for it, disabled  ``x+3`` of its last beat 7 with every held
                           and offered more, then released               cell and copy delivered, new cells dropped
drain_xoff_discard         Output 5 paused in every class with 18        Output bit clear while paused. Every held
                           unicast and 3 multicast cells, disabled, then cell dropped at the sink, counters 20 to 23
                           made a sink with ``PORT_DISCARD``. Then       equal the drops. Output 6 drains only at
                           output 6 stopped by its ready with 8 cells    ``x+3`` of its last beat 7: one or two
                           issued, disabled and discarded, and released  started cells are sent in full, in order,
                                                                         and the rest are dropped
drain_reenable             Output 5 stopped with 12 cells, disabled and  No bit and no ``PORT_DRAINED`` for the drain
                           enabled again before its drain ends, then     ended by the enable, and the output takes a
                           idle port 3 drained, enabled and disabled     cell again. Port 3 drains at ``a+4`` both
                           again                                         times, its bits read 0 from ``b+1``
drain_input_flush          50% load, a double-bit link error flushes     Input bit at the end of the later of
                           input 5, disabled by a write posted in the    ``D+10``, ``y+22`` and the stop, the output
                           flush's first cycle ``D``, then the traffic   bit by its events, and everything that
                           stopped                                       ``flush_full_load`` checks of the flush
drain_output_flush         50% load, an egress link error flushes        Output bit at the end of ``E+22`` or later,
                           output 5 (13 at 32 ports), disabled in the    by its events, and everything that
                           flush's first cycle ``E``                     ``output_flush_link`` checks of the flush
drain_all_but_two          50% uniform load with 20% multicast, every    Every disabled port's bits at the cycles its
                           port but 1 and ``NUM_PORTS-2`` disabled with  events give, the kept ports' bits never
                           the traffic running for 60 slots, then        set, ``irq_o`` at the first port drained in
                           stopped until every disabled port drains      both directions
discard_stopped_upstream   Input 3's upstream stops before beat 3 of a   Both bits of port 3 clear until the discard.
                           cell to output 3, port 3 disabled, then       The cell is ended in ``n = a+2``, counted
                           ``PORT_DISCARD`` set. ``PORT_DISCARD``        once as a flush drop of its class, never as
                           cleared and the upstream resumed while the    a framing drop, and both bits are set at
                           port is stopped, then the port enabled. Then  ``n+4`` and stay set. The late beats are
                           a cell for outputs 3 and 5 stopped before     discarded after the enable and the next cell
                           beat 5 with ``PORT_DISCARD`` set ahead of     is delivered alone. In the second part
                           disabling ports 3 and 5                       output 5's bit waits for the release of the
                                                                         copy owed to it, at ``n+4``
discard_back_to_back       ``PORT_DISCARD[3]`` set, then four rounds of  Each second cell is ended as a destination
                           two cells from input 3, the first starting at drop, counted once, and every statistics
                           phase 0 or 1 and the second stopped after 2   counter agrees with the model. Its drop is
                           to 5 beats. ``PORT_DISABLE`` is set for port  counted at ``a+9``, six or seven cycles
                           3 (and output 5) in the first cell's last     after the first cell's enqueue notice at the
                           cycle ``a``, so the second cell, for a        same input
                           disabled output, starts in ``a+1``
discard_missing_tlast      Input 4 disabled while it discards the beats  Ready up to ``u`` and stopped exactly from
                           after a missing ``tlast``. Then, with         ``u+1`` of the beat with ``tlast``. The
                           ``PORT_DISCARD`` set, the upstream stopped    second discard is ended in
                           two beats after a missing ``tlast`` and the   ``n = max(a+2, t0+7)`` with the input
                           port disabled                                 stopped from ``n+1`` and nothing counted but
                                                                         the framing drop, and the rest is discarded
                                                                         after the enable
drain_enable_edge          Idle port 5 disabled, then enabled by a write No drained bit and no ``PORT_DRAINED`` for
                           with its access phase in ``a+4``, the edge    the enable at ``a+4``. For the enable at
                           that sets both bits, and again with one in    ``a+5``, ``PORT_DRAINED`` is set at the end of
                           ``a+5``                                       ``a+5`` and ``irq_o`` rises in ``a+7``
discard_after_flush        Input 5, disabled with a cell in progress,    The flush cancels the cell and counts it, the
                           is flushed by a double-bit link error, and    discard ends it and counts nothing, and the
                           ``PORT_DISCARD`` is set after the flush's     input bit is set at the later of ``D+10`` and
                           first cycle                                   the cycles its events give. Everything that
                                                                         ``flush_full_load`` checks of the flush
discard_flush_same_cycle   As ``discard_after_flush``, run twice from    The discard ends the cell in the flush's
                           reset. The second run sets ``PORT_DISCARD``   first cycle ``D`` and counts nothing, the
                           up in the cycle ``y`` of the pop that the     flush cancels and counts it, and the second
                           first run showed to start the flush, so that  run pops in the same cycle as the first.
                           the input discards from ``y+3 = D``           Everything that ``flush_full_load`` checks
drain_owed_copy            Multicast cell A at input 3 owes output 5 a   Output 5's bit stays clear while A's copy is
                           copy behind a pause of its class. A           owed (the model counts one owed copy after
                           CRC-failed multicast cell B for 5 and 6       B's release). Once the pause ends the bit is
                           starts at input 3 before output 5 is          set at ``x+3`` of the copy's last beat.
                           disabled and is released. Once the pause is   With ``PORT_DISCARD`` the copy is dropped at
                           released, once ``PORT_DISCARD`` is set        the sink and the bit set at ``y+22``
drain_last_cell_paused     Input 2 with three cells for output 4,        Input bit at ``y+22`` of the last issue,
                           disabled, output 4 paused as soon as the      while at least one of the cells waits at the
                           last is issued                                paused output
random_port_drain          50% uniform load with 40% multicast, gaps     Every drained read by the harness's rules.
                           and backpressure, a random ``PORT_DISABLE``   A random set of ports drained at the end.
                           written at random slots, downstream pauses of Drains, counters agree, no flush
                           5 to 45 slots, one drained read per slot, for
                           500 slots, seeds 1 to 3
random_port_discard        As ``random_port_drain`` with 20% multicast,  As above, and copies balance with the sink
                           a random ``PORT_DISCARD`` (each port with     drops and ended cells counted. The ``DROP``
                           probability 1/2) written with each            flush register of every input equals its
                           ``PORT_DISABLE``, upstream devices stopped    allocated cells ended by a discard, every
                           inside a cell for 5 to 65 slots, and one      statistics counter agrees with the model,
                           port stopped inside a cell, enabled and then  and both kinds of discard occur
                           disabled and discarded mid-run
drain_corner_two_engines   ``single_cell_two_engines`` with output 2     Everything that test checks, port 2 drained
                           disabled once its cell is received            in both directions, both bits clear after
                                                                         the enable
drain_corner_one_credit    ``one_credit_left`` with input 1 disabled     As above, for port 1
                           once its pair is issued
drain_corner_reset_load    ``reset_under_load`` with ports 2 and 6       Everything that test checks, every port
                           disabled, and 6 discarding, 80 slots before   register reads 0 after the reset, and ports
                           the reset                                     2 and 6 carry cells again
drain_corner_link_residue  ``flush_mcast_residue`` with the paused       Output bit clear while the copy is owed, set
                           output disabled while input 7 owes it a       once the flush clears it, with the pause
                           copy, before the double-bit link error        still held. Everything that test checks
========================== ============================================= ============================================

Targets
-------

Each target run offers traffic to every input of the 32-port build for 2,000
slots of warm-up and measures the next 20,000 slots, then drains and runs the
scoreboard's final checks. A missed target is printed as ``MISSED`` and
fails the run, as a mismatch or a scoreboard error does.

=========================== ================================= ==============================================
Figure                      Runs                              Requirement
=========================== ================================= ==============================================
Delivered over offered      Uniform, nonuniform and bursty at At least 0.99, with no admission drops
                            95%
Mean latency ratio          Uniform at 80%                    At most 1.5 times the ideal output-queued
                                                              switch fed the same arrivals
Queueing delay ratio        Uniform at 80%                    Reported for information
Zero-load latency           zero_load_latency                 At most 56 cycles, last beat to first beat
Matching every slot         Every target run                  One ``issue_valid`` pulse per slot
=========================== ================================= ==============================================

The targets are those of two-plane operation. ``make target-plane-fenced``
builds the 32-port harness and runs uniform traffic at 95% and at 50% load
with plane 0 fenced from reset, over the same warm-up and window, and prints
the delivered fraction of each as an ``INFO`` line (also written to
``build/top/plane-fenced/info.txt``). The runs still compare every cycle with
the model and fail on a mismatch, but the fraction has no requirement. The
target is not part of ``make test``.

The targets are also those of the occupancy weight. ``make
target-wait-weight`` builds the 32-port harness and, with ``WEIGHT`` set to
wait and the reset wait thresholds, runs the three throughput runs at 95% and
the latency run at 80% over the same warm-up and window. Each figure is
printed as an ``INFO`` line against the requirement it would answer, with
``MET`` or ``MISSED`` (also written to ``build/top/wait-weight/info.txt``). A
missed figure does not fail the target. Only a run that cannot complete
does, which includes a mismatch with the model. The target is not part of
``make test``.

Latency is counted from the cycle in which beat 7 is accepted to the cycle in
which beat 0 leaves. The queueing delay of a cell is its latency minus the
zero-load latency for its arrival cycle.

Cover points
------------

The directed tests fail when their corner is not reached, so these are checked
in every run:

* a two-cell transfer issued (pair_in_order);
* a transfer cut to one cell by a missing credit in bank ``1-h``
  (one_credit_left);
* a paused class beside an eligible class at one output (pause_high_class);
* a paused class holding the shared pool (paused_class_pool, reserve_raise);
* a commit applied while both engines run (threshold_rewrite);
* framing errors with ``tlast`` on beat 0, mid-cell and missing
  (burst_framing_error, header_errors);
* reset with cells in every part of the core (reset_under_load);
* a multicast residue held by a pause and by a missing credit
  (mcast_paused_output, mcast_no_credit);
* a promoted queue passed over by a match that moved nothing (promo_pointer);
* a promoted pair issued by a run on its own diagonal (promo_diag_pattern,
  promo_classes_one_pair);
* a head promoted longer than the stamp range (promo_lone_cell);
* a turn passed in input order, held while a queue ahead of its owner is
  promoted, and passed after its owner's flush (turn_three_inputs,
  turn_promoted_ahead, turn_owner_flushed);
* a last credit withheld from a match of an input other than the owner, a
  credit taken by room for two while a turn is held, and a multicast copy
  taking the last credit of a held turn (turn_pool_two,
  turn_mcast_last_credit);
* a statistics read in the cycle of an increment (stats_same_cycle);
* a fence change copied during an input flush and during an output flush
  (plane_fence_input_flush, plane_fence_output_flush);
* a drain of a plane that still carries beats at the change, and a removal
  while a drain is pending (plane_fence_move, plane_fence_register);
* a beat forced on a plane before the first issue and beats forced beside a
  real cell on the plane in use (plane_fenced_beat);
* cells of both input banks at every output over one plane
  (plane_single_every_output);
* a queue emptied by the phase-0 issue in the cycle of its sweep, under each
  weight (wait_issue_empties);
* an issue at a commit boundary that moves cells by the stored occupancy or
  old wait bands, followed by issues that move none, and one that moves
  nothing by new occupancy thresholds (wait_switch_mid_matching);
* a wait read past the stamp range, and a head served only through
  promotion under the wait weight (wait_long_pause, wait_promotion);
* a cell ended by a discard before its terminating beat, its late beats
  discarded after the enable, and a cell ended while it owes another
  disabled output a copy (discard_stopped_upstream);
* queued cells dropped at a sink, and one or two started cells sent in full
  there after a wait for ``m_axis_tready_i`` (drain_xoff_discard);
* a drain ended by the enable before it finished (drain_reenable);
* a copy owed to a disabled output behind a pause while a multicast cell of
  the same input is released, and the same copy cleared by an input flush
  (drain_owed_copy, drain_corner_link_residue).

Matched pairs that move nothing, because another matching drained the queue
first, are counted and printed by every random run rather than forced by a
directed test. The random multicast runs also print the copies issued and the
grants that sent nothing.

The statistics counters are 48 bits wide, so neither a non-zero high word nor
the wrap is reached by events in simulation. The statistics unit test
(``test-stats``) writes counters near 2^32 and 2^48 straight into the counter
bank of ports 0 and 1 and checks the high word, the wrap to a small value and
the clear of all 48 bits. No top-level test covers them.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds deliberate test bugs, one-line RTL faults. ``dv/mutants/run.sh``
plants each one in a copy of the tree to show that its test fails, and none
of them is ever in the product. A row gives the file
and line, the kind (control or datapath), the operator, the test that must
catch the fault, the old and new text, and a waiver where one is written.

``dv/mutants/draw.py`` draws the lines with ``shuf`` on a fixed random source.
For each line it tries the operators of a fixed list in turn, starting at the
line's place in the draw, and applies the first that fits. Half of
every draw comes from control logic. The script skips declarations,
assertions, checker signals and the lines between ```ifndef SYNTHESIS`` and
```endif``. It finds the rows already in the table by their text, as
``run.sh`` does, so a line that has moved is never drawn twice. Three draws
were made, each committed before any of its rows was run:

- ``M01`` to ``M33``, over every unit.
- ``M85`` to ``M88``, over the output flush unit ``emb_egress_flush`` when it
  was added (``--files``).
- ``M89`` to ``M118``, 30 rows over the eleven files that had no rows or were
  written after the first draw: ``emb_egress_buffer``, ``emb_egress_sched``,
  ``emb_err_log``, ``emb_voq_flush``, ``emb_secded_enc``, ``emb_secded_dec``,
  ``emb_voq_mcast_window``, ``emb_dequeue_seq``, ``emb_crossbar``,
  ``emb_ingress_port`` and ``emb_rb_credit``. With ``--per-file 2`` the script
  first takes one control and one datapath line from each file, then draws
  the other eight across all eleven.

The rows ``M70`` to ``M72``, ``M77`` to ``M84``, ``M119`` to ``M122`` and
``M126`` are the faults of the proofs, chosen by hand, one or more per
proof, to show that each proof can fail. ``M123`` to ``M125`` and ``M127``
put the faults of ``M07``, ``M24``, ``M29`` and ``M11``, whose lines are
gone, on the lines that now do their jobs. ``M128`` to ``M130`` were chosen
by hand for the registered credit check and pause mask: every reader takes
the credit check unregistered, every reader takes the pause mask
unregistered (both by turning the copies' ``always_ff`` into
``always_comb``), and the fence copies load from the flush itself, a cycle
late. Each runs against the one top-level test written for it on the
8-port build (``test-top-case-NAME``). The first two are caught by the
assertions ``a_reader_forms`` and ``a_pause_registered`` in those tests,
and the third by ``a_fence_no_cell``, when an issue in the first flush
cycle sends a cell to the flushing output.

``M131`` to ``M142`` were drawn once with ``draw.py --since ed161a4 --count 12
--test test-top-fence`` over the lines that single-plane operation added or
changed, six in control logic and six in the datapath, and committed
before their first run. ``test-top-fence`` runs nine of the single-plane
tests on the 8-port build. ``M141`` clears the poison bit of a plane beat,
which no single-plane test reaches, and runs against ``poison_payload``
instead. ``M139`` survived its first run, because no test discarded beats of
both planes of one output in one cycle. ``plane_fenced_beat`` now does so
before the first issue and checks that the log keeps plane 0 and sets
``OVERFLOW``. ``M131`` (the reset value of a bank's read plane register,
loaded at every start before it is read) and ``M135`` (the counter words of
a port past ``NUM_PORTS``, which the control block never maps) are proved
equivalent by sequential checks in ``dv/mutants/equiv``: ``run.sh`` renames
the mutated module with a ``_gate`` suffix and SymbiYosys (abc pdr) proves
from reset and the same power-up state that a harness sees the same outputs
from both copies, for ``M135`` on the counts of the ports that are built.
``M131`` is checked without SECDED, whose decoder its register does not
feed, because with it the check does not finish.

``M143`` to ``M153`` were drawn once with ``draw.py --since 3db6f5a --count 12
--test test-top-wait`` over the lines that the wait weight added or changed,
six in control logic and five in the datapath (the datapath pool held no
more), and committed before their first run. Before the draw, the slice's
new band checkers were moved under ``ifndef SYNTHESIS`` beside its other
checkers, which the draw leaves out, because a first draw had landed on
them. ``test-top-wait`` runs seven of the wait weight tests and
``apb_registers`` on the 8-port build. ``M153`` (the occupancy second band of
an enqueue notice stuck at 0) survived its first run, because the wait tests
run mostly under wait, where the notice writes another value, and the sweep
rewrites the band every slot. It runs against ``random_uniform_full``, which
kills it.

The wait weight moved the lines of ``M01``, ``M120``, ``M121`` and ``M123``
more than 50 lines from where they were drawn, changed the spacing of
``M30``'s and rewrote those of ``M10`` and ``M126``, so ``run.sh`` finds them
gone. ``M154`` to ``M160`` put the same faults, in that order, on the lines
that now hold that text or do that job (``M155`` turns the empty-queue test
of ``band_of``, which took over ``M10``'s job, and ``M160`` is the age check
of the sweep's promotion, the fault that ``formal-service-bound`` must
catch), each against the test of the row it replaces.

``M206`` to ``M217`` were drawn once over the lines of run-time port
disable, six in control logic and six in the datapath, and committed before
their first run. The feature landed in two parts, and other work landed
between them (the input free lists' registered RAM pins, the slice's
registered matched state and the input buffer's pop heads) in some of the
same files, so no single base takes exactly the feature's lines. The draw
takes instead the lines that ``git blame`` gives to the first part's commit
or to a commit that the second part merged, each range listed by ``git
rev-list`` on its own:

.. code-block:: sh

   dv/mutants/draw.py --revs 'de4b2e7^!' c79abd3..e45b6a6 --count 12 --test test-top-drain

The pool held 265 lines in eleven files, 130 of them in control logic: the
``PORT_DISABLE`` and ``PORT_DISCARD`` registers and their decode, the input
stop, the admission mask and the copy drops at the ingress, the input
discard, the output sink in the egress buffer, the owed-copy counts, the
drained bits and their interrupt, the copy drop statistics and the input
buffer's unicast vector. ``test-top-drain`` runs eleven tests on the 8-port
build, about 13 seconds of simulation in all: ``apb_registers``,
``irq_registers``, ``disable_cell_states`` (the stop flag),
``disable_mcast_copies`` (the mask and the copy drops),
``discard_stopped_upstream`` and ``discard_back_to_back`` (the input
discard), ``drain_idle_port`` (the drained bits and the interrupt),
``drain_owed_copy`` (owed copies), ``drain_xoff_discard`` (the sink),
``drain_last_cell_paused`` (a transfer in flight) and
``random_port_discard``.

Port disable moved the lines of ``M31``, ``M82``, ``M107``, ``M108``,
``M113``, ``M114``, ``M115``, ``M132``, ``M133``, ``M134``, ``M136`` and
``M159`` more than 50 lines from where they were drawn and rewrote that of
``M111`` (the flush's cancel is now one of two cancels, beside the
discard's), so ``run.sh`` finds them gone. ``M193`` to ``M205`` put the same
faults, in that order, on the lines that now hold that text or do that job,
each against the test of the row it replaces, and ``M193`` keeps ``M31``'s
waiver. Where the text now appears twice (``M113``, ``M114`` and ``M159``),
the row takes the line in the branch that the original row was drawn on.
These rows were placed before the draw, so that the draw could not take
their lines again.

``make mutants``, which CI runs, takes every row. It runs each named test on
the unchanged tree in place, reusing the binaries that ``make test`` built,
and applies each fault to its own copy of the tree and runs its test there,
all in one pool of jobs. The simulation baselines run one after another in
one job, because several share a binary. A top-level test that ``test-top``
has already passed with seed 1 on the same 8-port binary, its log newer than
the binary, is not run again, so after ``make test`` those baselines cost
nothing, while a copy of the tree, which keeps no such log, runs every test.
Likewise, a proof that passed in the same build folder after the last change
to ``rtl/`` and ``dv/formal/`` (it leaves ``TARGET.passed`` there) is not
run again, nor is ``test-voq-cells64`` once ``test-voq`` has passed the same
binary.
Rows start longest first, so that no long row runs alone at the end: rows
closed by an equivalence proof, then proof rows, then the rest in table
order. A fault runs at the smallest size
that catches it: the 4-port unit testbench of its unit (``test-rb-p4``,
``test-engine-p4``, ``test-mcast-p4``, ``test-stats-p4``), the 64-cell input
buffer with multicast and SECDED (``test-voq-cells64``), the SECDED library
test (``test-secded``), or, for a unit without a testbench of its own,
``test-top-mutant``, a list of top-level tests on the 8-port build. The list
stops at the first test that fails, so a test at its end costs time only on
the unchanged tree and for the faults that pass everything before it. It ends
with the tests of the memory errors that the other tests do not plant
(``ecc_single_egress_queue``, ``output_flush_link`` and ``ecc_single_input``).
The 8-port build keeps its modules apart (Verilator's ``-fno-inline``) and
compiles every file on its own, so ccache gives each copy the objects of
every module it did not change, and a copy rebuilds in about 20 to 30 seconds
of CPU time instead of about 4 minutes. ``.ci/run`` puts the builds of ``make
test`` in the same cache, and each copy builds inside its own tree, so that
its paths relative to the tree match, and even the first copies find the
unchanged modules there. Faults on the control block's configuration merge
(``M26``, ``M28``) and shadow writes (``M02``) survive the statistics and
control unit testbench and stay on the top level.

A fault of a proof runs against the proof itself where it takes a few
minutes (``formal-secded``, ``formal-flush-hold``, ``formal-diag-step``,
``formal-class-rotation`` and ``formal-service-bound``), and otherwise
against a bounded check from reset of the proof's harness and assertions,
deep enough to reach the fault
(``formal-valid-matching-bmc``, ``formal-emm-bmc``,
``formal-conservation-bmc`` and ``formal-order-bmc``). The unbounded proofs
take too long for CI, and their induction step fails on some faults without
a trace from reset, which shows nothing about the fault. ``M79`` needs 27
cycles of the input buffer harness before the first freed cell, beyond what
a bounded run reaches in half an hour, and ``M121`` was written for the
bounded check of the whole service bound, which stays undecided, so both run
against the simulation test that fails on them (``test-voq-cells64`` and
``test-rb-p4``). ``M126`` runs against ``formal-service-bound`` itself.

A test failure, a proof's counterexample or the testbench's cycle watchdog is
a kill. A build error or a wall-clock time-out is not, and neither is a
proof's failed induction step or unreached cover, which leaves the row
undecided and fails the run. A survivor with a proof
in ``dv/mutants/equiv`` is accepted when ``eqy`` proves the two copies equal,
and at most two rows carry a written waiver. New rows are only ever appended,
and a row's fault is never changed. A row's test changes only when its test
is replaced (``M72`` moved from the age-bound proof to ``formal-diag-step``)
or cannot decide it (``M79`` and ``M121``, above). When a file is split or edited, a row's file and line follow
its unchanged text. A row whose text is gone (``M07``, ``M24`` and ``M29``,
after the statistics, control and input buffer rewrites of the error path)
stays in the table and is reported as ``line-gone``. A row whose fault does
not build stays too and is reported as ``no-build``. ``M90`` writes ``'0``
to a field of an enumerated type, which Verilator rejects. Neither counts as
in play. ``make mutants`` fails when fewer than 30 faults are in play, and a
row whose file is missing from its copy fails rather than counting as
``line-gone``. Each copy's build is deleted once its test has run and only
its log is kept.

Three rows of the third draw survived their first run, and each was closed
as follows:

- ``M92`` clears the start history of ``emb_egress_sched``, which only the
  start spacing assertion reads. ``dv/mutants/equiv/M92.eqy`` removes the
  assertions and proves the two schedulers equal.
- ``M102`` clears the address that ``emb_voq_mcast_window`` reports with a
  bitmap check. The input buffer testbench gained a scenario that flips one
  bit of the stored bitmap of a multicast cell as it links, when its queue
  has room in the window, and expects the corrected report of memory 3 with
  the cell's bank, address and syndrome in the cycle after the link. The
  testbench computes the syndrome with its own encoder.
- ``M118`` clears the address that ``emb_dequeue_seq`` reports with a cell
  row check. ``ecc_single_input`` reads it back from ``ERR_LOG`` and kills
  it, so that test was added at the end of the top-level list.

The table gives the result of every row on the RTL of commit f3f9a47, from
the measured run of ``.ci/run`` on that commit. Of the 142 rows, 105 are in
play. ``M185`` to ``M190`` put the faults of ``M08``, ``M16``, ``M20``,
``M143``, ``M145`` and ``M148`` on the lines that moving ``port_plus`` into
the package and registering the slice's matched state moved or rewrote, and
``M191`` and ``M192`` those of ``M02`` and ``M27`` on the lines that the
port disable registers moved, each against the test of the row it replaces.
``M185`` only changes when an engine assertion is checked and is proved
equivalent by eqy, as ``M08`` was, and ``M191`` keeps ``M02``'s waiver.
99 are killed, four are proved equivalent (``M185`` and ``M92`` by eqy, and
``M131`` and ``M135`` by the sequential checks above), and two are waived
with their reasons in the table (``M31`` and ``M191``).

In the earlier run on commit ffa1e2b, the rows ``M161`` to ``M170`` put the faults of ``M89``, ``M147``, ``M151``,
``M153``, ``M12``, ``M32``, ``M72``, ``M119``, ``M122`` and ``M142`` on the
lines that the splits of the egress buffer and the engine and the slice's
copies moved them to, and ``M181`` to ``M184`` put those of ``M17``,
``M18``, ``M81`` and ``M84`` on the lines that the split of the input buffer
moved them to; all fourteen are killed. 99 are killed, four are proved
equivalent (``M08``, which only changes when an engine assertion is checked,
and ``M92`` by eqy, and ``M131`` and ``M135`` by the sequential checks
above), and two are waived with their reasons in the table (``M31``, a reset
value of a header field used only with its stage bit, and ``M02``, the reset
value of the shadow write mark, which only an APB access held across a reset
would use).
``M03`` is gone with the dequeue sequencer's plane stage, ``M33`` with the
slice's pair check and ``M103`` with the dequeue sequencer's check stage.
The egress buffer's bounded checks run 24 cycles, up from 16, because a cell
now needs an issue step before it arrives. Of the 30 rows of
the third draw, 28 are killed, ``M92`` is equivalent and ``M90`` does not
build. The eqy proof of ``M92`` takes about 4 minutes of one CPU, most of it in the
partitions of the transmit row buffer.

On the RTL of version 1.8 (commit e45b6a6, whose RTL the later merges of
tests leave unchanged), ``run.sh`` with two jobs ran the 25 rows ``M193`` to
``M217``, reported the 13 rows that they replace as line gone, and ran again
the 23 earlier rows in play on the files that port disable changed. Those 23
kept their results: 21 were killed, ``M92`` was proved equivalent and
``M191`` survived with ``M02``'s waiver. Of the new rows, 23 were killed at their
first run, and ``M193`` survives as ``M31`` did, with the same waiver.
``M209`` survived its first run. It sets the reset value of the mark of a
``PORT_DISABLE`` write, which only an access phase in cycle 0 reads, that is
an APB write set up in the last cycles of internal reset and held until
``pready_o`` rises, and no test made one. The interface specification now
states that such an access changes no register, and
``apb_held_across_reset`` writes ``PORT_DISCARD``, ``PORT_DISABLE`` and a
threshold that way. ``M209`` runs against it and is killed, because the
fault writes ``PORT_DISABLE`` from the held write to ``PORT_DISCARD``.
``apb_held_across_reset`` also reads back every register of the shadow set
and its active copy after each held write, so ``M191`` runs against it too
and is killed. Its fault sets the shadow write mark in cycle 0 with the
registered word at its reset value 0, so every held write lands in
``THRESH_COUNT``, which then reads 7 where the model expects 2. ``M191``
and ``M209`` were run again with ``run.sh`` on this test and both are
killed. ``M02``, the same fault on a line that is gone, carries no waiver.

The repairs of the scheduler's pause, the egress start rule, the deficit
search and the credit unit's counters removed the lines of ``M110`` and
``M130``. ``M218`` and ``M219`` put the same faults on the lines that now do
those jobs, against the tests of the rows they replace. ``M220`` to ``M227``
were drawn once over the lines that the repairs added or changed, and
committed before their first run:

.. code-block:: sh

   dv/mutants/draw.py --since 22e9bf0 --count 8 --seed repairs-after-1.8

The egress scheduler's rows and the held pause's row (``M221``) run against
the top-level test written for their rule. A pause high only in odd cycles
never meets an egress start in the cycle after a high sample, so
``pause_odd_cycles`` cannot tell an egress that never pauses, and ``M222`` and
``M224`` run against ``pause_square_waves``. Every new row is killed.
``M129`` now falls on the register of the pause run counter, the nearest
``always_ff`` to its drawn line, and is killed there.

The credit unit's repair moved the line of ``M109`` by 51 lines, past the 50
that ``run.sh`` searches, and ``M228`` puts its fault on that line.

The credit turn moved the credit unit's rows ``M112``, ``M128``, ``M218``,
``M220``, ``M225``, ``M227`` and ``M228`` by more than 50 lines, and their
line numbers were set to the lines that now read as drawn. It rewrote the
check of ``M127``, and ``M237`` puts the same inverted condition on the new
check. ``M229`` to ``M236`` were drawn once over the lines of the credit
turn, and committed before their first run:

.. code-block:: sh

   dv/mutants/draw.py --since dbc08e5 --count 8 --seed credit-turn

The turn per output moved ``M112``, ``M218``, ``M220``, ``M228`` and
``M237`` again, and their line numbers were set the same way. It removed the
lines of ``M225``, ``M227``, ``M231``, ``M232``, ``M234`` and ``M235``.
``M238`` to ``M245`` were drawn once over the lines it changed, and committed
before their first run:

.. code-block:: sh

   dv/mutants/draw.py --since ff3ea52 --count 8 --seed credit-turn-output

``M239`` weakens the check behind the credit unit's counter assertion, which
no other logic reads, and ``dv/mutants/equiv/M239.eqy`` proves the unit
unchanged without assertions.

The credit turn per output and class and the pool turn per output and bank
moved ``M112``, ``M152``, ``M154``, ``M218``, ``M220``, ``M228``, ``M237``,
``M239``, ``M244`` and ``M245`` by more than 50 lines, and their line
numbers were set to the lines that now read as drawn. They removed the
lines of ``M233``, ``M238``, ``M241`` and ``M242``. ``M246`` to ``M253``
were drawn once over the lines they changed, and committed before their
first run:

.. code-block:: sh

   dv/mutants/draw.py --since 7ccbec1 --count 8 --seed credit-turn-class

``run.sh`` run on those 18 rows alone on commit 5ce3da4 killed 17 and proved
``M239`` equivalent again. The table now holds 203 rows, and 139 are in
play: 133 killed, five proved equivalent (``M185``, ``M92``, ``M131``,
``M135`` and ``M239``) and one survived and waived (``M193``). 64 are line
gone. The results of those 18 rows are from that run, and those of the
others from the measured run of ``.ci/run`` on commit 77ffa9f. The whole
table was not run again after the credit turn per output and class.

==== =========================== ======== ======================================== =================
Row  File                        Kind     Test                                     Result
==== =========================== ======== ======================================== =================
M01  ``emb_rb_slice.sv``         control  ``test-rb-p4``                           line gone
M02  ``emb_ctrl.sv``             control  ``test-top-mutant``                      line gone
M03  ``emb_dequeue_seq.sv``      control  ``test-top-mutant``                      line gone
M04  ``emb_voq_mcast_window.sv`` control  ``test-voq-cells64``                     killed
M05  ``emb_crossbar.sv``         control  ``test-top-mutant``                      killed
M06  ``emb_stats.sv``            control  ``test-stats-p4``                        killed
M07  ``emb_ctrl.sv``             control  ``test-top-mutant``                      line-gone
M08  ``emb_match_engine.sv``     control  ``test-engine-p4``                       line gone
M09  ``emb_stats.sv``            control  ``test-stats-p4``                        killed
M10  ``emb_rb_slice.sv``         control  ``test-rb-p4``                           line gone
M11  ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line-gone
M12  ``emb_match_engine.sv``     control  ``test-engine-p4``                       line gone
M13  ``emb_match_engine.sv``     control  ``test-engine-p4``                       killed
M14  ``emb_stats.sv``            control  ``test-stats-p4``                        killed
M15  ``emb_cioq.sv``             control  ``test-top-mutant``                      killed
M16  ``emb_match_engine.sv``     datapath ``test-engine-p4``                       line gone
M17  ``emb_voq_buffer.sv``       datapath ``test-voq-cells64``                     line gone
M18  ``emb_voq_buffer.sv``       datapath ``test-voq-cells64``                     line gone
M19  ``emb_ctrl.sv``             datapath ``test-stats-p4``                        killed
M20  ``emb_match_engine.sv``     datapath ``test-engine-p4``                       line gone
M21  ``emb_voq_free_list.sv``    datapath ``test-voq-cells64``                     killed
M22  ``emb_match_engine.sv``     datapath ``test-engine-p4``                       killed
M23  ``emb_mcast_sched.sv``      datapath ``test-mcast-p4``                        killed
M24  ``emb_stats.sv``            datapath ``test-stats-p4``                        line-gone
M25  ``emb_cioq.sv``             datapath ``test-top-mutant``                      killed
M26  ``emb_ctrl.sv``             datapath ``test-top-mutant``                      killed
M27  ``emb_ctrl.sv``             datapath ``test-stats-p4``                        line gone
M28  ``emb_ctrl.sv``             datapath ``test-top-mutant``                      killed
M29  ``emb_voq_buffer.sv``       datapath ``test-voq-cells64``                     line-gone
M30  ``emb_rb_slice.sv``         datapath ``test-rb-p4``                           line gone
M31  ``emb_ingress_port.sv``     control  ``test-top-mutant``                      line gone
M32  ``emb_match_engine.sv``     control  ``test-engine-p4``                       line gone
M33  ``emb_rb_slice.sv``         datapath ``test-rb-p4``                           line gone
M70  ``emb_mcast_sched.sv``      datapath ``formal-valid-matching-bmc``            killed
M71  ``emb_match_engine.sv``     control  ``formal-emm-bmc``                       killed
M72  ``emb_match_engine.sv``     control  ``formal-diag-step``                     line gone
M77  ``emb_secded_dec.sv``       control  ``formal-secded``                        killed
M78  ``emb_voq_flush.sv``        control  ``formal-flush-hold``                    killed
M79  ``emb_voq_free_list.sv``    datapath ``test-voq-cells64``                     killed
M80  ``emb_egress_buffer.sv``    control  ``formal-conservation-bmc``              killed
M81  ``emb_voq_buffer.sv``       control  ``formal-order-bmc``                     line gone
M82  ``emb_egress_buffer.sv``    control  ``formal-order-bmc``                     line gone
M83  ``emb_crossbar.sv``         control  ``formal-order-bmc``                     killed
M84  ``emb_voq_buffer.sv``       control  ``formal-conservation-bmc``              line gone
M85  ``emb_egress_flush.sv``     control  ``test-top-mutant``                      killed
M86  ``emb_egress_flush.sv``     control  ``test-top-mutant``                      killed
M87  ``emb_egress_flush.sv``     datapath ``test-top-mutant``                      killed
M88  ``emb_egress_flush.sv``     datapath ``test-top-mutant``                      killed
M89  ``emb_egress_buffer.sv``    control  ``test-top-mutant``                      line gone
M90  ``emb_egress_buffer.sv``    datapath ``test-top-mutant``                      line gone
M91  ``emb_egress_sched.sv``     control  ``test-top-mutant``                      killed
M92  ``emb_egress_sched.sv``     datapath ``test-top-mutant``                      equivalent
M93  ``emb_err_log.sv``          control  ``test-stats-p4``                        killed
M94  ``emb_err_log.sv``          datapath ``test-stats-p4``                        killed
M95  ``emb_voq_flush.sv``        control  ``test-voq-cells64``                     killed
M96  ``emb_voq_flush.sv``        datapath ``test-voq-cells64``                     killed
M97  ``emb_secded_enc.sv``       control  ``test-secded``                          killed
M98  ``emb_secded_enc.sv``       datapath ``test-secded``                          killed
M99  ``emb_secded_dec.sv``       control  ``test-secded``                          killed
M100 ``emb_secded_dec.sv``       datapath ``test-secded``                          killed
M101 ``emb_voq_mcast_window.sv`` control  ``test-voq-cells64``                     killed
M102 ``emb_voq_mcast_window.sv`` datapath ``test-voq-cells64``                     killed
M103 ``emb_dequeue_seq.sv``      control  ``test-top-mutant``                      line gone
M104 ``emb_dequeue_seq.sv``      datapath ``test-top-mutant``                      killed
M105 ``emb_crossbar.sv``         control  ``test-top-mutant``                      killed
M106 ``emb_crossbar.sv``         datapath ``test-top-mutant``                      killed
M107 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      line gone
M108 ``emb_ingress_port.sv``     datapath ``test-top-mutant``                      line gone
M109 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M110 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M111 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      line gone
M112 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M113 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      line gone
M114 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      line gone
M115 ``emb_ingress_port.sv``     datapath ``test-top-mutant``                      line gone
M116 ``emb_egress_buffer.sv``    datapath ``test-top-mutant``                      killed
M117 ``emb_voq_flush.sv``        datapath ``test-voq-cells64``                     killed
M118 ``emb_dequeue_seq.sv``      datapath ``test-top-mutant``                      killed
M119 ``emb_match_engine.sv``     datapath ``formal-diag-step``                     line gone
M120 ``emb_rb_slice.sv``         datapath ``formal-class-rotation``                line gone
M121 ``emb_rb_slice.sv``         control  ``test-rb-p4``                           line gone
M122 ``emb_match_engine.sv``     datapath ``formal-valid-matching-bmc``            line gone
M123 ``emb_ctrl.sv``             control  ``test-top-mutant``                      line gone
M124 ``emb_stats.sv``            datapath ``test-stats-p4``                        killed
M125 ``emb_voq_mcast_window.sv`` datapath ``test-voq-cells64``                     killed
M126 ``emb_rb_slice.sv``         control  ``formal-service-bound``                 line gone
M127 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M128 ``emb_rb_credit.sv``        control  ``test-top-case-credit_check_horizon``   killed
M129 ``emb_request_builder.sv``  control  ``test-top-case-pause_flush_phases``     killed
M130 ``emb_request_builder.sv``  control  ``test-top-case-pause_flush_phases``     line gone
M131 ``emb_dequeue_seq.sv``      control  ``test-top-fence``                       equivalent
M132 ``emb_ctrl.sv``             control  ``test-top-fence``                       line gone
M133 ``emb_cioq.sv``             control  ``test-top-fence``                       line gone
M134 ``emb_ctrl.sv``             control  ``test-top-fence``                       line gone
M135 ``emb_plane_status.sv``     control  ``test-top-fence``                       equivalent
M136 ``emb_ctrl.sv``             control  ``test-top-fence``                       line gone
M137 ``emb_err_log.sv``          datapath ``test-top-fence``                       killed
M138 ``emb_egress_buffer.sv``    datapath ``test-top-fence``                       killed
M139 ``emb_err_log.sv``          datapath ``test-top-fence``                       killed
M140 ``emb_plane_status.sv``     datapath ``test-top-fence``                       killed
M141 ``emb_dequeue_seq.sv``      datapath ``test-top-case-poison_payload``         killed
M142 ``emb_rb_slice.sv``         datapath ``test-top-fence``                       line gone
M143 ``emb_rb_slice.sv``         control  ``test-top-wait``                        line gone
M144 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M145 ``emb_rb_slice.sv``         control  ``test-top-wait``                        line gone
M146 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M147 ``emb_rb_slice.sv``         control  ``test-top-wait``                        line gone
M148 ``emb_rb_slice.sv``         control  ``test-top-wait``                        line gone
M149 ``emb_rb_slice.sv``         datapath ``test-top-wait``                        killed
M150 ``emb_rb_slice.sv``         datapath ``test-top-wait``                        killed
M151 ``emb_rb_slice.sv``         datapath ``test-top-wait``                        line gone
M152 ``emb_rb_slice.sv``         datapath ``test-top-wait``                        killed
M153 ``emb_rb_slice.sv``         datapath ``test-top-case-random_uniform_full``    line gone
M154 ``emb_rb_slice.sv``         control  ``test-rb-p4``                           killed
M155 ``emb_rb_slice.sv``         control  ``test-rb-p4``                           killed
M156 ``emb_rb_slice.sv``         datapath ``test-rb-p4``                           killed
M157 ``emb_rb_slice.sv``         datapath ``formal-class-rotation``                killed
M158 ``emb_rb_slice.sv``         control  ``test-rb-p4``                           killed
M159 ``emb_ctrl.sv``             control  ``test-top-mutant``                      line gone
M160 ``emb_rb_slice.sv``         control  ``formal-service-bound``                 killed
M161 ``emb_egress_read.sv``      control  ``test-top-mutant``                      killed
M162 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M163 ``emb_rb_slice.sv``         datapath ``test-top-wait``                        killed
M164 ``emb_rb_slice.sv``         datapath ``test-top-case-random_uniform_full``    killed
M165 ``emb_match_arbiters.sv``   control  ``test-engine-p4``                       killed
M166 ``emb_match_arbiters.sv``   control  ``test-engine-p4``                       killed
M167 ``emb_match_pointers.sv``   control  ``formal-diag-step``                     killed
M168 ``emb_match_pointers.sv``   datapath ``formal-diag-step``                     killed
M169 ``emb_match_engine.sv``     datapath ``formal-valid-matching-bmc``            killed
M170 ``emb_rb_slice.sv``         datapath ``test-top-fence``                       killed
M181 ``emb_voq_queues.sv``       datapath ``test-voq-cells64``                     killed
M182 ``emb_voq_queues.sv``       datapath ``test-voq-cells64``                     killed
M183 ``emb_voq_queues.sv``       control  ``formal-order-bmc``                     killed
M184 ``emb_voq_banks.sv``        control  ``formal-conservation-bmc``              killed
M185 ``emb_match_engine.sv``     control  ``test-engine-p4``                       equivalent
M186 ``emb_match_engine.sv``     datapath ``test-engine-p4``                       killed
M187 ``emb_match_engine.sv``     datapath ``test-engine-p4``                       killed
M188 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M189 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M190 ``emb_rb_slice.sv``         control  ``test-top-wait``                        killed
M191 ``emb_ctrl.sv``             control  ``test-top-case-apb_held_across_reset``  killed
M192 ``emb_ctrl.sv``             datapath ``test-stats-p4``                        killed
M193 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      survived (waived)
M194 ``emb_egress_buffer.sv``    control  ``formal-order-bmc``                     killed
M195 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      killed
M196 ``emb_ingress_port.sv``     datapath ``test-top-mutant``                      killed
M197 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      killed
M198 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      killed
M199 ``emb_ingress_port.sv``     control  ``test-top-mutant``                      killed
M200 ``emb_ingress_port.sv``     datapath ``test-top-mutant``                      killed
M201 ``emb_ctrl.sv``             control  ``test-top-fence``                       killed
M202 ``emb_cioq.sv``             control  ``test-top-fence``                       killed
M203 ``emb_ctrl.sv``             control  ``test-top-fence``                       killed
M204 ``emb_ctrl.sv``             control  ``test-top-fence``                       killed
M205 ``emb_ctrl.sv``             control  ``test-top-mutant``                      killed
M206 ``emb_egress_buffer.sv``    control  ``test-top-drain``                       killed
M207 ``emb_egress_buffer.sv``    control  ``test-top-drain``                       killed
M208 ``emb_port_drain.sv``       control  ``test-top-drain``                       killed
M209 ``emb_ctrl.sv``             control  ``test-top-case-apb_held_across_reset``  killed
M210 ``emb_ctrl.sv``             control  ``test-top-drain``                       killed
M211 ``emb_egress_buffer.sv``    control  ``test-top-drain``                       killed
M212 ``emb_port_drain.sv``       datapath ``test-top-drain``                       killed
M213 ``emb_ctrl.sv``             datapath ``test-top-drain``                       killed
M214 ``emb_cioq.sv``             datapath ``test-top-drain``                       killed
M215 ``emb_stats.sv``            datapath ``test-top-drain``                       killed
M216 ``emb_ctrl.sv``             datapath ``test-top-drain``                       killed
M217 ``emb_egress_buffer.sv``    datapath ``test-top-drain``                       killed
M218 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M219 ``emb_request_builder.sv``  control  ``test-top-case-pause_flush_phases``     killed
M220 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M221 ``emb_request_builder.sv``  control  ``test-top-case-pause_pattern_sweep``    killed
M222 ``emb_egress_sched.sv``     control  ``test-top-case-pause_square_waves``     killed
M223 ``emb_egress_sched.sv``     control  ``test-top-case-pause_odd_cycles``       killed
M224 ``emb_egress_sched.sv``     datapath ``test-top-case-pause_square_waves``     killed
M225 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M226 ``emb_egress_sched.sv``     datapath ``test-top-case-drr_shares``             killed
M227 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M228 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M229 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M230 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M231 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M232 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M233 ``emb_rb_slice.sv``         datapath ``test-rb-p4``                           line gone
M234 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M235 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M236 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M237 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M238 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M239 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           equivalent (eqy)
M240 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M241 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           line gone
M242 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           line gone
M243 ``emb_request_builder.sv``  datapath ``test-rb-p4``                           killed
M244 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M245 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M246 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M247 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M248 ``emb_rb_slice.sv``         control  ``test-rb-p4``                           killed
M249 ``emb_rb_credit.sv``        control  ``test-rb-p4``                           killed
M250 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M251 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M252 ``emb_rb_credit.sv``        datapath ``test-rb-p4``                           killed
M253 ``emb_rb_slice.sv``         datapath ``test-rb-p4``                           killed
==== =========================== ======== ======================================== =================

Memory protection tests
-----------------------

These top-level tests run the core and the reference model in lockstep, like
every other top-level test, so every issued matching, departure, ``tuser``
beat, interrupt output and register read is compared cycle by cycle. On top of
that, each test reads the registers it concerns and checks them against its own
expectations. Syndromes come from the test's own SECDED encoder, written from
the code in the interface specification. Errors are planted through the
harness backdoor into the RAM arrays. A test that cannot plant its error fails.
Every test runs on seed 1 and prints its progress.

In the model-only build (``make test-top-model``) a flush is started by the
test in the cycle ``D`` that the specification gives for the planted word. With
the core, ``D`` is taken from the ``flush_start`` observation point and
compared with that cycle where the specification fixes it. Output flushes
work the same way through ``output_flush_start``. The harness fails a test
when an uncorrectable egress link entry, read for the start of its copy, has
not flushed the output by two cycles after that start. Without the core it
starts the flush in that cycle. Because the model follows every flush that the
core starts, the harness also fails a test when the core flushes an input or an
output where the test planted no link, fanout or free-list error, and the
random runs check that no flush started and no cell was lost.

=========================== ================================================ ==================================================
Test                        Stimulus                                         Checks beyond lockstep and scoreboard
=========================== ================================================ ==================================================
ecc_single_input            40% background load. A held queue of three       Cells delivered intact. ERR_LOG memory, port,
                            cells with one flipped data bit in a row of      bank, address (4 x cell + row, cell number of the
                            the head cell, then a held queue with one        popped head) and syndrome. OVERFLOW set by the
                            flipped Hamming bit in the link entry read at    bitmap error while the link error is logged.
                            the first pop, then a multicast cell with one    IRQ_STATUS.CORRECTED and its W1C clear, irq_o
                            flipped bitmap bit before it is linked           with CORRECTED enabled. Counter 26 after each
                                                                             error (1, 2, 3). Every counter against the model
ecc_single_fanout           Twice, with an empty log: a multicast cell with  Copies reach exactly the bitmap. ERR_LOG memory
                            one flipped bit in its bitmap word before it is  3, port, bank, cell number and the syndrome of a
                            linked, first a data bit and then a check bit,   NUM_PORTS-bit word, not overflowed. CORRECTED
                            delivered beside 30% background load             and its clear. Counter 26 after each error (1, 2)
ecc_single_free_list        1,088 cells through one input, then one flipped  Probe delivered intact. Counter 26 at least 1.
                            bit in every word of its bank 0 free list and    Log memory 2, port, bank 0, corrected, syndrome,
                            one new cell                                     ERR_ADDR a list position, OVERFLOW exactly when
                                                                             the counter exceeds 1. CORRECTED and its clear.
                                                                             The model leaves these open while the planted
                                                                             words can be read, because the list order is free
ecc_single_egress           Egress stopped with three cells of one queue,    Cells delivered intact. Log memory 4, output,
                            one flipped bit in a row of the third cell,      bank 0, row in ERR_ADDR, syndrome. CORRECTED.
                            held in its egress bank                          Counter 29 at the output is 1, 26 at the input 0
ecc_single_egress_queue     Egress stopped with five cells of one queue, one Cells delivered intact and in order. The link
                            flipped bit in the link entry of the fourth      entry names the fifth cell before the flip. Log
                            (read when it starts); then 192 cells through    memory 5, output, bank and cell of the fourth,
                            the output, one flipped bit in every word of     syndrome, counter 29 is 1, 26 at the input 0.
                            its bank 0 free list and one new cell            Then as ecc_single_free_list with memory 6 and
                                                                             counter 29
poison_payload              Class 1 given a reserve of 4 per egress bank     The cell is never delivered. With the egress
                            and no shared pool. A held cell with two         stopped, class 1 still takes its full reserve of
                            flipped payload bits in rows 1 to 3, released    8 credits after the drop (9 cells issued with the
                            with the egress stopped, then 12 class 1 cells   poisoned one). Poison drop counter of class 1 at
                            from six inputs                                  the output is 1, of the other classes 0. Counter
                                                                             27 at the input is 1. Log uncorrectable, memory
                                                                             0, address and syndrome. IRQ_STATUS.POISONED,
                                                                             irq_o with POISONED enabled
poison_header_class         The same with the two class bits of the header   As poison_payload: the drop, the credit and the
                            (byte 0 bits 2:1, data bits 2:1 of row 0)        counter use the class chosen at issue. The two
                            flipped                                          flips are checked to be a detected double error
egress_tuser                Egress stopped with three cells of one queue,    ``tuser`` high on exactly one beat, beat 7 of the
                            two flipped bits in a row of the third cell in   third cell. Counter 30 at the output is 1. Log
                            its egress bank                                  uncorrectable, memory 4, row, syndrome.
                                                                             IRQ_STATUS.EGRESS_UNCORRECTABLE
flush_full_load             Full load on every input in classes 0 to 2. A    Flush starts at y+3 of the pop that reads the
                            held class 3 queue with two flipped bits in the  entry. Other inputs lose no cell. The flushed
                            link entry read at its first pop, released at a  input delivers traffic received after D+9. Per
                            random phase                                     class, cells neither delivered nor dropped at
                                                                             admission equal the flush counters and DROP +
                                                                             0x1C. irq_fatal_o rises with FLUSH enabled at
                                                                             reset. FLUSH_PORTS names the input. Counter 28
                                                                             is 1. Log memory 1, cell, syndrome
flush_mcast_residue         A multicast cell with a residue at a paused      The residue and the cell behind it send no copy,
                            output and a second cell behind it, then a link  even after the pause ends. A new multicast cell
                            error at the same input as in flush_full_load    reaches its whole bitmap. Counts, registers and
                                                                             log as in flush_full_load
flush_fanout                Twelve cells keep the input's transfers busy,    Flush no later than D = W+3. The transfer issued
                            then a multicast cell whose last beat is at      just before D is cancelled. The cell sends no
                            phase 4 gets two flipped bitmap bits before it   copy. New cells of the input are delivered.
                            is linked                                        Counts, registers and log (memory 3) as in
                                                                             flush_full_load
flush_free_list             1,088 cells through one input, then two          A probe allocation flushes the input. Counts,
                            flipped bits in every word of its bank 0 free    registers and log (memory 2) as in
                            list and single probe cells                      flush_full_load. ERR_ADDR is a list position
irq_registers               CRC and framing drops with IRQ_ENABLE masks,     Reset values and masks of IRQ_STATUS, IRQ_ENABLE,
                            two corrected rows, a link-error flush           FLUSH_PORTS and FLUSH_OUTPUTS. W1C, writes of 0
                                                                             keep bits. irq_o follows status and enable.
                                                                             OVERFLOW on the second error, ERR_LOG cleared by
                                                                             1 and not by 0. irq_fatal_o follows FLUSH and
                                                                             its enable. An idle port's drain sets
                                                                             PORT_DRAINED at the end of ``a+5``, masked until
                                                                             enabled, kept by the port's enable and cleared by
                                                                             1. Without ECC_EN the error registers and
                                                                             FLUSH_OUTPUTS read 0
flush_reset                 60% load, a link-error flush, ``rst_ni``         Every port ready and FLUSH_PORTS, IRQ_STATUS and
                            asserted 1 to 6 cycles into the flush            ERR_LOG read 0 in the first cycle after reset.
                                                                             The input that was flushing delivers traffic
output_flush_link           Full load on every input in classes 0 to 2. An   Nothing issued to the output in E to E+19. The
                            output stopped with five class 3 cells of one    three copies started first leave in full, the
                            queue in its egress buffer, two flipped bits in  fifth is dropped. The fourth, when started
                            the link entry of the fourth and two in one of   before E, leaves in full with ``tuser`` on beat
                            its rows, then released, and stopped again from  7, counter 30 and OVERFLOW. Other outputs lose
                            E to E+32 so that started copies leave after the
                            flush                                            no cell. Per class, copies to the output
                                                                             neither delivered nor dropped at admission equal
                                                                             counters 20 to 23 and the model. The output
                                                                             sends traffic after E+20. FLUSH_OUTPUTS,
                                                                             OUTPUT_FLUSH and their W1C clears,
                                                                             irq_fatal_o, counter 31 is 1, log memory 5
                                                                             with bank, cell and syndrome. Then the refill
                                                                             below
output_flush_drr            As output_flush_link, with every class in the    As output_flush_link. The deficit round robin
                            deficit round robin group and quanta 1 to 4      state kept across the flush is compared in
                                                                             lockstep with the departures
output_flush_free_list      192 cells through the output, then full load     As output_flush_link, with log memory 6 and a
                            and two flipped bits in every word of its bank   list position in ERR_ADDR. Exactly one flush,
                            0 free list, the output stopped from E to E+32   so the list's reset state reads no planted word
output_flush_mcast_residue  A multicast cell whose copy to the output waits  The residue copy is issued after E+19 and
                            in its residue behind a pause, a second cell     delivered, the second cell follows it. The
                            behind it, then an egress link flush of the      four cells lose only their copy to the output,
                            output with four multicast cells to it and       at least one of them. Counts, registers, log
                            another output queued or in flight, and the      and refill as in output_flush_link
                            pause ended in E+1
output_input_flush          A held output flushed by its link entry in the   D = E. A transfer of the input to the output
                            cycle in which 13 cells from one input to it     is cancelled and another arrives in the output
                            are followed by a multicast cell of that input   flush. Per class, cells of the input or to the
                            with two flipped bitmap bits                     output that were lost equal the input's flush
                                                                             counters plus the output's drop counters. The
                                                                             log holds the fanout word with OVERFLOW. Both
                                                                             ports carry new traffic. Registers of both
output_flush_two            A multicast residue held at two paused outputs,  One E for both. Each residue copy is issued
                            both outputs held and released in one cycle      after the flush and delivered. The log holds
                            with a flipped link entry each                   the lower output with OVERFLOW. Counts,
                                                                             registers and refill of both
output_flush_reset          60% load, an egress link flush, ``rst_ni``       Every port ready and FLUSH_OUTPUTS, IRQ_STATUS
                            asserted 1 to 18 cycles into the flush           and ERR_LOG read 0 in the first cycle after
                                                                             reset. The output sends traffic, counters 20
                                                                             to 23 and 31 read 0, and the refill passes
=========================== ================================================ ==================================================

The refill that ends the output flush tests checks the output's credits and
free lists after its flush. With the output idle and stopped, class 0 sends
96 cells and then classes 1 to 3 send 20 each. Every queue alternates banks
from bank 0, so with the reset reserves exactly 40 cells per egress bank are
issued in class 0 and then exactly 64 per bank in all, a number that only an
output holding every credit reaches. The test counts them from ``issue_xfer``
and ``issue_mcast``, and all 156 cells must be delivered intact once the
output starts again, which fails when a free list lost or repeated a cell.

The build without multicast, statistics and SECDED also runs
``irq_registers``, so its interrupt registers and the error registers that
read 0 are covered. The other tests above need SECDED and are not in its
list.

The reference model self-test (``make test-model``) adds directed cases worked
by hand from the specification: two corrected rows of one cell (delivered at
its zero-load time, counter 26, the log of the first with OVERFLOW, the W1C and
ERR_LOG clears), a poisoned unicast cell (dropped at y+19, its credit seen by
the snapshot of slot 8 with a class reserve of one), a poisoned multicast copy
pair, an uncorrectable egress row (data as stored, ``tuser`` on beat 7 only),
flushes at D = y, y+1, y+2 and y+3 (nothing issued in D, cancellation with the
credit back at y+2, completion at y+3, ``tready`` low in D+1 to D+8, flush
drops from ``occ``, FLUSH_PORTS, IRQ_STATUS, ``irq_fatal_o``), a cell whose
enqueue notice falls in the flush, a cell with a bad CRC released in cycle D,
and no new flush before D+10. For the output flush it works a cell in flight at
E (dropped at y+19, its credit first seen by the first snapshot after E+19), a
poisoned cell in flight (an output flush drop counted at E+19, not a poison
drop at y+19), a cell started before E and stalled past E+19 (sent in full, its
credit never returned, so the next cell of its class waits for another return)
beside a queued one (dropped at E+19 in its class), a multicast residue held by
the fence, two outputs in one cycle, input and output flushes with D = E = y+1
and y+3 (each cell counted once, at the input or at the output), and a reset in
the flush. The scheduler's pause mask is checked with one cell first requested
by the snapshot of slot 4 (cycle 30): a pause sampled high at the ends of
cycles 21 to 28 holds ``PD`` in cycle 30 and delays the request by a slot,
while seven samples, or eight ending at the end of 27, do not; a release first
sampled low at the end of 28 is requested by slot 4 and one at the end of 29 by
slot 5; a raise first sampled at the end of 21 stops every request, while one
at the end of 22 or 31 leaves the issue of cycle 48 moving the cell, which
then waits at the egress. An output flush from cycle 48 stops that issue and
one from cycle 49 does not, for a unicast pair and for a multicast copy, and
the multicast issue reads the pause of its step as the unicast issue does. The
egress start is checked with the pause sampled high at the end of 66, of 67,
of both, of 66 to 68 and of 66 to 69, which start the cell in cycles 68, 68,
70, 70 and 72, and with a pause high in every odd cycle, which delays nothing.
A statistics window read whose ``pwdata_i`` and ``pstrb_i`` change in every
access cycle returns its counter and writes nothing. The fence is checked with flushes starting in cycles 10, 11,
30, 48 and 49, so that a snapshot or an issue falls in E-1, E, E+19 and E+20. A
cell with a bad CRC raises the ingress pause for the one cycle it is allocated.
The model's header CRC is also checked against the CRC-32 check value of the
string ``123456789`` (``0xCBF43926``).

For the top-band diagonal the self-test works these cases at the engine: a run
on diagonal 1 at 4 ports that matches a pair the reset pointers would pass
over, and the moves its accepts record; a second iteration that searches from
a kept pointer; diagonal pairs of the engine's previous matching and of the
other engine's run, passed over with a second band of 0 and matched when
another promoted class keeps it at 5; both diagonals at 2 ports; and a
threshold band that ignores the diagonal. With the whole model it checks
that the engines of slots 7 and 8 search from diagonals 7 and 8 at 32 ports,
and that at 4 ports the engine of slot 9 passes over its diagonal pair
because its own previous matching holds it.

The multicast credit recheck case, where the last bank credit is taken by the
previous matching's unicast pair just before a multicast issue, is not forced
by a directed test. The random multicast runs reach it, and the lockstep
comparison of ``issue_mcast`` checks every copy against the model.

Scheduler proofs
----------------

SymbiYosys proves the scheduler's invariants at 4 ports. Each proof has a
harness in ``dv/formal/sched`` that drives the units from free inputs, holds
reset for the first cycle and runs the slot timer of the top level. Every
property is written there as a clocked immediate assertion over helper
registers, because Yosys takes no sequences, and again as concurrent SVA in
the unit that every simulation runs, so the top-level tests check it at 32
and 8 ports. Each proof also has a cover of its subject and a planted fault in
``dv/mutants/mutants.tsv`` that makes it fail. ``make formal`` runs every
proof but the undecided ``formal-service-engines``, and each target fails on
any result but a pass (a failed, unknown or timed-out task, or a design that
does not elaborate). A target runs the tasks of its proof one after another
and stops at the first that does not pass.

The valid matching proof takes the request builder (its slices, credit unit
and multicast scheduler) with both engines. The EMM and diagonal proofs take
both engines alone, with their second band, multicast ports and pointer
moves. The class rotation proof and the service bound proof take one
request slice. In the service bound proof the engines are replaced by a
free matching of the slice's input, which is limited only by the diagonal
step that ``formal-diag-step`` proves. The credits, the pauses and the
multicast ports come from free inputs, which allows every behaviour of the
other slices, the credit unit and the multicast scheduler, and more.
Promotion, the sweep, the request, the class choice and the issue of the
watched queue are the design's own. Requests, thresholds, caps, pointers,
pauses, credits, flushes and the multicast window are free unless an
assumption below limits them.

======================= =================================================== ==========================================================
Target                  Property and harness                                Assumptions
======================= =================================================== ==========================================================
formal-valid-matching   The issued unicast pairs (``issue_xfer``) and       None: every input of the request builder is free.
                        multicast copies (``issue_mcast``) use each input
                        and each output at most once, in every cycle. SVA:
                        ``a_issued_matching_valid`` in the request builder.
formal-emm              Each engine hands over a matching that is EMM(k),   Thresholds active 1 to 4. Caps 1 to 8 and, as the
                        as the interface specification defines it, for the  property's condition, at least 4. ``req2`` never above
                        promoted band and every active threshold k, on the  ``req``, because it is the band after a loss.
                        ports the multicast step left free. The harness
                        weighs each pair from the engines' ports alone.
                        SVA: ``a_emm`` in the engine, with the band of the
                        matching phase as a matched pair's weight, for runs
                        that end uncut with every second band at or below
                        its band.
formal-diag-step        Four steps of the service bound, for every pair.    Bands 0 to 5, ``req2`` never above ``req``. Caps and the
                        Diagonal: in the run of slot S, every pair (i, (i + threshold count are free, because the engine limits them
                        S) mod 4) whose snapshot request is in band 5,      itself. The issue finds any matched pair drained or not,
                        between ports that the multicast step left free and as the solver chooses.
                        not held by the engine's own previous matching or
                        the other engine's work, is matched by the first
                        iteration. The harness takes the diagonal from the
                        slot number, not from the counter. Moves: after the
                        issue, a pair of that iteration that the issue kept
                        has the band-5 grant pointer of its output one past
                        its input and the band-5 accept pointer of its
                        input one past its output. Masked request: a pair
                        with a band-5 snapshot request between free ports
                        whose effective band is below 5 is held by one of
                        those two matchings. Kept work: the work of a run
                        keeps every pair into its result. SVA:
                        ``a_diag_step`` and ``a_top_moves`` in the engine.
                        The last two steps follow from
                        ``a_accept_free_input`` and ``a_busy_inputs``, and
                        the masked request is the effective band rule
                        itself.
formal-class-rotation   For a pair and a class chosen by the solver: while  Enqueue notices, head stamps and matches name a real
                        the class is promoted, an issue of the pair that    output. Issues come in phase 0 from slot 2 on, from the
                        finds it eligible and passes it over brings the     slot timer.
                        pair's class pointer strictly closer to it, so the
                        fourth such issue chooses it. SVA:
                        ``a_class_rotation`` in the request slice.
formal-service-bound    For a queue chosen by the solver whose cell becomes The bound's conditions while the cell waits: its class is
                        committed head in slot X0, either by a notice that  not paused and can take a credit in its head bank, no
                        finds no committed cell or by an issue that moves   multicast step takes its input or output, and its input
                        the head before it, the cell is issued in phase 0   is not flushed. Notices name a real output, come in odd
                        of slot X0 + age limit + 19 or earlier, the bound   cycles at least 8 apart and never take a count past the
                        of the interface specification at 4 ports. The      1,024 cells of the input buffer. A head stamp names the
                        solver picks the age limit (0 to 1023, 0 acting as  queue that the issue of its slot moved, once, after phase
                        1). Thresholds and caps keep their reset values.    0, and carries any stamp. Issues come in phase 0 from
                        The class rotation step is checked again on this    slot 2 on. The diagonal step (``l_diag_issue``, below).
                        slice. Helper assertions give the steps of the
                        derivation (below). SVA: none of its own.
formal-service-engines  The same bound on a harness with the request slice  As for ``formal-service-bound`` before, with both engines
                        of the target input and both engines, checked from  in place of the diagonal step and the free inputs of the
                        reset to a depth. Outside ``make formal``.          other inputs limited to bands 0 to 5 and ``req2`` never
                                                                            above ``req``. The proved steps and the engine invariants
                                                                            are assumed.
======================= =================================================== ==========================================================


Every proof runs with ``NUM_PORTS`` 4 and the shipped defaults of every other
parameter. The engine invariants that induction needs (busy ports are the
matched and multicast ones, a registered grant names one free input and a free
output, and issues run from slot 2 on) are proved with every engine proof.

====================== ================== ============================= =============== =================
Target                 Engine             Depth                         Run time        Planted fault
====================== ================== ============================= =============== =================
formal-valid-matching  smtbmc bitwuzla    unbounded (k-induction, k=19) 691 s           ``M70``, ``M122``
formal-emm             smtbmc bitwuzla    unbounded (k-induction, k=18) 217 s           ``M71``
formal-diag-step       smtbmc yices       unbounded (k-induction, k=20) 71 s            ``M72``, ``M119``
formal-class-rotation  smtbmc yices       unbounded (k-induction, k=2)  14 s            ``M120``
formal-service-bound   smtbmc bitwuzla    unbounded (k-induction, k=2)  231 s           ``M126``
formal-service-engines smtbmc yices (bmc) 200 cycles, undecided at 161  not finished    none
====================== ================== ============================= =============== =================

Run times are wall times of each target, covers included, measured with one
proof at a time and one solver process on the shared development machine.
The base case of each induction runs deeper than ``k`` (30, 34, 30, 20 and
20 cycles), so that it reaches the first check of both engines. Each planted
fault was applied to a copy of the tree by ``dv/mutants/run.sh`` and its
target failed with a counterexample from the base case: ``M72`` at step 28
(``a_top_moves``), ``M119`` at step 12 (``a_diag_step``) and ``M120`` at step
19 (``a_rotation_distance``, the pointer distance that ``a_class_rotation``
rests on). ``M70``, ``M71`` and ``M122`` run against the bounded checks
``formal-valid-matching-bmc`` and ``formal-emm-bmc`` (30 cycles each), which
fail on them at steps 27, 26 and 10.

Service bound proof
^^^^^^^^^^^^^^^^^^^

``formal-service-bound`` proves the whole bound at 4 ports for every age
limit by k-induction, so it holds for every cell, not only for cells that
become head soon after reset. Its harness holds the request slice of the
target input and the slot timer. The slice runs the sweep, the request and
the issue step as it does in the core. The engines are left out, and the
slice gets a free matching at every issue instead. One assumption,
``l_diag_issue``, limits that matching:

    When the snapshot of the run of slot S, with S mod 4 equal to
    (j - i) mod 4, sees the pair (i, j) request band 5 and the multicast
    step takes neither port, the pair is in the matching issued in cycle
    8S, 8S+8 or 8S+16.

The harness applies it only to snapshots taken once issues have started
(slot 3 on). It is a direct consequence of two properties that
``formal-diag-step`` proves for both engines and every pair, and of the way
the top level issues:

* ``a_diag_step``: the first iteration of the run matches such a pair,
  unless the engine's own previous matching or the other engine's work holds
  it in the run's first cycle (8S).
* ``a_work_kept``: an engine's work keeps every pair to the end of the run
  and into its result.
* The top level hands every request slice the matching of the engine of the
  current slot's parity, and every slice's request goes to the engines
  unchanged. In cycle 8S the issued matching is the engine's own previous
  one, in 8S+8 the other engine's run, and in 8S+16 the run of slot S.

The diagonal step was proved with free requests, free multicast ports and
free drained results, so it holds whatever the slices and the multicast
scheduler do. The assumption leaves out the runs of slots 1 and 2, which
only weakens it. For slot 1 it would also need the engines' reset state,
because no issue comes in cycle 8. If you remove ``l_diag_issue``, the
induction fails.

The class rotation step is not assumed. The harness instantiates the
rotation checker of ``formal-class-rotation`` with its assertions, and they
pass here as well. The other assumptions describe the slice's environment
(see the table above).

Helper assertions carry the steps of the interface specification's
derivation through the induction. Each holds while the target cell waits.

======================= ==================================================================
Assertion               What it states
======================= ==================================================================
``a_stamp``             A head that the sweeps since slot X0 have not promoted has an age
                        of at least its wait less one slot, and an age below the limit
                        once the sweep has passed its class in the current slot.
``a_promoted``          The head is promoted from the cycle after the sweep of its class
                        in slot X0 + age limit + 1.
``a_request``           The pair requests band 5 from phase 5 of that slot.
``a_bands``             Every stored threshold band of the slice is below band 5.
``a_count``             One window has opened for every diagonal slot from X0 + age limit
                        + 2 whose snapshot was taken, the last stays open until its third
                        issue, and the rotation checker has counted at least one pass of
                        the class for every closed window.
``a_window``            An open window matches the slot number and its issues.
``a_moved``             No head stamp for the target queue can arrive after slot X0.
``a_timer``             The wait counter follows the slot number, and issues have started
                        once the head has waited two slots.
``a_cocc_held``         The queue keeps a committed cell.
``a_wait_within``       The wait never passes the bound.
``a_service_bound``     The cell is issued in phase 0 of slot X0 + age limit + 19 at the
                        latest.
======================= ==================================================================

The proof task runs on Bitwuzla and passes at k = 2 in 21 s. Yices did not
finish the same induction step in 10 minutes. The cover task runs on Yices
in 208 s and reaches an issue of the promoted target after its pair was
issued another class (``c_served_promoted``, step 34), the same at an age
limit of 4 (``c_served_limit_4``, step 34), the rotation checker's own
cover (step 50), and an issue of the target within two slots of the bound
(``c_served_late``, step 146), so the assumptions leave the bound's last
slots reachable. These times were measured beside one other proof run,
while the machine's load was about 10 on 8 CPUs. The cover of an earlier
form of the harness, fixed at age limit 1, took 92 s at a lower load. At 231 s the target is over the two minutes that a proof of
CI's fast set may take, so it stays outside CI, although its proof task
alone would fit.

``M126`` makes the sweep promote only at an age above the limit, one slot
late. ``dv/mutants/run.sh`` applied it to a copy of the tree, and the proof
task failed with a counterexample from the base case at step 11 on
``a_stamp``, the promotion step of the derivation.

The proof covers 4 ports with reset thresholds and caps. The wait is
counted in its own 11-bit register, because the bound passes the 1,024-slot
range of the stamps at age limits above 1004.

The harness of this proof (``emb_formal_compose.sv``) repeats about 30 lines
of the harness of ``formal-service-engines`` (``emb_formal_service.sv``),
mostly the assumptions on enqueue notices and head stamps, and counts its
own slot timer, a copy of the top level's, because it has no engine pair to
take the timer from. The two harnesses were left apart, so a change to those
assumptions must be made in both.

``formal-service-engines`` keeps the earlier bounded check of the same bound,
with the request slice and both engines in the harness and the proved steps
assumed, outside ``make formal``. It is not decided. Its first check falls in
cycle 160, and smtbmc with Yices ran for 43 minutes on it, and abc bmc3 for
27 minutes and, on a harness with all four request slices, 21 minutes. A
copy with the sweep never setting ``promoted`` (``M121``) fails it at step
162 in 428 s. ``M121`` keeps ``test-rb-p4`` as its test, which decides it.

Coverage
--------

``make coverage`` measures line, branch, port toggle and functional coverage.
It builds the core with the testbench and the reference model three times with
Verilator's ``--coverage-line`` and ``--coverage-user`` (32 ports, 8 ports and
the lean 8-port build, into ``build/coverage``), and the unit testbenches at
their small sizes (the four VOQ buffer variants, the engine, the multicast
scheduler and the request builder at 4 ports, and the statistics block at 32
and 3 ports). It then runs every top-level test at 8 ports, every test but the
four ``target_*`` measurements at 32 ports, the lean list and each unit
testbench. Every run writes its own data file, ``verilator_coverage`` merges
them into ``build/coverage/coverage.dat`` and writes the annotated sources to
``build/coverage/annotated``, and ``dv/coverage/report.py`` writes the summary
to ``build/coverage/report.txt``. A failed test, a line of the data file that
the script cannot read or a missing section fails the target, after the
summary is written. ``COVERAGE_32=0`` leaves out the 32-port build.

The coverage builds keep Verilator's output in small pieces
(``--output-groups 0``, ``--output-split 20000`` and ``--output-split-cfuncs
5000``) and compile the generated code at ``-O1``, its run-once code at
``-O0``. By default Verilator joins the generated files into one per build
job, and at 32 ports one such file compiled for over 50 minutes. They go
through ccache when it is installed (cache in ``build/coverage/ccache``), so
that a change to the testbench or the model recompiles only what it touches.

A line or branch point is one place in an RTL source: a block of statements,
or one arm of an ``if``, ``case`` or ``?:``. A point counts as hit when any
build, parameter set or instance hit it. The target is 90% of the line and
branch points of every unit (source file). Points that no test can reach, or
that Verilator cannot count, are listed in
``dv/coverage/line_exclusions.txt`` and left out of the covered figure, and the
summary gives the raw figure beside it. Each entry names one point as
``unit:line:kind``, gives the text of that source line in backquotes, and
states its reason. The report fails when an entry has no reason, when its line
no longer holds that text, or when it matches no unhit point, so the list
follows the RTL. Verilator never counts an ``if`` arm whose only statement is
``return``, even when the arm runs, so such arms are listed with the test that
runs them.

Port toggles are counted by the harness, which compares every bit of every
port with its value in the cycle before and records both edges as toggle
points in the same data file. ``clk_i`` is not sampled. Verilator's own toggle
coverage would instrument every signal of the core. Toggle points that no test
can reach are listed with their reason in ``dv/coverage/toggle_exclusions.txt``,
and any other unhit toggle point fails the target.

Functional coverage is written as covergroups with plain crosses in
``dv/coverage/emb_cov.sv``, bound into the units only in coverage builds, and
read from the merged data file. Each bin counts once it is sampled.

=========================== ===================================================================
Covergroup                  Bins
=========================== ===================================================================
cg_grant_band_iteration     Band (1 to 5) of every accepted pair crossed with the iteration
                            (0 to 7) of its engine's run
cg_top_diagonal             A pair on the run's diagonal (input ``i``, output ``i + d`` modulo
                            ``NUM_PORTS``) accepted in the first iteration of the top band
cg_issue_band_class         Band (1 to 5) of every issued queue that moves a cell, crossed
                            with its class
cg_mcast_fanout             Copies sent by one multicast issue (1, 2, 3 to 4, 5 to 8, 9 to 16,
                            17 to 32), crossed with whether a residue is carried and with the
                            plane
cg_issue_credit             Credits that the issued class can still take in the head bank and
                            in the other bank (0, 1, 2 or more), each crossed with the cells
                            moved (0, 1, 2). A pair with no committed cell is not sampled,
                            and a count of 0 is sampled for the class that the issue would
                            choose if every class were eligible.
cg_both_engines             A pair matched by two successive issues, one of each engine,
                            whose queue held one cell or two cells at the first
cg_promoted_same_cycle      A promoted bit set by the sweep and cleared by an issue in the
                            same cycle
cg_drr                      A group class started on a deficit carried over from an earlier
                            start, and a strict class started while a group class waits
cg_commit_engine_cycle      The cycle (0 to 15) of engine A's and engine B's run in which a
                            ``CTRL.COMMIT`` write completes
cg_memory_error             Corrected and uncorrectable errors by memory (0 to 6) and by port
                            position (first, a middle port, last), as each unit reports them
cg_flush                    An input flush that starts with a cell in reception, with a
                            transfer issued or reading, with a multicast residue pending, and
                            a reset during a flush
cg_output_flush             An output flush that starts with a cell in transmission (started
                            and not yet sent in full) or with a multicast residue that names
                            the output, a cell that reaches the output in its flush from a
                            transfer issued before it, and a reset during an output flush
cg_pause_phase              Egress pause (``egress_xoff_i``) and ingress pause
                            (``ingress_xoff_o``) raised and released, in each phase 0 to 7
cg_plane_fence              Every change of the active fence after cycle 0: none to each
                            plane, each plane to none, and each plane to the other
cg_single_plane_cell        Cells issued with a plane fenced, by plane, input bank and
                            unicast or multicast
cg_fenced_beat              A beat discarded at an egress port on each plane
cg_wait_band                Under the wait weight, each band 0 to 4 of a queue that requests
                            or is issued
cg_weight_switch            A commit that switches the weight in each direction, crossed with
                            whether the issue at the commit boundary moves cells
cg_wait_sweep_issue         Under wait, the sweep and the phase-0 issue on one queue in one
                            cycle, with the queue left non-empty and emptied
cg_wait_sweep_notice        Under wait, the sweep and an enqueue notice on one queue in one
                            cycle, with the notice setting the band and keeping it
cg_stop_flag                The stop flag of an input set between cells, at a terminating
                            beat, at the ``tlast`` that ends a discard after a missing
                            ``tlast``, by a discard that ends a cell and while the rest of an
                            ended cell is discarded, and cleared with and without such a rest
                            to come
cg_fanout_mask              At the header check, a unicast cell for a disabled output, a
                            multicast cell that loses some of its outputs and one that loses
                            all of them, and removed copies counted
cg_discard_input            The cell that a discard at the input ends: allocated with a good
                            CRC, not allocated, cancelled by an earlier flush, and allocated
                            when a flush starts in the same cycle
cg_discard_rest             A discard after a missing ``tlast`` taken over by a discard, a cell
                            ended on a beat with ``tlast``, and the rest of an ended cell
                            discarded up to its ``tlast``
cg_sink_drop                A cell dropped at a discarding output as it arrives and from its
                            class queue, crossed with its class
cg_owed_zero                An owed count that falls to 0 by an issued copy, by a release and
                            by an input flush's reset
cg_in_drained               ``PORT_IN_DRAINED`` set, by each input condition that still failed
                            in the cycle before: the two cycles after the disable, the stop
                            flag, the empty buffer and the flight of the last issue
cg_out_drained              ``PORT_OUT_DRAINED`` set, by each output condition that still
                            failed in the cycle before: the two cycles after the disable, a
                            held unicast cell, an owed copy, the flight of the last issue, the
                            class queues and the last beat
cg_port_enable              A disabled port enabled again with neither, one or both drained
                            bits set
cg_port_drained_irq         ``IRQ_STATUS.PORT_DRAINED`` set, set while a write that enables the
                            port takes effect, and not set because the enable took effect at
                            the edge that set the second drained bit
cg_credit_turn              A credit turn passed from one owner to another input, passed after
                            its owner's input flush, passed from an owner that is still
                            promoted but whose input is held by multicast, and left by an
                            owner whose class is paused at the output. A pool turn passed to
                            another class. A last credit withheld by either turn, withheld by
                            the credit turn in its owner's head bank, and withheld by the pool
                            turn of another class. A last credit taken by the owner, a take by
                            another input in the bank away from the owner's head, a unicast
                            take of another class allowed only because the pool turn's class
                            has no credit in that bank, and a multicast copy taking a credit
                            that a turn keeps from unicast queues
=========================== ===================================================================

``cg_credit_turn`` is counted by the top-level testbench (``dv/top/tb_coverage.h``)
from the reference model's turn events of each cycle, after the core has
matched the model in that cycle, and is written into the same data file as a
covergroup.

The drained bits are sampled against the conditions as the drain unit
registers them, so a bit that two conditions held back to the same cycle counts
in both bins.

Which tests reach each bin of ``cg_credit_turn`` was not measured for the
credit turn per class and the pool turn per bank; ``make coverage`` gives
the merged counts (README, Coverage).

These top-level tests were added to reach points that the other tests miss.
Each runs in lockstep with the model and drains through the scoreboard like
every other test.

======================== ================================================ ===============================================
Test                     Stimulus                                         Checks beyond lockstep and scoreboard
======================== ================================================ ===============================================
cov_port_toggles         Every class paused at every output behind three  One ``tuser`` cell per output
                         cells per input and class with XOFF level 2, a
                         pause released and raised in every phase, cells
                         with framing errors under levels of 1 and gaps,
                         then a held third cell per output with an
                         uncorrectable egress row
cov_commit_cycles        50% load and 48 commits at spread cycles         Drains, drop counters
cov_bands_iterations     Four thresholds (1 to 4) and nine sections of    Drains, drop counters
                         age limit, caps, load and traffic model
cov_engine_iterations    After each reset, every queue of class 0 filled  Drains, drop counters, and in band 5 the
                         behind a pause to band 1, 2, 3 and 4 with caps   first matching pairs input 0 with output
                         (8, 8), then released at once. Then promoted     ``d + 1``
                         queues from input ``i`` to output ``j`` only
                         where ``i < (j - d) mod NUM_PORTS``, released
                         so that the run with diagonal ``d`` sees them
                         first
cov_mcast_fanout         Multicast cells of 1 to 31 outputs, part of      Drains, every copy delivered
                         them paused at first, and one cell to every
                         output
cov_memory_positions     Corrected and uncorrectable input rows, egress   Drains, drop counters, an output flush of the
                         rows, link entries, bitmaps and egress link      output named by each uncorrectable egress link
                         entries at the first, a middle and the last      entry
                         port, and cells back to back through a
                         link-error flush
cov_free_list_positions  Corrected and uncorrectable input and egress     A flush of the input or output for each
                         free-list words at the first and the last port   uncorrectable list (with the core only,
                                                                          because the model cannot place the read)
cov_config_limits        Caps and threshold counts of 0 and above their   ``pslverr_o`` on an unaligned read
                         maximum committed under 80% load
cov_free_list_skid       1,088 cells through one input, then 1,200 cells  Drains, drop counters
                         with framing errors and gaps
cov_pause_at_issue       39 cells of one class held in bank 0 of a        Drains, drop counters, the cell issued once,
                         stopped output, then one more cell whose pause   by an issue after the raise, into the last
                         is lowered for one run's snapshot and raised     credit
                         before its issue
======================== ================================================ ===============================================

Points not reached
^^^^^^^^^^^^^^^^^^

Every line and branch point that no run hits is one of these, each listed in
``dv/coverage/line_exclusions.txt`` with its line and text.

================================ ===================================================================
Points                           Reason
================================ ===================================================================
``emb_pkg``, the column tables   Constant functions, evaluated only at elaboration. The same holds
of ``emb_secded_enc`` and        for ``acc_width`` in ``emb_stats``.
``emb_secded_dec``
``if`` arms that only return     Verilator does not count an arm whose only statement is
(``emb_stats`` row functions,    ``return``, even when it runs. Each such arm runs in the tests
``limit_cap`` in ``emb_ctrl``,   named in the list: counter reads and sums (``test-stats``,
``next_port`` in the engine,     ``stats_counters``), caps of 0 and 15 (``cov_config_limits``), the
``queue_of`` in the input        pointer wrap at the last port, and every multicast allocation.
buffer)
Limits in the engine and in the  The control block limits caps, the threshold count, the age limit
egress scheduler                 and quanta when it copies them, so these copies never see a value
                                 out of range. ``cov_config_limits`` commits such values.
Defaults of ``case`` statements  The subject is the register enumeration, reached only by decoded
in ``emb_ctrl``, the drop word   addresses, and the drop word index has three bits with every word
guard                            present.
``emb_egress_buffer`` second     The second link slot is filled only beside the first.
link slot alone
``emb_voq_free_list`` read free  The skid fills only when a read free and a release meet and drains
into a held skid                 in the next cycle, which has no read free, because read frees
                                 follow the bank reads in every other cycle.
Assertion helpers in the         Set only when their assertion fails. Each entry names the
crossbar, the engine, the credit assertion.
unit, the request builder, the
multicast scheduler and the
request slice
Six combinational blocks of      Verilator moves the counters of these blocks into its evaluation at
``emb_egress_buffer`` (two now   time zero, so they are counted only before the first reset, which
in ``emb_egress_link_check``),   the testbench leaves out. The blocks are evaluated in every cycle:
one of ``emb_egress_sched``
and one of ``emb_input_drain``   queue word reports, output flush counts, the held cell count of
                                 an input and checks of conservation, flush idleness, queue flags,
                                 queued cells and the deficit bound.
================================ ===================================================================

The top-level testbench zeroes every count, of lines, branches, toggles and
bins, once it has asserted the first reset, because the core's random initial
state would otherwise reach points that no operation reaches (assertion
helpers above all). The unit testbenches do not, so points that only they hit
may be hit from random initial state or while reset is held.

Some bins are reached only by the 32-port build: band 5 in iterations 6 and
7 (``cov_engine_iterations`` reaches iterations 0 to 5 at 8 ports) and
multicast issues of 9 to 16 and 17 to 32 copies. The three ``cg_issue_credit``
bins with no credit left in the head bank and one or two cells moved, or none
left in the other bank and two moved, were not reached before single-plane
operation and were reached in the 1.3 run at 8 ports. The sample reads the
reserves of the issue cycle, while the issue uses the credit check registered
a cycle earlier, so a commit of new reserves at the slot boundary can show no
credit left where the issue took one. Which test reached them was not
traced.

Port disable run
^^^^^^^^^^^^^^^^

The covergroups of port disable, its discard and the drain status were first
measured by ``make coverage COVERAGE_32=0 JOBS=2`` with Verilator 5.052 on the
RTL of commit b598e49 (version 1.8). It ran every top-level test on the 8-port
build (168 runs), the lean list on the lean build (21 runs) and the unit
testbenches, all passing, in 567 s after the builds. The 32-port build was not
run, so the bins that only it reaches were missed. Every unit met the target,
at 95.0% raw and 100.0% after exclusions over all units. The units that version
1.8 adds or changes gave these figures.

========================= ======= ======== ======== ====== =======
Unit                      Lines   Branches Excluded Raw    Covered
========================= ======= ======== ======== ====== =======
``emb_ctrl``              26/26   109/114  5        96.4%  100.0%
``emb_egress_buffer``     26/40   104/105  15       89.7%  100.0%
``emb_egress_sched``      17/19   50/51    3        95.7%  100.0%
``emb_err_log``           15/15   39/39    0        100.0% 100.0%
``emb_ingress_port``      26/26   95/95    0        100.0% 100.0%
``emb_input_drain``       6/8     16/16    2        91.7%  100.0%
``emb_port_drain``        12/12   22/22    0        100.0% 100.0%
``emb_voq_queues``        25/25   72/73    1        99.0%  100.0%
========================= ======= ======== ======== ====== =======

The new covergroups hit 46 of their 51 bins. All covergroups hit 360 of 377,
and the other 12 missing bins are those of the 32-port build named above.

======================= ========= ===================================================
Covergroup              Bins hit  Missing bins
======================= ========= ===================================================
cg_stop_flag            6/7       Set at the ``tlast`` that ends a discard after a
                                  missing ``tlast``
cg_fanout_mask          4/4
cg_discard_input        2/4       A cell cancelled by an earlier flush, and one
                                  allocated when a flush starts in the same cycle
cg_discard_rest         2/3       A discard after a missing ``tlast`` taken over by a
                                  discard
cg_sink_drop            14/14
cg_owed_zero            3/3
cg_in_drained           4/4
cg_out_drained          6/6
cg_port_enable          3/3
cg_port_drained_irq     2/3       Not set because the enable took effect at the edge
                                  that set the second drained bit
======================= ========= ===================================================

No test reaches the five missing bins, and each needs a directed test of its
case. The random runs alone reach a held cell of classes 1 and 3 dropped at a
sink and a stop flag set while the rest of an ended cell is discarded. An
output whose class queues are the last condition of its drain was reached by
``random_port_discard`` until the credit turn changed its traffic's timing,
and the coverage run on commit 803dfa0 found no test that reaches it.

Formal proofs of the buffers
----------------------------

``make formal`` runs every proof with SymbiYosys. The proofs of the input
buffer, the crossbar, the egress buffer and the SECDED codec are in
``dv/formal/buf``, one ``.sby`` file per proof and a small harness around the
unit it covers. You run one with ``make formal-NAME``, which runs its tasks
in turn and prints each task's result and the run time. A target stops and
fails on FAIL, UNKNOWN, ERROR or the timeout of its file, and on a task that
left no pass behind, so an undecided proof never passes.

Yosys takes only immediate assertions and clocked assertions of one
expression, so each harness keeps the history a property needs in helper
registers. Each property is written a second time as a concurrent assertion
in its unit, which every simulation runs, so the 8-port and 32-port
top-level tests check it as well:

======================================== ============================================================
Unit                                     Concurrent assertions
======================================== ============================================================
``emb_voq_queues``                       ``a_conservation_queues`` (free, queued by descriptor,
                                         allocated and popped cells make the bank),
                                         ``a_pop_in_order`` (a pop takes the oldest cells of its
                                         queue, head bank first), ``a_link_alternates``,
                                         ``a_next_bank_alternates``
``emb_voq_free_list``                    ``a_free_bounded``, ``a_parts_bounded``,
                                         ``a_free_matches_parts``
``emb_egress_buffer``                    ``a_queued_banks``, ``a_start_in_order``,
                                         ``a_pair_first_ahead``
``emb_crossbar``                         ``a_copy_arrives``, ``a_no_invented_copy``
``emb_secded_dec``                       ``a_corrected_one_bit``, ``a_uncorrectable_as_stored``,
                                         ``a_one_outcome``
``emb_voq_flush``                        ``a_flush_hold``, ``a_flush_outside_hold``,
                                         ``a_report_counts``
======================================== ============================================================

The harnesses drive a unit only as the specification's input rules allow,
and each assumption names its rule in a comment: one header check at a time
and none in a flush, a release one cycle after the terminating beat and
before the next allocation, the last row in the first even cycle after beat
7, pops in phase 1 of one or two cells and never more than the committed
count, row reads in ``y+3`` to ``y+9`` unless a flush cancels the transfer,
egress cells on their plane in ``y+9`` to ``y+16`` only with a credit, no
arrival from a fenced issue, and one start every eight cycles from a class
that holds a cell. Reset may come in any cycle. The proofs run at 4 ports
with 8 input buffer cells (4 per bank) and 4 egress buffer cells (2 per
bank), through the units' own parameters.

No assumption reads the state of the unit under proof. The input buffer
harness keeps a small copy of the request builder's committed state for
each queue. The count rises with each enqueue notice and falls with each
pop, the head bank loads the bank of a notice that finds the count at 0
after a pop in the same cycle and toggles on a pop of one cell, and every
flush cycle empties the queues. Each pop carries that head bank. The
harness then asserts that outside a flush the buffer's linked count and
head bank of every queue are the committed ones (``a_committed_count``,
``a_committed_head``), so the request builder's guarantee is checked rather
than assumed.

Three memory stand-ins in the folder take the place of the library
wrappers. The cell banks return any word, because no property looks at cell
data. For the conservation proof of the input buffer the link memories,
free lists and fanout RAMs also return any word, so every check may report
an error and start a flush, and the counts hold whatever the words hold. The
egress free lists of the SECDED build return their word with up to two
flipped bits, so the harness reaches the output flush from its free inputs.

=================== ============================================ ================== ================ ======
Target              Property and unit                            Engine             Depth            Fault
=================== ============================================ ================== ================ ======
formal-conservation Free plus queued cells is the capacity of    smtbmc Bitwuzla    unbounded        ``M80``,
                    each bank, input buffer and egress buffer,                      (k-induction of  ``M84``
                    with SECDED on and off, flushes included                        depth 2)
formal-order        A tracked cell leaves its queue once, in     smtbmc Bitwuzla    32 cycles (input ``M81``,
                    its turn and after the tracked cell ahead    (buffers), smtbmc  buffer), 40      ``M82``,
                    of it (input buffer without multicast,       Yices (crossbar)   (egress buffer), ``M83``
                    egress buffer with its flush), and each copy                    unbounded
                    of a crossbar beat reaches its outputs once                     (crossbar,
                                                                                    k-induction)
formal-secded       Single errors corrected and flagged, double  smtbmc Bitwuzla    unbounded        ``M77``
                    errors flagged with the data as stored, at
                    widths 512, 32, 19, 9, 8, 7, 6 and 4
formal-flush-hold   No flush starts in ``D+1`` to ``D+9`` or     abc pdr            unbounded        ``M78``
                    ``E+1`` to ``E+20``, a report outside
                    these windows starts one, every check is
                    counted, and the flush runs its stated
                    cycles
=================== ============================================ ================== ================ ======

Run times and results are in the README, section "Formal proofs". Each target
also runs cover tasks, which show that the proofs reach a two-cell pop, a full
bank, a freed input buffer cell, a pair at the egress, an egress cell taken
again from its free list, a poisoned drop, an input or output flush under way,
both tracked cells leaving in order (in one pair and in two pops) and a
crossbar beat copied to every output. The first input buffer cell can be freed
in cycle 27 after reset, so a bounded check of the input buffer needs a depth
of at least 29 to see the free list take a cell back.

The input buffer's conservation holds for every depth. It is proved by
k-induction, with a base case and an induction step of 2 cycles, because
the harness asserts lemmas that make the counts inductive. The solver proves
each lemma together with the property:

- Outside a flush, the cells allocated and not yet linked (in the link
  stage, in the last row and in reception, oldest first) make each queue's
  pending count, they continue the bank alternation of its linked cells
  from the head bank, and the queue's next bank follows the youngest of them
  (``a_pending``).
- A row read runs in step with the slot phase and ends before a flush
  resets the input, and a popped cell counts as moving until its last row
  is read, or until the reset if the flush cancelled its read
  (``a_read_wait``, ``a_read_phase``, ``a_read_before_reset``,
  ``a_moving``).
- A cell in the link stage comes in an odd cycle and never beside a cell
  in the last row. After its first cycle a flush holds no cell in reception
  or in the last row, after its second none in the link stage, and it
  cancels at most two cells (``a_link_odd``, ``a_flush_cells``,
  ``a_flush_link``, ``a_flush_cancelled``, ``a_flush_edge``,
  ``a_flush_tail``).
- The free-list counters stay within the bank, and a skid entry drains in
  the cycle after it fills, because releases are at least three cycles apart
  and read frees come in odd cycles (``a_free_bounded``, ``a_skid_drains``,
  ``a_release_spaced``).

The parts of these lemmas that name only the buffer's own state are also
concurrent assertions in the RTL (``a_link_alternates``,
``a_next_bank_alternates``, ``a_parts_bounded``, ``a_free_bounded``,
``a_flush_start_edge``).

The egress buffer's conservation is proved the same way, by k-induction of
depth 2. The harness keeps its own copy of the class lists, which records
the class of every listed cell and its place from the head as the buffer
links and starts cells, and every flush reset empties it. Its lemmas are:

- The reception, the held last row, the link stage and the dropped cell
  move in step with the slot phase and with the harness's view of the
  arriving cell, and a transmit read runs in step with its start, so the
  harness frees a cell in exactly the cycle that the buffer pushes it to
  its free list (``a_arrive_*``, ``a_row_*``, ``a_link_phase``,
  ``a_drop_due``, ``a_read_*``, ``a_freed_push``).
- Outside a flush, every cell held by the harness is in reception, in the
  last row, in the link stage, waiting as a dropped cell, in a class list
  or being read, and each cell of a bank is in exactly one of these places,
  in the free list or among the cells not yet handed out. Each free-list
  word is the code of a cell, and the credits in use cover the held cells.
  The cycle after a free-list word with two flipped bits is left out,
  because that word can hand out a cell in use before its flush starts
  (``a_held``, ``a_placed_once``, ``a_free_words``, ``a_listed_bank``,
  ``a_credit``).
- Outside a flush, each class count is the number of its listed cells, the
  places of a class are distinct and below its count, the head and tail
  hold the first and last places, and the link word of each listed cell is
  the code of the cell one place behind it (``a_list_*``).
- A flush has no arrival after its eighth cycle, no start and no drop, and
  ends its last read and link before it resets the output. In a flush each
  bank holds at least the cells that it will still free, and the build
  without SECDED never flushes (``a_flush_*``).

The RTL asserts the count form of the egress lemmas (``a_cells_conserved``,
``a_queued_banks``, ``a_queue_valid_count``, ``a_flush_reset_idle``). Both
order proofs have no lemmas and stay bounded.

The SECDED proof closes by itself for every width up to 32 bits. The solver
cannot close the exclusive-OR trees of 512 free data bits, so the 512-bit
width is proved in four steps: every clean word of any data, every single
error of the zero word, distinct syndromes for every two single errors of
the zero word, and the outcome of every even-parity word with a syndrome
(which a double error gives). The step to any data is the linearity of
syndrome and parity, which are exclusive-OR sums of the stored bits in the
decoder, and it is argued from the RTL, not proved by the solver.

Each proof has a planted fault in ``dv/mutants/mutants.tsv``, and ``make
mutants`` runs them against the proof or its bounded check (see Planted
faults). The README gives each row's result in its section "Planted faults".
A fault in the input buffer's free count (``M79``) makes the induction step of
``formal-conservation`` fail without a trace from reset, so it runs against
the input buffer testbench.

Formal proofs of the port drain
-------------------------------

Two proofs in ``dv/formal/drain`` cover the drain status at 4 ports:
``formal-owed-copies`` takes one ``emb_input_drain`` with ``VOQ_CELLS`` 4,
and ``formal-drain-status`` takes ``emb_port_drain`` with ``emb_err_log``.
You run them with ``make formal-owed-copies`` and ``make
formal-drain-status``, and ``make formal`` runs both. Each target fails on
any result but a pass, as for the other proofs.

The owed-copies harness keeps its own record of the cells that the input
holds, each with its state (allocated and still in reception, or linked), its
type and its remaining fanout. An allocation adds a cell with its fanout
after the disable mask, an issue removes the copies it sends from one linked
cell, a release removes the cell in reception with its whole fanout, a read
frees a linked cell with no copy left, and a flush reset empties the record.
The sum of the remaining bits per output is ``owed[i][j]`` of the interface
specification (Port disable, Owed copies), and the number of recorded cells
is the sum of ``occ[c]``.

The drain status harness takes every condition of Drain status as a free
input in the cycle it describes, and gives it to the unit from a register, as
the neighbours do (microarchitecture, Drain status). It also decodes each
issue step from free transfers and gives it to the unit a cycle later. From
the same inputs it forms the bits as the specification states them: the
cycles since the disable (from ``a+1``), the cycles since the last issue of
each port, the conditions of every cycle ``m`` and a sticky bit that is set
for ``m >= a+2`` and read from ``m+3``. The bits are read as the control
block reads them (the register ANDed with ``PORT_DISABLE``), and the
interrupt event is the control block's AND of ``drained_edge`` with
``PORT_DISABLE``.

Each property is written twice in its harness: as a clocked assertion of one
expression for Yosys, and as concurrent SVA, which ``make test-drain-harness``
runs in Verilator. That target drives both harnesses at random for 1,000,000
cycles (seed 7) with the RTL's own assertions on, keeps the conditions of a
port that met them after ``a+2`` while it stays disabled (as the specification
states they stay met), and fails when it never reached a release or a flush
of owed copies, a full count, a drained bit, ``PORT_DRAINED`` or an enable at
the edge that sets the second bit. ``make test`` runs it.

==================== ================================================= =================================================
Target               Property and harness                              Assumptions
==================== ================================================= =================================================
formal-owed-copies   In every cycle ``m+1`` each owed count equals the None. The harness limits its choices to what the
                     record's sum for its output in cycle ``m``, is at ingress, the issue step and the buffer do: an
                     most ``VOQ_CELLS`` and never wraps, bit ``j`` of  allocation only with a free cell, a release only
                     ``owes`` is that count's non-zero test, the held  of the latest allocation, never with an
                     count equals the recorded cells and ``empty`` is  allocation in the same cycle (Header checks and
                     its zero test (``a_owed_count``,                  admission), copies only from a linked cell's
                     ``a_owed_range``, ``a_no_wrap``, ``a_owes``,      residue and one cell per issue (Multicast), a
                     ``a_held_count``, ``a_empty``).                   free only of a cell with no copy left, at most
                                                                       one per bank and never in a flush reset
                                                                       (Transfer, Input flush). Allocations, links,
                                                                       issues and flush resets come in any cycle.
formal-drain-status  Each bit of ``PORT_IN_DRAINED`` and               None in the proof task. The bounded task holds
                     ``PORT_OUT_DRAINED`` reads as Drain status sets   port 0 idle: disabled once and for good,
                     and clears it, in every cycle                     stopped from ``a+2``, nothing held, owed,
                     (``a_in_exact``, ``a_out_exact``). Separately: a  queued or issued for it, no other port disabled,
                     register bit is set only after a disabled cycle   and ``PORT_DRAINED`` enabled before ``a+1``.
                     (``a_*_needs_disable``), stays set while the port
                     is disabled (``a_*_sticky``), rises only when
                     every condition held in a cycle ``m >= a+2``
                     three cycles before (``a_*_rise``) and is set by
                     the end of ``m+2`` once they did
                     (``a_*_bound``). The drained event of each port
                     is the second bit's edge while the port is
                     disabled (``a_edge``), and
                     ``IRQ_STATUS.PORT_DRAINED`` follows it a cycle
                     later, a set winning over a clear
                     (``a_status``). Bounded task: an idle port reads
                     both bits from ``a+5``, ``PORT_DRAINED`` from
                     ``a+6`` and ``irq_o`` from ``a+7``, and not
                     before (``a_idle_*``).
==================== ================================================= =================================================

The induction needs lemmas, which the solver proves with the properties. They
read the units' registers, as the buffer lemmas do:

- The unit keeps the fanout of the latest allocation, which is the recorded
  cell in reception once the registered allocation is taken, the record holds
  at most one such cell and only multicast cells owe copies, and the counts
  the unit takes at the next edge are the record's counts now (``a_fanout``,
  ``a_record``, ``a_next``).
- The issued bit of a port is set two cycles after an issue step with its
  cell, and its countdown is 20 less the port's issue age of two cycles
  before (``a_in_flight``, ``a_out_flight``).

==================== ===================== ========================================== ============
Target               Engine                Depth                                      Run time
==================== ===================== ========================================== ============
formal-owed-copies   smtbmc Yices          unbounded (k-induction, k = 12)            9 s
formal-drain-status  smtbmc Yices          unbounded (k-induction, k = 28), idle port 10 s
                                           bounded to 24 cycles (bmc)
==================== ===================== ========================================== ============

Run times are wall times of each target with its covers, on one CPU of the
shared development machine, on the RTL of version 1.8 with the drain status.
Both targets are fast enough for CI's fast set. The covers reach a count of
``VOQ_CELLS`` at one output, a release and a flush reset of cells that still
owe copies, an allocation and a copy to the same output in one cycle, two
frees in one cycle, a bit set in the first cycle that its port's issue window
allows (20 cycles after the last issue), ``PORT_DRAINED`` set, an enable at
the edge that sets the second bit and at the next edge, a second drain of one
port, and ``irq_o`` in the idle case.

Faults were applied by hand to copies of the two units, and each target
failed on them with a counterexample from reset: an owed count that ignores a
release, keeps its value at a flush reset or counts a unicast allocation's
bitmap, a held count that frees one cell when both banks free one, a
countdown of 18 cycles, a disable history one cycle short, a drained event
that repeats while both bits stay set, and an output condition without
``holds_unicast``. The same faults fail ``make test-drain-harness`` where
they were tried (the drained event, the disable history, the release and
the flush reset). None of them is a row of ``dv/mutants/mutants.tsv``.

These proofs do not cover the neighbours' side of the contract: that
``holds_unicast``, ``ingress_idle``, ``queue_empty`` and ``transmit_idle``
describe the cycle before as the microarchitecture states, and that the top
level connects the allocation, the release, the frees, the multicast
transfer and the flush reset in the cycles that the interface specification
gives. The top-level drain tests check those against the reference model.
