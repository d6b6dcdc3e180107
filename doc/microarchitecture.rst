Embrun-CIOQ microarchitecture
=============================

The core is built from per-port units (ingress port, input buffer, dequeue
sequencer, egress buffer and egress scheduler) around one request builder, two
matching engines, the crossbar, the control block and the statistics block.
The behaviour at the ports and the cycle of every visible event are defined in
the interface specification. Here ``y`` is the cycle of an issue step (phase 0
of a slot), ``t0`` the cycle in which beat 0 of a cell is accepted, and ``W``
the even cycle in which its last row is written.

Units
-----

========================= ========= ======================================================
Unit                      Instances Job
========================= ========= ======================================================
``emb_ctrl``              1         APB4 registers, shadow and active configuration,
                                    ``PORT_DISABLE``, ``PORT_DISCARD``, drop counter
                                    reads and statistics windows. Holds ``emb_err_log``.
``emb_err_log``           1         Interrupt status and enables, flushed inputs and
                                    outputs, error log
``emb_plane_status``      1         Plane drain countdown and ``DRAINED``, discarded-beat
                                    counters per output and plane
``emb_ingress_port``      N         AXI4-Stream receive, framing, CRC-32 check, header
                                    decode, disabled-output mask, input stop, row
                                    assembly, drop counters and drop events
``emb_voq_buffer``        N         Admission, allocation with bank alternation, two cell
                                    banks, per-bank linked sublists, free lists, multicast
                                    queues, fanout RAMs, arrival stamps, pop, ingress
                                    pause, SECDED on its memories. Holds the five units
                                    below and the fanout RAMs.
``emb_voq_occupancy``     N         Admission test, class occupancy and ingress pause
``emb_voq_queues``        N         Queue descriptors and bank choice, link memories, pop,
                                    head advance and head stamps
``emb_voq_link_step``     N         Last row to link, the link memories' write registers
                                    and the enqueue notice
``emb_voq_banks``         N         Cell banks with their pin registers, the row encoder
                                    and the free lists
``emb_voq_free_list``     2N        Free list of one input bank, with its fill counter,
                                    skid register and SECDED
``emb_voq_mcast_window``  N         Multicast window and refill, fanout RAM codec
``emb_voq_flush``         N         Queue-memory error report and the flush sequencer
``emb_dequeue_seq``       N         Transfer to pops and row reads, SECDED check, poison,
                                    cancellation in a flush, 512 to 256-bit gearbox onto
                                    the planes, multicast destination masks
``emb_request_builder``   1         Holds the slices, the credit unit and the
                                    multicast scheduler
``emb_rb_slice``          N         Committed state, bands and age promotion of one
                                    input, its request row and unicast issue step
``emb_rb_credit``         1         Egress credits per output, bank and class, credit
                                    checks, credit turns per output and class, pool
                                    turns per output and bank, issue increments and
                                    returns
``emb_mcast_sched``       1         Multicast step before each engine start, multicast
                                    issue
``emb_match_engine``      2         Snapshot, second bands, phase choice and caps, the
                                    matching in progress and the result. Holds
                                    ``emb_match_arbiters`` and ``emb_match_pointers``.
``emb_match_arbiters``    2         Grant arbiters per output and band, registered
                                    grants, accept arbiters per input
``emb_match_pointers``    2         Grant and accept pointer sets per band, pointer moves
                                    kept at issue, diagonal search starts
``emb_crossbar``          1         Two planes of ``NUM_PORTS`` x ``NUM_PORTS``, 256 bits,
                                    replication by destination mask
``emb_egress_buffer``     N         Plane steering, row assembly, two egress banks,
                                    free lists, per-class queues, poisoned cell drop,
                                    output flush counts. Holds ``emb_egress_read``,
                                    ``emb_egress_link_check`` and ``emb_egress_flush``.
``emb_egress_read``       N         Transmit read of a started cell, row SECDED check
                                    and its report
``emb_egress_link_check`` N         Link checks of the class heads, queue-memory
                                    checks gathered for the output flush
``emb_egress_flush``      N         Egress queue-memory report and the output flush
                                    sequencer
``emb_egress_sched``      N         Strict priority and deficit round robin, transmit
                                    buffer, AXI4-Stream master, credit return
``emb_stats``             1         Two counter files per port with a read-modify-write
                                    pipeline
``emb_input_drain``       N         Owed copies per output of one input, the cells its
                                    buffer holds, and the registered vectors that the
                                    drain status reads
``emb_port_drain``        1         Transfers in flight per input and output, the drained
                                    bits and the drained event
========================= ========= ======================================================

The top level holds the slot timer (``phase_q``, ``slot_q`` and the issue
strobe in phase 0 of every slot from slot 2 on), the diagonal counter
``slot_diag_q`` (the slot number modulo ``NUM_PORTS``), one copy of the slot
timer per unit (see Slot timing distribution), the reset synchronizer and the
register ``pause_q`` that samples ``egress_xoff_i`` for every user.

Library blocks in ``rtl/lib``: ``emb_sram_sp`` (single-port SRAM, read data in
the cycle after the read), ``emb_rf_1r1w`` (register file, read data in the
cycle after the read), ``emb_rr_arbiter`` (first request at or above a pointer,
with wrap-around), ``emb_fifo``, ``emb_crc32``, ``emb_reset_sync`` and the
SECDED codec (``emb_secded_enc`` and ``emb_secded_dec``, see Memory
protection).

Slot timing distribution
------------------------

Every unit reads the slot timing from its own copy of the slot timer, an
``emb_slot_copy`` instance in the top level. A copy counts the phase, the slot
number, the diagonal and the issue enable as the slot timer does, except that
it sets the issue enable at the end of any odd slot (the flag is sticky, so
only slot 1 counts), which lets synthesis trim the slot bits a unit does not
read. It is reset with the core and counts from its own state, so it holds
the same value as the slot timer in every cycle and no cycle seen at the ports
moves.
The top-level assertion ``a_slot_copies`` compares every copy with the slot
timer in every cycle. The slot timer itself drives only the control block and
the request builder's issued-transfer register (``xfer_valid_o``).

=============================================== ========= ================================= ==========================
Copy                                            Instances Used by                           Fields used
=============================================== ========= ================================= ==========================
``g_port_time[i].u_ingress_time``               N         Ingress port ``i``                phase
``g_port_time[i].u_voq_time``                   N         Input buffer ``i``                phase, slot
``g_port_time[i].u_dequeue_time``               N         Dequeue sequencer ``i``           phase
``g_port_time[j].u_egress_buffer_time``         N         Egress buffer ``j``               phase
``g_port_time[j].u_egress_sched_time``          N         Egress scheduler ``j``            phase
``g_port_time[i].u_slice_time``                 N         Request slice ``i``, its engine   phase, low ``AGE_W`` bits
                                                          select and its ``xfer_valid``     of the slot, issue
                                                          copy
``g_engine_time[e].u_engine_time``              2         Matching engine ``e``             phase, slot parity,
                                                                                            diagonal
``u_mcast_time``                                1         Multicast scheduler               phase, issue
=============================================== ========= ================================= ==========================

You must not replace a copy with a register loaded from the slot timer.
Yosys merges flops whose inputs are identical (``opt_merge``), so registered
copies of one net fold back into a single register with the whole fan-out.
A counter whose next state is computed from its own output has a different
input in every copy and is kept. ``make elab`` checks this with a generic
synthesis of the top level at 8 and 32 ports with every unit as a black box.
It requires three phase flops per copy (153 at 8 ports, 585 at 32) and one
issue enable flop per slice and for the multicast scheduler.

The issue strobe also reaches every dequeue sequencer through the request
builder's issued-transfer register. Each slice registers its own copy of that
strobe (``xfer_valid_input_o``) from its own issue, in the same cycle as
``xfer_valid_o``, and each dequeue sequencer reads its input's copy. The
assertion ``a_xfer_valid_inputs`` checks the copies against ``xfer_valid_o``,
which still goes to both engines and to the testbench.

