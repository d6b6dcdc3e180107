Embrun-CIOQ interface specification
===================================

Embrun-CIOQ is a cell switch core with ``NUM_PORTS`` ports (32 by default), four
traffic classes and a data speedup of two. Cells of 256 bytes arrive on an
AXI4-Stream ingress per port, wait in virtual output queues (VOQs) in a two-bank
input buffer, cross a two-plane crossbar under the control of a banded
request-grant-accept scheduler, and leave from a two-bank egress buffer on an
AXI4-Stream egress per port. Everything runs on one clock, ``clk_i``.

This document defines what is seen at the ports and registers. It is written so
that a transaction-level model built from it predicts every issued matching,
every departure cycle while egress ``tready`` stays high, and every drop.

Parameters
----------

================== ======= ====================================================
Parameter          Default Meaning
================== ======= ====================================================
``NUM_PORTS``      32      Ports, a power of two from 2 to 32. Shipped builds
                           use 32 and 8, proofs use 4.
``VOQ_CELLS``      1024    Cells per input buffer, split evenly over two banks.
``EGRESS_CELLS``   128     Cells per egress buffer, split evenly over two banks.
``MCAST_EN``       1       Multicast queues, scheduler and replication.
``STATS_EN``       1       Statistics counters.
``ECC_EN``         1       SECDED on every memory of the cell and queue paths.
================== ======= ====================================================

In this document a bank of the input buffer holds ``BANK_CELLS = VOQ_CELLS / 2``
cells and a bank of the egress buffer holds
``EGRESS_BANK_CELLS = EGRESS_CELLS / 2`` cells.

Ports
-----

Per-port signals are packed arrays with the port index as the outer dimension.

========================= ===== ===================== =================================================
Signal                    Dir   Width                 Description
========================= ===== ===================== =================================================
``clk_i``                 in    1                     Core clock, 384 MHz
``rst_ni``                in    1                     Reset, active low, asynchronous assertion
``s_axis_tvalid_i``       in    N                     Ingress beat valid
``s_axis_tready_o``       out   N                     Ingress beat ready
``s_axis_tdata_i``        in    N x 256               Ingress beat data
``s_axis_tlast_i``        in    N                     Ingress last beat of a cell
``ingress_xoff_o``        out   N x 4                 Pause request to the upstream device, per class
``m_axis_tvalid_o``       out   N                     Egress beat valid
``m_axis_tready_i``       in    N                     Egress beat ready
``m_axis_tdata_o``        out   N x 256               Egress beat data
``m_axis_tlast_o``        out   N                     Egress last beat of a cell
``m_axis_tuser_o``        out   N                     Egress cell error flag, on the last beat
``egress_xoff_i``         in    N x 4                 Pause from the downstream device, per class, level, may change in any cycle
``plane_fence_i``         in    2                     Plane fenced after reset, quasi-static (see Single-plane operation)
``psel_i``                in    1                     APB select
``penable_i``             in    1                     APB enable
``pwrite_i``              in    1                     APB write
``paddr_i``               in    12                    APB byte address
``pwdata_i``              in    32                    APB write data
``pstrb_i``               in    4                     APB write byte strobes
``pprot_i``               in    3                     APB protection, ignored
``prdata_o``              out   32                    APB read data
``pready_o``              out   1                     APB ready
``pslverr_o``             out   1                     APB error
``irq_o``                 out   1                     Interrupt, level
``irq_fatal_o``           out   1                     Fatal interrupt, level
========================= ===== ===================== =================================================

``m_axis_tuser_o`` is high only on beat 7 of a cell that was read from an
egress bank with an uncorrectable error (see Egress errors).

Cell format
-----------

A cell is 256 bytes sent as 8 beats of 32 bytes. Byte ``k`` of the cell is
carried in bits ``8*(k%32)+7 : 8*(k%32)`` of beat ``k/32``. Bytes 0 to 15 of
beat 0 are the header.

========= ======== ========================================================
Byte      Bits     Field
========= ======== ========================================================
0         0        Type: 0 unicast, 1 multicast
0         2:1      Class, 0 to 3
0         7:3      Reserved, carried unchanged
1         7:0      Destination port (unicast)
2 to 3             User bits, carried unchanged
4 to 7             Destination bitmap, bit ``k`` for port ``k`` (multicast).
                   User bits in a unicast cell, carried unchanged.
8 to 11            User bits, carried unchanged
12 to 15           CRC-32 of bytes 0 to 11, byte 12 least significant
========= ======== ========================================================

The CRC is the IEEE 802.3 CRC-32 as computed by zlib's ``crc32()``: reflected
polynomial ``0xEDB88320``, initial value ``0xFFFFFFFF``, bytes taken in order
from byte 0, each byte least significant bit first, and the result inverted.
In the header bit numbering (bit ``8*k+b`` is bit ``b`` of byte ``k``) the CRC
occupies bits 127:96.

The core never changes a cell. A delivered cell is bit for bit the cell that
was received, header included.

Clock, reset and slot timing
----------------------------

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer. The internal reset is asserted in every cycle in which ``rst_ni``
is low, and in the two cycles after it. While the internal reset is asserted,
``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``pready_o`` are low and
``ingress_xoff_o``, ``irq_o`` and ``irq_fatal_o`` are low. If ``rst_ni`` is low
in cycle ``x-1`` and high in cycles ``x`` and ``x+1``, the first cycle out of
reset is ``x+2``. This cycle is called cycle 0.

From cycle 0 on, the core counts cycles. Cycle ``n`` is in slot ``n / 8`` at
phase ``n % 8``. A slot boundary is the clock edge between phase 7 and phase 0.
Every port accepts a beat and the APB accepts an access in cycle 0.

An APB access whose setup phase falls in a cycle of internal reset has no
effect. Its access phase ends in cycle 0 (or in the first cycle after it in
which ``penable_i`` is high) with ``pready_o`` high, ``pslverr_o`` low and
``prdata_o`` 0, and a write changes no register. Only an access whose setup
phase is in cycle 0 or later is decoded.

A reset discards every cell in the core and returns every counter, queue,
credit, pointer and register to its reset value. A cell being transmitted when
reset is asserted is cut off, and ``m_axis_tvalid_o`` falls in the cycle in
which ``rst_ni`` falls. ``egress_xoff_i`` sampled in reset is ignored, so the
registered pause is 0 in cycle 0. The core has one clock domain and one reset.

Throughout this document, "in cycle ``n``" refers to the value a register
holds during cycle ``n``, and "at the end of cycle ``n``" to the clock edge
that closes it. A change made at the end of cycle ``n`` is seen from cycle
``n+1`` on.

Ingress
-------

Handshake and framing
^^^^^^^^^^^^^^^^^^^^^

A beat is accepted in a cycle in which ``s_axis_tvalid_i`` and
``s_axis_tready_o`` are both high. Out of reset, ``s_axis_tready_o`` is high in
every cycle, except in cycles ``D+1`` to ``D+8`` of a flush of that input (see
Input flush) and while the input is stopped (see Port disable). The port never
stalls for buffer space. It drops instead.

Beats are counted from 0 in each cell. A cell is well framed when
``s_axis_tlast_i`` is low on beats 0 to 6 and high on beat 7. Gaps
(``tvalid`` low) may occur anywhere, of any length.

* ``tlast`` on beat ``k < 7``: the cell ends with that beat and is dropped as a
  framing error. The next beat is beat 0 of a new cell.
* ``tlast`` low on beat 7: the cell is dropped as a framing error. Every later
  beat up to and including the next one with ``tlast`` high is discarded. The
  beat after it is beat 0 of a new cell.

The terminating beat of a cell is its beat 7, or the beat with ``tlast`` high
if that comes earlier. Beats discarded after a missing ``tlast`` belong to no
cell.

Header checks and admission
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Let beat 0 of a cell be accepted in cycle ``t0``. The header is checked in
cycle ``t0+1``, in this order:

1. CRC mismatch: drop.
2. Destination error, counted as a destination drop: a unicast destination
   ``>= NUM_PORTS``; a multicast cell when ``MCAST_EN`` is 0; a multicast
   bitmap with no bit set, or with a bit set at or above ``NUM_PORTS``.
3. Disabled outputs, counted as a destination drop: a unicast destination
   ``j`` with ``V[j]`` set, or a multicast bitmap whose every bit is set in
   ``V``, where ``V`` is the value of ``PORT_DISABLE`` in cycle ``t0``. A
   multicast cell that passes keeps as its fanout the outputs of its bitmap
   that are not set in ``V`` (see Port disable).
4. Admission. The cell's queue is (destination ``j``, class ``c``) for a
   unicast cell and the multicast queue of class ``c`` for a multicast cell.
   The bank
   ``b`` is 0 if the queue is empty, otherwise the bank after the one given to
   the queue's most recently allocated cell. The cell is admitted when both
   hold in cycle ``t0+1``:

   * ``occ[c] < ((free0 + free1) << 3) >> admit_shift[c]``, computed without
     overflow, where ``occ[c]`` is the class occupancy and ``free0``,
     ``free1`` are the free cells of the input's two banks, and
   * bank ``b`` has a free cell.

   Otherwise the cell is dropped as an admission drop of class ``c``.

A cell terminated on beat 0 (``tlast`` high on beat 0) is never checked or
allocated. An admitted cell is allocated at the end of cycle ``t0+1``: one
free cell of bank ``b`` is taken, ``occ[c]`` rises by one, and the queue's
next bank becomes ``1-b``. A queue is empty when it holds no linked cell and
no allocated cell that is not yet linked. The default ``admit_shift`` of 3
admits a class while its occupancy is below the input's free cells.

A cell that is allocated and then ends with a framing error is released at the
end of the cycle after its terminating beat: its buffer cell is free again,
``occ[c]`` falls by one and the queue's next bank returns to ``b``. This
happens before the port's next allocation.

The allocation is decided before the CRC result is known. A cell that fails
the CRC check but passes the destination check and the admission rule is
therefore allocated at the end of cycle ``t0+1`` all the same, and released
at the end of cycle ``t0+2`` in the same way. Its buffer cell and ``occ[c]``
count it in cycle ``t0+2`` only, so it can raise ``ingress_xoff_o``. It is
released once even if it also ends with a framing error, and its drop is
counted as for any other cell.

Each cell that does not reach a queue is counted once, in the first matching
counter of: framing, CRC, destination, flush (per class, see Input flush),
admission (per class). The counter is
incremented at the end of the cycle after the cell's terminating beat, or
after the cycle in which a discard ends the cell (see Discard at the input).

Enqueue
^^^^^^^

Beats ``2r`` and ``2r+1`` form row ``r`` of a cell. A bank is written only in
even cycles. The last row of a cell whose beat 7 is accepted in cycle ``t`` is
written in cycle ``W``, the first even cycle after ``t`` (``W = t+1`` for odd
``t``, ``W = t+2`` for even ``t``). The cell is linked to its queue at the end
of cycle ``W+1`` and is counted by the scheduler from cycle ``W+2`` (the
enqueue notice is applied at the end of cycle ``W+1``).

Class occupancy ``occ[c]`` counts the cells of class ``c`` allocated in the
input buffer and not yet freed. A bank's free cells are those not allocated.

Ingress pause
^^^^^^^^^^^^^

``ingress_xoff_o[i][c]`` is high while a registered flag of class ``c`` is
set or while input ``i`` is stopped (see Port disable). The flag rises in cycle
``n+1`` when ``occ[c] >= xoff_level`` in cycle ``n``, and falls in cycle
``n+1`` when ``occ[c] < xon_level`` in cycle ``n``. Otherwise it holds. If both
hold (``xon_level`` above ``xoff_level``), it rises. The core does not depend
on the upstream device honouring ``ingress_xoff_o``.

Scheduling
----------

Committed state
^^^^^^^^^^^^^^^

For every queue (input ``i``, output ``j``, class ``c``) the scheduler keeps:

* ``cocc``, the committed occupancy: cells linked minus cells issued;
* ``h``, the committed head bank: the bank of the oldest linked cell not yet
  issued;
* ``stamp``, the arrival stamp of that cell (below), and ``promoted``, a
  sticky bit;
* ``sband``, the stored band (0 to 4), and ``band`` and ``band2``, derived
  from ``cocc``, ``promoted`` and ``sband`` (below).

For every pair (input ``i``, output ``j``) it keeps ``rr[i][j]``, a class
pointer for ties among promoted queues (0 to 3).

For every output ``j``, egress bank ``e`` and class ``c`` it keeps ``used``,
the credits in use, and ``CT``, the credit check of the cycle (see
Eligibility). All ``used`` are reset to 0.

For every output ``j`` and class ``c`` it keeps the credit turn ``O[j][c]``:
an input number ``t`` and a flag ``v``, both reset to 0. While ``v`` is set,
queue ``(t, j, c)`` owns the last credit of class ``c`` in the bank of its
committed head. For every output ``j`` and egress bank ``e`` it keeps the
pool turn ``K[j][e]``: a class ``k`` and a flag ``w``, both reset to 0. While
``w`` is set, the owner of ``O[j][k]`` owns the last credit of bank ``e``
that class ``k`` can take, against every other class (see Credit turn).

Events change committed state at the end of the cycle they happen in:

* an enqueue notice (cycle ``W+1`` of a cell): ``cocc`` rises by one, and
  ``h`` loads the cell's bank and ``stamp`` the cell's stamp when ``cocc`` is
  0 after any issue in the same cycle;
* the issue step in cycle ``y`` (phase 0, below): ``cocc`` falls by the count
  ``g``, ``h`` toggles when ``g`` is odd, ``used`` rises, and when ``g >= 1``
  the committed head changes, so ``promoted`` clears. When the queue still
  holds a committed cell at the end of cycle ``y``, ``stamp`` becomes the
  stamp of the new committed head cell at the end of cycle ``y+3``, when the
  input buffer reports it;
* a credit return (egress, below): ``used`` falls by one.

An enqueue notice and an issue on one queue in one cycle both apply:
``cocc`` becomes ``cocc - g + 1``.

Bands
^^^^^

The band of a queue is taken either from its committed occupancy or from the
wait of its committed head, as the active ``WEIGHT`` register selects.
Occupancy is the reset weight. ``thresh_count`` thresholds are active under
both (1 to 4).

For an occupancy ``x`` and the occupancy thresholds ``T[0] ..
T[thresh_count-1]`` (each at least 1, normally increasing):

* ``bandof(x) = 0`` when ``x = 0``;
* otherwise ``bandof(x)`` is the number of ``k < thresh_count`` with
  ``x >= T[k]``.

For a wait ``w`` in slots and the wait thresholds ``WT[0] ..
WT[thresh_count-1]`` (0 to 1023, normally increasing), ``wbandof(w)`` is the
number of ``k < thresh_count`` with ``w >= WT[k]``. In slot ``X`` the wait of
a committed head is ``(X - stamp) mod 1024``.
The reset values (0, 4, 16 and 48 slots) put every queue that holds a
committed cell in band 1 and a head that has waited 4 slots or more in band
2, and the reset age limit of 64 slots lies above all four.

``K`` is the most cells a pair can move: 2 in two-plane operation and 1
while a plane is fenced (see Single-plane operation).

Under occupancy, ``band`` is 5, the promoted band, when ``promoted`` is set
and ``cocc >= 1``, and ``bandof(cocc)`` otherwise. ``band2 =
bandof(cocc - min(K, cocc))`` in both cases, because a queue that loses its
head is no longer promoted.

Under wait, ``band`` is 0 when ``cocc`` is 0, 5 when ``promoted`` is set, and
``sband`` otherwise. ``band2`` is 0 when ``cocc <= K``, so that the drain of
a pair empties the queue, and ``sband`` otherwise. The head that the drain
would uncover is not known when the request is formed, so ``band2`` keeps the
current head's band without promotion, which can over-estimate it. A
queue whose head has waited less than ``WT[0]`` requests nothing and is
served through promotion, as a queue below ``T[0]`` is under occupancy.

