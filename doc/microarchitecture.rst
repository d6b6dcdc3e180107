Embrun-CIOQ microarchitecture
=============================

This document describes the units inside the core and the signals between
them. The behaviour at the ports and the cycle of every visible event are
defined in the interface specification. Here ``y`` is the cycle of an issue
step (phase 0 of a slot), ``t0`` the cycle in which beat 0 of a cell is
accepted, and ``W`` the even cycle in which its last row is written.

Units
-----

========================= ========= ======================================================
Unit                      Instances Job
========================= ========= ======================================================
``emb_ctrl``              1         APB4 registers, shadow and active configuration, drop
                                    counter reads, statistics window
``emb_ingress_port``      N         AXI4-Stream receive, framing, CRC-32 check, header
                                    decode, row assembly, drop counters and drop events
``emb_voq_buffer``        N         Admission, allocation with bank alternation, two cell
                                    banks, per-bank linked sublists, free lists, multicast
                                    queues and window, fanout RAMs, arrival stamps, pop,
                                    ingress pause
``emb_dequeue_seq``       N         Transfer to pops and row reads, 512 to 256-bit gearbox
                                    onto the planes, multicast destination masks
``emb_request_builder``   1         Committed state, bands, age promotion, credits,
                                    request matrix, unicast issue step; holds the
                                    multicast scheduler
``emb_mcast_sched``       1         Multicast step before each engine start, multicast
                                    issue
``emb_match_engine``      2         Banded request-grant-accept iterations, pointer moves
                                    kept at issue
``emb_crossbar``          1         Two planes of ``NUM_PORTS`` x ``NUM_PORTS``, 256 bits,
                                    replication by destination mask
``emb_egress_buffer``     N         Two egress banks, per-class queues, reads for transmit
``emb_egress_sched``      N         Strict priority and deficit round robin, transmit
                                    buffer, AXI4-Stream master, credit return
``emb_stats``             1         Counter banks per pair of ports with a read-modify-
                                    write pipeline
========================= ========= ======================================================

The top level holds the slot timer (``phase_q``, ``slot_q`` and the issue
strobe in phase 0 of every slot from slot 2 on), the reset synchronizer and
the register ``pause_q`` that samples ``egress_xoff_i`` for every user.

Library blocks in ``rtl/lib``: ``emb_sram_sp`` (single-port SRAM, read data in
the cycle after the read), ``emb_rf_1r1w`` (register file, read data in the
cycle after the read), ``emb_rr_arbiter`` (first request at or above a pointer,
with wrap-around), ``emb_fifo``, ``emb_crc32`` and ``emb_reset_sync``.

Ingress port and input buffer
-----------------------------

``CELL_W = $clog2(VOQ_CELLS/2)`` bits address a cell in one bank. A bank
holds ``VOQ_CELLS/2`` cells of 4 rows, so row ``r`` of cell ``a`` is word
``4*a + r`` of the bank SRAM.

======================= ========== ======================================================
Signal                  Direction  Meaning
======================= ========== ======================================================
``alloc_req``           port->buf  Cycle ``t0+1``: a cell passed its header checks and
                                   was not terminated on beat 0. Carries ``alloc_output``
                                   and ``alloc_cls``.
``alloc_ok``            buf->port  Same cycle, combinational: admitted. With
                                   ``alloc_bank`` and ``alloc_addr``. The buffer
                                   allocates at the end of the cycle when ``alloc_req``
                                   and ``alloc_ok`` are both high.
``release``             port->buf  End of the cycle after the terminating beat of an
                                   allocated cell with a framing error. Carries bank,
                                   address, output and class. The buffer frees the cell,
                                   lowers the class occupancy and restores the queue's
                                   next bank.
``row_valid``           port->buf  Even cycles only: write row ``row_index`` of cell
                                   ``row_addr`` in bank ``row_bank``. ``row_last`` marks
                                   row 3 and carries ``row_output`` and ``row_cls``.
``enq``                 buf->rb    Cycle ``W+1``: enqueue notice with output, class and
                                   bank. The cell is linked at the end of ``W+1``.
``pop_valid``           dq->buf    Cycle ``y+1``: pop ``pop_count`` cells of queue
                                   (``pop_output``, ``pop_cls``), the first from bank
                                   ``pop_head_bank``.
``pop_addr``            buf->dq    Same cycle, combinational: the head cell address of the
                                   queue's sublist in each bank.
``rd_valid[b]``         dq->buf    Cycles ``y+3``, ``y+5``, ``y+7``, ``y+9``: read row
                                   ``rd_index`` of cell ``rd_addr`` from bank ``b``.
                                   ``rd_last`` on row 3 frees the cell at the end of the
                                   cycle and lowers the occupancy of class ``rd_cls``.
``rd_data[b]``          buf->dq    The row, in the cycle after the read.
``ingress_xoff``        buf->port  Per class, registered.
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
======================= ========== ======================================================