Other nets that one register drives to every port are not copied, because a
register on them would move an event seen at the ports. The zero-load latency
(53 cycles against the specification's limit of 56) could pay for a cycle,
but the interface specification fixes the cycle of every one of these events.

============================= ============================== ============================== ======= ===============================
Net                           Source                         Sinks                          Units   Cycle free
============================= ============================== ============================== ======= ===============================
Active configuration          ``u_ctrl.active_q``            Input buffers, slices, credit  4N + 3  No. New settings act from phase
(``cfg``)                                                    unit, engines, egress                  0 of the slot after the commit.
                                                             schedulers, egress buffers             The slices copy the bands'
                                                             (plane fence)                          settings from the next state.
Downstream pause              ``pause_q``                    Held pause counters, egress    2       The counters register it
(``pause_q``)                                                scheduler ``j``                        again.
Pause mask (``pause_q`` of    Request builder, one register  Every slice, the multicast     N + 2   Copied. Each reader has its
the request builder)          per reader                     scheduler, the credit turn             own register (see below).
Held pause sample             Request builder, one register  Every slice                    N       Loaded into each slice's
(``held_sample_q``)                                                                                 registers in phase 7.
Fence copies (``fence_q`` of  Request builder, one register  Every slice, the multicast     N + 1   Copied, as the pause mask.
the request builder)          per reader                     scheduler
Output fence (``flush_o``     Flush unit of egress buffer    Pause mask and fence copies    1       Loaded one cycle ahead, so
and ``flush_next_o``)         ``j``                                                                 the fence keeps its cycles.
Credit check (``can_take``)   Credit unit, one register per  Every slice, the multicast     N + 1   Copied. Each reader has its
                              reader                         scheduler                              own register (see below).
Input flush (``flush``)       Flush unit of input buffer     Ingress port, dequeue          4       Not a whole-core net
                              ``i``                          sequencer and slice ``i``, the
                                                             multicast scheduler
============================= ============================== ============================== ======= ===============================

Before placement the whole core at 8 ports meets the clock with +114 ps,
and none of these nets is on its worst path (``make synth``, unit
``emb_cioq_8p``, commit fb7420e). At 32 ports, timed from unit models
(``make synth``, unit ``emb_cioq_32p``, commit fb7420e), every path between
units met the clock but one loop through the credit check, from the active
credit reserves and the credit counters through ``can_take``, which drove
every slice and the multicast scheduler, and through a slice's issue step
back into the credit counters. It missed by 233 ps. The credit check is now
registered, as the interface specification states under Eligibility, so the
loop is cut in two: the counters and reserves to the check registers inside
the credit unit, and a check register through a slice's issue step back into
the counters. The credit unit keeps one copy of the check register per
reader (32 slices and the multicast scheduler). The copies were added with
one input, so the ``always_ff`` carries a ``keep`` attribute, which stops
Yosys from merging copies into one register with 33 loads. The copies of the
slices now differ by the credit turn (see Credit turn), and the attribute is
kept. The assertion ``a_reader_forms`` checks every copy against the checks
and the turn of the cycle before.

With the credit check registered, the 32-port core still missed the clock
by 100 ps on the pause mask: the fence of an output flush, combined with
``pause_q``, drove all 32 slices on one net and went through a slice's issue
step into the credit counters (``make synth``, unit ``emb_cioq_32p``, commit
9703c95). The request builder therefore registers the
combined mask once per reader, with a ``keep`` attribute as for the credit
check, and every reader uses its own copy. The credit turn has one more copy
(``turn_pause_q``, see Credit turn). The copies load the held pause
(below) and the next state of each output's flush (``flush_next_o`` of the
flush unit), so a flush fences the output in exactly its cycles ``E`` to
``E+19``. ``a_pause_copies_agree`` checks the copies against each other, and
``make elab`` checks that synthesis keeps every pause mask copy apart. With the copies
the 32-port core meets the clock with +59 ps (``make synth``, unit
``emb_cioq_32p``, commit 07b7d34).

The scheduler sees a downstream pause only once it has lasted a slot, as the
interface specification states under Eligibility. For every output and
class the request builder keeps ``run_q``, a 3-bit count of the consecutive
cycles in which ``pause_q`` has been high, which stops at 7. The held pause
of the next cycle is ``pause_q`` high with the count at 7, so it rises in the
cycle after the eighth high cycle and falls in the cycle after the first low
one. The pause mask copies load it with the fence.

The issue step and the multicast issue read the pause of their engine's
snapshot, or the fence of the issue cycle. The snapshot reads the mask in
phase 6, and its matching issues 18 cycles later, after the snapshots of the
next two engines. The request builder therefore takes the held pause of
phase 6 into a three-deep shift register (``held_sample_q``) at the end of
phase 5, and in phase 7 the oldest sample belongs to the matching that issues
next. Each slice registers the sample of its matched output in phase 7 with
the rest of that output's state (see Request builder and engines), so the
issue step reads it from a flop of the slice. The fence of the issue cycle
comes from a second set of per-reader copies (``fence_q``), loaded from
``flush_next_o`` with nothing in between and kept apart in synthesis like
the pause mask copies. The issue step selects the fence of the matched output
from its slice's copy, which is the select that the issue step made on the
pause mask before, so the issue path keeps its depth and the flush unit's
next state drives flops only. The multicast scheduler takes the last copy
(see Multicast scheduler). At 32 ports the counts take 384 flops, the
samples 384, the slices' registered samples 128 and the fence copies 1,056.

The assertions of the request builder restate these rules from a history of
``pause_q`` kept in simulation only. ``a_pause_registered`` checks copy 0
against eight cycles of ``pause_q`` and the fence of the cycle,
``a_issue_pause_sampled`` checks the oldest sample of phase 7 against the
held pause 17 cycles earlier, ``a_pause_copies_agree`` also checks every
fence copy against the fence, and ``a_issue_pause`` checks at
every issue that no cell leaves in a class paused at its issue and that no
multicast grant names an output whose class was held at its snapshot.

The slices take the settings of the bands from copies of their own. Timed
alone under the shared budgets of the paths that cross two unit boundaries,
the slice missed the clock by 127 ps on the path from the active thresholds
through its issue step to ``grant_o`` (``make synth``, unit
``emb_rb_slice``, commit 7ce4236). Each slice therefore registers the
threshold count, the thresholds, the weight, the wait thresholds and the
plane fence from the control block's next state (``cfg_next_o``, the value
that ``active_q`` takes at the same edge). The copy equals the active set
in every cycle, the issue of the commit cycle and the fence loaded after
reset included, and the issue step starts at a flop of the slice. The
assertion ``a_cfg_next_ahead`` in the request builder checks that the next
state leads the active set by exactly one cycle from reset on. The age
limit is still read from the active set, because only the sweep uses it.

With the copies the slice still missed its own row by 3 ps, on the path from
``match_output_i`` through the select of the matched output's state, which
synthesis buffered as a chain of 11 buffers, the band comparison and the
class choice to ``grant_o`` (``make synth``, unit ``emb_rb_slice``, commit
103622d). The slice now registers that state in phase 7 from the engine's
early result (see Request builder and engines), and its row has +277 ps
(commit 6ff41a5).

Ingress port and input buffer
-----------------------------

``CELL_W = $clog2(VOQ_CELLS/2)`` bits address a cell in one bank. A bank
holds ``VOQ_CELLS/2`` cells of 4 rows, so row ``r`` of cell ``a`` is word
``4*a + r`` of the bank SRAM.

======================= ========== ======================================================
Signal                  Direction  Meaning
======================= ========== ======================================================
``alloc_req``           port->buf  Cycle ``t0+1``: a cell passed its destination check
                                   and was not terminated on beat 0. The CRC result is
                                   not waited for. Carries ``alloc_output`` and
                                   ``alloc_cls``.
``alloc_ok``            buf->port  Same cycle, combinational: admitted. With
                                   ``alloc_bank`` and ``alloc_addr``. The buffer
                                   allocates at the end of the cycle when ``alloc_req``
                                   and ``alloc_ok`` are both high.
``release``             port->buf  Registered. Cycle ``t0+2`` for a cell allocated with
                                   a bad CRC, otherwise the cycle after the terminating
                                   beat of an allocated cell with a framing error.
                                   Carries bank, address, output and class. The buffer
                                   frees the cell, lowers the class occupancy and
                                   restores the queue's next bank.
``row_valid``           port->buf  Even cycles only: write row ``row_index`` of cell
                                   ``row_addr`` in bank ``row_bank``. ``row_last`` marks
                                   row 3 and carries ``row_output`` and ``row_cls``.
