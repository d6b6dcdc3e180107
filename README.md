# Embrun-CIOQ

Version 1.0. The release notes, with the tools it was checked with and every
known issue, are in `doc/release_notes.rst`.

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
  band that an engine applies to the pairs held by its own previous matching
  and by the other engine, so that it does not match a queue those matchings
  may drain, and age promotion of waiting queue heads into a top band with a
  programmable age limit.
- Two request-grant-accept engines with one grant and one accept pointer per
  band, per-band and total iteration caps, pointer moves dropped for pairs the
  issue finds drained, and a matching issued every slot.
- A rotating diagonal in the first iteration of the top band, so that a
  promoted queue is issued within a bound of its age limit plus
  `4 * NUM_PORTS + 3` slots (131 at 32 ports), whatever the other queues
  request.
- A multicast step ahead of each engine with fanout splitting, a residue
  carried to later slots, and a speculative head that looks past grants not
  yet issued. A multicast cell is stored and read once per slot and
  replicated by the crossbar.
- Egress credits per output, bank and class with per-class reserves, a shared
  pool and a total check, and downstream per-class pause (`egress_xoff_i`).
- Egress scheduling by strict priority and deficit round robin with quanta in
  cells, chosen per class, with full AXI4-Stream backpressure.
- Statistics: 48-bit counters per port and class of enqueued cells, drops,
  flush drops at each input, poison and flush drops at each output,
  transmitted cells and memory errors, read through a clear-on-read window.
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
- Output flush after an uncorrectable egress link memory or free-list word:
  the scheduler treats the output as paused in every class for 20 cycles,
  cells issued to it before then are dropped and counted, cells already being
  transmitted finish intact, its queues, free lists and credits are reset, and
  it takes traffic again with no software action.
- Interrupt status with write-1-to-clear and enables (`irq_o`, and
  `irq_fatal_o` for input and output flushes), the flushed inputs and outputs,
  and an error log of the first error with its memory, port, bank, address and
  syndrome.
- Shadow configuration registers applied at a slot boundary after a commit.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 32-port and 8-port builds and the 8-port build without multicast, statistics and SECDED |
| `make elab` | Yosys reads the same three builds and rejects latches, loops and driver faults, and checks at 8 and 32 ports that synthesis keeps every copy of the slot timer apart |
| `make test` | Unit testbenches; every top-level test against the reference model on the 8-port build, and on the 32-port build the target measurements and every test whose outcome depends on the port count (`TOP_32_TESTS`, reasons in `doc/test_plan.rst`); a list of them on the 8-port build without multicast, statistics and SECDED |
| `make formal` | SymbiYosys proofs at 4 ports of `dv/formal` (see Formal proofs); `make formal-NAME` runs one. Outside CI, but for `formal-secded`, `formal-flush-hold`, `formal-diag-step` and `formal-class-rotation`. The bounded check `formal-service-engines` is undecided and runs only on its own (see the known issues) |
| `make mutants` | Runs every planted fault of `dv/mutants/mutants.tsv`, each on a copy of the tree against the smallest test or proof that catches it (see Planted faults) |
| `make synth` | Synthesis for ASAP7 and static timing at the slow corner, outside CI (`syn/README.rst`) |
| `make coverage` | Line, branch, port toggle and functional coverage of the top-level tests on the 32-port, 8-port and lean builds and of the unit testbenches, outside CI; `COVERAGE_32=0` leaves out the 32-port build (`doc/test_plan.rst`, Coverage) |
| `make pnr` | Layout of the units with the OpenROAD flow for ASAP7, each at 8 ports but `emb_stats` at 3, outside CI. `build/pnr/results.txt` gives each unit's port count and RTL commit and keeps the rows of earlier runs (`syn/README.rst`) |
| `make gls` | Gate-level checks of the core synthesized in the lean build at 4 ports, outside CI: reset from X in Icarus, and `random_uniform_moderate` and `random_uniform_full` on three seeds each in Verilator against the reference model (`syn/README.rst`) |
| `.ci/run` | Runs `make lint elab test`, the fast proofs and `make mutants`; this is the command CI runs |

The file lists are `rtl/emb_cioq.f` (32 ports), `rtl/emb_cioq_8p.f`
(8 ports) and `rtl/emb_cioq_8p_lean.f` (8 ports without multicast,
statistics and SECDED). The tools are Verilator 5.040 or newer, slang, Yosys with
`read_slang`, SymbiYosys with the yices and bitwuzla solvers for the proofs, GNU
make, g++ and, to speed up the mutant builds, ccache.

## Build options

| Parameter | Default | Meaning |
| --- | --- | --- |
| `NUM_PORTS` | 32 | Ports, a power of two from 2 to 32 |
| `VOQ_CELLS` | 1024 | Cells per input buffer |
| `EGRESS_CELLS` | 128 | Cells per egress buffer |
| `MCAST_EN` | 1 | Multicast queues, scheduler and replication |
| `STATS_EN` | 1 | Statistics counters |
| `ECC_EN` | 1 | SECDED on the cell and queue memories, poisoned cells, input and output flushes and the error log |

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
traffic is run by the `mcast_*` and `random_mcast_*` tests. These figures were
measured on 2026-12-22 by the target runs of the 32-port build in the CI run
of commit e768fcc (see Continuous integration). A target run fails when its
figure misses the requirement.

## Formal proofs