The input buffer keeps, per queue (output, class): the head and tail cell of
its sublist in each bank, the number of linked cells, the head bank, the next
bank for allocation and the count of allocated cells not yet linked. Each bank
has a link memory whose entry for a cell holds the next cell of its sublist
and that cell's arrival slot, and a free list that starts full through a fill
counter. A queue's sublists are linked in the banks' link memories, so an
enqueue writes one link entry and a pop reads one per bank.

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
``y+3``, and is valid again from ``y+5``. The fanout RAM is written at
allocation in even cycles and read only in odd cycles.

Dequeue sequencer
-----------------

The transfer ``xfer`` is registered by the request builder and valid in cycle
``y+1`` with ``xfer_valid``. A count of 0 does nothing. Otherwise the
sequencer pops the queue in ``y+1``, reads the head cell's rows from bank
``h`` and, for a pair, the second cell's rows from bank ``1-h`` in cycles
``y+3`` to ``y+9``, registers each row when it arrives (``y+4+2k``), passes it
through one more register stage (reserved for SECDED) and sends beat ``m`` of
each cell on plane ``b`` (its bank) in cycle ``y+7+m``. Plane beats carry
``valid``, ``sop`` on beat 0, ``first`` on every beat of the head cell of a
pair, ``poison`` (0 in this build), the class and a destination mask: one-hot
for unicast, the copy set for a multicast transfer. A multicast transfer pops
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

Plane ``p`` writes egress bank ``p``. A cell whose beats arrive in cycles
``y+9`` to ``y+16`` is allocated a bank cell at its first beat, writes row
``k`` in cycle ``y+12+2k`` and is linked to its class queue at the end of
``y+19``. A pair links both cells at that edge, first-of-pair ahead.

======================= ============ ==================================================
Signal                  Direction    Meaning
======================= ============ ==================================================
``queue_valid[c]``      buf->sched   Class queue ``c`` holds a cell, registered.
``start``               sched->buf   Even cycle ``d``: pop the head of class
                                     ``start_cls``.
``tx_row_valid``        buf->sched   Cycles ``d+4+2k``: row ``k`` of the started cell,
                                     ``tx_row_last`` on row 3 with its bank and class.
``credit``              sched->rb    Cycle ``x+1`` for a cell whose beat 7 left in
                                     cycle ``x``: credit of (bank, class).
======================= ============ ==================================================

The scheduler decides in even cycles as the interface specification states and
keeps a 16-beat transmit buffer that takes both beats of a row at once.

Request builder and engines
---------------------------

The request builder keeps committed state per queue (occupancy, head bank,
stored ``band`` and ``band2``) and credits per output, egress bank and class.
Stored bands are rewritten by an enqueue from the stored occupancy, in the
cycle after an issue for the issued queue, and by a sweep of 32 queues of
every input per cycle in phases 0 to 3, so new thresholds reach every queue
before the snapshot at the end of phase 7. Rewriting the issued queue one cycle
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
operations. The top level gives the
request builder the matching of the engine whose parity is the current slot's,
and the request builder's issue step runs in the issue cycle ``y`` and
registers ``xfer`` for cycle ``y+1``.

Age promotion sits in the request builder slices. Each queue has a 10-bit
stamp and a sticky promoted bit beside its occupancy. The sweep compares the
stamps of one class of all outputs per cycle in phases 0 to 3 (one subtract
and compare per output and input) and skips the queue that the slot's issue
moved, whose new stamp arrives from the buffer in cycle ``y+3``. Band-5 ties
at issue use a class pointer per pair. The request side needs no pointer,
because the bands it sends do not depend on which tied class is chosen.

The issue step also reports, per input, whether the matched pair still had a
committed cell in any class. It is registered with ``xfer`` and the engine
that made the matching applies its recorded first-iteration pointer moves for
those pairs at the end of ``y+1``.

Multicast scheduler
-------------------

``emb_mcast_sched`` sits inside the request builder and shares its credit
table and the registered pauses. In phase 6 it builds, per input and class,
the speculative head and residue from the window, a mask of outputs already
served by issued copies of the committed head, and the two grants not yet
issued, then masks them by pauses and credits and registers one offer per
input. In phase 7 one 32-way round-robin arbiter per output grants, and the
taken inputs and outputs go to the engine that starts at the next edge. Three
registers hold the grants of the last three steps (newer, older and the one
due). In phase 0 the due grant is intersected with the served mask, pauses
and credits of the committed head, the credit unit takes one credit per copy,
and ``mcast_xfer`` is registered. The window is read only in phases 6, 7 and
0, when the buffer's shifts and refills of the last issue have landed.

Statistics
----------

``emb_stats`` keeps one register file of 36 rows of 48 bits for every pair of
ports (16 counters by kind and class plus CRC and framing drops, per port).
Each bank runs a fixed frame of five cycles: an ingress turn for each port, an
egress turn for each port and a register turn. A port holds one ingress event,
one credit return and a 5-bit sum of framing drops until its turn. The update
is a read, add and write pipeline with a bypass of the previous write, and a
valid bit per row makes a row never written read as zero, so reset needs no
walk. A register read takes the register turn, returns the old value and
writes zero.