``row_valid_next``      port->buf  ``row_valid`` of the next cycle, with
                                   ``row_index_next``, for a row of the cell that the port
                                   already holds.
``row_alloc_next``      port->buf  ``row_valid`` of the next cycle for row 0 of the cell
                                   that asks for allocation in this cycle. It holds only
                                   if the buffer grants the allocation.
``row_load``            port->buf  The second beat of a row is accepted: ``row_data_next``
                                   is the row, and the buffer registers its code.
``enq``                 buf->rb    Cycle ``W+1``: enqueue notice with output, class and
                                   bank. The cell is linked at the end of ``W+1``.
``pop_valid``           dq->buf    Cycle ``y+1``: pop ``pop_count`` cells of queue
                                   (``pop_output``, ``pop_cls``), the first from bank
                                   ``pop_head_bank``.
``pop_addr``            buf->dq    Same cycle: the head cell address of the queue's
                                   sublist in each bank, selected by class among
                                   registers (below).
``match_output``        eng->buf   Cycle ``y``: the output that the issued matching gives
                                   the input, the same value the slice issues with.
``rd_valid[b]``         dq->buf    Cycles ``y+3``, ``y+5``, ``y+7``, ``y+9``: read row
                                   ``rd_index`` of cell ``rd_addr`` from bank ``b``.
                                   ``rd_last`` on row 3 frees the cell at the end of the
                                   cycle and lowers the occupancy of class ``rd_cls``.
                                   ``rd_addr`` and ``rd_index`` are registers of the
                                   sequencer.
``rd_valid_next[b]``    dq->buf    ``rd_valid[b]`` of the next cycle. It is raised only in
                                   even cycles, in which ``rd_addr[b]`` and
                                   ``rd_index[b]`` already hold the cell and row of that
                                   read.
``rd_data[b]``          buf->dq    The row, in the cycle after the read.
``ingress_xoff``        buf->port  Per class, registered. The port raises every class
                                   while it is stopped and drives ``ingress_xoff_o``.
``alloc_mcast``         port->buf  With ``alloc_req``: the cell is multicast, its queue
                                   is the multicast queue of ``alloc_cls`` and
                                   ``alloc_dest`` holds its bitmap, which the buffer
                                   writes into the fanout RAM of the chosen bank.
``head_stamp``          buf->rb    Cycle ``y+3``: after a unicast pop that leaves linked
                                   cells, the output, class and stamp of the new head.
``mcast_window``        buf->rb    Per class, the three oldest linked multicast cells
                                   (valid, bank, bitmap), described below.
``pop_mcast``           dq->buf    With ``pop_valid``: pop from the multicast queue of
                                   ``pop_cls``. ``pop_last`` removes the cell, otherwise
                                   the buffer only returns its address.
``drop_event``          port->stat Cycle of the drop counter increment: kind and class.
``copy_drop``           port->stat Cycle of the ``DISABLED_DROP`` increment: the class
                                   and the number of copies removed from a multicast
                                   cell that enters the buffer.
``port_disable``        ctrl->port ``PORT_DISABLE`` from the control block's register.
                                   Each port reads its own bit for the input stop and
                                   every bit at beat 0.
======================= ========== ======================================================

The input buffer is split into submodules along its steps. It keeps the
multicast window with its fanout RAMs, the flush sequencer and the report of
its queue memories itself.

==================== ========================= ==============================================
Instance             Module                    Contents
==================== ========================= ==============================================
``u_occupancy``      ``emb_voq_occupancy``     The admission test against the class
                                               occupancy and the free cells, the occupancy
                                               counters and ``ingress_xoff``
``u_queues``         ``emb_voq_queues``        The queue descriptors, the bank choice of an
                                               allocation, the link memories with their
                                               decoders, the pop, the head advance and the
                                               head stamps
``u_link_step``      ``emb_voq_link_step``     The last row's register stage, which looks up
                                               its sublist a cycle ahead and drives the link
                                               memories' write ports, and the enqueue notice
``u_banks``          ``emb_voq_banks``         The cell banks and the registers in front of
                                               them, the row encoder and both free lists
``u_flush``          ``emb_voq_flush``         The queue-memory report and the flush
                                               sequence
``g_mcast.u_window`` ``emb_voq_mcast_window``  The multicast window, its refill and the
                                               fanout RAM codec
==================== ========================= ==============================================

The input buffer keeps, per queue (output, class): the head and tail cell of
its sublist in each bank, the number of linked cells, the head bank, the next
bank for allocation and the count of allocated cells not yet linked. Each bank
has a link memory whose entry for a cell holds the next cell of its sublist
and that cell's arrival slot, and a free list that starts full through a fill
counter. A queue's sublists are linked in the banks' link memories, so an
enqueue writes one link entry and a pop reads one per bank.

After clock tree synthesis the buffer's registers see the clock later than its
macros, so a macro pin driven through logic from a register loses that skew as
well. Every input of the cell banks, of the link memories' write ports, of
the free lists' RAMs and of the fanout RAMs therefore comes straight from a
register of the buffer, which is loaded one cycle ahead with the value that
the pin needs in the next cycle:

* The bank enable, write enable and address, from ``row_valid_next``,
  ``row_alloc_next`` and ``rd_valid_next``, and for a read from ``rd_addr``
  and ``rd_index``. The sequencer loads these only at the end of an odd
  cycle (a pop in cycle ``y+1`` or a read), so in the even cycle before a
  read they already hold its cell and row, and the next read address is
  computed in the sequencer alone. A row that waits for the
  allocation of the same cycle goes to the bank and cell that the buffer
  allocates, so the grant does not travel to the ingress port and back.
* The row code, from ``row_data_next`` on ``row_load``, through the row's
  SECDED encoder. The ingress port keeps no row register of its own.
* The link memory's write enable and entry, from the last row, a cycle before
  the link. The entry's stamp is the slot of that row write, which is the slot
  of the link cycle, because rows are written in even cycles.
* The fanout RAM's read enable and address, from the last row and the refill
  of the next cycle, and its write data as the code of the bitmap.
* The free list's write enable, address and code, from the cell that the list
  stores in the cycle before. The RAM is written one cycle late, and a read
  of the word in its write cycle takes the code from a bypass register.
* The free list's read enable and address, from the read pointer plus one,
  in every cycle after one without a take in which the fill counter is spent
  and the list holds two or more words after its store. A take never
  follows a take, so the word after the head is read in the cycle of every
  take that uses it, and the check and the head register keep their cycles.

Each of these registers has an assertion, named with the suffix ``_ahead``,
that compares it with the expression that drove the pin before, or with the
list state that the pin must match. The register-file wrapper still decodes
its lane mask from the write address.

The pop selects its head addresses among registers. In the issue cycle ``y``
the buffer takes ``match_output`` from the engine and registers the next
state of the heads of that output's four class queues, so a cell linked into
an empty sublist in ``y`` is already there. In ``y+1`` a unicast pop selects
among these by ``pop_cls`` and a multicast pop among the four multicast queue
heads, which keeps the late transfer off the full queue select and shortens
the path into the link memories' read ports. ``a_pop_matched_output`` checks
that a unicast pop names the output registered in ``y``, and ``a_pop_head``
that every popped address equals the queue's head.

Arrival stamps travel in the link entries. The stamp of each sublist's head is
kept in flops beside the queue descriptor, so after a single pop the new
queue head's stamp is already there, and after a pair it comes from the link
read of the pop. Either way ``head_stamp`` is sent in cycle ``y+3``.

Each multicast queue keeps a window of its three oldest linked cells in flops.
A cell linked at the end of cycle ``L`` enters the window from ``L+1`` when
the window has room. A last pop at the end of ``y+1`` shifts the window from
``y+2``. When the queue holds a fourth cell, entry 2 is refilled by a link
read of the other bank at ``y+1`` (that bank's port is free, because a
multicast input has no unicast pop in the same slot) and a fanout RAM read at
``y+3``, and is valid again from ``y+5``. The fanout RAM is written in the
cycle after allocation. It is read with a cell's last row, in an even cycle,
and for a refill only in odd cycles, so the two reads never meet.

Dequeue sequencer
-----------------