``sband`` is written at the end of a cycle by these events, and where several
meet on one queue the later one in the list wins:

1. the sweep (see Age promotion), in phase ``p`` of slot ``X``, for every
   queue of class ``p``: ``bandof(cocc)`` under occupancy and
   ``wbandof((X - stamp) mod 1024)`` under wait, from ``cocc`` and ``stamp``
   at the start of the cycle;
2. under occupancy, the refresh, in phase 1, for the queue moved by the issue
   of phase 0 of the same slot: ``bandof(cocc)``;
3. an enqueue notice, with ``x`` the ``cocc`` at the start of the cycle,
   before any issue of the same cycle: ``bandof(x + 1)`` under occupancy,
   and under wait ``wbandof(0)`` when ``x`` is 0 and no change otherwise;
4. a flush of the input: 0.

Each event uses the weight and thresholds active in its cycle. Under
occupancy ``sband`` therefore equals ``bandof(cocc)`` at the start of every
phase 0. Under wait a head moved by an issue keeps the band of the stamp
before it until the sweep of the next slot reads its own, because the new
stamp arrives in cycle ``y+3``. Its band can be too high for those cycles, and
an issue that then finds the queue drained moves nothing, as it already can.

The wait is read modulo 1024 slots. A head whose stamp is more than 1023
slots old when it becomes head therefore reads a shorter wait than it has
had. Promotion still bounds its wait, because the ``promoted`` bit is sticky.

Age promotion
^^^^^^^^^^^^^

The stamp of a unicast cell is the slot number, modulo 1024, of the cycle in
which its enqueue notice is applied (cycle ``W+1``). The active ``age_limit``
(``AGE_LIMIT`` register, 1 to 1023 slots, 0 acting as 1) is the wait after
which a committed head is promoted.

The sweep visits class ``p`` of every queue in phase ``p`` (0 to 3) of every
slot. In phase ``p`` of slot ``X`` it sets ``promoted`` of queue
``(i, j, p)`` at the end of the cycle when, in that cycle, ``cocc >= 1``,
``(X - stamp) mod 1024 >= age_limit``, and no issue has moved a cell of that
queue in phase 0 of slot ``X``. A bit that is cleared and set in one cycle
ends cleared. Because the bit is sticky, a head that waits more than 1024
slots stays promoted. In the same cycles the sweep writes ``sband`` (see
Bands), so every queue is evaluated once per slot under the settings of that
slot.

Service bound. The bound covers unicast queues. Consider a cell that becomes
the committed head of queue ``(i, j, c)`` in slot ``X0`` (the later of the
slot of its stamp and the slot in which the previous head was issued). The
conditions are that, in every cycle from then on, class ``c`` is not paused at
output ``j`` (``PM`` low) and has room for two credits (``CT2`` high, see
Eligibility) in the bank of the queue's committed head, so that it is
eligible whenever its band is above 0 whatever the credit turn, that
no multicast step takes ``i`` or ``j``, and that neither ``i`` nor ``j`` is
flushed. Let ``P = NUM_PORTS`` when ``NUM_PORTS`` is 3 or more, and ``P = 4``
when ``NUM_PORTS`` is 2. The cell is then issued in phase 0 of slot
``X0 + age_limit + 3 + 4 * P`` or earlier, which is
``X0 + age_limit + 19`` at 4 ports, ``X0 + age_limit + 35`` at 8 ports and
``X0 + age_limit + 131`` at 32 ports. The bound is built from these steps:

1. Promotion. The sweep sets ``promoted`` of the queue in phase ``c`` of slot
   ``X0 + age_limit + 1`` at the latest. The extra slot covers a stamp
   whose age wraps past 1023 as the cell becomes head.
2. Snapshot. Every engine whose snapshot is taken after that, the engine of
   slot ``X0 + age_limit + 2`` first, sees the pair request band 5, because
   class ``c`` is eligible and in band 5.
3. Diagonal. The pair lies on diagonal ``(j - i) mod NUM_PORTS``, so the
   engine of every slot ``S`` with ``S mod NUM_PORTS`` equal to it starts a
   diagonal run, one in every ``NUM_PORTS`` slots. In the first iteration of
   such a run the pair is matched unless its effective band is below 5, in
   which case the engine's own previous matching (issued in cycle ``8S``) or
   the other engine's run (issued in cycle ``8S+8``) holds it. Every diagonal
   run is therefore followed by an issue of the pair by cycle ``8S+16``. Two
   diagonal runs ``P`` slots apart are followed by two different issues.
   At 2 ports, diagonal runs ``S`` and ``S+2`` can share the issue of cycle
   ``8S+16``, which is why ``P`` is 4 there.
4. Class rotation. Every issue of the pair from step 2 on chooses a class in
   band 5 and moves ``g >= 1``, because class ``c`` is eligible and in band 5.
   Each issue that chooses another class moves ``rr[i][j]`` strictly closer to
   ``c``, so class ``c`` is chosen by the fourth issue of the pair.

The first diagonal run comes at most ``P`` slots after the first snapshot of
step 2, and the fourth issue follows the run ``3 * P`` slots after it, within
two slots. The bound holds under both weights, because it rests on
promotion alone.

Service bound under scarce credits. When output ``j`` frees its credits one
at a time, the condition on ``CT2`` above fails, and the credit turns (below)
bound the wait in its place. Keep the other conditions above and ask, in
place of the one on credits, that the active credit reserves do not change,
add up to ``EGRESS_BANK_CELLS`` or less and give class ``c`` a reserve or a
shared pool, and that in each bank of output ``j`` class ``c`` never goes
``F`` slots without a cycle in which it can take a credit (``CT`` high) or
output ``j`` frees one that it could take. ``F`` depends on the output and
class ``c`` alone: with a reserve of one credit or more for class ``c``, it
is at most the time that output ``j`` takes to send the cells of class ``c``
that it holds in that bank, and for a class at or over its reserve, the time
that it takes to send the cells of the classes over their reserves there.
The cell is then issued in phase 0 of slot
``X0 + age_limit + 1 + 4 * NUM_PORTS * (F + 4 * P + 3)`` or earlier. The
bound is built from these steps:

1. Promotion, as step 1 above.
2. Turns of the class. ``O[j][c]`` passes only from an owner that no longer
   contends, to the next contending input in order. Queue ``(i, j, c)``
   contends from its promotion on, because its class is open and no
   multicast step takes its input, and it stays promoted until its head is
   issued. At most ``NUM_PORTS - 1`` turns of other inputs therefore come
   before its own.
3. What keeps an owner waiting. Let the owner's committed head be in bank
   ``e``. A credit that class ``c`` can take in bank ``e`` is taken by the
   queue of class ``c`` of another input only with ``CT2`` high, which leaves
   one for class ``c``, and by a unicast queue of another class only when
   class ``k`` of ``K[j][e]`` cannot take a credit there or can still take one
   after the take (``CTO``). No multicast copy goes to output ``j``, and no
   credit reset or reserve change comes. With the reserves within the bank,
   a credit of class ``c``'s reserve is taken by class ``c`` alone, and while
   class ``k`` cannot take a credit the shared pool is full. So while class
   ``c`` can take a credit in bank ``e``, the owner is kept from it, or loses
   it to another queue, only while ``K[j][e]`` names another class ``k`` that
   can take a credit there.
4. The pool turn. ``K[j][e]`` passes only from a class whose owner no longer
   waits in bank ``e``, to the next class that waits there, and the owner of
   ``O[j][c]`` waits in bank ``e`` through its turn, so ``K[j][e]`` names
   class ``c`` after at most three passes and then holds until the owner's
   head is issued. While it names a class ``k`` that can take a credit in
   bank ``e``, the owner of ``O[j][k]`` is eligible and in band 5 in every
   cycle, because no other queue takes its last credit there, so steps 2 to 4
   of the bound above issue it within ``4 * P + 3`` slots, and ``K[j][e]``
   passes.
5. The owner's issue. Once class ``c`` can take a credit in bank ``e`` and
   the pool turn keeps it from nobody (step 3), the owner's queue is eligible
   and in band 5 in every cycle, and no multicast step takes its input or
   output, so steps 2 to 4 of the bound above issue it within ``4 * P + 3``
   slots, and the turn passes.

A turn of ``O[j][c]`` is therefore made of at most four spells of at most
``F + 4 * P + 3`` slots each: a wait of at most ``F`` slots for a credit that
class ``c`` can take in bank ``e``, then, within ``4 * P + 3`` slots, the
owner's issue or a pass of ``K[j][e]``. It ends within
``4 * (F + 4 * P + 3)`` slots of its start or of slot ``X0``. No other
class's credits, pauses or service at the egress enter the bound. The bound
is loose: with two promoted queues of one class and a credit freed every
``q`` slots, each queue is issued about once in every ``2 * q`` slots, and two
classes that share the pool take its freed credits in turn. The issues need
not alternate strictly, because the queue that does not own the turn can
take the last credit of the bank other than the owner's head. Multicast queues are not aged. Multicast has precedence over unicast
and higher multicast classes over lower ones, so a multicast queue has no
such bound.

Eligibility
^^^^^^^^^^^

Let ``P[j][c]`` be ``egress_xoff_i[j][c]`` registered: the value sampled at the
end of cycle ``n-1`` is ``P`` in cycle ``n``, except that ``P[j][c]`` is 0 in
every cycle in which output ``j`` discards (see Discard at the output). The
egress scheduler reads ``P`` (see Egress).

The scheduler takes a downstream pause into account only once it has lasted a
whole slot. ``PD[j][c]`` is high in cycle ``n`` when ``P[j][c]`` was high in
each of the eight cycles ``n-8`` to ``n-1``, which holds the samples of
``egress_xoff_i[j][c]`` at the ends of cycles ``n-9`` to ``n-2``. Cycles of
internal reset count as low. The scheduler's pause mask ``PM[j][c]`` is
``PD[j][c]``, and it is high for every class ``c`` in every cycle of a flush of
output ``j`` (cycles ``E`` to ``E+19``, see Output flush), whatever
``egress_xoff_i`` holds. A pause sampled high from the end of cycle ``t`` on
therefore reaches ``PM`` in cycle ``t+9``, a pause sampled low at least once
in every eight cycles never reaches it, and a flush fences the output in
exactly its own cycles. ``PM`` is 0 in cycles 0 to 8.

Eligibility, requests and the multicast step read ``PM`` of their cycle. The
issue step and the multicast issue read the pause that their engine's
snapshot read: at the issue of the matching of the engine of slot ``S``
(cycle ``8S+16``), class ``c`` is paused at output ``j`` when ``PD[j][c]`` was
high in cycle ``8S-2``, or when cycle ``8S+16`` is a cycle of a flush of
output ``j``. This is called the issue pause. A class that was open for the
snapshot is therefore open for the issue of the same matching, unless its
output is being flushed, and a pause raised after the snapshot does not stop
the cells of that matching. They wait at the egress, which reads ``P`` (see
Class queues and transmission).

The credit check is registered. ``CT[j][e][c]`` in cycle ``n`` is high when,
with ``used[c]`` the credits of ``(j, e, c)`` in use in cycle ``n-1``,
``R[c]`` the active ``credit_reserve`` of class ``c`` in cycle ``n-1``,
``pool = max(0, EGRESS_BANK_CELLS - sum R)`` and
``pool_used = sum over c of max(0, used[c] - R[c])``:

* ``sum over c of used[c] < EGRESS_BANK_CELLS``, and
* ``used[c] < R[c]`` or ``pool_used < pool``.

``CT2[j][e][c]``, room for two, is the same check made with ``used[c] + 1``
in place of ``used[c]``: it is high when class ``c`` could still take a
credit in that bank after taking one. ``CTO[j][e][c]``, room for the pool
turn, is the check for class ``k``, the class of the pool turn ``K[j][e]`` of
cycle ``n-1``, made with ``used[c] + 1`` in place of ``used[c]``: it is high
when class ``k`` could still take a credit in that bank after class ``c``
takes one. For ``c = k`` it equals ``CT2``. All three are registered
together, from the same cycle.

In cycle 0 every ``CT``, ``CT2`` and ``CTO`` is high. The unicast queues of
input ``i`` can take a credit of class ``c`` in egress bank ``e`` of output
``j`` in cycle ``n`` when ``CT[j][e][c]`` is high in cycle ``n`` and both of
these hold, with the credit turn ``O[j][c] = (t, v)``, the committed head
bank ``H`` of queue ``(t, j, c)`` and the pool turn ``K[j][e] = (k, w)``, all
of cycle ``n-1``:

* the class turn lets it: ``v`` is clear, ``t`` is ``i``, ``H`` is not
  ``e``, or ``CT2[j][e][c]`` is high;
* the pool turn lets it: ``w`` is clear, ``k`` is ``c``,
  ``CT[j][e][k]`` is low, or ``CTO[j][e][c]`` is high.

A take that this allows never leaves the owner of ``O[j][c]`` without a
credit of its class in the bank of its head, and never leaves class ``k`` of
``K[j][e]`` without a credit in bank ``e`` where it had one (see Credit
turn). ``CT2[j][e][c]`` high implies both. The multicast queues can take a
credit when ``CT[j][e][c]`` is high. Every rule of this document that asks
whether a class can take a credit reads these: eligibility, requests and the
issue step read the unicast form for the queue's input, and the multicast
step and the multicast issue read the multicast form. Both miss the events
of the cycle before. Credits are taken only by the issue step in phase 0, so
``CT`` in phase 0 holds every earlier take and misses at most the returns and
output credit resets of phase 7. A missed return only hides a free credit
for one more slot, and no counter can exceed its bank.

Queue ``(i, j, c)`` is eligible when ``band >= 1``, ``PM[j][c]`` is low and
input ``i`` can take a credit of class ``c`` in bank ``h`` of output ``j``. At
an issue step the issue pause stands in place of ``PM``.

Credit turn
^^^^^^^^^^^

When an output frees its credits one at a time, two kinds of turn share its
last free credits, so that the engine that issues first after each return
cannot give them to the same queue every time. The credit turn ``O[j][c]``
orders the promoted queues of class ``c`` for output ``j`` by input, and the
last credit of class ``c`` in the bank of its owner's head waits for the
owner. The pool turn ``K[j][e]`` orders the classes whose owners wait in
bank ``e``, and the last credit of bank ``e`` that its class can take waits
for that class's owner. A class's turn never waits on another class: an
owner that cannot get a credit holds only the credits that it could take.

Queue ``(i, j, c)`` contends for the turn in cycle ``n`` when, in cycle
``n``, its ``promoted`` bit is set, ``PM[j][c]`` is low, input ``i`` is not
held by multicast, and class ``c`` can be given a credit at all, which is
when ``R[c] >= 1`` or ``pool >= 1`` with the reserves active in cycle ``n``.
A class with no reserve and no pool never takes a credit, and its queues
would otherwise hold the turn for good. Input ``i`` is held by multicast in
cycles ``8S`` to ``8S+7`` when the multicast step for the engine of slot
``S`` gave it a grant (see Multicast), and in no cycle otherwise.
``O[j][c]`` is updated at the end of every cycle ``n`` from the contenders
of cycle ``n``:

* when ``v`` is set and queue ``(t, j, c)`` contends, ``O[j][c]`` holds;
* otherwise, when the queue of class ``c`` of some input contends for
  output ``j``, ``t`` becomes the first such input in the order ``t+1``,
  ``t+2``, ..., ``t`` (modulo ``NUM_PORTS``) and ``v`` is set;
* otherwise ``v`` clears and ``t`` holds.