Measured by `make formal` with SymbiYosys at 4 ports, with 8 input buffer
cells and 4 egress buffer cells in the buffer proofs, on 2026-12-22 on commit
93bf61f, whose RTL differs from this release only in comments and in the
defaults of the control block's build enables, which the proofs do not read.
The whole target ran as `make -j2 formal` on two CPUs beside layouts and
syntheses on the machine's other CPUs, and took 26 min 8 s. Each target runs
its tasks in turn on one CPU and stops at the first that does not pass. Every
property is also a concurrent assertion in its unit or in the request
builder, which the top-level tests run at 8 and 32 ports. `doc/test_plan.rst`
describes the harnesses and their assumptions. CI runs `formal-secded`,
`formal-flush-hold`, `formal-diag-step` and `formal-class-rotation`. The
others take too long for its two-CPU budget, and CI runs bounded checks of
their harnesses for the planted faults instead (see Planted faults).

| Target | Property and task | Engine | Depth | Run time | Status |
| --- | --- | --- | --- | --- | --- |
| `formal-valid-matching` | Issued pairs and multicast copies use each input and output once | smtbmc Bitwuzla | unbounded (k-induction, k = 19) | 316 s | passed |
| `formal-emm` | EMM(k) at every active threshold, caps of at least 4 | smtbmc Bitwuzla | unbounded (k-induction, k = 18) | 160 s | passed |
| `formal-diag-step` | Steps of the service bound in the engines: diagonal match, pointer moves, masked request, kept work | smtbmc Yices | unbounded (k-induction, k = 20) | 67 s | passed |
| `formal-class-rotation` | A promoted, eligible class of a pair is issued within four issues of the pair | smtbmc Yices | unbounded (k-induction, k = 2) | 14 s | passed |
| `formal-service-bound` | The whole service bound at 4 ports for every age limit (the age limit plus 19 slots), on one request slice with the diagonal step assumed and the class rotation checked again | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction, k = 2) | 216 s | passed |
| `formal-service-engines` (outside `make formal`) | The same bound at age limit 1 (20 slots) with both engines in the harness | smtbmc Yices | 200 cycles (bmc) | over 43 min (2026-12-21, not run again) | undecided at 161 cycles (see the known issues) |
| `formal-secded` | SECDED codec, widths 512, 32, 19, 9, 8, 7, 6, 4 and covers | smtbmc Bitwuzla | unbounded | 61 s | passed |
| `formal-flush-hold` | Input and output flush units, with covers | abc pdr | unbounded | 6 s | passed |
| `formal-conservation` | Free plus queued cells is each bank's capacity: input and egress buffers, each with and without SECDED, and covers | smtbmc Bitwuzla (covers Yices and Bitwuzla) | unbounded (k-induction with lemmas, k = 2); covers 30 and 48 cycles | 944 s | passed |
| `formal-order` | Each cell of a queue leaves once and after the cells before it: input buffer without multicast, egress buffer with SECDED and its flush, crossbar, and covers | smtbmc Bitwuzla (crossbar and covers Yices) | input buffer 32 cycles, egress buffer 40 cycles (bmc), crossbar unbounded (k-induction) | 1,035 s | passed |

## Synthesis and timing

Measured by `make synth` (see `syn/README.rst`): Yosys with `read_slang` maps
each unit to the ASAP7 RVT cells and the platform's RAM macros, and OpenSTA
times it at the slow corner against the 384 MHz clock (2,604 ps), with a fifth
of the cycle (521 ps) outside the unit on every input and output. There is no
wire load before placement. Each unit is built at its 32-port parameters,
the whole core at 8 ports is built flat, and the request builder and the
whole core at 32 ports are timed from timing models of their units.

Every row was measured on 2026-12-22 by one run of `make -j2 synth` on two
CPUs, from commits 93bf61f and fb7420e, which have the same RTL (fb7420e
changes only the layout reports). That RTL differs from this release only in
comments and in the defaults of the control block's build enables, which the
unit row and the top level set. The unit rows, the request builder and the
32-port core gave the same figures as on the previous RTL. The 8-port core
gained 17 ps over its last run, which was made before the shorter credit
check of `emb_rb_credit`.

| Unit | Worst setup slack (ps) | Cells | Area (um2) | RAM macros |
| --- | --- | --- | --- | --- |
| `emb_ingress_port` | 394 | 4,979 | 818 | 0 |
| `emb_voq_buffer` | 125 | 77,634 | 107,691 | 40 |
| `emb_dequeue_seq` | 939 | 17,369 | 2,633 | 0 |
| `emb_rb_slice` (one of 32 in the request builder) | 351 | 51,987 | 6,202 | 0 |
| `emb_rb_credit` | 728 | 61,590 | 7,182 | 0 |
| `emb_mcast_sched` | 749 | 142,624 | 16,824 | 0 |
| `emb_match_engine` (engine A) | 826 | 127,727 | 15,929 | 0 |
| `emb_match_engine_b` (engine B, `ENGINE_ID` 1) | 780 | 128,531 | 16,021 | 0 |
| `emb_crossbar` | 1,966 | 525,400 | 63,025 | 0 |
| `emb_egress_buffer` | 1,036 | 45,063 | 22,404 | 6 |
| `emb_egress_sched` | 1,127 | 22,578 | 3,099 | 0 |
| `emb_ctrl` (with `emb_err_log`) | 1,196 | 26,893 | 2,711 | 0 |
| `emb_stats` | 1,189 | 351,126 | 49,901 | 0 |
| `emb_request_builder` (32 slices, credit unit and multicast scheduler, from unit models) | -640 | 1,868,761 | 222,667 | 0 |
| `emb_cioq` at 8 ports (the whole core, flat) | 114 | 1,158,344 | 1,060,166 | 336 |
| `emb_cioq` at 32 ports (the whole core, from unit models) | -233 | 8,398,535 | 4,743,966 | 1,472 |