The transfer ``xfer`` is registered by the request builder and valid in cycle
``y+1`` with ``xfer_valid``. A count of 0 does nothing. Otherwise the
sequencer pops the queue in ``y+1``, reads the head cell's rows from bank
``h`` and, for a pair, the second cell's rows from bank ``1-h`` in cycles
``y+3`` to ``y+9``, registers each row when it arrives (``y+4+2k``), passes it
through the SECDED decoder into the check register and sends beat ``m`` of
each cell in cycle ``y+7+m`` on the plane that its transfer names (bank ``b``
in two-plane operation). Each bank's pipeline carries the plane of its read
along with the row, and the output stage holds one beat register per plane,
loaded through a two-way select of the banks, so ``plane_o`` still comes from
flops. Plane beats carry
``valid``, ``sop`` on beat 0, ``first`` on every beat of the head cell of a
pair, ``poison`` (set on both beats of a row with an uncorrectable error),
``bank`` (the input bank read, which is the egress bank the cell goes to),
the class and a destination mask, which is one-hot for unicast and the copy
set for a multicast transfer. A multicast transfer pops
with a count of 1 and sets ``rd_last`` only when it carries the last copy, so
the cell is freed once.

Crossbar
--------

A plane beat presented in cycle ``n`` by input ``i`` appears in cycle ``n+2``
at every output whose bit is set in its destination mask. The crossbar
registers its inputs and its outputs. No two inputs send to one output on one
plane in one cycle, and the crossbar asserts it.

Egress buffer and scheduler
---------------------------

Each plane's beats are steered to the bank that their ``bank`` bit names
(plane ``p`` to bank ``p`` in two-plane operation). A cell whose beats arrive in cycles
``y+9`` to ``y+16`` is allocated a bank cell at its first beat, writes row
``k`` in cycle ``y+12+2k`` and is linked to its class queue at the end of
``y+19``. A pair links both cells at that edge, first-of-pair ahead.

The egress buffer itself holds the steering, the row assembly, both banks with
their free lists and the class queues with their link memory. Two submodules
serve the pop and the transmit read. ``emb_egress_read`` reads the started
cell, one row in every odd cycle, and passes each row through the fetch, check
and transmit registers to the scheduler, with the report of its SECDED check.
``emb_egress_link_check`` decodes the link entry of every class head, so that a
pop never waits for the class choice, and gathers the link check of the pop and
the free list checks of the cycle into the report that ``emb_egress_flush``
registers.

======================= ============ ==================================================
Signal                  Direction    Meaning
======================= ============ ==================================================
``queue_valid[c]``      buf->sched   Class queue ``c`` holds a cell, registered.
``start``               sched->buf   Even cycle ``d``: pop the head of class
                                     ``start_cls``.
``tx_row_valid``        buf->sched   Cycles ``d+4+2k``: row ``k`` of the started cell,
                                     ``tx_row_last`` on row 3 with its bank and class.
``credit``              sched->rb    Cycle ``x+1`` for a cell whose beat 7 left in
                                     cycle ``x``: credit of (bank, class), withheld for
                                     a cell started before an output flush.
``transmit``            sched->stat  The same event for every cell, withheld or not.
``flush``               buf->rb      Cycles ``E`` to ``E+19`` of an output flush: the
                                     fence.
``flush_start``         buf->sched   Cycle ``E`` only, also to the control block.
``flush_count``         buf->stat    Cycle ``E+19``: the cells the output held, per
                                     class. Its valid bit resets the output's credits.
======================= ============ ==================================================

The scheduler decides in even cycles as the interface specification states and
keeps a 16-beat transmit buffer that takes both beats of a row at once.

The scheduler registers ``pause_q`` once more (``pause_prev_q``, reset to 0)
and skips a class only when both samples are high. This is the two-sample
pause of the egress, built inside the scheduler so that the top level keeps
a single pause register. The assertions ``a_start_not_paused`` and
``a_start_when_open`` check each start against the two samples.

The deficit round robin search forms each candidate class as the unsigned
2-bit sum of ``cur_q`` and the offset, which wraps from class 3 to class 0.
Note that a size cast of a signed sum stays signed, and an index below zero
selects x in a standard simulator and in a netlist that keeps x, though
Verilator wraps it.

Request builder and engines
---------------------------

The request builder keeps committed state per queue (occupancy, head bank,
stored ``band`` and ``band2``) and credits per output, egress bank and class.
Stored bands are rewritten by an enqueue from the stored occupancy, in the
cycle after an issue for the issued queue, and by a sweep that rewrites one
class of every output in each slice per cycle in phases 0 to 3, so new
thresholds reach every queue before the snapshot at the end of phase 7. Rewriting the issued queue one cycle
later keeps the band computation off the issue path. The issue step computes
the bands of the matched queues from their occupancy and the active
thresholds, so it never depends on the sweep, and it picks its class by
comparing every class with every other at once.

``req_band[i][j]`` and ``req_band2[i][j]`` are registered every cycle. Engine
``e`` (0 for A, 1 for B) takes them at the end of phase 7 of a slot whose
parity differs from ``e``, iterates for 16 cycles, and holds its matching
(``match_valid[i]`` and ``match_output[i]`` per input) from the end of its
last iteration until its next matching replaces it.

Each engine also drives the matching it is building (``work_valid[i]`` and
``work_output[i]``, registered after every accept) and reads both of the
other engine's matchings. In the first 8 cycles of its run the other engine's
older run is still iterating, so its work registers give the pairs it holds.
From cycle 8 on that run has ended and its held result gives them. In every
grant cycle the engine applies the second band to those pairs and to the pairs
of its own previous result, then checks which bands still have a request
between free ports, chooses the phase and grants. The snapshot is stored as
one bit vector of inputs per output and band, so these steps are word-wide
operations. The top level gives each slice the matching of the engine whose
parity is the current slot's, chosen by the slice's own slot timer copy, and
the request builder's issue step runs in the issue cycle ``y`` and registers
``xfer`` for cycle ``y+1``.