Queue ``(t, j, c)`` is the owner while ``v`` is set. It keeps the turn while
it contends: until its promoted head is issued or its input is flushed,
which clears its ``promoted`` bit, and otherwise until its class is paused
at output ``j``, a multicast step takes its input, or a reserve change
leaves its class no credit, because then it cannot be matched to use a
credit. While it has the turn, the queues of class ``c`` of the other inputs
take a credit of class ``c`` in the bank of its committed head only where
``CT2`` is high, so the last one waits for the owner. In the other bank they
read ``CT``.

Class ``c`` waits in bank ``e`` of output ``j`` in cycle ``n`` when, in
cycle ``n``, ``v`` of ``O[j][c]`` is set, its owner ``(t, j, c)`` contends,
and the owner's committed head bank ``h`` is ``e``. ``K[j][e]`` is updated
at the end of every cycle ``n`` from the classes that wait in cycle ``n``:

* when ``w`` is set and class ``k`` waits in bank ``e``, ``K[j][e]`` holds;
* otherwise, when some class waits in bank ``e``, ``k`` becomes the first
  such class in the order ``k+1``, ``k+2``, ``k+3``, ``k`` (modulo 4) and
  ``w`` is set;
* otherwise ``w`` clears and ``k`` holds.

A class keeps the pool turn of a bank while the same owner of its credit
turn waits there. While ``K[j][e]`` names class ``k``, a unicast queue of
another class takes a credit of bank ``e`` where class ``k`` can take one
only if class ``k`` could still take one after that take (``CTO``, see
Eligibility). The last credit of bank ``e`` that class ``k`` can use
therefore waits for its owner, whichever class would take it, and the
classes take the last credit of the shared pool in turn. Credits that class
``k`` cannot use stay open: when class ``k`` can take no credit in bank
``e``, the pool turn holds nothing there, and every class reads its own
reserve and its credit turn alone. Multicast queues are bound by neither
turn.

An owner whose head is issued in cycle ``y`` has its ``promoted`` bit
cleared at the end of ``y``. In cycle ``y+1`` it no longer contends, so at
the end of ``y+1`` its credit turn passes and a pool turn that names its
class passes to the next class that waits there, or clears. Every input
reads both from cycle ``y+3``, before the next issue step. A new owner that
is the only one to wait in its bank is named by the pool turn at the end of
``y+2``, and read from cycle ``y+4``. An owner whose input the multicast
step for the engine of slot ``S`` takes loses the turn at the end of cycle
``8S``, and every input reads the new owner from cycle ``8S+2``. A credit
turn therefore reserves at most one credit of its class, in one bank of its
output, and a pool turn at most one credit of its bank, and only while a
promoted queue that can be matched waits for it. Without a contender for
the output, every input reads ``CT``.

Requests
^^^^^^^^

For each pair (input ``i``, output ``j``) the chosen class ``c*`` is the
eligible class with the highest ``band``. Ties in a threshold band go to the
higher class number. Ties in band 5 go to the first such class in the order
``rr[i][j]``, ``rr[i][j]+1``, ... modulo 4.
The request carries two bands:

* ``req = band[c*]``, or 0 when no class is eligible;
* ``req2``, the highest band among the eligible classes when class ``c*`` has
  ``band2[c*]`` in place of ``band[c*]``, or 0 when no class is eligible.

The request matrix is registered every cycle from the committed state of the
cycle before. Only the value taken at a snapshot is defined, because stored
bands may mix two threshold sets in phases 0 to 3 after a commit. The engine of
slot ``S`` takes it at the end of cycle ``8S-1``, so its snapshot reflects
every event of cycle ``8S-3`` or earlier and none later, except credits and
pauses. Its credit horizon is ``CT`` and ``CT2`` of cycle ``8S-2``, which reflect
every credit take, return and output credit reset of cycle ``8S-4`` or
earlier, and the reserves active in cycle ``8S-3``, with the credit and pool
turns of cycle ``8S-3``. Its pause horizon is ``PM`` of cycle
``8S-2``, which reflects the samples of ``egress_xoff_i`` at the ends of cycles
``8S-11`` to ``8S-4`` and the output flushes under way in cycle ``8S-2``. The
engine of slot 0 sees no request.

Matching engines
^^^^^^^^^^^^^^^^

Engine A runs the even slots and engine B the odd slots. The engine of slot
``S`` snapshots at the end of cycle ``8S-1``, latches the active
``thresh_count``, ``band_cap`` and ``total_cap`` at the same edge, iterates in
cycles ``8S`` to ``8S+15`` and its matching is issued in cycle ``8S+16``
(phase 0 of slot ``S+2``). A matching is issued in every slot from slot 2 on.

Iteration ``k`` of a run (counted from 0, over the iterations actually run)
uses cycles ``8S+2k`` and ``8S+2k+1``. Two matchings that will be issued before
this run's matching are not in its snapshot: the engine's own previous
matching (issued in cycle ``8S``) and the run of the other engine that started
one slot earlier (issued in cycle ``8S+8``). The effective band of pair
``(i, j)`` in iteration ``k`` is ``req2`` when either of them pairs ``i`` with
``j`` in its unicast matching (multicast grants do not count), and ``req``
otherwise. For the other engine's run, the pairs it has
matched in its first ``4+k`` iterations count (all of its pairs once
``4+k`` reaches 8 or its run has ended), because those are the pairs it holds
when iteration ``k`` starts.

The run goes through phases for bands 5, then ``thresh_count`` down to 1. In
the phase of band ``b`` a request is an effective band of ``b`` or higher
between an unmatched input and an unmatched output. A phase ends when no
request remains, or after ``band_cap`` iterations in that phase. The run ends
after ``total_cap`` iterations in all, or after the last phase. A phase with no
request at its start takes no iteration. One iteration:

1. Grant: each output with a request grants the requesting input found first
   searching upward, with wrap-around, from its grant pointer.
2. Accept: each input with a grant accepts the granting output found first
   searching upward, with wrap-around, from its accept pointer. Accepted pairs
   are matched.
3. In the first iteration of a phase only, for each accepted pair ``(i, j)``
   the engine records a move of that phase's pointers: the grant pointer of
   output ``j`` to ``(i+1) mod NUM_PORTS`` and the accept pointer of input
   ``i`` to ``(j+1) mod NUM_PORTS``.

The first iteration of the band-5 phase follows a rotating diagonal. The
engine of slot ``S`` has the diagonal ``d = S mod NUM_PORTS``. In that
iteration output ``j`` searches from input ``(j - d) mod NUM_PORTS`` in
place of its band-5 grant pointer, and input ``i`` searches from output
``(i + d) mod NUM_PORTS`` in place of its band-5 accept pointer. Its accepts
record the usual moves of step 3: the band-5 grant pointer of ``j`` to
``(i+1) mod NUM_PORTS`` and the band-5 accept pointer of ``i`` to
``(j+1) mod NUM_PORTS``. A pair ``(i, (i + d) mod NUM_PORTS)`` with a request
in that iteration is the first candidate of both its ports, so it is matched.
The band-5 phase comes first, so it takes iteration 0 of every run that has a
band-5 request at its start. The later iterations of the band-5 phase and
every other phase search from the stored pointers.

Recorded moves are dropped for pairs that the issue finds drained. A pair
``(i, j)`` is drained when, in the issue cycle of the run's matching
(``8S+16``), ``cocc`` of ``(i, j, c)`` is 0 for every class ``c``. At the end
of cycle ``8S+17`` the moves of every other accepted pair are applied. A pair
whose cells are paused or lack a credit at issue keeps its moves, so a pause of
one class never holds an output's pointers in place. An iteration reads the
pointers held in its own grant and accept cycles, so the engine's next run,
which starts in cycle ``8S+16``, sees the moves from its second iteration on.

Each engine has its own grant pointer per output and accept pointer per input
for each of the five bands, all reset to 0. When no phase is cut short by a
cap, the matching is maximal on the graph of each phase's requests.

EMM. Weigh each pair between ports that the multicast step left free by its
effective band: a matched pair in the iteration that matched it, and any other
pair at the end of the run. A matching is EMM(``k``) when every pair of weight
``k`` or more has its input or its output matched by a pair of weight ``k`` or
more. The effective band of a pair can only fall during a run, because
``req2`` never exceeds ``req`` and the pairs that take the second band only
grow, so a run in which no phase is cut short hands over a matching that is
EMM(``k``) for ``k = 5`` and for every active threshold ``k``. At 4 ports with
``band_cap`` and ``total_cap`` of at least 4 no phase is ever cut short,
because every iteration matches at least one pair.

Ports taken by the multicast step (below) for the engine of slot ``S`` are
matched from the start of the run, though ``issue_xfer`` shows them as not
matched. No request involves them, they take no
iteration, and caps count unicast iterations only.

Issue step
^^^^^^^^^^

In phase 0 of every slot from slot 2 on, the matching of the engine that
started two slots before is issued. For each matched pair ``(i, j)``, using
the committed state of that cycle, the credits that input ``i`` can take in
that cycle and the issue pause of the matching (see Eligibility):

* The class is the eligible class with the highest ``band``, with ties
  broken as for requests using ``rr[i][j]`` of that cycle. Under occupancy
  ``band`` is computed from ``cocc`` with the thresholds active in that
  cycle, and under wait it is read from ``sband`` as stored at the start of
  the cycle. With no eligible class the count ``g`` is 0. When the class is in band 5, ``rr[i][j]``
  becomes the chosen class plus one, modulo 4, at the end of the cycle.
* Otherwise ``g = min(2, cocc)`` in two-plane operation and
  ``g = min(1, cocc)`` while a plane is fenced, as the active fence of that
  cycle says. When ``g = 2`` and input ``i`` cannot take a credit of the class in bank
  ``1-h`` of output ``j``, ``g = 1``.
* At the end of the cycle, ``cocc`` falls by ``g``, ``used`` of
  ``(j, h, c)`` rises by one when ``g >= 1``, ``used`` of ``(j, 1-h, c)``
  rises by one when ``g = 2``, and ``h`` toggles when ``g`` is odd.

The issue step never lowers a count below zero, because ``g`` never exceeds
the current ``cocc``. A match that the other engine's matching has drained
moves fewer cells or none. An unmatched input gets nothing.

Multicast
^^^^^^^^^

With ``MCAST_EN`` set, each input has one multicast queue per class beside
its unicast queues. A multicast cell is linked to it after its last row is
written, as a unicast cell is, and is stored once whatever its fanout.

For every multicast queue (input ``i``, class ``c``) the scheduler keeps the
committed head, the oldest linked cell with a copy not yet issued, and its
committed residue ``R``, the outputs of the cell's fanout to which no copy has
been issued. A cell's fanout is its bitmap less the outputs disabled at its
header check (see Port disable). When a cell becomes the committed head, ``R``
is its whole fanout. The head's bank is the bank the cell was stored in.
Multicast queues have no occupancy bands and are never promoted.

Multicast step. The step for the engine of slot ``S`` runs in cycles
``8S-2`` and ``8S-1`` on the state of cycle ``8S-2``: the queues and
committed heads as left by every event of cycle ``8S-3`` or earlier, and
``CT`` and ``PM`` of cycle ``8S-2``. Its credit and pause horizons are
therefore the snapshot's. The grants of the two previous steps
(slots ``S-2`` and ``S-1``) are not issued yet and are called outstanding.

1. Speculative head. For each queue, start from the committed head and ``R``
   (no head when the queue has no linked cell with a copy to issue). For each
   outstanding grant of input ``i`` in class ``c``, older first, remove its
   outputs from the residue. When the residue becomes empty, the next linked
   cell of the queue becomes the speculative head with its whole fanout. The
   speculative head is at most two cells after the committed head. Without a
   next cell there is no speculative head.
2. Offer. The request of queue ``(i, c)`` is the speculative residue, less
   the outputs ``j`` with ``PM[j][c]`` high, less the outputs where class ``c``
   cannot take a credit in the bank of the speculative head. Input ``i``
   offers the request of its highest class with a request that is not empty.
3. Grant. Each output ``j`` grants the offering input found first searching
   upward, with wrap-around, from its multicast grant pointer, and the pointer
   becomes one past that input. Each input takes every grant it receives, so
   its grant set is the outputs that granted it. There is one pointer per
   output, shared by the steps of both engines and reset to 0.

The inputs with a grant and the outputs that granted are taken from the
unicast run of the engine of slot ``S``. Multicast therefore has precedence
over unicast at every port it takes.

Multicast issue. In the issue cycle of the engine of slot ``S`` (cycle
``8S+16``), for each input ``i`` granted by that step in class ``c``, using
the committed state and ``CT`` of that cycle and the issue pause of the
matching: the copies go to the outputs in the grant set that are also in ``R``
of the committed head of ``(i, c)``, where class ``c`` is not paused, and where class ``c`` can take a credit in
the committed head's bank ``h``. At the end of the cycle ``used`` of
``(j, h, c)`` rises by one for every copy, and the outputs served leave ``R``.
When ``R`` becomes empty the copy is the cell's last and the next linked cell,
if any, becomes the committed head. A grant whose outputs have all left the
residue, or that finds every output paused or without credit, sends nothing.
A grant made for a cell beyond the committed head is applied to the committed
head, so a short grant is followed by a reload of the speculative state at
the next step, because step 1 always starts from the committed state.

Outputs taken by one step are disjoint, and the unicast pairs of the same
issue use other ports, so no output receives more than one transfer per issue.

Ordering. Cells of one multicast queue leave to each output in the order they
arrived. Unicast and multicast cells of the same input, output and class are
in different queues, and their relative order is not kept.

Transfer
^^^^^^^^

A transfer issued in cycle ``y = 8X`` with count ``g >= 1`` moves the head
cell from input bank ``h`` to egress bank ``h``, and for ``g = 2`` the next
cell of the queue from bank ``1-h`` to egress bank ``1-h``. In two-plane
operation a cell read from bank ``b`` crosses plane ``b``. While a plane is
fenced every cell crosses the other plane. The two cells of a pair are the oldest two issued
cells of the queue, in order, and the first is called first-of-pair.

A multicast transfer issued in cycle ``y`` with at least one copy reads the
committed head cell once from bank ``h`` in the same cycles as the first cell
of a pair, carries it on one plane (``h``, or the plane in use while a plane
is fenced) and writes it into egress bank ``h`` of every output that gets a
copy. Each copy is a single cell at its output. The
cell is read once in every slot in which copies of it are issued. Only the
transfer that carries the cell's last copy removes it from its queue (end of
``y+1``) and frees it (end of ``y+9``), so a cell with copies still to send
keeps its queue non-empty for the bank rule.

The issued cells leave their queue in the input buffer at the end of cycle
``y+1``. A queue whose cells have all left counts as empty for the bank rule of
a later allocation. The input rows are read in cycles ``y+3``, ``y+5``, ``y+7``
and ``y+9``, and each input buffer cell is freed at the end of ``y+9`` (its
free cells and ``occ[c]`` change then). The egress port receives the cell's
beats on its plane in cycles ``y+9`` to ``y+16`` and writes its last row in
cycle ``y+18``. The cell is queued for transmission at the end of cycle
``y+19``. When both cells of a pair are queued in one cycle, the first-of-pair
cell is queued ahead of the other.

Single-plane operation
^^^^^^^^^^^^^^^^^^^^^^

You can fence off one crossbar plane, for example to take a faulty plane out
of service. The core then runs on the other plane alone, at a data speedup of
one. Nothing that a fenced plane carries is written anywhere.

The fence is the ``PLANE_FENCE`` field of the shadow set: 0 for none, 1 for
plane 0 and 2 for plane 1. It is copied to the active set at a commit like
every other setting (see Configuration timing). A write that would make the
field 3 (both planes) completes with ``pslverr_o`` high and leaves the shadow
value as it was. You can move the fence from one plane to the other in one
commit.