The figures are for the default build, with SECDED. `make synth
SYNTH_UNITS=NAME` builds one row, and the target fails on the two rows with
negative slack. Every unit meets the clock on its own. The whole core at 8 ports meets it too, with +114 ps (reg2reg),
+1,483 ps (in2reg) and +1,557 ps (reg2out) and no in2out path. Its worst
path lies inside an input buffer, from the class register of a link write to
the write mask of a link memory macro (+125 ps in the unit alone). The slot
phase path, which was the worst at +96 ps before every unit had its own copy
of the slot timer, no longer appears.

The whole core at 32 ports misses the clock by 233 ps, in one loop of the
request builder: from the active credit reserves of the control block
(`cfg_o`) through the credit check to `can_take_o`, which drives 33 loads,
through the issue step of a slice and back into the credit counters
(`grant_i`). The 192 failing endpoints are the credit unit's `grant_i` (160,
worst -233 ps) and `mcast_issue_i` (32, worst -158 ps), and the total
negative slack is -31,317 ps. Every other path between units meets the
clock, with +1,388 ps (in2reg) and +1,544 ps (reg2out). Two attempts were
made in the credit unit's RTL: summing each class at no less than its
reserve, which removes a subtraction from the check and took the core from
-639 ps to -233 ps (kept), and selecting the issued count late in the credit
update, which made it worse (-344 ps, undone). The remaining fix retimes the
issue step or gives every slice its own copy of the credit check, and both
move a cycle that the interface specification fixes (see the known issues).
The request builder alone, with the unit budgets on its ports, gives -640 ps
(in2reg, from `cfg_i`) and -125 ps (reg2reg, from `can_take_o`).

The 32-port figures come from timing models. Each distinct unit is
synthesized once at its 32-port parameters, and `syn/model.tcl` writes a
Liberty model of its netlist (setup and hold of every input, delay of every
output), which agrees with OpenSTA's own `write_timing_model` within 0.01 ps
on setup and hold and is up to 44 ps more pessimistic on delays on the two
units compared. The top level and the request builder wrapper are then
synthesized with the units as black boxes and timed from the models. Nets
between units are not buffered, because only the top-level logic is mapped,
the model delays do not depend on input slew, and hold is not checked at the
top level, so these figures are approximate.

Paths fixed earlier in the RTL, with no added latency: the issue step (from
-524 ps to +482 ps, by rewriting the issued queue's bands in the next cycle and
choosing the class by parallel comparison), the header CRC (checked from the
registered beat, and a cell allocated before its CRC result and released one
cycle later when it does not match, which the interface specification
states), the input buffer's fanout RAM write (one cycle after allocation, and
an address register per bank), and the ready outputs, which now hold their
value once set so that synthesis keeps them apart from the reset
synchronizer, whose reset net is left out of timing before placement (see
`syn/README.rst`). The request builder as one unit (32 slices, the credit unit
and the multicast scheduler) did not finish synthesis in over an hour at about
9 GB, so it is timed from models of its parts, as the whole 32-port core is.

## Layout

Measured by `make pnr` (see `syn/README.rst`): the stock OpenROAD flow for
ASAP7 lays out each unit on its own at 8 ports, as a hardened block of a
hierarchical flow, with the port budgets of `make synth` and a minimum input
delay of 130 ps. After routing it times the unit with extracted parasitics
against the 384 MHz clock, setup at the slow corner and hold at the fast
corner. Cells exclude fill and tap cells, and the power is the total at the
slow corner.

| Unit | RTL | Setup WNS (ps) | Setup TNS (ps) | Hold WNS (ps) | Utilization | Cells | RAM macros | DRC errors | Power (mW) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `emb_rb_slice` (one slice) | 6f262d7 | 99.9 | 0 | 45.6 | 46% | 15,459 | 0 | 0 | 1.63 |
| `emb_match_engine` (one of two) | 0634647 | 871.6 | 0 | 37.0 | 49% | 10,127 | 0 | 0 | 2.15 |
| `emb_rb_credit` | 72c3939 | 258.7 | 0 | 48.7 | 47% | 13,454 | 0 | 0 | 3.69 |
| `emb_mcast_sched` | 72c3939 | 549.7 | 0 | 32.8 | 12% | 12,996 | 0 | 0 | 1.28 |
| `emb_ingress_port` (one port) | 72c3939 | 510.0 | 0 | 37.6 | 52% | 6,523 | 0 | 0 | 62.3 |
| `emb_dequeue_seq` | 72c3939 | 453.7 | 0 | 27.0 | 53% | 21,378 | 0 | 0 | 38.0 |
| `emb_egress_sched` (one port) | 0634647 | 821.6 | 0 | 40.5 | 48% | 23,601 | 0 | 0 | 9.33 |
| `emb_ctrl` (with `emb_err_log`) | 72c3939 | 911.1 | 0 | 21.1 | 13% | 12,755 | 0 | 0 | 0.98 |
| `emb_stats` at 3 ports (reduced size) | 0634647 | 872.2 | 0 | 35.6 | 47% | 33,710 | 0 | 0 | 9.04 |