The issue step does not select the matched output's committed state in the
issue cycle. Each engine also drives ``match_output_next[i]``, the output
that its last iteration gives input ``i`` (its accepts merged with the work
registers), in the cycle before the result is registered. The top level
hands each slice that value from the engine of the other parity, whose run
ends in the current slot. In phase 7 the slice selects the state of that
output (occupancy, head bank, stored band and promoted bit of every class,
and the pair's class pointer) and registers it. Phase 7 holds no issue,
sweep, refresh or head stamp, so only an enqueue notice or a flush in that
cycle can change this state, and the slice applies both to the registered
copy exactly as the state registers apply them. In the issue cycle the copy
therefore equals the committed state of the matched output. The slice
registers the held pause sample of the matched output in the same cycle. The
credit check and the fence can change in phase 7, so the issue step still
selects them by ``match_output`` in the issue cycle. ``a_match_next`` checks that an
issue takes the output handed over in the cycle before, and
``a_matched_state`` that the copy equals the committed state of the matched
output at every issue.

The engine keeps these steps, the phase state and the matching registers
itself, and two submodules hold the rest of an iteration.
``emb_match_arbiters`` grants on every band at once and registers the grants
of the chosen band, and in the next cycle its accept arbiters answer them.
The engine merges the accepts into its matching. ``emb_match_pointers`` holds
the five pointer sets and the search starts that it gives the arbiters per
band. It records the first-iteration accepts of a run, hands them over with
the result, and moves the pointers of the pairs that the issue keeps.

Age promotion sits in the request builder slices (``emb_rb_slice``). Each
queue has a 10-bit stamp and a sticky promoted bit beside its occupancy. The
sweep compares the stamps of one class of all outputs per cycle in phases 0
to 3 (one subtract and compare per output and input) and skips the queue that
the slot's issue moved, whose new stamp arrives from the buffer in cycle
``y+3``. Band-5 ties at issue use a class pointer per pair. The request side
needs no pointer, because the bands it sends do not depend on which tied class
is chosen.

The top band's first iteration reads its search starts from two registers
per port, ``top_grant_from_q`` and ``top_accept_from_q``. At the snapshot they
load the run's diagonal, ``(j - d)`` for output ``j`` and ``(i + d)`` for input
``i``, where ``d`` is the next slot's value of the modulo-``NUM_PORTS``
diagonal counter in the engine's own copy of the slot timer. After the first
grant cycle the grant side loads the stored band-5 pointers, and after the
first accept cycle the accept side does, each with the moves of the issue of
that cycle applied. The
arbiters therefore see a register on their pointer input in every iteration,
and the diagonal needs no stored pointers beyond the five band sets.

The issue step also reports, per input, whether the matched pair still had a
committed cell in any class. It is registered with ``xfer`` and the engine
that made the matching applies its recorded first-iteration pointer moves for
those pairs at the end of ``y+1``.

Under the wait weight (``cfg.weight``) the slices keep no new state per queue.
The stored band ``band_q`` holds the wait band, and the events below write it.
The sweep takes the wait from the subtraction that the promotion check
already makes (``slot - stamp``, modulo 1024 slots). Each output of a slice
has one set of four threshold comparators, and a select set once per slice
feeds them either the occupancy and ``T[k]`` or the wait and ``WT[k]``.

===================================== ============================= ==============================
Event                                 Occupancy                     Wait
===================================== ============================= ==============================
Sweep of class ``p`` in phase ``p``   ``bandof(cocc)``              ``wbandof(slot - stamp)``
Refresh of the moved queue in phase 1 ``bandof(cocc)``              no write
Enqueue notice                        ``bandof(cocc + 1)`` from the ``wbandof(0)`` when the stored
                                      stored count                  count is 0, else no write
Flush of the input                    0                             0
===================================== ============================= ==============================

The band that a request or the issue step uses is gated by the committed
occupancy. A queue with ``cocc = 0`` has band 0 whatever ``band_q`` holds, so
a queue that the phase-0 issue empties never keeps the band that the sweep of
class 0 stored in the same cycle. Under wait the second band is 0 when
``cocc`` is at most 2 (at most 1 with a plane fenced) and the stored band
otherwise. Both gates compare ``cocc`` with constants, which costs a few gates
per queue, and the fence acts on the second band at once rather than through
the sweep. Under wait the sweep and the notices write the same value into
``band2_q`` as into ``band_q``. After a switch back to occupancy the queues
that the sweep has not yet reached then hold a second band no higher than
their band, and the assertion that the second band never exceeds the band
holds in every cycle, not only at the snapshot.

The issue step selects the weight per class beside the band computation and
ahead of the class choice. Under occupancy it computes ``bandof(cocc)`` as
before, and under wait it reads the gated ``band_q`` as stored at the start of
the cycle. The promoted band and the stored band arrive early and are merged
first. The computed band, which comes late from the threshold comparators,
then passes one select whose control (``cfg.weight`` or the promoted bit) is
also early, as the promoted band alone needed before.

The input buffer sends a moved head's stamp in cycle ``y+3``, which is phase
3, and the slice asserts this. The sweep of the issue's slot therefore reads
the stamp of the old head for every class, and a queue whose head moved keeps
the old head's wait band until the sweep of the next slot, as the interface
specification states.

Credit turn
^^^^^^^^^^^

The credit unit computes three checks per output, bank and class from the
same counters and reserves: ``can_take`` (``CT``, room for one),
``can_take_two`` (``CT2``, room for two) and ``can_take_owner`` (``CTO``,
room for the pool turn). ``CT2`` needs a bank total below the bank size less
one, and either ``used + 1`` below the reserve or room in the shared pool
after one more credit. The pool test reuses the sum of ``max(used, reserve)``
over the classes. A second credit raises that sum only for a class at or
above its reserve, so ``CT2`` compares the sum with the bank size less one
for such a class and with the bank size otherwise. ``CTO`` of class ``c`` in
bank ``e`` is the check of class ``k`` of the pool turn ``K[j][e]`` with one
more credit of class ``c`` in use. For ``c = k`` it is ``CT2``. For another
class it needs the bank total below the bank size less one, and either class
``k`` below its reserve or the pool test that ``CT2`` of class ``c`` makes,
because the credit of ``c`` reaches the pool only when ``c`` is at or above
its reserve. No adder is added: ``CTO`` selects the reserve comparison and
``CT`` of class ``k`` with ``pool_turn_q`` of its bank.

Input ``i`` contends for the turn of output ``j`` and class ``c``
(``contenders[j][c][i]``) when its slice's promoted bit is set
(``promoted_o``, straight from ``promoted_q``), the class is open in the
credit unit's own copy of the pause mask (``turn_pause_q`` of the request
builder, loaded from the same next state as the readers' copies and kept
apart from them by a ``keep`` attribute), the class is funded
(``class_funded``: a reserve of one or more, or a sum of reserves below the
bank size, so that the pool has a credit), and the input is not held by
multicast. The held inputs are ``newer_valid_q`` of the multicast scheduler,
the inputs that the newest step granted, loaded with ``taken_input_o`` at the
end of phase 7 and kept through the eight cycles of the engine's slot. The
scheduler exports them as ``held_input_o``, and the request builder wires
them to ``held_i`` (``mcast_held``), tied to 0 without multicast.

For every output and class an ``emb_rr_arbiter`` of ``NUM_PORTS`` requests
searches the contenders from one past the owner ``turn_q``, with
wrap-around, so the owner comes last. ``owner_contends`` selects the owner's
own bit, and while it is set the turn holds. The owner's committed head bank
(``owner_head``) is a ``NUM_PORTS`` to 1 select of ``head_bank_i``, which
each slice drives straight from its ``head_q``. A class waits in bank ``e``
(``waiting``) when its owner contends with its head there. For every output
and bank a 4-request ``emb_rr_arbiter`` searches the waiting classes from
one past ``pool_turn_q``, and the pool turn holds while its class waits.
Both searches end at their own flops and read only flops of the slices, the
pause copy, the multicast scheduler and the active reserves, so neither lies
on the path from ``grant_i`` or ``mcast_issue_i`` into the counters.

A slice clears its ``head_q`` in a flush, as the interface specification
resets ``h``. The slice reads the head bank only beside a band above 0, but
the credit unit reads it for an owner whose input the flush has just taken
out, in the cycle before its turn passes.

================= ========================== =========== ==================
Register          Contents                   Per         Flops at 32 ports
================= ========================== =========== ==================
``turn_q``        input ``t`` of ``O[j][c]`` output and  640
                                             class
``turn_valid_q``  flag ``v`` of ``O[j][c]``  output and  128
                                             class
``pool_turn_q``   class ``k`` of ``K[j][e]`` output and  128
                                             bank
``pool_valid_q``  flag ``w`` of ``K[j][e]``  output and  64
                                             bank
``turn_pause_q``  pause mask copy, in the    output and  128
                  request builder            class
``can_take_o``    one copy of the check per  reader,     8,448
                  reader                     output,
                                             bank and
                                             class
================= ========================== =========== ==================

The unicast check is formed once per output, bank and class in two parts.
``pool_open`` is ``!pool_valid_q | pool_turn_q == c | !CT[k] | CTO`` and
``class_open`` is ``!turn_valid_q | owner_head != e | CT2``.
``turn_open``, the part that no reader changes, is ``CT & pool_open &
class_open``, and ``owner_take`` is ``CT & pool_open``. Reader ``r`` below
``NUM_PORTS`` (the slice of input ``r``) registers ``turn_open | (owner_take
& turn_q == r)``, which is the form of the interface specification, because
``class_open`` is high while ``v`` is clear. The multicast reader registers
``CT``. Each copy reads the turn flops, the head banks and the checks of one
cycle, so the check of cycle ``n`` uses ``O``, ``K`` and the owner's head
bank of cycle ``n-1``, as the interface specification states. The slices
need no other change, because every rule that asks for a credit already reads
their own copy.

The assertions of the credit unit restate the rule and are kept in
simulation only.

=============================== ==============================================================
Assertion                       Checks
=============================== ==============================================================
``a_checks_follow_rule``        ``CT``, ``CT2`` and ``CTO`` (against the class of the pool
                                turn) equal the interface specification's formula, with the
                                pool as a difference of sums
``a_reader_forms``              Each copy has the specified form, from the checks, both turns
                                and the owners' head banks of the cycle before
``a_room_two_opens``            Room for two opens every unicast copy
``a_take_has_credit``           Every take had room for one, and each unicast take and each
                                copy read its own reader's copy
``a_class_turn_take``           A unicast take of class ``c`` by an input other than the owner
                                of ``O[j][c]``, in the owner's head bank, had room for two