``plane_fence_i`` gives the fence that holds after reset. The shadow and
active ``PLANE_FENCE`` take its value at the end of cycle 0, so the issue
steps, which start in cycle 16, never use a plane it names. They read 0 in
cycle 0, and the load wins over a write that completes in cycle 0. The input
must hold its value from the assertion of ``rst_ni`` to the end of cycle 0,
and the value 3 loads as 0. After cycle 0 it is ignored.

While the active fence names a plane:

* the issue step moves ``g = min(1, cocc)`` cells per matched pair, the one
  cell needing a class credit in bank ``h`` as before, and ``band2`` uses
  ``K = 1`` (see Bands and Issue step);
* a multicast issue moves one cell as before;
* every cell crosses the plane in use and is still written into egress bank
  ``h``, the bank it was read from, so both egress banks keep filling and the
  credits keep their meaning per bank. At most one cell per slot is written
  into one egress bank of an output, in either operation.

The issue step reads the active fence of its own cycle. A fence copied at the
end of cycle ``8S-1`` is used by the issue of cycle ``8S``, while the bands
in the snapshot of slot ``S`` still use the old ``K``. The sweep of slot
``S`` applies the new ``K`` to every queue, so the engine of slot ``S+1`` is
the first whose requests use it. No snapshot mixes the two. Transfers issued
before the change finish on the planes they were issued on. The beats of one
issue arrive at the egress in cycles ``y+9`` to ``y+16`` only, so beats of
transfers issued before and after a change never meet on a plane or in an
egress bank. The zero-load latency does not change.

Egress isolation. Cycles ``y+9`` to ``y+16`` are the arrival window of the
issue step of cycle ``y``, and a plane is in use in that window when the
active fence of cycle ``y`` did not name it. The arrival windows before the
first issue (cycles 0 to 24) belong to no issue step, and no plane is in use
in them. Each egress port discards every valid beat that arrives on a plane
that is not in use in its window, whatever its sideband says. A discarded
beat is written into no bank, takes no bank cycle, queues no cell and returns
no credit. Each one is counted in ``FENCED_BEATS`` of its output and plane
(by the end of the cycle 4 cycles after its arrival), sets
``IRQ_STATUS.FENCED_BEAT`` and is logged as an error of memory 7 (see Error
log).

Drain. ``PLANE_STATUS.DRAINED`` says whether the plane fenced after the last
change of the active fence has been left by every beat of the issues made
before that change. A change copied at the end of cycle ``8S-1`` that fences
a plane clears the bit at that edge, and the bit is set at the end of cycle
``8S+10``, after the last row of the issue of cycle ``8S-8`` has been written
at the egress (cycle ``8S+10``). A change that removes the fence sets the bit
at the end of cycle ``8S-1``. Each setting also sets
``IRQ_STATUS.PLANE_DRAINED``, even when ``DRAINED`` was already 1. A commit that leaves the fence as it was changes
neither. A change during a pending drain starts a new one, and the
drain it replaces sets nothing. The bit is 1 after
reset, because no issue precedes the fence loaded from ``plane_fence_i``, and
that load sets no status bit.

Flushes, poisoned cells, credits, the multicast residue and the error log
work as in two-plane operation.

Egress
------

Class queues and transmission
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each egress port keeps one first-in, first-out queue per class. A cell is
started in an even cycle ``d`` when all of the following hold:

* ``d`` is not a cycle of a flush of this output (see Output flush);
* the output does not discard in cycle ``d`` (see Discard at the output);
* no cell was started in cycles ``d-7`` to ``d-1``;
* the beats of cells already started that have not been accepted downstream
  before cycle ``d`` number at most 8;
* some class queue holds a cell whose class is not paused.

Class ``c`` is paused at the egress in cycle ``d`` when ``P[j][c]`` is high in
both cycles ``d-1`` and ``d``, which hold the samples of ``egress_xoff_i[j][c]``
at the ends of cycles ``d-2`` and ``d-1``. A cell can start only in an even
cycle, so a pause sampled low at the end of either cycle since the last even
cycle lets the class start. A class is a candidate in cycle ``d`` when its
queue holds a cell and it is not paused. The started cell is the head of the class chosen as follows, using
the active ``EGRESS_MODE`` and ``QUANTUM`` of cycle ``d``:

1. If a strict-priority class is a candidate, the highest-numbered such class
   is chosen.
2. Otherwise the classes of the deficit round robin group are served. Each
   egress port keeps a current class ``cur`` and a deficit per class, in
   cells, all reset to 0. If ``cur`` is a candidate in the group and its
   deficit is at least 1, ``cur`` is chosen. Otherwise ``cur`` moves to the
   first candidate of the group in the order ``cur+1``, ``cur+2``, ``cur+3``,
   ``cur`` (modulo 4), and that class's deficit is set to its quantum. The
   chosen class's deficit then falls by one.

Deficits and ``cur`` change only when a group class is started. A new quantum
takes effect when a class's deficit is next loaded, so a deficit loaded from a
larger quantum is spent before a smaller one applies. Over a long
busy period, classes of the group that always have a cell share the starts
left by the strict classes in proportion to their quanta. With the reset
value of ``EGRESS_MODE`` every class is strict, and class 3 has the highest
priority.

Beats leave through a 16-beat transmit buffer in order. Beat ``k`` of a cell
started in cycle ``d`` is ready to leave in cycle ``d+5+k``. A beat is
presented (``m_axis_tvalid_o`` high) from the cycle it is ready and no earlier
beat is waiting, and held with its data until accepted
(``m_axis_tvalid_o && m_axis_tready_i``). ``m_axis_tlast_o`` is high on beat 7.

Credit return
^^^^^^^^^^^^^

When beat 7 of a cell is accepted downstream in cycle ``x``, the cell's credit
``(j, e, c)`` (its egress bank ``e`` and class ``c``) is returned at the end of
cycle ``x+1``, so it is first seen by ``CT`` in cycle ``x+3``. The one
exception is a cell started before a flush of its output, whose return would
fall in the flush or later (see Output flush).

Zero-load latency
^^^^^^^^^^^^^^^^^

With an idle core and ``tready`` high, a cell whose beat 7 is accepted in cycle
``t`` leaves with its first beat between 46 and 53 cycles after ``t``,
depending on the phase of ``t``: 49, 48, 47, 46, 53, 52, 51 and 50 cycles for
``t`` at phases 0 to 7. These figures follow from the rules above. Under load a
cell can leave sooner, because a match made for an earlier cell of its queue
can carry it when the issue step finds it committed.

Resources that meet
-------------------

=================================================== ===================================================
Case                                                Outcome
=================================================== ===================================================
Two cells for one output in one slot                Only a pair of one queue. First-of-pair is queued
                                                    first at the egress.
Enqueue and issue on one queue in one cycle         Both apply, ``cocc - g + 1``. ``h`` loads the new
                                                    cell's bank when ``cocc - g`` is 0.
Enqueue and buffer pop on one queue in one cycle    Both apply. Order is kept by the bank rule.
Two engines match the same queue                    Each issue uses the committed state of its own
                                                    cycle. The later moves fewer cells or none.
Credit return and issue on one counter in one cycle Both apply.
Several credit returns on one counter in one cycle  ``used`` falls by their number: a transmit return,
                                                    a poison drop and a cancellation can meet.
Credit return or output credit reset in phase 7     ``used`` changes at the end of the cycle. ``CT``
                                                    shows it from the next cycle on, so the issue of
                                                    the next phase 0 does not see it and the issue
                                                    after that does.
Credit return or output credit reset in cycle       The snapshot and the multicast step of slot ``S``
``8S-3``, one cycle past the snapshot's credit      miss it. Those of slot ``S+1`` see it.
horizon
``egress_xoff_i`` sampled high from the end of      ``PM`` is high from cycle ``t+9`` on. A sample low
cycle ``t`` on                                      at the end of any of cycles ``n-9`` to ``n-2``
                                                    leaves ``PM`` low in cycle ``n``.
``egress_xoff_i`` raised after a snapshot           The issue of that snapshot's matching uses the
                                                    pause of the snapshot, so its cells are sent and
                                                    wait at the egress.
Output flush starting in cycle ``E``                ``PM`` and the issue pause of the output are high
                                                    from ``E`` to ``E+19``, so an issue step in ``E``
                                                    gives the output nothing and one in ``E-1`` can
                                                    still send to it.
Issue of the owner's head in cycle ``y``            ``promoted`` clears at the end of ``y``, and
                                                    ``O[j][c]`` and a ``K`` that names class ``c``
                                                    pass at the end of ``y+1``. The inputs read both
                                                    from cycle ``y+3``.
Promotion of a queue ahead of the owner in order    ``O[j][c]`` holds. A turn passes only when its
                                                    owner no longer contends.
Multicast step taking the owner's input for the     The owner stops contending in cycle ``8S``. At the
engine of slot ``S``                                end of ``8S`` ``O[j][c]`` passes to the next
                                                    contender, or ``v`` clears when there is none, and
                                                    a ``K`` that names class ``c`` passes. The inputs
                                                    read the change from cycle ``8S+2``.
Pause of the owner's class at its output            No queue of the class contends for the output from
                                                    the first cycle with ``PM`` high, so at the end of
                                                    it ``v`` of ``O[j][c]`` clears, and a ``K`` that
                                                    names class ``c`` passes or clears.
Owner whose class can take no credit in the bank    The owner keeps ``O[j][c]``, and its class keeps
of its head                                         ``K[j][e]``. Neither holds a credit back: class
                                                    ``c`` has none to keep in that bank, and the
                                                    queues of every other class pass the pool turn
                                                    there, because ``CT[j][e][c]`` is low.
Last free pool credit of a bank wanted by the       Only the class of ``K[j][e]`` can take it, because
owners of two classes                               ``CTO`` of the other class is low.
Commit of new credit reserves                       The issue of the commit's phase 0 uses the old
                                                    reserves, the next issue the new ones. See
                                                    Configuration timing.
APB write in the cycle of a slot boundary           The write is stored at the end of its cycle. A
                                                    commit is applied at the end of the first phase-7
                                                    cycle after the commit write, never in the same
                                                    cycle.
Commit while engines run                            Running engines keep the caps and threshold count
                                                    that they latched. See Configuration timing.
Allocation and free on one bank in one cycle        Both apply. The allocation sees the free count
                                                    before the free.
Credit reset of a flushed output                    No issue, transmit return or poison return
                                                    reaches the output's counters in that cycle or
                                                    later for a cell issued before the flush. See
                                                    Output flush.
Flushes of two outputs, or of an output and an      Each runs its own sequence. See Flushes that meet.
input sending to it
Fence change and issue at the commit boundary       The issue of cycle ``8S`` uses the new fence. The
                                                    snapshot of slot ``S`` holds bands of the old
                                                    fence, so a pair requested with ``band2`` of two
                                                    cells may move one.
Fence change with beats of earlier issues on the    The beats arrive in their own window and are kept
newly fenced plane                                  when their issue used the plane.
Fenced-plane beat in the cycle of a bank write      The beat is discarded and the bank write of the
                                                    plane in use goes ahead.
Sweep and issue on one queue in phase 0             Both apply. The issue's ``cocc``, ``h`` and
                                                    ``promoted`` win, and ``sband`` takes the sweep's
                                                    value, computed from ``cocc`` and ``stamp`` before
                                                    the issue. A queue that the issue empties has band
                                                    0 from the next cycle on under either weight.
Sweep and enqueue notice on one queue               The notice's ``sband`` wins where the notice writes
                                                    one: always under occupancy, and under wait when
                                                    ``cocc`` was 0 at the start of the cycle.
Sweep and flush of an input                         The flush wins. Every queue of the input has
                                                    ``cocc`` 0 and ``sband`` 0.
Commit of ``WEIGHT``, wait thresholds or            The issue of cycle ``8S`` uses the new ``WEIGHT``.
occupancy thresholds and the issue at the           Under occupancy it computes ``bandof(cocc)`` with
boundary                                            the new thresholds. Under wait it reads ``sband``
                                                    as stored, which was written under the settings of
                                                    slot ``S-1``: the occupancy bands of the old
                                                    thresholds when the commit switched from occupancy
                                                    to wait. The snapshot of slot ``S`` holds bands of
                                                    the old settings, and the snapshot of slot ``S+1``
                                                    is the first with the new ones.
``PORT_DISABLE`` write with its access phase in     The cell is checked with the old value, at every
cycle ``a`` and beat 0 of a cell in cycle ``a``     input. A beat 0 accepted in cycle ``a+1`` is
                                                    checked with the new value. See Port disable.
``PORT_DISABLE[p]`` set and the terminating beat    Input ``p`` is stopped from cycle ``t+1``. A bit
of input ``p`` in cycle ``t``                       that is 1 first in cycle ``t+1`` stops it from
                                                    cycle ``t+2``.
``PORT_DISABLE[p]`` set and a flush of input ``p``  Both apply. ``s_axis_tready_o[p]`` is low when
                                                    either holds it low.
Discard of input ``p`` and a flush of input ``p``   The flush cancels the cell and counts it through
starting in the same cycle                          ``occ``. The discard only ends it, and releases
                                                    and counts nothing.
Discard of input ``p`` ending a cell in cycle       The release at the end of ``D`` goes ahead, and
``D-1``                                             the cell is a flush drop counted at the end of
                                                    ``D``, not a cell held at ``D+7``.
Discard of output ``p`` and a poisoned cell         The cell is dropped once, its credit returned
arriving there                                      once and counted once in counter ``20+c``.
Discard of output ``p`` and a cell arriving in a    The flush rule wins: a flush drop with no credit
flush of ``p``                                      returned.
Discard of output ``p`` and a transmit return on    Both apply, as for every pair of credit returns.
one counter in one cycle
``PORT_DISABLE[p]`` cleared at the edge that would  The clear wins, and both drained bits of ``p`` are
set the second drained bit of ``p`` (end of cycle   0 from cycle ``n+1``. ``PORT_DRAINED`` is not set
``n``)                                              for that drain.
``PORT_DISABLE[p]`` cleared at the end of cycle     Both bits read 1 in cycle ``n+1`` and 0 from cycle
``n+1``, after the second drained bit was set at    ``n+2``. ``PORT_DRAINED`` is set at the end of
the end of cycle ``n``                              cycle ``n+1``.
=================================================== ===================================================

Configuration timing
--------------------

Configuration registers are written to a shadow set. Writing 1 to
``CTRL.COMMIT`` marks a commit pending. At the end of the first cycle with
phase 7 after the cycle in which the commit write completed, the whole shadow
set is copied to the active set and the pending mark clears. Shadow registers
written between the commit and the copy are copied too. The copy takes the
shadow values held during the copy cycle, so a write that completes in that
cycle is not included. A commit write that completes in the copy cycle of an
earlier commit stays pending until the next phase-7 cycle.

If the copy happens at the end of cycle ``8S-1``:

* the engine of slot ``S`` still uses the old caps and threshold count, and its
  snapshot uses the old thresholds;
* from cycle ``8S`` on, bands, eligibility, the issue step, admission, pause
  levels, the age limit of the sweep, the weight and wait thresholds, the
  plane fence and the egress modes and quanta use the new values, so the
  engine of slot ``S+1`` is the first to use the new set. A promoted bit
  already set stays set when the age limit rises. The issue of cycle ``8S``
  reads stored bands under wait (see Bands and Resources that meet);
* the credit reserves are active from cycle ``8S`` on too, but ``CT`` reads
  them one cycle late (see Eligibility). The issue step of cycle ``8S`` still
  checks credits with the old reserves, and the issue of cycle ``8S+8``, the
  second after the commit, is the first to use the new ones, as is the
  snapshot of the engine of slot ``S+1``.