The request slice was laid out on 2026-12-21 from commit 6f262d7, whose slice
RTL is the current one but for assertions. The egress credit unit, the
multicast scheduler, the ingress port, the dequeue sequencer and the control
block were laid out on 2026-12-21 from commit 72c3939, whose RTL is the
current one for every unit but the credit unit, which later took the shorter
credit check (equal to the old one by `eqy` at 4 ports, +728 ps against
+461 ps in `make synth`) and was not laid out again. The engine with the
top-band diagonal, the egress scheduler and the statistics unit were laid out
on 2026-12-21 and 2026-12-22 from commit 0634647, whose unit RTL is the
current one. The dies of the multicast scheduler and the control block are
sized for their pins (4,494 and 3,588 pins, `CORE_UTILIZATION` 11 and 10).
The engine took 36 minutes and 3.6 GB, the egress scheduler 60 minutes and
6.8 GB, and the statistics unit 78 minutes and 10.0 GB, with two router
threads each beside other jobs.

The statistics unit is laid out at 3 ports, because at 8 ports it is 89,507
cells, over `PNR_CELL_LIMIT`. Its counters are per port (34,023 cells after
the flow's synthesis at 3 ports, 45,324 at 4). Four ports is under the limit
and a size the core supports, but from the 10.0 GB of the 3-port run its
routing was estimated at about 13 GB, more than was free beside the other
jobs of the session, so it was not run.

The other units have no finished layout:

| Unit | Cells after synthesis | Status |
| --- | --- | --- |
| `emb_voq_buffer` | 26,831 and 40 macros | a miss after three runs (see the known issues). The third spaced the macros (`MACRO_PLACE_HALO` 5 with `MACRO_BLOCKAGE_HALO` 1 and `CORE_UTILIZATION` 30) and passed placement and clock tree synthesis. After global routing, repair brought setup to a WNS of -1.5 ps (three endpoints, on the free list macro's read address), and hold at the fast corner stood at -338.7 ps on the write data pins of the cell bank macros when the run was stopped in hold repair. It was not routed in detail, so it has no DRC count or power |
| `emb_crossbar` | 36,240 | a miss after two runs (see the known issues). Its clock tree takes nine buffer levels over the 280 um die and arrives at 490 ps at the fast corner, so all 4,346 input registers miss hold against the 130 ps minimum input delay. The first run stopped in clock tree synthesis with hold at -449 ps after the resizer reached its limit of hold buffers. The second skipped hold repair: after global routing it had no overflow, setup +1,246.7 ps with no negative slack, and hold -222.9 ps at the fast corner (-407.6 ps at the slow corner). Its detailed routing passed 24 GB with four threads in ten minutes and was stopped by the kernel, so it has no DRC count or power |
| `emb_egress_buffer` | 44,407 and 6 macros | not laid out: beyond this machine's memory. Its one run passed placement, clock tree synthesis and global routing with no setup violation and hold repaired to +0.006 ps at the fast corner. Detailed routing needs over 21 GB with four threads: two starts were stopped by the machine running out of memory beside other jobs, and the third, which peaked at 21.2 GB, left 16,488, 2,880 and 1,950 violations after its first three iterations before the run was stopped. Fewer threads or a floorplan change would not bring it near the memory free beside other jobs, so it was not run again |

The whole core at 8 ports (about 1.16 million cells and 336 RAM macros) is
not laid out on this machine (see the known issues).

## Gate-level simulation

Measured by `make gls` (see `syn/README.rst`) on 2026-12-22, on commit
5f413fb, whose RTL is that of this release. It
synthesizes the whole core in the lean build (no multicast, statistics or
SECDED) at 4 ports with the script of `make synth`, and runs two checks on
the netlist. The reset check runs in Icarus with the platform's ASAP7 cell
models and every flip-flop and RAM word at X: the netlist must leave reset
with every control output known and at the value the interface
specification gives it, and an `ID` read in the first access out of reset
must return 0x454D0100. The traffic check runs the top-level harness and
the reference model in Verilator on the netlist, with each cell written as
the function of its Liberty file, and compares every output and every
issued matching with the model in every cycle, as the RTL runs do:
`random_uniform_moderate` (50% load, 5% egress backpressure) and
`random_uniform_full` (full load, 10% egress backpressure), on seeds 1 to 3,
each 500 slots of unicast traffic on every port and then drained.

The lean build at 4 ports is the smallest that the harness and model run,
and the size of the proofs. Its netlist has half the cells of the default
build at 4 ports (687,885 cells), which Verilator could not read in the
memory that was free on earlier tries.

| Step | Tool | Wall time | Peak memory | Result |
| --- | --- | --- | --- | --- |
| Synthesis, lean build at 4 ports | Yosys | 6 min 19 s | 1.49 GB | 334,058 cells, 63,218 flip-flops, 152 RAM macros |
| Compile | Icarus 13 | 37 s | 3.51 GB | |
| Reset from X | Icarus 13 | 36 s | 1.33 GB | passed |
| Netlist as plain logic | Yosys | 1 min 57 s | 4.05 GB | |
| Build of harness, model and netlist | Verilator 5.052 | 20 min 53 s | 3.95 GB | |
| Six runs | Verilator 5.052 | 31 s | 19 MB | 6 of 6 passed, 979 to 2,000 cells each |

The whole target took 30 min 54 s beside coverage, layouts and a CI run on
the machine's other CPUs. `make gls-rtl` runs the same six tests on the lean
RTL at 4 ports, where they passed when it was last run, on commit fbe3c14. On
that commit's netlist, a copy with one flip-flop input of an engine's grant
register tied low failed the first test at cycle 33 on an issued matching,
which shows that the netlist check can fail; that copy is not part of the
project.

Not checked: timing (the simulation has zero delay and no SDF), the default,
8-port and 32-port builds as gates, multicast, SECDED and statistics as
gates, and the platform's own RAM models. Their write ORs the data into the
word and their output turns to X when not enabled, which the RAM wrappers do
not expect, so the models of `syn/models`, which `make synth-ramcheck`
checks against the wrappers, stand in for them. The traffic check takes its
cell functions from the slow-corner Liberty files and the reset check uses
the platform's Verilog models, so the two checks do not share cell models.

## Planted faults

`make mutants` runs every deliberate test bug of `dv/mutants/mutants.tsv`, each
on its own copy of the tree, and CI runs it. A row's test is the smallest
check that catches it: a unit testbench at 4 ports, the 64-cell input buffer
testbench, `test-top-mutant` (a list of top-level tests on the 8-port build)
or a proof. Each test also runs on the unchanged tree first, and a test that
fails there fails the run. The rows come from three draws with `shuf`, each
committed before its first run: `M01` to `M33` over every unit, `M85` to
`M88` over the output flush unit, and `M89` to `M118` over the eleven files
that had no rows or were written after the first draw (see the test plan).
The faults of the proofs (`M70` to `M72`, `M77` to `M84`, `M119` to `M122`,
`M126`)
were chosen by hand, one or more per proof, and `M123` to `M125` put the
faults of three first-draw rows whose lines were rewritten on the lines that
now do their jobs.

A proof row runs the proof itself where it finishes in a few minutes
(`formal-secded`, `formal-flush-hold`, `formal-diag-step`,
`formal-class-rotation`, `formal-service-bound`). For the others it runs a bounded check from reset
of the same harness and assertions, deep enough to reach its fault:
`formal-valid-matching-bmc` (30 cycles), `formal-emm-bmc` (30 cycles),
`formal-conservation-bmc` (8 cycles of the input buffer, 16 of the egress
buffer, with SECDED) and `formal-order-bmc` (22, 16 and 4 cycles of the input
buffer, egress buffer and crossbar). A proof row counts as killed only with
a counterexample. A failed induction step, a time limit or an unreached cover
leaves it undecided, which fails the run.

Results of `make mutants` in the CI run below, on 2026-12-22. Of the 86 rows,
82 are in play and every one is accounted for:

| Result | Rows |
| --- | --- |
| Killed by its test | 78 |
| Proved equivalent by eqy | 2 (`M08`, which only changes when an engine assertion is checked, and `M92`, which clears a history read only by an assertion) |
| Survived, waived as equivalent from reset | 2 (`M03` and `M31`, reasons in the table) |
| Line gone after a rewrite, not in play | 3 (`M07`, `M24`, `M29`) |
| Does not build, not in play | 1 (`M90`, which writes `'0` to a field of an enumerated type) |

The proof rows, with the step of the counterexample each gave:

| Row | Test | Counterexample |
| --- | --- | --- |
| `M70` | `formal-valid-matching-bmc` | `a_valid_matching`, step 27 |
| `M71` | `formal-emm-bmc` | `a_emm` of engine 1, step 26 |
| `M72` | `formal-diag-step` | `a_top_moves`, step 28 |
| `M77` | `formal-secded` | a correction flag of the 512-bit width |
| `M78` | `formal-flush-hold` | `a_start_outside_hold`, step 4 |
| `M80` | `formal-conservation-bmc` | `a_freed_push` of the egress buffer, step 13 |
| `M81` | `formal-order-bmc` | `a_committed_head` of the input buffer, step 20 |
| `M82` | `formal-order-bmc` | `a_first_in_turn` of the egress buffer, step 14 |
| `M83` | `formal-order-bmc` | `a_no_invented_copy` of the crossbar, step 3 |
| `M84` | `formal-conservation-bmc` | `a_conservation_0` of the input buffer, step 5 |
| `M119` | `formal-diag-step` | `a_diag_step`, step 12 |
| `M120` | `formal-class-rotation` | `a_rotation_distance`, step 19 |
| `M122` | `formal-valid-matching-bmc` | `a_run_state_1` of the engine pair, step 10 |
| `M126` | `formal-service-bound` | `a_stamp`, the proof's promotion step, step 11 |

Changes to the table since the draws, all to tests and never to faults:

- Until this version the proof rows ran only outside CI, against the
  unbounded proofs, where a failed induction step counted as a kill. `M79`
  (a read that frees an input buffer cell counts the free cells down) and
  `M84` failed only that way. A bounded run of `M79` reached step 24 of the 27
  it needs in 31 minutes, so no proof trace shows it, and `M79` now runs
  against `test-voq-cells64`, where the free-list assertion
  `a_free_matches_parts` fails on it. `M84` gives a counterexample at step 5
  of `formal-conservation-bmc`.
- `M121` (the age sweep never promotes) ran against the bounded check of the
  whole service bound with both engines (now `formal-service-engines`),
  which is undecided on the unchanged tree, so it could not be killed there.
  It now runs against `test-rb-p4`, whose `promotion_at_limit` case fails on
  it against the request builder's model.
- `M70` first stuck the engine's record of inputs taken by multicast at zero.
  That row was moved to the multicast scheduler's taken outputs before it had
  been run against its proof. `M122` adds the first fault back on its line and
  is killed.
- `M72` moved from the age-bound proof to `formal-diag-step` when that proof
  replaced it, and the simulation rows moved to the 4-port testbenches when
  those were added.
- `M07`, `M24` and `M29` were killed before the error path rewrote their
  lines. They stay in the table as line-gone, and `M31` to `M33` were drawn
  in their place. `M123` to `M125` now put the same faults on the lines that
  do those jobs today: the reset value of the statistics request (now
  `stats_wait_q` in `emb_ctrl`), the counter row of a held statistics event
  (now `held_row_q` in `emb_stats`) and the multicast window output (now in
  `emb_voq_mcast_window`). All three are killed. No row has been removed.

## Continuous integration

`.ci/run` installs what it needs, then runs `make lint elab test` as one
parallel make, the four fast proofs and `make mutants`. Measured on
2026-12-22 on a fresh clone of commit e768fcc with an empty HOME, pinned to
two CPUs (`taskset -c 6,7`, so `nproc` gives two jobs), while layouts,
syntheses, coverage and the gate-level check ran on the machine's other
CPUs. It passed:

| Step | Time |
| --- | --- |
| Lint, elab and test | 1,763 s |
| Fast proofs | 42 s |
| Planted faults (every row, proofs included) | 1,422 s |
| Total | 3,227 s (54 minutes) |

This is under the 75-minute limit for two CPUs. Commits after e768fcc change
the documents, the layout configuration of the statistics unit and the
coverage collection, none of which CI runs.

The top-level builds split Verilator's generated functions at 3,000
statements (`--output-split-cfuncs`), because GCC spends far longer on its
evaluation functions of up to 24,000 lines than on the same code in smaller
functions. The 32-port build took 506 s with the split and 1,118 s without
it, each on two otherwise idle CPUs, and its runs took no longer than those
of the previous version's 32-port build (`promo_hot_spot` and
`stats_counters`, each run twice beside the other on two CPUs).

Profiles of 32-port runs (`perf record` on `stats_counters` and
`promo_hot_spot`) put about 91% of their CPU time in the Verilated core and
5% in Verilator's runtime, mostly the assertion controls that every
concurrent assertion reads and the queued writes to unpacked arrays. The
harness and the reference model took 4% to 5% before they were made to skip
empty queues and to build failure messages only on a failure, and take about
3% now. Measured in pairs on two CPUs at once, that change and dropping the
evaluation at the falling clock edge made 32-port runs 3% to 7% faster (2%
for a target run), and the model-only list runs in 60 s against 98 s.
Compiling the generated code at `-Os` instead of `-O2` ran `promo_hot_spot`
23% slower in the same kind of pairs. The four target runs take about half of
the 32-port runs' CPU time.

## Coverage

Measured by `make coverage JOBS=2` on 2026-12-22 with Verilator 5.052, on
commit 5f413fb, whose RTL is that of this release. The runs are every
top-level test on the 32-port build but the four 20,000-slot target
measurements (96 runs), every top-level test on the 8-port build (100 runs),
the lean list on the 8-port build without multicast, statistics and SECDED
(9 runs) and the unit testbenches at their small sizes (36 runs), all
passing. A point is one place in an RTL source, hit when any run hit it.
Excluded points are listed with their reasons in
`dv/coverage/line_exclusions.txt` and in the test plan, and the report fails
on an unhit point that no entry names. In that run the report stopped on
exclusions whose lines had moved with the slot timer copies and the shorter
credit check. The entries were moved to the lines that now hold their text
(commit c600e5b), and the report was run again on the same merged data.

| Unit | Lines | Branches | Excluded | Raw | Covered |
| --- | --- | --- | --- | --- | --- |
| `emb_cioq` | 2/2 | 10/10 | 0 | 100.0% | 100.0% |
| `emb_crossbar` | 31/31 | 9/10 | 1 | 97.6% | 100.0% |
| `emb_ctrl` | 20/20 | 76/81 | 5 | 95.0% | 100.0% |
| `emb_dequeue_seq` | 12/12 | 54/54 | 0 | 100.0% | 100.0% |
| `emb_egress_buffer` | 24/36 | 104/105 | 13 | 90.8% | 100.0% |
| `emb_egress_flush` | 2/2 | 9/9 | 0 | 100.0% | 100.0% |
| `emb_egress_sched` | 16/18 | 48/49 | 3 | 95.5% | 100.0% |
| `emb_err_log` | 14/14 | 37/37 | 0 | 100.0% | 100.0% |
| `emb_fifo` | 2/2 | 13/13 | 0 | 100.0% | 100.0% |
| `emb_ingress_port` | 16/16 | 69/69 | 0 | 100.0% | 100.0% |
| `emb_match_engine` | 96/96 | 116/122 | 6 | 97.2% | 100.0% |
| `emb_mcast_sched` | 34/34 | 54/57 | 3 | 96.7% | 100.0% |
| `emb_pkg` | 2/8 | 2/2 | 6 | 40.0% | 100.0% |
| `emb_rb_credit` | 27/27 | 20/26 | 6 | 88.7% | 100.0% |
| `emb_rb_slice` | 39/39 | 78/80 | 2 | 98.3% | 100.0% |
| `emb_request_builder` | 17/17 | 13/20 | 7 | 81.1% | 100.0% |
| `emb_reset_sync` | 2/2 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_rf_1r1w` | 1/1 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_rr_arbiter` | 4/4 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_secded_dec` | 6/8 | 6/6 | 2 | 85.7% | 100.0% |
| `emb_secded_enc` | 2/4 | none | 2 | 50.0% | 100.0% |
| `emb_slot_copy` | 1/1 | 8/8 | 0 | 100.0% | 100.0% |
| `emb_sram_sp` | 2/2 | 5/5 | 0 | 100.0% | 100.0% |
| `emb_stats` | 16/17 | 50/68 | 19 | 77.6% | 100.0% |
| `emb_voq_buffer` | 24/24 | 82/83 | 1 | 99.1% | 100.0% |
| `emb_voq_flush` | 6/6 | 13/13 | 0 | 100.0% | 100.0% |
| `emb_voq_free_list` | 7/7 | 26/27 | 1 | 97.1% | 100.0% |
| `emb_voq_mcast_window` | 12/12 | 28/28 | 0 | 100.0% | 100.0% |
| All units | | | 77 | 94.7% | 100.0% |

The target is 90% of the line and branch points of every unit. The raw
figures of `emb_pkg`, `emb_secded_enc`, `emb_secded_dec`, `emb_stats`,
`emb_rb_credit` and `emb_request_builder` sit below it because of constant
functions that run only at elaboration, `if` arms whose only statement is
`return` (which Verilator does not count) and assertion helpers that are set
only when their assertion fails.

Port toggles, both edges of every bit of every port but `clk_i`: 33,910 of
33,910 points at 32 ports, none excluded.

| Functional covergroup | Bins hit | Missing bins and reason |
| --- | --- | --- |
| Band by iteration of every accept | 53/53 | |
| Diagonal pair accepted in the first top-band iteration | 1/1 | |
| Band by class of every issue | 29/29 | |
| Multicast copies by residue and by plane | 34/34 | |
| Credits left in each bank by cells moved | 24/27 | Unreachable: a cell moves only with a credit in its head bank (left 0 with 1 or 2 moved), and a pair only with one in the other bank (left 0 with 2 moved) |
| Both engines on a queue of one and of two cells | 2/2 | |
| Promoted bit set and cleared in one cycle | 1/1 | |
| Deficit carried over, strict class over the group | 2/2 | |
| Commit in every cycle of each engine's run | 32/32 | |
| Error kind by memory by port position | 54/54 | |
| Input flush with a cell in reception, transfers in flight, a multicast residue, and reset | 4/4 | |
| Output flush with a cell in transmission, a residue, an arrival in the flush, and reset | 4/4 | |
| Pause raised and released in every phase, egress and ingress | 44/44 | |
| All | 284/287 (99.0%) | |

The whole run took 2,047 s of wall time with `JOBS=2` on four CPUs that it
shared with layouts and the gate-level check, builds included. The tests
and the report took 1,316 s of it.
`make coverage` runs outside CI, because it does not fit CI's budget for
two CPUs beside the other checks.

## Known issues

| Issue | Reason |
| --- | --- |
| Output flush drops share counters 20 to 23 with poison drops | Each output keeps 11 counter rows and its counter frame has no free sum turn for four more, so the cells an output flush counts are added to the output drop counters of their class. Software tells the two apart only by `IRQ_STATUS.POISONED` and `IRQ_STATUS.OUTPUT_FLUSH`. |
| The hold that keeps a second flush from starting in `D+1` to `D+9` is not exercised in simulation | No queue word is read from `D` to `D+8`, so no test can reach it without forcing a report. `formal-flush-hold` proves the hold and the report counts on the flush unit with free reports, and `emb_voq_flush` asserts both in every simulation. |
| The hold that keeps a second output flush from starting in `E+1` to `E+20` is not exercised in simulation | No queue word of the output is read from `E` on, so only a second bad word read in `E-1` (reported in `E+1`) reaches it, and no test plants one. `formal-flush-hold` proves the hold on the output flush unit with free reports. |
| Cell order is proved to a depth, not unbounded | `formal-order` checks 32 cycles of the input buffer and 40 of the egress buffer. Conservation closes by k-induction with lemmas on both buffers, but no lemmas were written for the order properties, so they stay bounded. The order proof of the input buffer runs without multicast, whose queue order is checked by `a_pop_in_order` in simulation. |
| The 512-bit SECDED width is proved in steps | The solver proves clean words of any data and single and double errors of the zero word. The step to any data rests on the linearity of the syndrome and parity, argued from the decoder's exclusive-OR sums and not proved. |
| `make formal` takes longer than the CI aim | The buffer proofs, `formal-valid-matching` and `formal-service-bound` take several minutes each on one core, against about ten minutes on two cores for the whole set, so CI runs only the four fast proofs. |
| Some output flush corners are reached only in the model self-test or by chance | The top-level tests start every output flush from a held queue or a free list with a known arrival, so a poisoned cell arriving in the flush and a `FLUSH_OUTPUTS` bit set and cleared in one cycle are not forced there. The first is worked by hand in `make test-model`. The model does not predict when a free-list word is read, so the cycle `E` of a free-list flush is taken from the core, and for an egress link entry it checks only that `E` comes no later than two cycles after the start of its copy. |
| Some error-log and status checks are loose | The model treats the error log and the corrected-error status as unknown where the specification leaves the order of queue-word reads to the design (free-list positions, the egress link word of a started cell), and the tests check those fields themselves. The order in which errors found in one cycle are logged is checked only by the statistics and control unit test. |
| Multicast queues have no service bound | They are not aged, and multicast has precedence over unicast and higher multicast classes over lower ones, so a low multicast class can wait without limit under higher-class multicast load. A downstream pause raised only in issue cycles makes one multicast grant in three send nothing. |
| The 48-bit counter wrap is not tested | Reaching it takes 2^48 events, and no register presets a counter. |
| The service bound proof rests on an argued step | `formal-service-bound` proves the whole bound by induction on one request slice, with the engines replaced by a free matching limited by the assumption `l_diag_issue`. The test plan derives that assumption from `a_diag_step` and `a_work_kept`, which `formal-diag-step` proves, and from the top level's wiring of the matching to the slices; the derivation is argued, not checked by a tool. The bounded check with both engines (`formal-service-engines`) stays undecided at cycle 161 of 200 after 43 minutes of smtbmc with Yices and 27 and 21 minutes of abc bmc3. The proof covers 4 ports with the reset thresholds and caps, not the 2-port case. |
| The promotion tests do not reach the old starvation pattern | With the diagonal taken out of a copy of the model, no promotion test exceeded the new bound (`promo_diag_pattern` waited at most 11 slots at 8 ports and 55 at 32), so traffic was not shown to drive the engines into the pattern that the diagonal removes. Only `promo_classes_one_pair` comes near the bound (126 of 133 slots at 32 ports). The tests keep the bound's conditions by their set-up (every class in the egress round robin, lone cells) and do not check credit eligibility directly. |
| The whole core at 32 ports misses the clock by 233 ps | `make synth` (unit `emb_cioq_32p`, from unit models) gives -233 ps on the request builder's loop from the credit reserves and counters through `can_take_o` and a slice's issue step into the credit counters (192 endpoints, TNS -31,317 ps), after two attempts in the credit unit's RTL. Retiming the issue step or copying the credit check per slice would move a cycle that the interface specification fixes, and the reference model with it, so it was not done. The figure is before placement, with unbuffered nets between units. |
| The 32-port timing is approximate | The whole 32-port core (8.4 million cells) is timed from a Liberty model of each unit rather than as one netlist. Nets between units are unbuffered, the model delays ignore input slew, and hold is not checked at the top level. |
| The whole core is not laid out | At 8 ports it is about 1.16 million cells with 336 RAM macros, and the machine used routes about 60,000 cells in 18 GB of its 24 GB, so `make pnr` lays out units on their own instead. |
| The crossbar and the egress buffer cannot be routed on this machine | The crossbar's detailed routing passed 24 GB with four threads for 36,240 cells, because of its 8,900 pins and large die, and the egress buffer's needs over 21 GB, so the cell count alone (`PNR_CELL_LIMIT`) does not say what fits. |
| The input buffer has no finished layout | Three runs of `make pnr` on `emb_voq_buffer` (26,831 cells and 40 RAM macros at 8 ports) did not finish. The best, the third, reached global routing with a setup WNS of -1.5 ps and a hold WNS of -338.7 ps at the fast corner on the write data pins of the cell bank macros, and was stopped in hold repair. The Layout section gives the three runs. |
| The crossbar misses hold at its inputs | Its own clock tree arrives at 490 ps at the fast corner, while `syn/constraints.sdc` gives every unit's inputs a minimum delay of 130 ps, which stands for a neighbouring unit's clock tree and clock-to-output. All 4,346 input registers miss hold, by 222.9 ps at the fast corner after global routing, and the resizer reaches its limit of hold buffers long before it repairs them. A fix needs the units' clock latencies in their input constraints or a shallower tree; the constraint applies to every unit and was not changed. |
| Not every unit is laid out | `make pnr` has laid out, with setup and hold met and no DRC error, `emb_rb_slice`, `emb_match_engine`, `emb_rb_credit`, `emb_mcast_sched`, `emb_ingress_port`, `emb_dequeue_seq`, `emb_egress_sched`, `emb_ctrl` and `emb_stats` at 3 ports. `emb_voq_buffer` and `emb_crossbar` miss after three and two runs, and `emb_egress_buffer` needs over 21 GB to route; the Layout section gives each unit's best figures. `emb_stats` was not laid out at 4 ports, the largest size under `PNR_CELL_LIMIT`, because its routing was estimated at about 13 GB beside other jobs. |
| No test looks at a cell with a bad CRC while it is allocated | Such a cell is allocated before its CRC result and released one cycle later, so it counts in `occ` and the free cells for one cycle. The reference model allocates and releases it as the interface specification states, and the model self-test checks both, but no top-level test checks its effect on `ingress_xoff_o`, its release in the first cycle of a flush, or a free-list error found at its allocation against the core. |
| The buffer proofs do not release a cell right after its allocation | The input buffer harness releases a cell only when none was allocated in the cycle before, which is the framing-error release. A cell that fails its CRC is released one cycle after its allocation, as the interface specification states, so `formal-conservation` and `formal-order` never take that path. Only the top-level tests run it (`header_errors` and the statistics tests, which send cells with a bad CRC), with the input buffer's conservation assertion on. |
| The reset synchronizer has no assertion | An assertion on its stages fired at time 0 on the random initial state before any reset, so it was removed. Its behaviour is checked at the ports by `reset_under_load`, `power_up_reset` and every reset test. |
| The netlist test covers the lean build only | The default build at 4 ports is 687,885 cells, about twice the lean netlist, and its flattening and Verilator build were estimated at about 8 GB each and not run, so multicast, SECDED and statistics have not run as gates. `GLS_BUILD=default` selects it in `make gls`, and that setting has not been run. |
| Per-queue descriptors are flip-flops | About 51 bits per queue in every input buffer and 29 bits per queue in the request builder (10 of them the arrival stamp), which costs area. |