``a_pool_turn_take``            A unicast take of a class other than ``k`` of ``K[j][e]``, in
                                bank ``e`` where class ``k`` had room, left room for class ``k``
``a_turn_holds``,               ``O[j][c]`` holds while its owner contends, and a valid one
``a_turn_owner_contends``       names a contender
``a_turn_first_in_order``       ``O[j][c]`` passes to the first contender from ``t+1``, or
                                clears and keeps ``t`` with none
``a_pool_turn_holds``,          ``K[j][e]`` holds while its class waits in bank ``e``, and a
``a_pool_turn_class_waits``     valid one names a waiting class
``a_pool_turn_first_in_order``  ``K[j][e]`` passes to the first waiting class from ``k+1``, or
                                clears and keeps ``k`` with none
=============================== ==============================================================

The request builder testbench (``make test-rb``) compares both turns and
every reader's copy of the check with its model in every cycle. Its directed
cases include a class that owns its turn with no credit it can take, both
with its reserve used and with the pool full, while two queues of another
class take that class's freed credit in turn. ``make formal-credit-turn``
proves at 4 ports, by k-induction, that every reader's copy has the
specified form, that a take by another input leaves the owner of the credit
turn room in its head bank, that a take by another class leaves the class
of the pool turn room in its bank, and that both turns hold, pass and clear
as specified. The harness states the pool test as the sum of reserves and
credits over them below the bank, which equals the difference form of the
interface specification. The difference form is checked in simulation by
``a_checks_follow_rule``.

With the single turn per output the credit unit first missed the clock by
7 ps on its worst path, from ``grant_i`` through the take decode and the
counter increment into the credit counters (``make synth``, unit
``emb_rb_credit``, commit 9f0b0f5). The counters now flop the take and add
it a cycle later (see the credit counters under Flush), after which that unit
met the clock with +224 ps on the path from ``grant_i`` through the take
decode into ``bank_taken_q`` (``make synth``, unit ``emb_rb_credit``, commit
0f261a0). The turns per output and class and per output and bank leave that
path and the counters unchanged: the unit meets the clock with +257 ps on
the same path, in 169,836 cells (``make synth``, unit ``emb_rb_credit``,
commit 865af40).

Multicast scheduler
-------------------

``emb_mcast_sched`` sits inside the request builder and has its own copies
of the credit check, the pause mask and the fence. In phase 6 it builds, per
input and class,
the speculative head and residue from the window, a mask of outputs already
served by issued copies of the committed head, and the two grants not yet
issued, then masks them by pauses and credits and registers one offer per
input. In phase 7 one round-robin arbiter per output grants one of the
inputs that offer it, and the taken inputs and outputs go to the engine that
starts at the next edge. Three
registers hold the grants of the last three steps (newer, older and the one
due). In phase 0 the due grant is intersected with the served mask, the
fence and the credits of the committed head, the credit unit takes one
credit per copy, and ``mcast_xfer`` is registered. The issue pause of a
multicast grant needs no sample of its own: the step offered only outputs
whose class was open in its mask, which holds the held pause of the
snapshot, so of the issue pause only the fence of the issue cycle can close
a granted output. The issue applies the fence after its bank and class
select, and it decides the last copy from the residue and the open outputs
in parallel with the copies. It drives the bank and plane of ``issue_o``
with every grant, and ``mcast_xfer`` clears them when no copy is sent, as
the observation point expects. The credit unit reads them only beside a
copy. These three keep the path from ``window_i`` through the unit to
``issue_o``, which has no flop, within its share of the cycle.
``a_offer_in_residue`` checks that no offer names a paused output,
``a_dest_in_grant`` that no copy goes to a fenced one, and ``a_mcast_plane``
the bank and plane of every registered transfer. The window
is read only in phases 6, 7 and 0, when the buffer's shifts and refills of
the last issue have landed. The inputs of the newest step leave as
``held_input_o`` for the credit turn, from phase 0 to phase 7 of the slot of
the step's engine.

Port disable
------------

``PORT_DISABLE`` is a register of the control block, written in the access
phase like ``STATS_PORT`` and outside the shadow set. It reaches every
ingress port on one net from that register, as the active configuration
does, and each port uses it only into flops.

The port keeps a stop flag, ``stopped_q``, loaded every cycle with its own
disable bit and the next state of its framing: the beat counter back at 0
and no discard after a missing ``tlast``. The flag is set only between cells
and gates ``s_axis_tready_o`` beside the flush, so the port never needs to
cut a cell. The port ORs it into every class of the buffer's pause flags.

At beat 0 the port registers the unicast destination's disable bit into the
destination error (``header_dest_bad_q``), so a cell for a disabled output
takes the destination drop path and never requests allocation. For a
multicast cell it registers the bitmap and, beside it, the bitmap's disabled
outputs (``header_removed_q``). The fanout sent with the allocation is the
bitmap less that register, which adds one gate and no path from the control
block to the allocation, whose request is already on the input buffer's
critical free-list path. A cell whose every output is disabled is a
destination error too. In the header stage the port counts the removed bits
into the cell state. When the cell's terminating beat comes with no framing
error, while it is still allocated, that count goes out as ``copy_drop`` in
the next cycle and into the ``DISABLED_DROP`` counter at its end.

Discard
-------

Every unit that acts on ``PORT_DISCARD`` registers the AND of its own port's
``port_disable`` and ``port_discard`` bits, so the discard reaches its logic
from one local flop, in exactly the cycles in which the interface
specification says that the port discards.

The ingress port ends a cell in progress through the flush's cancel path.
``discard_end`` is high while the port discards, its beat counter is not at 0
and a small counter says that the cell's beat 0 is 7 cycles old or more, so
that a count it makes never meets the held input event of the cell before in
the statistics unit. It clears the cell's allocation as a
flush cancel does and, unless a flush starts in the same cycle, raises
``release`` in the next cycle, so the input buffer frees the cell, lowers
``occ`` and restores the queue's next-bank bit as it does for a framing error.
The release always names the port's latest allocation, because it comes
before the next header stage. The drop is registered as a flush drop of the
cell's class, and a cell without an allocation takes the drop that its header
check registered. The beat counter then returns to 0, and the port discards
up to the next ``tlast`` with ``purge_q`` set beside ``discard_q``. The
framing state counts as between cells while ``purge_q`` is set, so the stop
flag is loaded at once and the upstream device's remaining beats wait until
the port is enabled. A discard after a missing ``tlast`` gets ``purge_q`` in
the same way.

The egress buffer drops every cell at its link while its ``sink_q`` is set,
on the poisoned cell's path: the cell's credit leaves on ``drop_credit`` of
its bank and the cell returns to the free list in the next, even, cycle. It
also holds ``queue_valid`` low towards the scheduler, so nothing is started,
and in odd cycles with no link (phases 1, 5 and 7) it pops the head of the
highest class that holds a cell. That pop shares the start's pop path and link
decode. Starts come in even cycles and links in phase 3, so neither meets it,
and its free and credit return take the link drop's registers. Each bank's
free list and ``drop_credit`` record still see at most one event per cycle.

The top level loads the downstream pause register with 0 for a discarding
output, in the same cycles as that output's ``sink_q``. The egress scheduler
and the request builder's held pause counters all take that one register, so
none of them needs a discard bit.

Drain status
------------

The drained bits are formed in ``emb_port_drain`` from registered vectors
only, so nothing of it sits on the slice's issue step, the credit loop or the
ingress allocation request. Every condition of the interface specification
(Drain status) for a cycle ``m`` reaches the unit's last stage in cycle
``m+2``, where the conditions are ANDed per port and the bits are written at
the end of that cycle. The conditions come from these sources:

======================= ================= ==========================================================
Signal                  Direction         Meaning
======================= ================= ==========================================================
``holds_unicast``       buf->drain        Per input, one bit per output, registered in the input
                                          buffer's queue unit: in cycle ``m+1``, bit ``j`` is set
                                          when some unicast queue ``(j, c)`` held a linked or
                                          pending cell in cycle ``m``.
``ingress_idle``        port->drain       Per input, registered: high in cycle ``m+1`` when, in
                                          cycle ``m``, the input was stopped (``stopped_q``). This
                                          is input condition 1 of cycle ``m``, and a discard that
                                          ends a cell sets the stop flag like any cell boundary.