Out-of-range values are limited when copied: a threshold count of 0 counts as
1 and above 4 as 4, and a cap of 0 counts as 1 and above 8 as 8. An occupancy
threshold of 0 is kept and acts as 1, and a wait threshold of 0 is a wait of
0 slots. Reserves
whose sum exceeds the egress bank leave no shared pool, and the total check
still holds.

Port disable
------------

You can take a port out of service while the core runs by setting its bit in
``PORT_DISABLE``. Bit ``p`` disables both directions of port ``p``: input
``p`` stops taking cells at its next cell boundary, and no input admits a new
cell to output ``p``. The cells that the core has already accepted from port
``p``, and those already queued for it, are scheduled, sent and transmitted as
usual. ``PORT_IN_DRAINED`` and ``PORT_OUT_DRAINED`` tell you when the port has
no cell left in each direction, and ``IRQ_STATUS.PORT_DRAINED`` tells you
when both are set. You clear the bit to return the port to service.

A drain cannot end while the downstream device holds ``egress_xoff_i[p]``
high or ``m_axis_tready_i[p]`` low, or while the upstream device stops in the
middle of a cell. Set ``PORT_DISCARD[p]`` to end such a drain: output ``p``
then drops the cells that reach it and input ``p`` cancels its cell in
progress (see Discard at the input and Discard at the output).

``PORT_DISABLE`` and ``PORT_DISCARD`` are not part of the shadow set and need
no commit. A write whose access phase is cycle ``a`` changes them at the end
of cycle ``a``, so the new value holds from cycle ``a+1``. Bit ``p`` of
``PORT_DISCARD`` acts only while bit ``p`` of ``PORT_DISABLE`` is set, so you
can set it ahead of the disable. Reset clears both, so every port is in
service from cycle 0.

Input side
^^^^^^^^^^

Each input has a stop flag, and the input is stopped while its flag is set. At
the end of every cycle ``n`` the flag of input ``p``:

* is cleared when ``PORT_DISABLE[p]`` is 0 in cycle ``n``;
* is set when ``PORT_DISABLE[p]`` is 1 in cycle ``n`` and the ingress is
  between cells at the end of cycle ``n``;
* holds otherwise.

The ingress is between cells when every beat it has accepted, a beat accepted
in cycle ``n`` included, belongs to a cell whose terminating beat has been
accepted, and it is not discarding beats after a beat 7 without ``tlast``.
Beats discarded after a missing ``tlast`` therefore keep the ingress in a cell
until the beat with ``tlast`` that ends them. A cell cancelled by an input
flush keeps it in a cell until its terminating beat, because the rest of that
cell is still accepted and discarded. The rest of a cell ended by a discard
is the exception: the ingress is between cells while it waits to be discarded
(see Discard at the input).

While input ``p`` is stopped, ``s_axis_tready_o[p]`` is low and
``ingress_xoff_o[p][c]`` is high for every class ``c``. A stopped ingress
accepts no beat, so it stays between cells. The cells in the input buffer of
``p`` are scheduled and sent as usual, and its pause flags keep following
``occ[c]`` (see Ingress pause). From the cycle after the flag clears,
``s_axis_tready_o[p]`` and ``ingress_xoff_o[p]`` follow their other rules
again.

The table gives the cycles for a write that sets bit ``p`` with its access
phase in cycle ``a``, the bit staying set, and for a write that clears it with
its access phase in cycle ``b``. A cell is in progress from the acceptance of
its beat 0 to the acceptance of its terminating beat, and a discard after a
missing ``tlast`` is in progress until its beat with ``tlast``.

=================================================== ===================================================
Case                                                Input ``p``
=================================================== ===================================================
No cell in progress at the end of cycle ``a+1``     Stopped from cycle ``a+2``. A beat offered in cycle
                                                    ``a+1`` is accepted, and when it is a beat 0
                                                    without ``tlast`` the next row applies.
Cell in progress at the end of cycle ``a+1``, its   Stopped from cycle ``t+1``. The cell completes
terminating beat accepted in cycle ``t`` with       normally, whatever gaps ``tvalid`` has. Its header
``tlast``                                           was checked with the value of its own cycle ``t0``.
Beat 7 without ``tlast`` accepted in cycle ``t``,   Stopped from cycle ``u+1``. The beats up to ``u``
the next beat with ``tlast`` accepted in cycle      are discarded as after any framing error.
``u``
Bit cleared while the input is stopped              ``s_axis_tready_o[p]`` is high again from cycle
                                                    ``b+2``, unless a flush holds it low, and
                                                    ``ingress_xoff_o[p][c]`` follows the pause flag
                                                    from cycle ``b+2``.
Bit cleared with ``b+1 <= t``, where the cell in    The input is never stopped, and nothing seen at
progress ends in cycle ``t``                        ingress ``p`` changes.
Input flush of ``p`` while the bit is set           ``s_axis_tready_o[p]`` is low in cycles ``D+1`` to
                                                    ``D+8`` by the flush, and in every cycle in which
                                                    the input is stopped.
=================================================== ===================================================

Output side
^^^^^^^^^^^

The header check of a cell whose beat 0 is accepted in cycle ``t0`` uses
``V``, the value of ``PORT_DISABLE`` in cycle ``t0`` (step 3 of Header checks
and admission). A write with its access phase in cycle ``a`` therefore applies
at every input to every cell whose beat 0 is accepted in cycle ``a+1`` or
later. A cell whose beat 0 was accepted in cycle ``a`` or earlier keeps the old
value, even while it is still in progress.

* A unicast cell for output ``j`` with ``V[j]`` set is dropped and counted as
  a destination drop. It is not allocated.
* A multicast cell keeps as its fanout the outputs of its bitmap that are not
  set in ``V``. When none is left, the cell is dropped and counted as a
  destination drop, and it is not allocated. Otherwise it goes through
  admission in the multicast queue of its class as usual, and the scheduler
  serves its fanout (see Multicast). The cell is stored and delivered
  unchanged, bitmap included, so the header of a copy can name outputs that
  receive no copy.

The CRC check and the destination error check come first, so a cell that
fails either is counted as before whatever ``V`` holds. A multicast cell that
fails its CRC is allocated with its fanout and released as in Header checks
and admission. A cell admitted to output ``p`` before ``p`` is disabled is
delivered as usual. The queues for a disabled output at every input, multicast
copies included, are requested, issued, sent and transmitted as usual, and the
output keeps following ``egress_xoff_i`` and ``m_axis_tready_i``.

Removed copies
^^^^^^^^^^^^^^

Every output that ``V`` removes from the bitmap of a multicast cell is a
disabled-output copy drop when the cell enters the input buffer. A cell enters
the input buffer when it is allocated and its terminating beat is accepted
with no framing error and before any flush that would cancel it. These are
exactly the allocated cells that are neither released nor cancelled. For such
a cell of input ``i`` and class ``c``, the number ``k`` of outputs set in both
its bitmap and ``V`` is added at the end of the cycle after its terminating
beat:

* to ``DISABLED_DROP[i]``, a 32-bit drop counter of input ``i`` beside the
  ``DROP`` counters, present in every build;
* with ``STATS_EN``, to statistics counter ``32+c`` of input ``i`` (see
  Statistics).

Nothing is counted when ``k`` is 0, and ``k`` is at most ``NUM_PORTS-1``. A
cell that does not enter the input buffer is counted once as a whole, in the
drop counter that Header checks and admission or Input flush gives it, and
none of its copies is counted as a copy drop. A cell that entered the buffer
and is later flushed keeps its copy drops and is counted as a flush drop as
usual. Copy drops set no interrupt status bit.

Every copy is therefore counted once. For every input, the outputs named by
the bitmaps of the multicast cells that enter its buffer equal the outputs of
their fanouts plus the copy drops of that input, and a copy of a fanout is
delivered or dropped as any multicast copy is.

Discard at the input
^^^^^^^^^^^^^^^^^^^^

A drain can be held up by an upstream device that stops in the middle of a
cell, because the cell stays in progress. ``PORT_DISCARD`` ends such a cell.
Bit ``p`` acts only while port ``p`` is disabled: input ``p`` and output ``p``
discard in cycle ``n`` when ``PORT_DISABLE[p]`` and ``PORT_DISCARD[p]`` are
both 1 in cycle ``n-1``. A write with its access phase in cycle ``a`` changes
either register at the end of cycle ``a``, so a discard that the write starts
acts from cycle ``a+2``, and one that it ends acts for the last time in cycle
``a+1``. A bit of ``PORT_DISCARD`` set while its port is enabled changes
nothing until the port is disabled.

In every cycle ``n`` in which input ``p`` discards, a cell in progress at the
ingress whose beat 0 was accepted in cycle ``n-7`` or earlier, and whose
terminating beat was not accepted before cycle ``n``, is ended as the list
below states. Waiting seven cycles after beat 0 keeps the drop that the
discard counts at least 6 cycles after the enqueue notice of the cell before
(see Counter banks).

* Its beats accepted from cycle ``n`` on are discarded up to and including the
  next beat with ``tlast`` high, as after a missing ``tlast``. When the beat
  accepted in cycle ``n`` has ``tlast`` high, nothing more is discarded. None
  of these beats makes a framing drop, and the beat after the one with
  ``tlast`` is beat 0 of a new cell.
* A cell that was allocated and passed its CRC check is cancelled. It is never
  linked, and it is released at the end of cycle ``n+1`` as a cell with a
  framing error is: its buffer cell is free again, ``occ[c]`` falls by one and
  its queue's next bank returns to ``b``. This happens before the port's next
  allocation. The cell is counted once, as a flush drop of its class ``c``, at
  the end of cycle ``n+1`` (``DROP`` +0x1C and statistics counter ``16+c``). It
  does not enter the input buffer, so none of its removed copies is a copy drop.
* Any other cell (one that failed its CRC check, or was a destination,
  admission or flush drop at its header check) is counted at the end of cycle
  ``n+1`` in the counter that Header checks and admission gives it, in place
  of the cycle after its terminating beat.

The ingress is between cells from the end of cycle ``n``, while the rest of
the cell is still to be discarded. The stop flag (see Input side) is therefore
set at the end of cycle ``n`` when ``PORT_DISABLE[p]`` is 1 in that cycle, and
from cycle ``n+1`` ``s_axis_tready_o[p]`` is low and ``ingress_xoff_o[p][c]``
is high for every class. The rest of the cell is accepted and discarded once
the input takes beats again, after ``PORT_DISABLE[p]`` is cleared, whatever
``PORT_DISCARD[p]`` holds by then. An upstream device that gives up a cell
while its port is disabled must still end that cell with ``tlast`` before it
sends the next one, because every beat up to that ``tlast`` is discarded.

A discard after a missing ``tlast`` that is in progress in a cycle ``n`` in
which the input discards is ended in the same way. Its beats go on being
discarded up to the next beat with ``tlast``, nothing is counted, and the
ingress is between cells from the end of cycle ``n``.

An input flush keeps its own rules. When ``n`` is the first cycle ``D`` of a
flush of input ``p``, the flush cancels an allocated cell as Input flush
states: the discard only ends the cell, and nothing is released or counted by
it. A cell cancelled by a flush earlier is ended in the same way and is not
counted again.

The table gives the cycles for a cell of input ``p`` whose beat 0 is accepted
in cycle ``t0``. The write that completes the pair of bits has its access
phase in cycle ``a``, and ``n = max(a+2, t0+7)`` is the cycle the cell is
ended in.

=================================================== ===================================================
Case                                                Input ``p``
=================================================== ===================================================
``PORT_DISCARD[p]`` set while the input is stopped  Nothing changes at the ingress.
``PORT_DISCARD[p]`` set while a cell is in          The cell is ended in cycle ``n``. When it was
progress and ``PORT_DISABLE[p]`` is 1               allocated it is released and counted at the end of
                                                    cycle ``n+1``. The input is stopped from cycle
                                                    ``n+1``.
``PORT_DISABLE[p]`` set while ``PORT_DISCARD[p]``   The cell is ended in cycle ``n``. A beat 0
is 1, with a cell in progress at the end of cycle   accepted in cycle ``a+1`` is checked with the new
``a+1``                                             ``PORT_DISABLE`` in cycle ``a+2`` and allocated at
                                                    its end. Unless its terminating beat comes
                                                    first, it is ended in cycle ``a+8`` and, when
                                                    allocated, released and counted at the end of
                                                    cycle ``a+9``. The input is stopped from ``a+9``.
``PORT_DISABLE[p]`` set while ``PORT_DISCARD[p]``   Stopped from cycle ``a+2``, as without a discard.
is 1, with no cell in progress at the end of cycle
``a+1``
Terminating beat accepted in cycle ``n``            The cell is ended and, when allocated, cancelled.
                                                    It is not linked even though its last beat was
                                                    accepted.
Terminating beat accepted before cycle ``n``        The cell completes normally and is linked in its
                                                    cycle ``W+1``, even when that comes after ``n``.
``PORT_DISABLE[p]`` cleared with its access phase   ``s_axis_tready_o[p]`` is high again from cycle
in cycle ``b`` while the rest of an ended cell is   ``b+2`` (unless a flush holds it low), and the
still to come                                       beats are discarded up to the next ``tlast``.
``PORT_DISCARD[p]`` cleared while the input is      The input stays stopped, and the rest of the
stopped with the rest of an ended cell to come      cell is discarded after the port is enabled.
=================================================== ===================================================

Discard at the output
^^^^^^^^^^^^^^^^^^^^^

A drain can also be held up downstream, by a pause that ``egress_xoff_i``
never releases. While output ``p`` discards (same cycles as input ``p``, see
Discard at the input), it is a sink: it takes every cell sent to it and drops
it, so that the queues for ``p`` at every input drain as fast as they are
issued. Each rule below is decided by whether ``p`` discards in the cycle of
the event.

* Arriving cells. A cell that reaches output ``p`` and would be queued for
  transmission in cycle ``y+19`` (see Transfer) is dropped instead when ``p``
  discards in cycle ``y+19``, as a poisoned cell is: the egress cell is free
  again and the credit ``(p, e, c)`` is returned at the end of cycle ``y+19``,
  with ``e`` its egress bank and ``c`` the class chosen at issue. Each cell of
  a pair and each multicast copy is dropped on its own.
* Queued cells. No cell is started at output ``p`` in a cycle in which it
  discards. In every cycle ``n`` at phase 1, 5 or 7 in which ``p`` discards and
  is not flushed, the head cell of the highest-numbered class queue that holds
  a cell in cycle ``n`` is dropped: it leaves its queue, the egress cell is free
  again and its credit ``(p, e, c)`` is returned at the end of cycle ``n``,
  with ``c`` the class of its queue, which is the class chosen at issue. A
  queue holds a cell in cycle ``n`` when the cell was queued at the end of cycle
  ``n-1`` or earlier and has not been started or dropped. Up to three queued
  cells are dropped per slot. A drop pops its queue as a start does: when
  another cell of the queue is behind it, the link entry is read in cycle
  ``n`` and checked as for a start (see Memory protection and errors), so an
  uncorrectable entry flushes the output from cycle ``n+2``.
* Started cells. A cell started before ``p`` discards is sent in full, beat by
  beat as ``m_axis_tready_i`` accepts it, and its credit returns as usual (see
  Credit return). Up to two started cells can still wait for
  ``m_axis_tready_i``, and a discard does not end that wait.

Each dropped cell is counted once, as a drop of class ``c`` at output ``p``
(statistics counter ``20+c``), at the end of the cycle of its drop. A poisoned
cell that arrives while ``p`` discards is dropped and counted once in the same
way. A drop sets no interrupt status bit.

Pause. While output ``p`` discards, ``egress_xoff_i[p]`` is ignored: ``P[p][c]``
is 0 for every class in every cycle in which ``p`` discards (see Eligibility).
``PD`` is built from ``P`` (see Eligibility), so the scheduler ignores the
pause from one cycle after the egress does. For a discard started by a write
with its access phase in cycle ``a`` and ended by one with its access phase in
cycle ``b``:

