# Embrun-CIOQ

Embrun-CIOQ is a combined input/output-queued cell switch core in
SystemVerilog. It has 32 ports of 98.3 Gb/s (a 256-bit AXI4-Stream per port at
384 MHz, one 256-byte cell per 8-cycle slot), four traffic classes, 1,024 cells
of virtual output queue buffering per input in two single-port banks, a banded
request-grant-accept scheduler with two engines that alternate slots, and a
data speedup of two over a two-plane crossbar into two-bank egress buffers.

```
             +-----------------------------+      +------------------+
 s_axis[i] ->| ingress port -> VOQ buffer  |      |  egress buffer   |-> egress sched -> m_axis[j]
             |  CRC, admit    bank 0 bank 1|      |  bank 0  bank 1  |   strict priority
             +----------|-----------|------+      +----^-------^-----+   credit return
                   dequeue sequencer (gearbox)         |       |             |
                        |  plane 0  |  plane 1         |       |             |
                        v           v                  |       |             |
                   +------------------------------------------------+        |
                   |           crossbar, two 32x32 planes           |        |
                   +------------------------------------------------+        |
                        ^ transfers                                          |
   enqueue notices  +---+-----------------+    requests   +--------------+  |
   ---------------->| request builder     |-------------->| match engine |  |
                    | committed state,    |<--------------| A (even),    |  |
   credits <--------| bands, credits,     |   matchings   | B (odd)      |  |
   -----------------| issue step          |               +--------------+  |
                    +---------------------+<---------------------------------+
                    APB4 -> control block (shadow and active configuration)
```

The behaviour seen at the ports and registers, with the cycle of every event,
is specified in `doc/interface.rst`. The units and the signals between them are
described in `doc/microarchitecture.rst`, the tests in `doc/test_plan.rst` and
the design-review findings with their fixes in `doc/design_review.rst`. The C
register header is `sw/emb_cioq_regs.h`.

## Features

- Unicast and multicast cells with CRC-32 header check, destination, framing
  and per-class admission drops, each counted per port and readable over APB.
- Dynamic-threshold admission per class with a programmable power-of-two
  factor, and per-class ingress pause (`ingress_xoff_o`) with XOFF and XON
  levels.
- Virtual output queues per (output, class) and one multicast queue per class
  as per-bank linked sublists, with bank alternation chosen at allocation so
  that every flow leaves in order.
- Committed occupancy per queue, up to four programmable thresholds, a second
  band that stops an engine from matching a queue its own previous matching
  has drained, and age promotion of waiting queue heads into a top band with a
  programmable age limit.
- Two request-grant-accept engines with one grant and one accept pointer per
  band, per-band and total iteration caps, pointer moves dropped for pairs the
  issue finds drained, and a matching issued every slot.
- A multicast step ahead of each engine with fanout splitting, a residue
  carried to later slots, and a speculative head that looks past grants not
  yet issued. A multicast cell is stored and read once per slot and
  replicated by the crossbar.
- Egress credits per output, bank and class with per-class reserves, a shared
  pool and a total check, and downstream per-class pause (`egress_xoff_i`).
- Egress scheduling by strict priority and deficit round robin with quanta in
  cells, chosen per class, with full AXI4-Stream backpressure.
- Statistics: 48-bit counters per port and class of enqueued cells, drops,
  flush and poison drops, transmitted cells and memory errors, read through a
  clear-on-read window.
- SECDED on every memory of the cell and queue paths (input and egress cell
  banks, input link memories and free lists, the multicast fanout RAM, the
  egress link memory and free lists), with corrected errors counted per port.
- Poisoned cells: an uncorrectable row in an input bank poisons the cell,
  which is dropped at the egress buffer and counted, and its credit returns in
  the class chosen at issue. An uncorrectable egress row sets
  `m_axis_tuser_o` on the cell's last beat.
- Input flush after an uncorrectable link memory, free list or fanout RAM
  word: the input's transfers not yet reading are cancelled with their
  credits, its scheduling state and buffer are reset, its held cells are
  counted as flush drops, and every other port keeps running.
- Interrupt status with write-1-to-clear and enables (`irq_o`, and
  `irq_fatal_o` for flushes and egress queue-memory errors), and an error log
  of the first error with its memory, port, bank, address and syndrome.