``queue_empty``         buf->drain        Per output, registered: high in cycle ``m+1`` when, in
                                          cycle ``m``, no class queue of the output held a cell.
                                          A cell is held from the end of its link cycle
                                          (``y+19``) until the end of the cycle it is started,
                                          dropped by a discard or removed by an output flush's
                                          reset (``E+19``).
``transmit_idle``       sched->drain      Per output, registered: high in cycle ``m+1`` when, in
                                          cycle ``m``, beat 7 of every cell started in cycle
                                          ``m-1`` or earlier had been accepted in cycle ``m-1`` or
                                          earlier. With ``queue_empty`` this is output condition
                                          4 of cycle ``m``.
``drop_credit[b]``      buf->rb, stat     A cell dropped at the egress buffer, poisoned or by a
                                          discard, in the cycle of its drop, with its egress bank
                                          and the class chosen at issue. At most one record per
                                          bank and cycle, and none in cycles ``E`` to ``E+19`` of
                                          an output flush. The statistics count every record in
                                          counters 20 to 23, so a discard drop needs no signal of
                                          its own.
``port_discard``        ctrl->top         ``PORT_DISCARD`` from the control block's register, in
                                          the cycle it holds. The top level ANDs it with
                                          ``port_disable`` for the units that discard.
``in_drained``,         drain->ctrl       The drained registers. The control block ANDs them with
``out_drained``                           ``PORT_DISABLE`` for the reads at 0x048 and 0x04C, so a
                                          write that enables a port hides its bits from the next
                                          cycle, one cycle before the registers clear.
``drained_edge``        drain->ctrl       Per port, registered: high in the cycle after the edge
                                          that set the second drained bit of the port, or both.
                                          The control block ANDs it with ``PORT_DISABLE`` and
                                          sets ``PORT_DRAINED`` at the end of that cycle.
======================= ================= ==========================================================

Each input has an ``emb_input_drain``, fed from the top level so that the
input buffer keeps its layout. It counts ``owed[i][j]`` in an 11-bit counter
per output (1,024 at 32 ports) from the allocation (``alloc_req`` with
``alloc_ok``, the fanout on ``alloc_dest``), the multicast transfer of the
issue (``mcast_xfer.dest`` in cycle ``y+1``) and the release. The release
carries no fanout, but it always belongs to the input's latest allocation,
because a cell is released before the port allocates again, so the unit keeps
the fanout of that allocation in a register. The flush count's valid bit
(``D+7``) clears every counter. A second counter mirrors the cells that the
buffer holds, from the allocation, the release, the frees of both banks
(``rd_valid`` with ``rd_last``) and the flush reset, which is the sum of
``occ[c]`` that the specification uses. The unit registers every event
before it counts it, which keeps the allocation, late in its cycle from the
buffer's admission test, off the counters. The counters therefore hold in
cycle ``m+1`` the values that the specification gives for cycle ``m``, and
the "owes" bit per output and the "empty" bit are compared from them. Assertions check that no counter underflows or passes ``VOQ_CELLS``,
that a release follows an allocation not yet released, and that the mirror
never disagrees with a zero owed count (an input with no cell owes nothing).

The input buffer's queue unit checks ``holds_unicast`` in simulation against
a count of each output's unicast cells that it keeps from the allocation,
release, pop and flush-reset events alone (``a_holds_unicast``).

``emb_port_drain`` ORs the "owes" and ``holds_unicast`` vectors of all inputs
per output and registers them, so they reach the last stage in ``m+2``. It
decodes the transfers of each issue (``xfer`` and ``mcast_xfer`` with
``xfer_valid`` in ``y+1``) into one bit per input with a cell and one bit per
output with a cell or copy, registered in ``y+2``, and loads a countdown of
19 per port from them. A port has a transfer in flight in cycle ``m+2`` while
that bit or its countdown is set, which covers the issues of cycles ``m-19``
to ``m``. ``ingress_idle``, ``queue_empty``, ``transmit_idle`` and the
buffer's "empty" bit are registered once more. ``PORT_DISABLE`` is delayed
by three registers, and a bit may be set only when ``PORT_DISABLE`` was 1 in
cycles ``m-1`` to ``m+2``, which gives the rule ``m >= a+2``. The unit has
no path from an input port to an output port, so the control block and the
unit each meet the clock alone.

Single-plane operation
----------------------

The active fence (``cfg.plane_fence``) comes from the control block's active
register. The multicast scheduler reads it directly in the issue cycle, and
each slice reads its own copy, which loads from the control block's next
state and so holds the active fence in the issue of the commit cycle too. A
copy registered from the active value would see a commit one cycle late,
after the issue that the specification gives the new fence. The fence only selects the pair's cell limit, beside the credit check
and in parallel with the class choice, so the issue step gets no deeper. The
stored second band is rewritten with the active fence by enqueues, issues
and the sweep, as for new thresholds.

Each egress buffer keeps two plane masks. At the end of every phase-0 cycle
``issue_planes_q`` takes the planes in use at that issue (none when no issue
step runs), and ``window_planes_q`` takes the previous value of
``issue_planes_q``, so that it holds in cycles ``y+9`` to ``y+16`` the planes
of the issue of cycle ``y``. A valid beat on a plane outside
``window_planes_q`` is dropped before the bank steering and reported from a
flop (``fenced_beat_o``) one cycle later, because the control block's error
pick is a long path. Assertions check that such a beat never reaches a bank
and that at most one cell is written into a bank per arrival window.

The control block loads the shadow and active fence from ``plane_fence_i`` in
cycle 0 (``started_q`` is low only then). ``emb_plane_status`` compares the
shadow fence with the active one at a commit copy. A change to a fenced plane
clears ``DRAINED`` and loads a countdown of ``PLANE_DRAIN_CYCLES - 1``, so the
bit is set at the end of ``8S+10``. A change to no fence sets it at once. The
discarded-beat pulses are registered once and added to 64 counters of 32 bits
at 32 ports. The error log takes them as a fifth report per port, memory 7,
which loses to any memory error of the same cycle. A write of 3 to
``PLANE_FENCE`` is refused in the setup phase, so ``pslverr_o`` stays a flop
output. APB holds the write data from the setup phase on, and an assertion
checks it.

Statistics
----------

Each port has two register files of 48-bit rows: an input lane of 25 rows and
an output lane of 11 rows. Every file runs one read, add and write per cycle,
with a bypass of the previous write, in a frame of 16 cycles.

============ =====================================================================
Frame cycle  Operation in every file
============ =====================================================================
``4m``       the held event: an enqueue notice or a CRC, destination or admission
             drop (input lane), a transmit credit (output lane). With no held
             event the input lane takes the held copy drop.
``4m+1``     sum ``2m``
``4m+2``     sum ``2m+1``
``4m+3``     register turn: the clear of a window read
============ =====================================================================

The input lane sums flush drops of each class (the ``DROP_FLUSH`` events and
the counts of a flush), framing drops and error counters 26 to 28. The output
lane sums output drops of each class, from the drop credits of both banks and
the counts of an output flush, and error counters 29 to 31. The sums are sized
for the worst case in one frame (flush 12 bits, framing 5, output drops 8,
errors 8) and their overflow is asserted. A valid bit per row makes a row
never written read as zero, so reset needs no walk. A window read takes the
register turn, returns the old value, writes zero and answers two cycles
later, inside the six wait states.

The copy drops of counters 32 to 35 have no sum turn left in the input
lane's frame. They are held per port as one event with its class and count,
and the input event turn takes them when it holds no cell event. A copy drop
comes one or two cycles before the enqueue notice of its own cell and at
least 6 cycles after the previous cell's event, so it waits behind at most
one cell event and the existing counters keep their timing. The assertion
``a_copy_wait`` checks that it is taken within 8 cycles, and ``a_copy_kept``
that it is never overwritten. The control block reads counters 32 to 35
through the second window at ``0xA00``, with index bit 5 set.

Memory protection
-----------------

The SECDED encoder and decoder (``emb_secded_enc`` and ``emb_secded_dec``)
are combinational. Every decoder sits in a pipeline stage the design already
had, so ``ECC_EN`` changes no latency. With ``ECC_EN`` clear the codecs are
left out and every report is zero.