* ``P[p][c]`` is 0 from cycle ``a+2`` to cycle ``b+1``, and from cycle ``b+2``
  it is ``egress_xoff_i[p][c]`` sampled at the end of the cycle before;
* ``PD[p][c]`` is 0 from cycle ``a+3`` to cycle ``b+9``, and from cycle
  ``b+10`` it follows the eight cycles of ``P`` before it;
* the snapshot and the multicast step of slot ``S``, and the issue of that
  engine's matching, ignore the pause of ``p`` when ``p`` discards in any of
  cycles ``8S-10`` to ``8S-3``.

A flush of output ``p`` while it discards runs as Output flush states. In
cycles ``E`` to ``E+19`` ``PM`` fences the output, a cell that arrives is a
flush drop with no credit returned, and no queued cell is dropped by the
discard, because the flush counts the queued cells at the end of ``E+19``.
From ``E+20`` the output is a sink again while it discards.

Enabling the port again, or clearing ``PORT_DISCARD[p]``, ends the sink from
the first cycle in which ``p`` no longer discards. A drop takes one cycle, so
no drop is left half done. From that cycle a cell that arrives is queued as
usual, the queued cells that remain are started by the usual rules, and
``P`` follows ``egress_xoff_i`` again.

Owed copies
^^^^^^^^^^^

For every input ``i`` and output ``j`` the core counts ``owed[i][j]``, the
multicast copies that input ``i`` still has to issue to output ``j``. The
count is not visible in a register, but it decides when an output is drained
(below). It is 0 after reset and changes at the end of a cycle:

* It rises by one at the end of cycle ``t0+1`` of every multicast cell that
  input ``i`` allocates with ``j`` in its fanout. The fanout is the bitmap
  less the outputs disabled at the header check, so a cell whose beat 0 is
  accepted while ``j`` is disabled adds nothing.
* It falls by one at the end of cycle ``y+1`` of every issue step in cycle
  ``y`` that issues a copy from input ``i`` to output ``j``, that is, with bit
  ``j`` set in ``dest`` of entry ``i`` of ``issue_mcast`` (see Observation
  points). A transfer cancelled later by an input flush still counts.
* It falls by one at the end of the cycle in which input ``i`` releases an
  allocated multicast cell with ``j`` in its fanout: a cell that fails its
  CRC check (end of ``t0+2``), a cell that ends with a framing error (the end
  of the cycle after its terminating beat) and an allocated cell that a
  discard ends in cycle ``n`` (end of ``n+1``, see Discard at the input). A
  released cell has issued no copy, so its whole fanout is removed.
* It becomes 0 at the end of cycle ``D+7`` of a flush of input ``i``, whatever
  else happens in that cycle.

Events of one cycle add up. The count never falls below 0 and never exceeds
``VOQ_CELLS``. Outside a flush it equals the copies to ``j`` still owed by the
multicast cells of input ``i`` that are allocated and not released.

Drain status
^^^^^^^^^^^^

``PORT_IN_DRAINED[p]`` says that input ``p`` has no cell left in the core: its
ingress holds no cell, its buffer is empty and its last cell has reached its
output. ``PORT_OUT_DRAINED[p]`` says that output ``p`` has no cell left
anywhere: no input holds or owes it a cell, nothing is on the way to it, and
its last cell has left the port. Both bits are 0 while ``PORT_DISABLE[p]`` is
0, and once set they stay set until ``PORT_DISABLE[p]`` is cleared.

Let ``a`` be the access phase of the write that last changed
``PORT_DISABLE[p]`` from 0 to 1. For a cycle ``m`` the input conditions of
port ``p`` are:

1. Input ``p`` is stopped in cycle ``m`` (see Input side). A discard that ends
   a cell in progress stops the input from the next cycle (see Discard at the
   input), so an upstream device that stopped inside a cell no longer holds
   up the drain.
2. ``occ[c]`` of input ``p`` is 0 for every class ``c`` in cycle ``m``, so the
   input buffer holds no cell.
3. No issue step in cycles ``m-19`` to ``m`` issued a cell of input ``p``: entry
   ``p`` of ``issue_xfer`` has ``count`` 0, and ``dest`` of entry ``p`` of
   ``issue_mcast`` is 0, for every issue step in those cycles.

The output conditions of port ``p`` for a cycle ``m`` are:

1. No input holds a unicast cell for output ``p`` in cycle ``m``. A unicast
   cell is held in its queue from the end of its allocation (cycle ``t0+1``)
   until it leaves the queue: at the end of cycle ``y+1`` of the issue step in
   cycle ``y`` that moves it, at the end of its release, or at the end of cycle
   ``D+7`` of a flush of its input.
2. ``owed[i][p]`` is 0 for every input ``i`` in cycle ``m``.
3. No issue step in cycles ``m-19`` to ``m`` issued a cell or a copy to output
   ``p``: no entry of ``issue_xfer`` with ``output_port`` ``p`` has a
   ``count`` of 1 or more, and no entry of ``issue_mcast`` has bit ``p`` set
   in ``dest``, for every issue step in those cycles.
4. Output ``p`` holds no cell in cycle ``m``. Every cell queued for
   transmission at output ``p`` at the end of cycle ``m-1`` or earlier has left
   it by the end of cycle ``m-1``: it was dropped (by a discard or the reset of
   an output flush), or it was started and its beat 7 was accepted in cycle
   ``m-1`` or earlier.

``PORT_IN_DRAINED[p]`` is set at the end of cycle ``m+2`` for the first cycle
``m`` with ``m >= a+2`` in which the three input conditions hold, and
``PORT_OUT_DRAINED[p]`` at the end of cycle ``m+2`` for the first such cycle in
which the four output conditions hold. A write that clears
``PORT_DISABLE[p]`` clears both bits at the end of its access phase, so they
read 0 in every cycle in which ``PORT_DISABLE[p]`` reads 0, and it wins over a
setting at the same edge. A later write that sets ``PORT_DISABLE[p]`` again
starts a new drain with its own ``a``. A write of 1 to a bit that is already 1
changes nothing.

A transfer issued in cycle ``y`` writes its last row at the egress in cycle
``y+18`` and is queued or dropped there in cycle ``y+19`` (see Transfer), so
condition 3 holds from cycle ``y+20`` of the last issue on. The conditions
cannot be met before every cell that the port had accepted, or that was
admitted to it before the disable, has left. No new cell is admitted to a
disabled output and a stopped input accepts no cell, so once a condition holds
it keeps holding while the port stays disabled.

``IRQ_STATUS.PORT_DRAINED`` is set one cycle after the second of the two bits
of a port, or both at once: when that bit is set at the end of cycle ``n``,
the status bit is set at the end of cycle ``n+1``, provided ``PORT_DISABLE[p]``
is still 1 in cycle ``n+1``. It therefore comes once for every drain that
ends in both directions, and only when both bits could be read as 1. It is
not set again while the bits stay set.

The cycles that follow from these rules, for a write that sets
``PORT_DISABLE[p]`` with its access phase in cycle ``a``:

=================================================== ===================================================
Case                                                Drain status of port ``p``
=================================================== ===================================================
Idle port: no cell in progress at ingress ``p`` at  Both bits are set at the end of cycle ``a+4``, and
the end of cycle ``a+1``, no cell held by or for    a read whose setup phase is cycle ``a+5`` or later
port ``p``                                          returns them. ``PORT_DRAINED`` is set at the end
                                                    of cycle ``a+5``, and ``irq_o`` is high from cycle
                                                    ``a+7`` when the bit is enabled.
Loaded input, its last transfer issued in cycle     ``PORT_IN_DRAINED[p]`` is set at the end of cycle
``y``                                               ``y+22``, when the input was stopped by cycle
                                                    ``y+20``. The output that receives the cell and its
                                                    pauses do not matter.
Loaded output, the beat 7 of its last cell          ``PORT_OUT_DRAINED[p]`` is set at the end of cycle
accepted in cycle ``x``                             ``x+3``, when no other cell is held or owed for it.
Cell in progress at input ``p``, its terminating    Input ``p`` is stopped from cycle ``t+1``. The cell
beat accepted in cycle ``t``                        is queued and sent as usual, and the input bit
                                                    follows the loaded input row. A cell whose beat 0
                                                    was accepted in cycle ``a`` or earlier and that was
                                                    admitted to output ``p`` keeps the output bit clear
                                                    until it has left output ``p``.
Output ``p`` paused by ``egress_xoff_i``, or        The cells for output ``p`` wait, and the output bit
``m_axis_tready_i[p]`` held low                     stays clear for as long as they wait. The input
                                                    bit does not wait for them.
Input flush of ``p`` (first cycle ``D``), the last  Condition 2 holds from cycle ``D+8``, cancelled
transfer of input ``p`` issued in cycle ``y``       cells included, and the input bit is set at the
                                                    end of the later of cycles ``D+10`` and ``y+22``.
Output flush of ``p`` (first cycle ``E``)           The cells held at output ``p`` leave at the end of
                                                    cycle ``E+19``, so the output bit is set at the
                                                    end of cycle ``E+22`` at the earliest.
Discard at the output, the last cell for ``p``      The cell is dropped in cycle ``y+19``, and the
issued in cycle ``y``                               output bit is set at the end of cycle ``y+22`` when
                                                    output ``p`` holds no cell by then.
Re-enabled before the drain ends (write clearing    The bits stay 0 and nothing is set. The cells keep
``PORT_DISABLE[p]`` with its access phase in cycle  flowing as on an enabled port.
``b``)
Re-enabled after the drain ends                     Both bits are 0 from cycle ``b+1``.
                                                    ``IRQ_STATUS.PORT_DRAINED`` stays set until you
                                                    clear it.
=================================================== ===================================================

Example. Output 5 is disabled while multicast cell A at input 3 owes it a
copy that a downstream pause of A's class at output 5 holds back. Multicast
cell B at input 3 then fails its CRC check after allocation and is released.
``owed[3][5]`` falls by B's copy to output 5, if B had one, and stays at 1 for
A's copy, so ``PORT_OUT_DRAINED[5]`` stays clear. When the pause ends and
A's copy is issued in cycle ``y`` and its beat 7 accepted in cycle ``x``, the
bit is set at the end of cycle ``x+3``. With ``PORT_DISCARD[5]`` set instead,
the copy is issued while the pause holds, dropped at the egress in cycle
``y+19``, and the bit is set at the end of cycle ``y+22``.

To take a port out of service you set its bit in ``PORT_DISABLE`` and wait
until both drained bits read 1, either by reading them or through
``IRQ_STATUS.PORT_DRAINED`` with its enable bit set. When a drain does not end
because output ``p`` is paused or its ``tready`` is held low, or because the
upstream device stopped inside a cell, set ``PORT_DISCARD[p]``. A cell already
started at output ``p`` is still sent in full, so the output bit waits for its
last beat to be accepted.

The drain status changes no counter. ``DISABLED_DROP``, the ``DROP``
counters and the statistics count every cell as Removed copies and
Statistics state, whether a port drains or not.

Interactions
^^^^^^^^^^^^

A port disabled in both directions by one write with its access phase in cycle
``a`` keeps its own cells apart by the same rules. A cell of input ``p`` whose
beat 0 was accepted in cycle ``a`` or earlier was checked with the old value and
goes to its outputs, output ``p`` included. A cell of input ``p`` whose beat 0
is accepted in cycle ``a+1``, the last cell that the input can start, is
checked with the new value, so a unicast cell for output ``p`` is a destination
drop and a multicast cell loses ``p`` from its fanout.

Input and output flushes, the plane fence, the weights, thresholds, credits,
reserves, pause levels and egress modes are unchanged by ``PORT_DISABLE``, and a
flush of a disabled input or output works as on an enabled one. Without
``PORT_DISCARD``, the register changes only the handshake of a stopped input and the admission of new cells,
so the cells already queued are requested, matched, issued and credited
exactly as if no port were disabled. A flush of a draining input or output
removes cells as it always does, and the drain status counts them as gone
from the cycles that Drain status gives. Reset clears ``PORT_DISABLE``,
``PORT_DISCARD``, both drained registers, every owed count and every stop
flag.

Registers
---------

APB4, 32-bit registers, byte addresses. Accesses take two cycles (setup and
access) with no wait state, except a read of the statistics window, which has
exactly 6 (see Statistics). ``pready_o`` is high in every other access phase
out of reset. An access to an unmapped address, or a write to a read-only
register, completes with ``pslverr_o`` high and changes nothing. An address
that is not a multiple of 4 is unmapped. Write strobes select bytes. A read
ignores ``pstrb_i`` and ``pwdata_i``. ``prdata_o`` is defined only in the
access phase of a read, and is 0 on an error. Reads of shadow registers return
the shadow value. ``pprot_i`` is ignored.

=========== ===================== ====== ============ ==========================================
Address     Name                  Access Reset        Fields
=========== ===================== ====== ============ ==========================================
0x000       ``ID``                RO     0x454D0108   [31:16] identifier 0x454D, [15:8] major
                                                      version, [7:0] minor version. This core
                                                      is version 1.8.
0x004       ``BUILD``             RO     see fields   [7:0] NUM_PORTS, [8] MCAST_EN, [9] STATS_EN,
                                                      [10] ECC_EN, [27:16] VOQ_CELLS/4,
                                                      [31:28] 0
0x008       ``CTRL``              RW     0            [0] COMMIT: write 1 to commit, reads 1 while
                                                      pending. Other bits read 0.
0x00C       ``SLOT``              RO     0            [15:0] current slot number, wrapping
0x010       ``STATS_PORT``        RW     0            [4:0] port shown in the statistics window
0x014       ``IRQ_STATUS``        W1C    0            [8:0] interrupt status (see Interrupts)
0x018       ``IRQ_ENABLE``        RW     0x30         [8:0] interrupt enables
0x01C       ``FLUSH_PORTS``       W1C    0            [p] input ``p`` has been flushed
0x020       ``ERR_LOG``           RW     0            [0] VALID, write 1 to clear the log,
                                                      [1] OVERFLOW, [2] UNCORRECTABLE,
                                                      [6:4] memory number, [12:8] port,
                                                      [16] bank
0x024       ``ERR_ADDR``          RO     0            [11:0] address of the logged error
0x028       ``ERR_SYNDROME``      RO     0            [10:0] syndrome of the logged error
0x02C       ``FLUSH_OUTPUTS``     W1C    0            [p] output ``p`` has been flushed
0x030       ``PLANE_STATUS``      RO     0x100        [1:0] active ``PLANE_FENCE``, [8] DRAINED
                                                      (see Single-plane operation)
0x040       ``PORT_DISABLE``      RW     0            [p] port ``p`` disabled in both directions,
                                                      applied directly (see Port disable)
0x044       ``PORT_DISCARD``      RW     0            [p] a disabled port ``p`` drops its cells,
                                                      applied directly (see Port disable)
0x048       ``PORT_IN_DRAINED``   RO     0            [p] input ``p`` is disabled and drained
                                                      (see Drain status)
0x04C       ``PORT_OUT_DRAINED``  RO     0            [p] output ``p`` is disabled and drained
                                                      (see Drain status)
0x100       ``THRESH_COUNT``      RW     2            [2:0] number of active thresholds
0x104       ``THRESH0``           RW     1            [10:0] threshold 0
0x108       ``THRESH1``           RW     2            [10:0] threshold 1
0x10C       ``THRESH2``           RW     4            [10:0] threshold 2
0x110       ``THRESH3``           RW     8            [10:0] threshold 3
0x114       ``CAPS``              RW     0x0804       [3:0] per-band cap, [11:8] total cap
0x118       ``ADMIT_SHIFT``       RW     0x3333       [4c+3:4c] admission shift of class c
0x11C       ``CREDIT_RESERVE``    RW     0x08080808   [8c+6:8c] egress credit reserve of class c,
                                                      per egress bank