- Shadow configuration registers applied at a slot boundary after a commit.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 32-port and 8-port builds and the 8-port build without multicast, statistics and SECDED |
| `make elab` | Yosys reads the same three builds and rejects latches, loops and driver faults |
| `make test` | Unit testbenches, every top-level test against the reference model on the 32-port and 8-port builds, a list of them on the 8-port build without multicast, statistics and SECDED, and the target measurements |
| `make mutants` | Runs the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make synth` | Synthesis for ASAP7 and static timing at the slow corner, outside CI (`syn/README.rst`) |
| `make pnr` | Layout of the units at 8 ports with the OpenROAD flow for ASAP7, outside CI (`syn/README.rst`) |
| `.ci/run` | Runs `make lint elab test` and `make mutants`; this is the command CI runs |

The file lists are `rtl/emb_cioq.f` (32 ports), `rtl/emb_cioq_8p.f`
(8 ports) and `rtl/emb_cioq_8p_lean.f` (8 ports without multicast,
statistics and SECDED). The tools are Verilator 5.040 or newer, slang, Yosys with
`read_slang`, GNU make, g++ and, to speed up the mutant builds, ccache.

## Build options

| Parameter | Default | Meaning |
| --- | --- | --- |
| `NUM_PORTS` | 32 | Ports, 2 to 32 |
| `VOQ_CELLS` | 1024 | Cells per input buffer |
| `EGRESS_CELLS` | 128 | Cells per egress buffer |
| `MCAST_EN` | 1 | Multicast queues, scheduler and replication |
| `STATS_EN` | 1 | Statistics counters |
| `ECC_EN` | 1 | SECDED on the cell and queue memories, poisoned cells, input flush and the error log |

## Measured results

Measured by `make test` (target `test-top`) on the 32-port build with
multicast, statistics, SECDED and age promotion on at their reset settings, with every
run compared cycle for cycle against the reference model. Each throughput and
latency figure comes from 20,000 slots after 2,000 slots of warm-up, with
classes drawn uniformly from all four. The figures are also written to
`build/top/targets.txt`.

| Figure | Traffic | Measured | Requirement | Status |
| --- | --- | --- | --- | --- |
| Delivered over offered | Uniform Bernoulli, 95% | 0.9998, no admission drop | at least 0.99, no admission drop | met |
| Delivered over offered | Nonuniform, w = 0.6, 95% | 1.0000, no admission drop | at least 0.99, no admission drop | met |
| Delivered over offered | Bursty, mean burst 10, 95% | 0.9951, no admission drop | at least 0.99, no admission drop | met |
| Mean latency over ideal output-queued switch | Uniform Bernoulli, 80% | 1.182 (77.25 against 65.36 cycles) | at most 1.5 | met |
| Queueing delay over ideal | Uniform Bernoulli, 80% | 1.77 (27.25 against 15.36 cycles) | for information | |
| Zero-load latency, worst arrival phase | Single cells | 53 cycles | at most 56 cycles | met |
| Matchings issued | Every target run | one in every slot | one per slot | met |

The target traffic is unicast, as the requirements define it. Multicast
traffic is run by the `mcast_*` and `random_mcast_*` tests.

## Synthesis and timing

Measured by `make synth` (see `syn/README.rst`): Yosys with `read_slang` maps
each unit to the ASAP7 RVT cells and the platform's RAM macros, and OpenSTA
times it at the slow corner against the 384 MHz clock (2,604 ps), with a fifth
of the cycle (521 ps) outside the unit on every input and output. There is no
wire load before placement. Each unit is built at its 32-port parameters, and
the whole core at 8 ports.

| Unit | Worst setup slack (ps) | Cells | Area (um2) | RAM macros |
| --- | --- | --- | --- | --- |
| `emb_ingress_port` | 394 | 4,979 | 818 | 0 |
| `emb_voq_buffer` | 101 | 78,085 | 107,704 | 40 |
| `emb_dequeue_seq` | 939 | 17,369 | 2,633 | 0 |
| `emb_rb_slice` (one of 32 in the request builder) | 351 | 51,987 | 6,202 | 0 |
| `emb_rb_credit` | 432 | 64,039 | 7,785 | 0 |
| `emb_mcast_sched` | 749 | 142,624 | 16,824 | 0 |
| `emb_match_engine` (one of two) | 868 | 127,344 | 15,958 | 0 |
| `emb_crossbar` | 1,966 | 525,400 | 63,025 | 0 |
| `emb_egress_buffer` | 1,090 | 43,589 | 22,334 | 6 |
| `emb_egress_sched` | 1,067 | 22,562 | 3,099 | 0 |
| `emb_ctrl` (with `emb_err_log`) | 1,211 | 26,990 | 2,689 | 0 |
| `emb_stats` | 1,168 | 341,313 | 48,587 | 0 |
| `emb_cioq` at 8 ports (the whole core) | 28 | 1,152,260 | 1,059,232 | 336 |

The figures are for the default build, with SECDED. The control block was
built without SECDED before, which left out most of the error log, and is now
built as in the default build. The engine and the crossbar, synthesized
again after the error path, give the same figures as before it. The
error path cost 131 ps of slack in the request slice (buffering of its issue
write enable) and took the input buffer from +389 ps to -55 ps on the fanout
RAM write, which drove the lane mask of both banks' macros from one address
register. Each bank now has its own address register, which gave +126 ps.
The free list's write encoders were later moved ahead of the write select, and
the input buffer gave +101 ps on that RTL, on a path that the change did not
touch (the link memory's lane mask).

Every unit meets the clock on its own, and so does the whole core at 8 ports,
whose worst path in each group is +28 ps (reg2reg), +1,488 ps (in2reg) and
+1,563 ps (reg2out), with no in2out path. Two paths of the whole core were
fixed for this. The ready outputs were driven by copies of the reset
synchronizer's last stage, which synthesis merged with that stage, so one
flop drove every reset pin and every ready output (-123,715 ps). The ready
flops now hold their value once set, which keeps them apart, and the reset
net from the synchronizer is left out of timing before placement (see
`syn/README.rst`). The header CRC check drove the input free list through the
allocation (-234 ps). A cell is now allocated before its CRC result and
released one cycle later when the CRC does not match, as the interface
specification states, so the CRC compare drives only flops. This took the
ingress port from +84 ps to +394 ps at 32 ports and added no latency. The
request builder as one unit (32 slices, the
credit unit and the multicast scheduler) did not finish synthesis in over an
hour at about 9 GB, so its parts are reported separately at full size, and
the wrapper adds only the registered issue outputs. The whole 32-port core was
not synthesized. Three paths were fixed in the RTL with no added latency: the
issue step (from -524 ps to +482 ps, by rewriting the issued queue's bands in
the next cycle and choosing the class by parallel comparison), the header CRC
(now checked from the registered beat) and the fanout RAM write of the input
buffer (from -786 ps to +389 ps, one cycle after allocation).

## Layout

Measured by `make pnr` (see `syn/README.rst`): the stock OpenROAD flow for
ASAP7 lays out each unit on its own at 8 ports, as a hardened block of a
hierarchical flow, with the port budgets of `make synth` and a minimum input
delay of 130 ps. After routing it times the unit with extracted parasitics
against the 384 MHz clock, setup at the slow corner and hold at the fast
corner. Cells exclude fill and tap cells, and the power is the total at the
slow corner.

| Unit | Setup WNS (ps) | Setup TNS (ps) | Hold WNS (ps) | Utilization | Cells | RAM macros | DRC errors | Power (mW) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `emb_match_engine` (one of two) | 920.5 | 0 | 35.7 | 49% | 9,908 | 0 | 0 | 2.20 |

The other units have not been laid out. Their cell counts after the flow's
own synthesis at 8 ports, which `make pnr` checks before it goes on, are
below. Two are over the 40,000 cells that the flow stops at, because this
machine routes about 60,000 cells in 18 GB of its 24 GB. The rest are within
it but were not run, because a layout of about 10,000 cells took an hour and
a half on the shared machine.

| Unit | Cells after synthesis | Status |
| --- | --- | --- |
| `emb_rb_slice` (one slice) | 15,149 | not run yet |
| `emb_voq_buffer` | 26,833 and 40 macros | not run yet |
| `emb_egress_buffer` | 44,099 and 6 macros | over the limit, not laid out |
| `emb_crossbar` | 36,240 | not run yet |
| `emb_mcast_sched` | 11,150 | not run yet |
| `emb_rb_credit` | 11,952 | not run yet |
| `emb_ingress_port` | 5,143 | not run yet |
| `emb_egress_sched` | 22,735 | not run yet |
| `emb_dequeue_seq` | 16,962 | not run yet |
| `emb_ctrl` (with `emb_err_log`) | 8,974 | not run yet |
| `emb_stats` | 89,507 | over the limit, not laid out |

The whole core at 8 ports (about 1.15 million cells and 336 RAM macros) is
not laid out on this machine (see the known issues).

## Planted faults

`make mutants` runs the deliberate test bugs of `dv/mutants/mutants.tsv`,
each on its own copy of the tree. The table has 33 rows. Three (`M07`, `M24`
and `M29`) lost their lines when the error path rewrote the control block,
the statistics block and the input buffer's multicast window, and three rows
(`M31` to `M33`) were drawn in their place, so 30 faults are in play. Of
those, 27 are killed by their tests, one (`M08`, which only changes when an
engine assertion is checked) is proved equivalent by eqy, and two are waived
as equivalent from reset, with their reasons in the table (`M03`, a reset
value masked by the beat valid bit, and `M31`, a reset value of a header
field used only with its stage bit). `M02`, waived before, is now killed by
`apb_read_strobes`, and `M32` by an engine assertion added for it.

Not run yet: line and branch coverage and formal proofs.

## Known issues

| Issue | Reason |
| --- | --- |
| An uncorrectable error in an egress link memory or free list is not recovered | It raises `irq_fatal_o` (`EGRESS_FATAL`) and is logged, but the output keeps running on the word as read, so cells at that output can be lost or repeated and a credit count can go below zero until the core is reset. Fencing the output is later work. Only corrected errors in these memories are tested. |
| The hold that keeps a second flush from starting in `D+1` to `D+9` is not exercised | No queue word is read from `D` to `D+8`, so no test can reach it without forcing a report; it is checked by reasoning and by an assertion on the flush length only. |
| Some error-log and status checks are loose | The model treats the error log and the corrected-error status as unknown where the specification leaves the order of queue-word reads to the design (free-list positions, the egress link word of a started cell), and the tests check those fields themselves. The order in which errors found in one cycle are logged is checked only by the statistics and control unit test. |
| Multicast queues have no service bound | They are not aged, and multicast has precedence over unicast and higher multicast classes over lower ones, so a low multicast class can wait without limit under higher-class multicast load. A downstream pause raised only in issue cycles makes one multicast grant in three send nothing. |
| The 48-bit counter wrap is not tested | Reaching it takes 2^48 events, and no register presets a counter. |
| The service bound check is weak at 32 ports | The bound in the interface specification is about 16,400 slots at 32 ports; the worst waits measured by `promo_many_inputs` and `promo_beside_heavy` are 11 and 26 slots. |
| CI takes longer than its aims | `.ci/run` on a fresh clone with an empty HOME passed in 1,867 s (31 minutes) on 8 cores, against the half-hour aim for a run with planted faults, while one synthesis job shared the machine. Lint, elab and test took 865 s of it, against the ten-minute aim for those three. The 32-port build and its 80 tests take most of the test time. What was done about it: the lean and 8-port builds compile in a fraction of the 32-port time, the planted-fault copies share objects through ccache, and lint, elab and test run in one parallel make. No test was dropped and no target run shortened. |
| The whole core at 8 ports meets the clock before placement by a thin margin | `make synth` (unit `emb_cioq_8p`) gives +28 ps, on the slot phase register's fan-out to the bank macro addresses, which synthesis buffers as a chain of about 20 buffers before placement. The layout flow would build a buffer tree instead, but the whole core is not laid out. |
| Not all of the core was synthesized | The request builder as one unit did not finish synthesis in over an hour, so its parts were synthesized at full size, and the whole 32-port core was not synthesized. |
| The whole core is not laid out | At 8 ports it is about 1.15 million cells with 336 RAM macros, and the machine used routes about 60,000 cells in 18 GB of its 24 GB, so `make pnr` lays out units on their own instead. |
| Only the matching engine is laid out | `make pnr` has run `emb_match_engine` alone, which meets setup and hold with no DRC error. `emb_egress_buffer` (44,099 cells) and `emb_stats` (89,507 cells) are over the flow's 40,000-cell limit and need to be split or laid out at a reduced size. The other nine units are within the limit and have not been run. |
| No test looks at a cell with a bad CRC while it is allocated | Such a cell is allocated before its CRC result and released one cycle later, so it counts in `occ` and the free cells for one cycle. No test checks its effect on `ingress_xoff_o`, its release in the first cycle of a flush, or a free-list error found at its allocation, and the reference model does not allocate it. The top-level tests pass because none of them reaches these cases. |
| Per-queue descriptors are flip-flops | About 51 bits per queue in every input buffer and 29 bits per queue in the request builder (10 of them the arrival stamp), which costs area. |