================== ================================ ==============================================
Memory             Encoded                          Decoded
================== ================================ ==============================================
Input cell bank    next row, into the bank register dequeue sequencer, between the row register
                                                    and the check register (``y+5+2k``)
Input link memory  at the last row, into a register on the RAM output in ``y+2``, ahead of the head
                                                    advance
Input free list    on the returned cell             in the cycle after the fetch, into a head
                                                    register, so the offered address comes from
                                                    registers only
Fanout RAM         on the bitmap, into a register   on the RAM output when the cell enters the
                                                    window, or at a refill
Egress cell bank   at row assembly                  between the check and transmit registers
Egress link memory on the linked index              the entry of every class head in parallel,
                                                    of which only the popped one is used and
                                                    reported
Egress free list   on the freed cell                on the way to the allocation that takes it
================== ================================ ==============================================

Each unit gathers its checks into an ``ecc_report_t`` per category (input
data, input queue, output data, output queue), registered so that every
report arrives two cycles after the read. A check of a word whose value is not
used, such as the link entry read at a pop that empties its sublist or a free
list word replaced by the forward register, reports nothing.

Poison and tuser
^^^^^^^^^^^^^^^^

The egress buffer ORs the ``poison`` bits of a cell's beats. In ``y+19`` a
poisoned cell is left out of its class queue and ``drop_credit`` returns its
credit, with the bank and the class carried beside the beats. The cell goes
back to the free list in ``y+20``, because in ``y+19`` a transmit read can
return a cell to the same list. The egress scheduler ORs ``tx_row_error``
over the four rows of a cell and raises ``m_axis_tuser_o`` with beat 7.

Flush
^^^^^

The flush sequencer of an input (``emb_voq_flush``, inside the input buffer)
also registers the buffer's queue-memory report. ``flush_start`` is
registered from a report with an uncorrectable queue word, unless a flush is
under way or ended less than two cycles before. No queue word is read from
``D`` to ``D+8``, so that hold is reached only by a report already in flight.

======================= ===================================================
Cycle                   Action
======================= ===================================================
``D``                   ``flush_start`` and ``flush`` rise. Allocation,
                        links, enqueue notices, pops and head stamps stop.
``D`` to ``D+7``        The request builder gates the issue of the input
                        (``issue_hit``) and clears its committed state and
                        class pointers in every flush cycle. The multicast
                        scheduler zeroes its offer and served mask.
``y+2`` (``D = y+1`` or The dequeue sequencer drops a new transfer before
``y+2``)                its first read and sends ``cancel`` records, one per
                        bank, which the credit unit subtracts. With the flush
                        already high in ``y+1`` the queue is not popped.
``D+7``                 ``flush_count`` carries ``occ`` of each class.
end of ``D+7``          Queues, pending counts, head and next banks, ``occ``,
                        both free lists (through their fill counters) and
                        the multicast window return to reset.
======================= ===================================================

The ingress port registers the flush once, so ``s_axis_tready_o`` is low in
``D+1`` to ``D+8``, and it requests no allocation from ``D`` to ``D+8``. The
cell in reception that holds an allocation has its allocation flag cleared in
``D``. A row still waiting in ``D`` is written when ``D`` is even and dropped
when it is odd, so no later row of the cell is written, and the cell is never
released or linked.

A credit counter ``(j, e, c)`` can take an issue, a transmit return, a drop
return and a cancel in one cycle. The returns are summed into a 2-bit amount
and subtracted from the count in use. An egress bank receives from one input
per issue, so the cancel records of all inputs are ORed. The count in use
(``used``) is the sum of a base count (``used_base_q``) and a take flop
(``taken_q``) that holds the issue take of the cycle before. In every cycle
the base loads the count in use less the returns, and the take flop loads the
take of the cycle, so the count in use follows the interface specification in
every cycle and the late decode of the slices' issue ends at a flop. The bank
totals (``total``, from ``total_base_q`` and ``bank_taken_q``) are kept the
same way. The increment then sits on the path from the flops to the checks,
which has time to spare.

The check ``can_take`` is computed from the counters and the reserves of
``cfg_i`` and registered in every cycle, once per reader. Issues, and so
credit takes, happen only in phase 0, so the check read in phase 0 already
holds the takes of the previous slot. It can only miss a return or an output
credit reset of the cycle before, which hides a free credit and never lets a
counter pass its bank. A reserve copied to the active set at the end of phase 7
reaches the check of phase 1, so the issue of the next phase 0 still uses the
old reserves, as the interface specification states.

Output flush
^^^^^^^^^^^^

The output flush sequencer (``emb_egress_flush``, inside the egress buffer)
registers the buffer's link and free-list checks twice, so they report two
cycles after the read, and raises ``flush_start`` from a report with an
uncorrectable word unless the output is already flushing. No queue word of the
output is read from ``E`` to ``E+19``, because nothing is allocated or started
there, so only a report already in flight meets that hold.

======================= ===================================================
Cycle                   Action
======================= ===================================================
``E``                   ``flush_start`` and ``flush`` rise. The buffer
                        stops allocating, writing rows, linking and
                        showing ``queue_valid``, so the scheduler starts
                        nothing. The request builder's pause mask and
                        fence copies show the fence, loaded from
                        ``flush_next_o``. The egress
                        scheduler loads the count of its open cells into
                        the count of withheld credits.
``E`` to ``E+18``       A cell that reaches its link cycle is dropped with
                        no drop credit and counted in ``flush_dropped_q``
                        by class. Reads of cells started before ``E`` run
                        to their end (``E+6`` at the latest) and free their
                        cells as usual.
``E+19``                ``flush_count`` carries the queue counts plus the
                        dropped counts. The credit unit resets the class
                        counts (``used_base_q`` and ``taken_q``) and the
                        bank totals (``total_base_q`` and
                        ``bank_taken_q``) of the output at the end of the
                        cycle.
end of ``E+19``         Class queues, fill counters, both free lists
                        (through the FIFO's clear), their read positions
                        and the dropped counts return to reset.
======================= ===================================================

Because no row is written from ``E`` on, a cell allocated at ``E-2`` through
a bad free-list word never overwrites a cell that is still being read, so the
cells on the wire are sent as read. Their credits are withheld instead of
returned. The egress scheduler keeps ``open_cells_q``, the cells started and
not yet returned, copies it into ``owed_q`` at ``E`` and withholds that many
returns, which are the next ones because cells leave in order. The statistics
block counts them as transmitted from ``transmit``.

Assertions check that nothing is in flight when the output is reset, that a
fenced output gets no unicast cell and no multicast copy at issue, that the
credit reset meets no issue or return on the output's counters, and that no
credit count goes below zero or above the bank size.

Interrupts and error log
^^^^^^^^^^^^^^^^^^^^^^^^

The control block gathers the reports of four ports per group in the
detection cycle, then picks the first group with an error in the next cycle,
where ``IRQ_STATUS``, ``FLUSH_PORTS``, ``FLUSH_OUTPUTS`` and the log are
written. A status bit is visible two cycles after its event, and ``irq_o``
and ``irq_fatal_o`` one cycle later. Status registers are written as
``(q & ~clear) | set``, so an event wins over a clear in the same cycle.

Error injection in simulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench flips stored bits through these arrays, which Verilator keeps
public. Words are stored as ``{P, C, D}`` with the data in the low bits, and
row ``r`` of a cell holds beat ``2r`` in data bits 255:0.

====================================================================== ===== ==========================
Array under ``emb_cioq``                                               Bits  Data
====================================================================== ===== ==========================
``g_input[i].u_voq.u_banks.g_bank[b].u_cells.g_flops.mem[4*cell+row]`` 523   row
``g_input[i].u_voq.u_queues.g_pop[b].u_link.g_flops.mem[cell]``        25    next cell, stamp
``g_input[i].u_voq.u_banks.g_bank[b].u_free.u_list.g_flops.mem[k]``    14    free cell
``g_input[i].u_voq.g_mcast.g_bank[b].u_fanout.g_flops.mem[cell]``      39    bitmap
``g_output[j].u_egress_buffer.g_plane[b].u_bank.g_flops.mem``          523   row
``g_output[j].u_egress_buffer.next_q[64*bank+cell]``                   12    next cell ``{bank, cell}``
``g_output[j].u_egress_buffer.g_plane[b].u_free_list.mem_q[k]``        11    free cell
====================================================================== ===== ==========================