0x120       ``XOFF_LEVEL``        RW     512          [10:0] ingress pause level
0x124       ``XON_LEVEL``         RW     384          [10:0] ingress resume level
0x128       ``AGE_LIMIT``         RW     64           [9:0] age limit in slots, 0 acts as 1
0x12C       ``EGRESS_MODE``       RW     0xF          [c] class c is strict priority (1) or in
                                                      the deficit round robin group (0)
0x130       ``QUANTUM``           RW     0x01010101   [8c+7:8c] deficit round robin quantum of
                                                      class c in cells, 0 acts as 1
0x134       ``PLANE_FENCE``       RW     see fields   [1:0] fenced plane: 0 none, 1 plane 0,
                                                      2 plane 1. A write of 3 is refused. Loaded
                                                      from ``plane_fence_i`` at the end of cycle 0
0x138       ``WEIGHT``            RW     0            [0] band weight: 0 occupancy, 1 wait
0x13C       ``WAIT_THRESH0``      RW     0            [9:0] wait threshold 0 in slots
0x140       ``WAIT_THRESH1``      RW     4            [9:0] wait threshold 1 in slots
0x144       ``WAIT_THRESH2``      RW     16           [9:0] wait threshold 2 in slots
0x148       ``WAIT_THRESH3``      RW     48           [9:0] wait threshold 3 in slots
0x200-0x248 active copies         RO     as above     Active set, same layout as 0x100-0x148
0x380       ``DISABLED_DROP[p]``  RO     0            Per input ``p`` at ``0x380 + 4*p``:
                                                      disabled-output copy drops of all classes
                                                      (see Port disable)
0x400       ``DROP[p]``           RO     0            Per port ``p`` at ``0x400 + 0x20*p``:
                                                      +0x00 CRC, +0x04 destination, +0x08 framing,
                                                      +0x0C..+0x18 admission of classes 0 to 3,
                                                      +0x1C flush drops of all classes
0x800       ``STATS[k]``          RO     0            Counter ``k`` (0 to 31) of port
                                                      ``STATS_PORT`` at ``0x800 + 8*k``:
                                                      +0x0 bits 31:0, clear on read,
                                                      +0x4 [15:0] bits 47:32 held by the
                                                      last low-word read
0x900       ``FENCED_BEATS[p]``   RO     0            Per output ``p`` at ``0x900 + 8*p``: +0x0
                                                      beats discarded from plane 0, +0x4 from
                                                      plane 1
0xA00       ``STATS[k]``          RO     0            Counter ``k`` (32 to 35) of port
                                                      ``STATS_PORT`` at ``0xA00 + 8*(k-32)``,
                                                      laid out as at 0x800
=========== ===================== ====== ============ ==========================================

Fields beyond the listed bits read 0 and ignore writes, and so do the bits of
``PORT_DISABLE``, ``PORT_DISCARD``, ``PORT_IN_DRAINED`` and
``PORT_OUT_DRAINED`` at and above ``NUM_PORTS``. A W1C register clears
the bits written with 1. Drop counters, ``DISABLED_DROP`` included, are 32 bits,
wrap and are not cleared by a read. The ``DROP``, ``DISABLED_DROP`` and
``FENCED_BEATS`` blocks of ports ``p >= NUM_PORTS`` are unmapped, and so are
the addresses of counters 36 to 63 in the second window (``0xA20`` to
``0xAFF``).
``FENCED_BEATS`` counters are 32 bits, wrap and are not cleared by a read. A register read in the access
phase returns the value the register held in the setup phase, except in the
statistics window. Where ``AGE_LIMIT`` or a ``QUANTUM`` field is 0 in the
shadow set, the active copy holds 1.

In a build without ``ECC_EN``, ``ERR_LOG``, ``ERR_ADDR``, ``ERR_SYNDROME``,
``FLUSH_PORTS`` and ``FLUSH_OUTPUTS`` read 0 and ``ERR_LOG`` ignores writes.
``IRQ_STATUS`` then sets only ``INGRESS_DROP``, ``PLANE_DRAINED``,
``FENCED_BEAT`` and ``PORT_DRAINED``, and a discarded beat is counted but not
logged. In a build without
``STATS_EN``, ``STATS_PORT`` and both windows are unmapped. ``PORT_DISABLE``,
``PORT_DISCARD``, ``PORT_IN_DRAINED``, ``PORT_OUT_DRAINED`` and
``DISABLED_DROP`` are present in every build.

A C header, ``sw/emb_cioq_regs.h``, gives the same map.

Statistics
----------

With ``STATS_EN`` set, every port has 36 counters of 48 bits. Counter ``k``
of a port counts events of kind ``k / 4`` and class ``k % 4`` for ``k`` below
24 and from 32 on. The cycle of an event is the one given in the table, and every event is
counted once.

========= ================================= ====================================================
Index     Counter                           Counted in the cycle
========= ================================= ====================================================
0 to 3    Cells enqueued at this input      ``W+1``, when the enqueue notice is applied. A
                                            multicast cell counts once, whatever its fanout.
4 to 7    Admission drops                   After the terminating beat, as the ``DROP``
                                            counter.
8 to 11   Destination drops, by the         After the terminating beat.
          header's class
12 to 15  Cells transmitted at this egress  ``x+1`` for a cell whose beat 7 was accepted in
          port                              cycle ``x``, the cycle of its credit return. A
                                            cell whose credit is not returned because of an
                                            output flush is counted all the same.
16 to 19  Flush drops at this input         After the terminating beat, for a cell checked
                                            in a flush. ``D+7``, all at once, for the
                                            ``occ[c]`` cells that the input held. ``n+1``
                                            for a cell that a discard ends in cycle ``n``.
20 to 23  Drops at this output, by the      ``y+19`` for a poisoned copy or a cell arriving
          class chosen at issue: poisoned   at a discarding output, when it is dropped. The
          copies, output flush drops and    drop cycle for a queued cell dropped by a
          cells dropped by a discard        discard. ``E+19``, all at once, for the cells
                                            that an output flush counts.
24        CRC drops, any class              After the terminating beat.
25        Framing drops, any class          After the terminating beat.
26        Corrected words in this input's   The detection cycle, 2 cycles after the word is
          memories                          read. Each word counts once per read.
27        Uncorrectable rows in this        As counter 26.
          input's cell banks
28        Uncorrectable words in this       As counter 26.
          input's link memories, free lists
          and fanout RAM
29        Corrected words in this output's  As counter 26.
          memories
30        Uncorrectable rows in this        As counter 26.
          output's cell banks
31        Uncorrectable words in this       As counter 26.
          output's link memory and free
          lists
32 to 35  Disabled-output copy drops at     After the terminating beat, as
          this input, by the header's       ``DISABLED_DROP``, by the number of copies
          class                             removed (see Port disable).
========= ================================= ====================================================

Counters wrap at 2^48 and are cleared by reset. The 32-bit ``DROP`` counters
keep counting beside them and are not cleared by a read.

Reading a counter
^^^^^^^^^^^^^^^^^

You select a port by writing ``STATS_PORT`` and read counter ``k`` of that
port through the window. The low word of counter ``k`` is at ``0x800 + 8*k``
for ``k`` up to 31 and at ``0xA00 + 8*(k-32)`` from 32 on, and its high word
is 4 bytes above. A read of the low word returns bits 31:0, loads bits 47:32
into a holding register and clears the counter. A read of the high word
returns the holding register in bits 15:0. There is one holding register for all counters and ports, so you
read the low word first and then the high word. The holding register is 0
after reset.

Every read of the window has exactly 6 wait states. If its access phase
starts in cycle ``a``, ``pready_o`` is low in cycles ``a`` to ``a+5`` and the
read completes in cycle ``a+6``. A write to the window, an unaligned address
in it, and a read while ``STATS_PORT`` is ``NUM_PORTS`` or more complete at
once with ``pslverr_o`` high and change nothing, the holding register
included.

A read and events of the same counter may meet. Counters 0 to 15 and 24 take
their events one at a time, and the value read holds every event of the
counter from cycle ``a-4`` or earlier and none from cycle ``a`` on. Counters 32
to 35 also take their events one at a time, and the value read holds every
event from cycle ``a-8`` or earlier and none from cycle ``a`` on. The other
counters take their events as sums, and the value read holds every event from
cycle ``a-16`` or earlier and none from cycle ``a+2`` on. An event in the
cycles between is either in the value read or left in the counter for the
next read. It is never lost and never counted twice. Inside the block the
clear and the increments of a counter are applied one at a time in its
register file's pipeline (below). An increment applied before the clear is in
the value read, and one applied after it is added to the cleared counter. A
read that starts 16 cycles or more after the last event of its counter
therefore returns the whole count.

Counter banks
^^^^^^^^^^^^^

Each port has two register files of 48-bit rows, one for the counters of its
input (0 to 11, 16 to 19, 24 to 28 and 32 to 35, 25 rows) and one for the
counters of its output (12 to 15, 20 to 23 and 29 to 31, 11 rows). A file runs a
read-modify-write pipeline: a row is read in one cycle and written with the
sum in the next. The write of the cycle before is forwarded when the next
operation hits the same row, so two operations on one counter in flight are
merged.

A file takes one operation per cycle in a fixed frame of 16 cycles, counted
from cycle 0. Cycles ``4m`` are event turns, cycles ``4m+3`` are register
turns for a window read, and cycles ``4m+1`` and ``4m+2`` are the eight sum
turns of the frame, one for each sum. Every port keeps one held event per
file, a second held event with its count for the copy drops of its input, and
one sum per counter that is fed by sums. The input event turn takes the held
cell event when there is one and the held copy drop otherwise.

=============================== ================================= ================== =====================
Source                          Fastest rate at one port          Held as            Taken in
=============================== ================================= ================== =====================
Enqueue notice, CRC,            one per 6 cycles                  one event          the input event turn,
destination or admission drop                                                        every 4 cycles
Disabled-output copy drops      one cell per 8 cycles, up to      one event with     an input event turn
                                ``NUM_PORTS-1`` copies            its count          with no cell event
Transmitted cell                one per 8 cycles                  one event          the output event
                                                                                     turn, every 4 cycles
Framing drop                    one per cycle                     5-bit sum          its sum turn, every
                                                                                     16 cycles
Flush drop                      one cell per 6 cycles at check,   12-bit sum per     its sum turn
                                and up to 1,024 cells per class   class
                                at a flush
Output drop                     two poison or discard drops per   8-bit sum per      its sum turn
                                cycle, and up to ``EGRESS_CELLS`` class
                                cells per class at an output
                                flush
Corrected or uncorrectable      two reports of up to 7 words per  8-bit sum per      its sum turn
words                           cycle                             counter
=============================== ================================= ================== =====================

A held event waits at most 4 cycles for its turn, and the next event of the
same kind comes at least 6 cycles later, so it is never overwritten. A copy
drop comes with a cell that also sends its enqueue notice 1 or 2 cycles later,
and the cell events of the cells before and after it come at least 6 cycles
before and 8 cycles after it. The copy drop therefore waits behind at most one
cell event and is taken within 8 cycles, before the next copy drop of the
input. A sum
collects at most 16 cycles of events, and at most two flushes of one input fall
in that time, because a flush starts no sooner than 10 cycles after the one
before. At most one flush of an output falls in that time, and no poison or
discard drop at that output comes within 16 cycles before its count, because
the output queues and drops no cell through a credit return from ``E`` on. No sum can therefore overflow. The block asserts
both. An event is in its counter by the end of the cycle 5 cycles after it for
a held event, 9 cycles after it for a copy drop, and 17 cycles after it for a
sum.

Reset clears a valid bit per row instead of walking the rows. A row is not
read from the register file until it has been written, and a row never
written counts as 0. Counting and reads therefore work from cycle 0.

Observation points
------------------

For verification the top level keeps these signals readable by the simulator
(Verilator ``public_flat_rd``). They are not ports.

* ``emb_cioq.issue_valid``: high in the cycle after each issue step, which
  is phase 1 of every slot from slot 2 on.
* ``emb_cioq.issue_xfer``: ``NUM_PORTS`` entries of ``emb_pkg::xfer_t``,
  entry ``i`` for input ``i``, holding the result of that issue step while
  ``issue_valid`` is high. Entry ``i`` occupies bits ``13*i+12 : 13*i`` of
  the packed array. Within an entry, ``matched`` is bit 12, ``output_port``
  bits 11:7, ``cls`` bits 6:5, ``count`` bits 4:3, ``head_bank`` bit 2 and
  ``plane`` bits 1:0. ``matched`` is set for every matched input, including
  those with ``count`` 0. ``output_port`` is the matched output. ``cls``,
  ``count`` and ``head_bank`` are the issue step's class, ``g`` and ``h``
  when ``count >= 1``, and 0 when ``count`` is 0. ``plane`` bit 0 is the
  plane of the first cell when ``count >= 1``, and bit 1 the plane of the
  second when ``count`` is 2. Each is 0 otherwise. All fields are 0 for an
  unmatched input.
* ``emb_cioq.issue_mcast``: ``NUM_PORTS`` entries of ``emb_pkg::mcast_xfer_t``,
  entry ``i`` for input ``i``, valid with ``issue_valid``. Entry ``i``
  occupies bits ``70*i+69 : 70*i``. Within an entry, ``valid`` is bit 69,
  ``cls`` bits 68:67, ``head_bank`` bit 66, ``plane`` bit 65, ``last`` bit
  64, ``grant`` bits 63:32 and ``dest`` bits 31:0. ``valid``, ``cls`` and
  ``grant`` give the multicast step's grant to input ``i`` for the issued
  slot. ``dest`` holds the outputs that got a copy, ``head_bank`` the bank
  read, ``plane`` the plane that carries the cell and ``last`` whether the
  copy was the cell's last. ``dest``, ``head_bank``, ``plane`` and ``last``
  are 0 when no copy was sent. All fields are 0 for an input without a multicast grant, and
  in a build without multicast.
* ``emb_cioq.flush_start``: ``NUM_PORTS`` bits, bit ``i`` high in the first
  cycle ``D`` of a flush of input ``i`` (see Input flush). Because where a
  cell's queue words are stored is not visible at the ports, a model predicts
  the effects of a flush from this cycle.
* ``emb_cioq.output_flush_start``: ``NUM_PORTS`` bits, bit ``j`` high in the
  first cycle ``E`` of a flush of output ``j`` (see Output flush), for the same
  reason.
* ``emb_cioq.plane_valid``: ``NUM_PORTS`` by 2 bits, bit ``2*i+p`` high in a
  cycle in which input ``i`` drives a valid beat into plane ``p`` of the
  crossbar.

A testbench may also force ``emb_cioq.egress_beat``, the crossbar's output:
``NUM_PORTS`` by 2 entries of ``emb_pkg::egress_beat_t``, entry ``2*j+p``
for plane ``p`` at output ``j``, each of 263 bits with ``valid`` in bit 262,
``sop`` 261, ``first`` 260, ``poison`` 259, ``bank`` 258, ``cls`` 257:256
and the data in 255:0 (Verilator ``forceable``, set in the testbench's own
configuration file). ``sop`` marks beat 0 of a cell, ``first`` a first-of-pair
cell, ``poison`` a poisoned cell, ``bank`` the egress bank the cell is written
into and ``cls`` the class chosen at issue. Forcing a valid beat onto a plane not in use is how the
egress isolation is tested.

Memory protection and errors
----------------------------

With ``ECC_EN`` set, every memory that holds cells or queue structure stores
each word with a SECDED code, and the word is checked whenever it is read for
use. A single-bit error is corrected in flight and counted. What an
uncorrectable error does depends on the memory. The stored word is never
rewritten by a check, so a word with a lasting error is counted at every read.
A cell bank row is read once for each transfer that moves its cell, and an
egress row once for the cell's transmission. How often a queue word is read is
left to the design, beyond once before each use of its value. A word whose
value is not used is not checked. In particular the link word read at a pop
that empties its sublist, and any word never written since reset, report
nothing. With ``ECC_EN`` clear the memories hold the data alone, no error is
ever reported, and every timing in this document is the same.

Protected memories
^^^^^^^^^^^^^^^^^^

================== ======== ========================= ======== =========================== =====================
Memory             Per port Data word                 Stored   Checked when read for       Uncorrectable error
================== ======== ========================= ======== =========================== =====================
Input cell bank    2        one 512-bit row           523 bits a transfer                  the cell is poisoned
Input link memory  2        next cell, arrival stamp  25 bits  a pop or a multicast refill the input is flushed
Input free list    2        a free cell number        14 bits  an allocation               the input is flushed
Multicast fanout   2        destination bitmap        39 bits  linking or a refill         the input is flushed
Egress cell bank   2        one 512-bit row           523 bits transmission                ``tuser`` on beat 7
Egress link memory 1        next cell of a queue      12 bits  a queue pop                 the output is flushed
Egress free list   2        a free cell number        11 bits  an allocation               the output is flushed
================== ======== ========================= ======== =========================== =====================

Stored widths are those of the 32-port build.

The memory numbers used by the error log are 0 to 6 in the order of the
table. The fanout RAM exists only with ``MCAST_EN``.

Code
^^^^

A data word ``D`` of ``n`` bits is stored with ``r`` Hamming bits ``C`` and
an overall parity bit ``P``, where ``r`` is the smallest number with
``2**r >= n + r + 1``. The stored word is ``{P, C, D}``, with ``D`` in bits
``n-1:0``, ``C`` in bits ``n+r-1:n`` and ``P`` in bit ``n+r``. Data bit ``k``
has the column ``v[k]``, the ``(k+1)``-th integer from 3 upward that is not a
power of two (3, 5, 6, 7, 9, ...). ``C[j]`` is the exclusive OR of the data
bits whose column has bit ``j`` set, and ``P`` is the exclusive OR of ``C``
and ``D``.

At a read, ``s`` is ``C`` as stored exclusive-ORed with ``C`` recomputed from
``D`` as stored, and ``e`` is the exclusive OR of all stored bits. The
syndrome is ``{e, s}`` (``r+1`` bits).

* ``e = 0`` and ``s = 0``: no error.
* ``e = 1`` and ``s`` is 0, a power of two, or ``v[k]`` for a data bit ``k``:
  a corrected error. In the last case data bit ``k`` is inverted.
* Otherwise: an uncorrectable error.

Corrected errors
^^^^^^^^^^^^^^^^

The corrected word is used exactly as if no error had occurred, so a cell
whose rows had single-bit errors is delivered bit for bit as received, and
every timing stays the same. Each corrected word is counted (see Statistics),
sets ``IRQ_STATUS.CORRECTED`` and is logged if the error log is empty.

Poisoned cells
^^^^^^^^^^^^^^

A row read from an input cell bank with an uncorrectable error poisons the
cell it belongs to, in the transfer that read it. The cell crosses the
crossbar as usual. Each egress port that receives a poisoned copy writes it
into its bank and, in the cycle ``y+19`` in which the copy would be queued
for transmission, drops it instead: the egress cell is free again and the
credit ``(j, e, c)`` is returned at the end of that cycle, with ``e`` the
egress bank and ``c`` the class chosen at issue. The class of the header is
never used, because the header may be the corrupted part. The drop is
counted as a poison drop of class ``c`` at output ``j``. The input cell is
freed as usual. A poisoned cell is never delivered. When the first cell of a
pair is dropped, the other cell is queued as usual. A multicast cell read
with an error in one slot is poisoned for the copies of that slot only.

Every such row sets ``IRQ_STATUS.POISONED``.

Egress errors
^^^^^^^^^^^^^

A cell whose rows, read from an egress bank for transmission, include a row
with an uncorrectable error is sent in full, with ``m_axis_tuser_o`` high on
its beat 7 and low on every other beat. The beats of that row carry the data
as stored. Its credit is returned as usual, in the class of the queue it was
sent from, which is the class chosen at issue. Every such row sets
``IRQ_STATUS.EGRESS_UNCORRECTABLE``.

An uncorrectable error in an egress link memory or free list flushes the
output (see Output flush).

Input flush
^^^^^^^^^^^

An uncorrectable error in a link memory, a free list or the fanout RAM of
input ``i`` flushes that input. The check of a word read in cycle ``t``
reports in cycle ``t+2``, and the flush starts in that cycle, called ``D``.
Cycles ``D`` to ``D+7`` are the flush. Every other input and every output
keeps running throughout.

1. Scheduling. An issue step in a flush cycle gives input ``i`` nothing:
   its entries of ``issue_xfer`` and ``issue_mcast`` are 0, and every pair
   ``(i, j)`` of that matching counts as drained for pointer moves. At the
   end of cycle ``D`` the committed state of every queue of input ``i``
   (``cocc``, ``h``, ``stamp``, ``promoted``), ``rr[i][j]`` for every ``j``,
   and the committed heads and residues of its multicast queues are reset. A
   multicast step whose state cycle (``8S-2``) is a flush cycle sees no
   multicast cell at input ``i``.
2. Transfers. A transfer of input ``i`` issued in cycle ``y`` with ``D =
   y+1`` or ``D = y+2`` is cancelled: none of its rows is read, nothing is
   sent on the planes, and every credit it took is returned at the end of
   cycle ``y+2``. Every other transfer issued before ``D`` runs to completion,
   and its cells are delivered and freed as usual (at the latest at the end of
   ``D+6``).
3. Cells. No enqueue notice of input ``i`` is applied in a flush cycle, so a
   cell not linked before ``D`` is never seen by the scheduler. At the end of
   cycle ``D+7`` the input buffer returns to its reset state: queues, free
   lists, pending counts, next-bank bits, the multicast window and ``occ``.
   The cells it held are counted as flush drops: ``occ[c]`` of cycle ``D+7``
   for each class ``c``. They are added to the flush drop counters at the end
   of cycle ``D+7``.
4. Ingress. ``s_axis_tready_o`` is low in cycles ``D+1`` to ``D+8`` and high
   again from ``D+9``. No cell is allocated at the end of cycles ``D`` to
   ``D+8``. A cell whose header is checked in one of these cycles is checked
   for CRC and destination as usual and, if it passes, is counted as a flush
   drop of its class in place of admission. A cell allocated before ``D``
   whose terminating beat is not accepted before ``D`` is cancelled: it is
   neither linked nor released, and it is counted as a flush drop through
   ``occ`` and in no other counter. A cell that failed its CRC check is never
   cancelled. It is released at the end of ``t0+2`` even when that cycle is
   ``D``, and its drop is counted as usual. Every beat accepted from cycle
   ``D`` on that belongs to a cell whose terminating beat was not accepted before
   ``D`` is discarded, up to and including that cell's terminating beat (and,
   when beat 7 lacks ``tlast``, up to the next beat with ``tlast``, as for a
   framing error). The next beat starts a new cell.
5. Errors found in the link memories, free lists and fanout RAM of input
   ``i`` from ``D`` to ``D+9`` start no new flush. They are counted and logged
   and set no status bit beyond those of the flush.

A reset during a flush ends it, as it ends everything else.

Every flush sets ``IRQ_STATUS.FLUSH`` and bit ``i`` of ``FLUSH_PORTS``. As
in ``IRQ_STATUS``, a ``FLUSH_PORTS`` bit set and written with 1 in the same
cycle stays set.

Output flush
^^^^^^^^^^^^

An uncorrectable error in the egress link memory or an egress free list of
output ``j`` flushes that output. The check of a word read in cycle ``t``
reports in cycle ``t+2``, and the flush starts in that cycle, called ``E``.
Cycles ``E`` to ``E+19`` are the flush. Every input and every other output
keeps running throughout.

1. Fence. In every flush cycle ``PM[j][c]`` is high for
   every class ``c`` (see Eligibility), and so is the issue pause, as if the
   output were paused in all classes. No request names output ``j``, an issue
   step gives it nothing, unicast or multicast, and no multicast step offers
   it. A matched pair ``(i, j)`` gets ``g = 0`` and keeps its pointer moves as
   a pair without an eligible class does.
   A multicast residue that names output ``j`` keeps it, so the copy to ``j``
   is sent by a later issue step, after the flush. The first issue step that
   can send a cell to output ``j`` is the first one after cycle ``E+19``.
2. Arriving cells. A cell that reaches output ``j`` from a transfer issued
   before ``E`` and would be queued for transmission (cycle ``y+19``) in
   cycle ``E`` or later is not queued. It is dropped, and no credit is ever
   returned for it. A poisoned cell is dropped in the same way and counted as
   a flush drop, not as a poison drop. The last such cell would be queued in
   cycle ``E+18`` at the latest, because the last issue step before ``E`` is
   no later than ``E-1``.
3. Transmission. No cell is started in a flush cycle. A cell started before
   ``E`` is sent in full, and its data is trusted: the output writes no row
   into its banks from ``E`` on, so no arriving cell, even one placed by a
   bad free-list word, can overwrite it. ``m_axis_tuser_o`` marks such a cell
   only for an uncorrectable row of its own, as in Egress errors. It is
   counted as transmitted as usual, but when its beat 7 is accepted in cycle
   ``E-1`` or later its credit is not returned, because the reset in item 4
   covers it. The transmit buffer and the deficit round robin state are kept,
   and cells may be started again from ``E+20``.
4. Reset. At the end of cycle ``E+19`` the output's class queues, link memory
   and free lists return to their reset state, and ``used`` of ``(j, e, c)``
   returns to 0, which is full, for both banks ``e`` and every class ``c``.
   In that same cycle the cells the output held are counted as flush drops,
   each once, in the class chosen at issue: the cells queued before ``E`` and
   not started before ``E``, and the cells dropped in item 2. They are added
   to counters 20 to 23 of output ``j`` (see Statistics). No credit is
   returned later for any cell issued to output ``j`` before ``E``.
5. Errors found in the link memory and free lists of output ``j`` from ``E``
   to ``E+20`` start no new flush. They are counted and logged and set no
   status bit beyond those of the flush. A flush of an output therefore starts
   no sooner than 21 cycles after the one before. No queue word of the output
   is read from ``E`` on, so only a word read in ``E-1`` or ``E-2`` can report
   in this window.

Every output flush sets ``IRQ_STATUS.OUTPUT_FLUSH`` and bit ``j`` of
``FLUSH_OUTPUTS``. As in ``IRQ_STATUS``, a ``FLUSH_OUTPUTS`` bit set and
written with 1 in the same cycle stays set. Software needs to do nothing to
resume traffic at the output, and the error log keeps the word that started
the flush as for any error.

Flushes that meet
^^^^^^^^^^^^^^^^^

Two outputs. A flush of each output follows its own cycle ``E``, and the two
sequences share no state. Each output counts its own held cells and resets its
own credits. When both errors are found in one cycle, both flushes start in
that cycle, both ``FLUSH_OUTPUTS`` bits are set, and the error log keeps one
error by the rule for errors found at once, with ``OVERFLOW`` set. A multicast
residue that names both outputs keeps both, and each copy is sent after its own
output's flush.

An output and an input sending to it. The rules of Input flush for input
``i`` (first cycle ``D``) and of Output flush for output ``j`` (first cycle
``E``) both apply, whichever comes first and also when ``D = E``.

* An issue step in a flush cycle of either gives the pair ``(i, j)`` nothing.
  In a flush cycle of input ``i`` the pair counts as drained for pointer
  moves, as Input flush states, even when output ``j`` is fenced too.
* A transfer of input ``i`` cancelled by its flush sends nothing to output
  ``j``. Its credits are returned at the end of cycle ``y+2``, which is never
  later than ``E+1``, so they are applied before the reset of item 4 and never
  after it.
* A transfer of input ``i`` that is not cancelled sends its cells to output
  ``j``, where they are queued, dropped or counted by the rules of Output
  flush. Input ``i`` frees them as usual and does not count them.
* Each cell is counted once: at input ``i`` (counters 16 to 19 and ``DROP``
  +0x1C) when it is still in the input buffer at ``D+7``, cancelled cells
  included, and at output ``j`` (counters 20 to 23) when it has reached the
  output's buffer and was not started before ``E``.

Reset. A reset during an output flush ends it, as it ends everything else.
Every counter, credit, queue and status register returns to its reset value,
so no flush drop of that flush is counted. The output takes traffic from
cycle 0 like every other.

Interrupts
^^^^^^^^^^

``IRQ_STATUS`` holds one sticky bit per event, set whenever the event occurs,
whatever ``IRQ_ENABLE`` holds. Writing 1 to a bit clears it. A bit set and
written with 1 in the same cycle stays set.

===== ========================== ====== ==========================================
Bit   Name                       Fatal  Set by
===== ========================== ====== ==========================================
0     ``CORRECTED``              no     a corrected error in any memory
1     ``POISONED``               no     an uncorrectable row in an input cell bank
2     ``EGRESS_UNCORRECTABLE``   no     an uncorrectable row in an egress cell bank
3     ``INGRESS_DROP``           no     a CRC, destination, framing or admission drop
4     ``FLUSH``                  yes    an input flush
5     ``OUTPUT_FLUSH``           yes    an output flush
6     ``PLANE_DRAINED``          no     ``PLANE_STATUS.DRAINED`` set by a fence change
                                        or the end of a drain
7     ``FENCED_BEAT``            no     a valid beat discarded on a plane not in use
8     ``PORT_DRAINED``           no     a disabled port drained in both directions
                                        (see Drain status)
===== ========================== ====== ==========================================

``irq_o`` is high in cycle ``n+1`` when a non-fatal bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE`` in cycle ``n``, and ``irq_fatal_o`` likewise
for the fatal bits. A status bit is set at the end of one of cycles ``e`` to
``e+4`` of its event ``e``, so a read whose setup phase is in cycle ``e+5`` or
later sees it. The event cycle ``e`` is the
detection cycle of a memory error, ``D`` for an input flush, ``E`` for an
output flush, the counting cycle of a drop and the arrival of a discarded
beat. ``PLANE_DRAINED`` is set at the same edge as ``DRAINED``, and
``PORT_DRAINED`` one cycle after the second drained bit of its port (see Drain
status). The fatal bits are enabled at
reset and the others are not.

Error log
^^^^^^^^^

The error log keeps the first error found after it was last cleared, corrected
or uncorrectable, in any memory: whether it was uncorrectable, the memory
number, the port, the bank, the address and the syndrome. An error found while
the log is valid sets ``OVERFLOW``. When several errors are found at once (in
one cycle at the control block), the one with the lowest memory number is
logged, then the lowest port, then bank 0, and ``OVERFLOW`` is set. Writing 1
to ``ERR_LOG.VALID`` clears the whole log, ``OVERFLOW`` included, and an error
found in the same cycle is logged after the clear.

=================== ==================================================================
Memory              Address
=================== ==================================================================
Cell banks          row: 4 times the cell number plus the row (0 to 3)
Link memories       the cell number whose entry was read
Fanout RAM          the cell number whose bitmap was read
Free lists          the position of the word in the list's storage
=================== ==================================================================

A beat discarded on a plane not in use (see Single-plane operation) is logged
as memory 7, with its output as the port, its plane as the bank,
``UNCORRECTABLE`` clear and address and syndrome 0. It counts as found in
the cycle after its arrival, as a memory error counts as found in its
detection cycle.

The port is the input for memories 0 to 3 and the output for memories 4 to 7.
The egress link memory is one memory for both banks. Its bank field and cell
number are those of the cell whose entry was read. The syndrome is
``{e, s}``, right-aligned.

