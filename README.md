# Embrun-CIOQ

Version 1.4. The release notes, with the tools it was checked with and every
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
- Degraded single-plane operation: software fences one crossbar plane
  (`PLANE_FENCE`, applied at a commit, or `plane_fence_i` from reset on), and
  the core runs on the other plane with one cell per matched pair while both
  egress banks keep filling. Every egress buffer discards, counts
  (`FENCED_BEATS`), logs and flags any beat on a plane out of use, and
  `PLANE_STATUS` gives the active fence and a drained bit with its interrupt.
- Head-of-line wait as an alternative weight: `WEIGHT` selects whether a
  queue's band comes from its committed occupancy or from the wait of its
  committed head, against four wait thresholds in slots (`WAIT_THRESH0` to
  `WAIT_THRESH3`) that share the active threshold count. Promotion, the
  service bound and every proof hold under both weights.
- Shadow configuration registers applied at a slot boundary after a commit.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 32-port and 8-port builds and the 8-port build without multicast, statistics and SECDED |
| `make elab` | Yosys reads the same three builds and rejects latches, loops and driver faults, and checks at 8 and 32 ports that synthesis keeps every copy of the slot timer apart |
| `make test` | Unit testbenches; every top-level test against the reference model on the 8-port build, and on the 32-port build the target measurements and every test whose outcome depends on the port count (`TOP_32_TESTS`, reasons in `doc/test_plan.rst`); a list of them on the 8-port build without multicast, statistics and SECDED |
| `make formal` | SymbiYosys proofs at 4 ports of `dv/formal` (see Formal proofs); `make formal-NAME` runs one. Outside CI, but for `formal-secded`, `formal-flush-hold`, `formal-diag-step`, `formal-class-rotation`, `formal-plane-isolation` and `formal-band2`. The bounded check `formal-service-engines` is undecided and runs only on its own (see the known issues) |
| `make mutants` | Runs every planted fault of `dv/mutants/mutants.tsv`, each on a copy of the tree against the smallest test or proof that catches it (see Planted faults) |
| `make synth` | Synthesis for ASAP7 and static timing at the slow corner, outside CI (`syn/README.rst`) |
| `make coverage` | Line, branch, port toggle and functional coverage of the top-level tests on the 32-port, 8-port and lean builds and of the unit testbenches, outside CI; `COVERAGE_32=0` leaves out the 32-port build (`doc/test_plan.rst`, Coverage) |
| `make pnr` | Layout of the units with the OpenROAD flow for ASAP7, each at 8 ports but `emb_stats` and `emb_crossbar` at 4, outside CI. `build/pnr/results.txt` gives each unit's port count and RTL commit and keeps the rows of earlier runs (`syn/README.rst`) |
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
| Delivered over offered, plane 0 fenced | Uniform Bernoulli, 95% | 0.9998, no admission drop | for information | |
| Delivered over offered, plane 0 fenced | Uniform Bernoulli, 50% | 1.0000, no admission drop | for information | |
| Delivered over offered, wait weight | Uniform Bernoulli, 95% | 0.9998, no admission drop | for information | |
| Delivered over offered, wait weight | Nonuniform, w = 0.6, 95% | 1.0000, no admission drop | for information | |
| Delivered over offered, wait weight | Bursty, mean burst 10, 95% | 0.9951, no admission drop | for information | |
| Mean latency over ideal, wait weight | Uniform Bernoulli, 80% | 1.217 (79.54 against 65.36 cycles) | for information | |

The target traffic is unicast, as the requirements define it. Multicast
traffic is run by the `mcast_*` and `random_mcast_*` tests. These figures were
measured on 2026-12-22 by `make test` on the 32-port build of commit
66d2aa1, with the same figures as versions 1.1 and 1.2. A target run fails
when its figure misses the requirement. The two rows with a plane fenced were
measured by `make target-plane-fenced` on the 32-port build of commit 2d14f87
over the same 20,000 slots after 2,000 of warm-up. The requirements' targets
are those of two-plane operation, so these rows are for information. The
four rows under the wait weight (`WEIGHT` 1 with the reset wait thresholds)
were measured by `make target-wait-weight` on the 32-port build of commit
77ef5a1 over the same slots, with a matching in every slot. The targets are
those of occupancy mode, the reset weight, so these rows are for information
too.

## Formal proofs

Measured by `make formal` with SymbiYosys at 4 ports, with 8 input buffer
cells and 4 egress buffer cells in the buffer proofs, on 2026-12-22 on commit
2d14f87, whose RTL is that of version 1.3. The whole target ran as
`make -j2 formal` on two CPUs beside syntheses, coverage and CI on the
machine's other CPUs, and took about 20 minutes. The depths and run times in
the table are those of this run. The matching, EMM, class rotation, service
bound, conservation and order harnesses leave the plane fence free to change
at every commit (every issue in the buffer harnesses), never naming both
planes, and the second band, class rotation and service bound harnesses
leave the weight and the four wait thresholds free to change at every
commit. The proofs of the request slice were run again one at a time on
2026-12-23: `formal-band2`, `formal-class-rotation`,
`formal-service-bound` and `formal-valid-matching` on commit 77ef5a1, which
has the RTL of version 1.4, and `formal-emm` and `formal-diag-step`, whose
engines the wait weight does not change, on commit 7ad440b. The table gives
their depths and times from those runs. Each target runs
its tasks in turn on one CPU and stops at the first that does not pass. Every
property is also a concurrent assertion in its unit or in the request
builder, which the top-level tests run at 8 and 32 ports. `doc/test_plan.rst`
describes the harnesses and their assumptions. CI runs `formal-secded`,
`formal-flush-hold`, `formal-diag-step`, `formal-class-rotation`,
`formal-plane-isolation` and `formal-band2`. The
others take too long for its two-CPU budget, and CI runs bounded checks of
their harnesses for the planted faults instead (see Planted faults).

| Target | Property and task | Engine | Depth | Run time | Status |
| --- | --- | --- | --- | --- | --- |
| `formal-valid-matching` | Issued pairs and multicast copies use each input and output once | smtbmc Bitwuzla | unbounded (k-induction, k = 19) | 372 s | passed |
| `formal-emm` | EMM(k) at every active threshold, caps of at least 4, with free requests whose second band never exceeds the band, so under either weight | smtbmc Bitwuzla | unbounded (k-induction, k = 18) | 67 s | passed |
| `formal-diag-step` | Steps of the service bound in the engines: diagonal match, pointer moves, masked request, kept work | smtbmc Yices | unbounded (k-induction, k = 20) | 30 s | passed |
| `formal-class-rotation` | A promoted, eligible class of a pair is issued within four issues of the pair | smtbmc Yices | unbounded (k-induction, k = 2) | 31 s | passed |
| `formal-service-bound` | The whole service bound at 4 ports for every age limit (the age limit plus 19 slots), on one request slice with the diagonal step assumed and the class rotation checked again, under both weights | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction, k = 2) | 277 s | passed |
| `formal-service-engines` (outside `make formal`) | The same bound at age limit 1 (20 slots) with both engines in the harness | smtbmc Yices | 200 cycles (bmc) | over 43 min (2026-12-21, not run again) | undecided at 161 cycles (see the known issues) |
| `formal-secded` | SECDED codec, widths 512, 32, 19, 9, 8, 7, 6, 4 and covers | smtbmc Bitwuzla | unbounded | 35 s | passed |
| `formal-flush-hold` | Input and output flush units, with covers | abc pdr | unbounded | 4 s | passed |
| `formal-conservation` | Free plus queued cells is each bank's capacity: input and egress buffers, each with and without SECDED, the egress buffer with the plane fence free at every issue, and covers | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction with lemmas, k = 2); covers 30 and 48 cycles | 412 s | passed |
| `formal-order` | Each cell of a queue leaves once and after the cells before it: input buffer without multicast, egress buffer with SECDED, its flush and the plane fence free at every issue, crossbar with the bank bit, and covers | smtbmc Bitwuzla (crossbar and covers Yices) | input buffer 32 cycles, egress buffer 40 cycles (bmc), crossbar unbounded (k-induction) | 495 s | passed |
| `formal-plane-isolation` | No valid beat of a plane out of use in its arrival window reaches an egress bank: every bank write is a real cell's row on its schedule, with the fence free at every issue, with and without SECDED, and covers | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction, k = 2); covers 40 cycles | 79 s | passed |
| `formal-band2` | The second band never exceeds the band, in both plane modes and both weights, on one request slice | abc pdr (covers Yices) | unbounded | 112 s | passed |

## Synthesis and timing

Version 1.4 adds the wait weight to the request slices and the control block
and takes the input buffer's link step a cycle ahead. The whole core at 32
ports meets the clock with +11 ps, and so does the request builder, on the
path from the control block's active configuration through a slice's issue
step into the credit counters. Every row was measured again by one run of
`make -j2 synth` on 2026-12-23 from commit 0d04ee8, which has the RTL of
version 1.4, and the slice's row once more on 7abfdf5 after its new port
`weight_i` took its share of the cycle from that run (see Layout). The
whole core at 8 ports was also built on its own from commit 971b43a, which
has the new link step but not the wait weight, with +304 ps.

Measured by `make synth` (see `syn/README.rst`): Yosys with `read_slang` maps
each unit to the ASAP7 RVT cells and the platform's RAM macros, and OpenSTA
times it at the slow corner against the 384 MHz clock (2,604 ps). Each port
has a fifth of the cycle (521 ps) outside the unit, except the ports of
paths that cross two unit boundaries in one cycle, which have their share of
one cycle (see Layout). There is no wire load before placement. Each unit is
built at its 32-port parameters, the whole core at 8 ports is built flat,
and the request builder and the whole core at 32 ports are timed from timing
models of their units.

Those shares are new in this version. The reference pin and minimum delays
change no setup figure, which was checked on `emb_ctrl` with the earlier and
the new constraints on one netlist, but the shares move every unit with such
ports. The slice, the credit unit, the multicast scheduler, the engines, the
dequeue sequencer, the egress buffer and scheduler and the control block
have less slack than in version 1.1. The slice misses by 104 ps on the path
from the active thresholds (`thresh_i`) through its issue step to
`grant_o`, whose budgets (a third of the cycle outside on each side) come
from the path from the control block through the slice to the credit
counters, which has +59 ps in the whole core (see Known issues).

| Unit | Worst setup slack (ps) | Cells | Area (um2) | RAM macros |
| --- | --- | --- | --- | --- |
| `emb_ingress_port` | 394 | 4,979 | 818 | 0 |
| `emb_voq_buffer` | 189 | 79,852 | 107,861 | 40 |
| `emb_dequeue_seq` | 274 | 17,249 | 2,630 | 0 |
| `emb_rb_slice` (one of 32 in the request builder) | -127 | 58,280 | 6,815 | 0 |
| `emb_rb_credit` | 18 | 78,302 | 10,746 | 0 |
| `emb_mcast_sched` | 18 | 142,290 | 16,821 | 0 |
| `emb_match_engine` (engine A) | 279 | 127,727 | 15,929 | 0 |
| `emb_match_engine_b` (engine B, `ENGINE_ID` 1) | 257 | 128,531 | 16,021 | 0 |
| `emb_crossbar` | 1,966 | 527,254 | 63,245 | 0 |
| `emb_egress_buffer` | 209 | 45,875 | 22,537 | 6 |
| `emb_egress_sched` | 247 | 22,578 | 3,099 | 0 |
| `emb_ctrl` (with `emb_err_log` and `emb_plane_status`) | 557 | 37,690 | 4,403 | 0 |
| `emb_stats` | 1,189 | 351,126 | 49,901 | 0 |
| `emb_request_builder` (32 slices, credit unit and multicast scheduler, from unit models) | 11 | 2,044,051 | 242,389 | 0 |
| `emb_cioq` at 8 ports (the whole core, flat) | 297 | 1,176,362 | 1,062,944 | 336 |
| `emb_cioq` at 32 ports (the whole core, from unit models) | 11 | 8,679,916 | 4,776,539 | 1,472 |

The figures are for the default build, with SECDED. `make synth
SYNTH_UNITS=NAME` builds one row, and the target fails on a row with
negative slack, which is now the slice's alone.

The slice misses its own row by 127 ps on the path from the active
thresholds (`thresh_i`) through its issue step to `grant_o`, whose budgets
leave it about a third of the cycle. In the run of 0d04ee8, before
`weight_i` had its share, the same path had -53 ps; with the share the
mapping trades that path for the weight's, and the whole core, which times
the slice from the earlier netlist's model, meets the clock on it (see
Known issues). The weight select was first placed after the band
comparison, at -134 ps, and then merged with the promoted and stored bands
ahead of the comparator result.

The whole core at 8 ports, built flat, meets the clock with +297 ps
(reg2reg), +1,489 ps (in2reg) and +1,564 ps (reg2out), and no path runs from
input to output. Its worst path is now inside an ingress port. In version
1.3 it missed by 28 ps inside an input buffer, from the link register
through the queue select of the link step to the write mask of a link
memory macro. The link step's sublist test and tail are now taken in the
cycle of the cell's last row, which the input buffer's assertions check
against the sublist state in the link cycle, and the input buffer's own row
rose from +125 to +189 ps. Its build from 971b43a alone took 32 minutes.

The whole core at 32 ports meets the clock with +11 ps (reg2reg), +1,411 ps
(in2reg) and +1,545 ps (reg2out), and no path runs from input to output. Its
worst path runs from the active thresholds of the control block (`cfg_o`)
through a slice's issue step into the credit unit's `grant_i`, and
passes through the slice with no flop. 65 port pairs of units are crossed in
one cycle by such paths (`crossing.txt`). Every one meets the clock. The
worst are the slice's thresholds, weight, plane fence and matched output to
its `grant_o` (+11, +218, +248 and +360 ps). The request builder alone, with
the unit budgets on its ports, gives +11 ps (in2reg, from `cfg_i` to the
credit unit's `grant_i`) and +1,034 ps (reg2reg).

The 32-port figures come from timing models. Each distinct unit is
synthesized once at its 32-port parameters, and `syn/model.tcl` writes a
Liberty model of its netlist with OpenSTA's `write_timing_model`. The top
level and the request builder wrapper are then synthesized with the units
as black boxes and timed from the models. Nets between units are not
buffered, because only the top-level logic is mapped, the model delays do
not depend on input slew, and hold is not checked at the top level, so
these figures are approximate.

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
ASAP7 lays out each unit on its own at 8 ports (the statistics unit and the
crossbar at 4), as a hardened block of a hierarchical flow. After routing it
times the unit with extracted parasitics against the 384 MHz clock, setup
and hold at both the slow corner (SS) and the fast corner (FF). Cells
exclude fill and tap cells, and the power is the total at the slow corner.

A unit's port budgets follow one rule on both sides of every boundary,
written in `syn/constraints.sdc`:

- Port delays are referenced to the clock at one of the unit's own
  flip-flops (`-reference_pin`), so after clock tree synthesis they follow
  the unit's insertion delay at each corner. Before it that is the ideal
  edge, so `make synth` times the same budgets.
- Every input is credited with a minimum delay of 33 ps and every output
  must hold its value that long (`set_output_delay -min -33`). The figure
  is the fastest flip-flop clock-to-output at the fast corner. A hold
  uncertainty of 20 ps covers the skew between two units' clock trees.
- A port has a fifth of the cycle outside the unit as its maximum delay,
  except the 88 ports of paths that pass through a unit with no flop. Those
  paths cross two unit boundaries in one cycle, so the units on each share
  one cycle, with budgets taken from the whole-core timing at 32 ports and
  listed by name in `combined_budgets`.

| Unit | RTL | Port budgets | Setup WNS, SS (ps) | Setup TNS, SS (ps) | Hold WNS, FF (ps) | Setup WNS, FF (ps) | Hold WNS, SS (ps) | Utilization | Cells | RAM macros | DRC errors | Power (mW) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `emb_rb_slice` (one slice) | 7abfdf5 | 1.4 | -64.5 | -243.1 | 12.0 | 431.4 | 28.9 | 47% | 18,730 | 0 | 0 | 1.87 |
| `emb_match_engine` (one of two) | 4a4d40d | 1.2 | 216.5 | 0 | 15.3 | 395.1 | 34.1 | 49% | 10,111 | 0 | 0 | 2.17 |
| `emb_rb_credit` | 4a4d40d | 1.2 | 17.9 | 0 | 15.4 | 447.9 | 34.3 | 52% | 13,957 | 0 | 0 | 3.38 |
| `emb_mcast_sched` | 8de1828 | 1.3 | 61.3 | 0 | 10.0 | 442.3 | 57.9 | 12% | 13,322 | 0 | 0 | 1.33 |
| `emb_ingress_port` (one port) | 07b7d34 | 1.2 | 322.3 | 0 | 8.2 | 509.3 | 9.7 | 52% | 6,526 | 0 | 0 | 62.1 |
| `emb_ctrl` (with `emb_err_log` and `emb_plane_status`) | 2de9f70 | 1.4 | 494.8 | 0 | 11.4 | 566.0 | 48.0 | 13% | 16,518 | 0 | 0 | 1.60 |
| `emb_dequeue_seq` | e2bd109 | 1.3 | 178.8 | 0 | 10.7 | 450.7 | 26.0 | 49% | 18,879 | 0 | 0 | 38.4 |
| `emb_egress_sched` (one port) | 4a4d40d | 1.2 | 192.9 | 0 | 14.0 | 445.7 | 25.8 | 47% | 22,826 | 0 | 0 | 9.31 |
| `emb_stats` at 4 ports (reduced size) | 52eeab8 | 1.1 | 813.2 | 0 | 35.4 | 1,548.4 | 70.3 | 47% | 46,418 | 0 | 0 | 12.0 |

Every unit in the table but the slice meets setup and hold at both corners
with no DRC error. The slice, laid out again on 2026-12-23 from commit
7abfdf5 with the RTL of version 1.4 and its new `weight_i` share, in about 45
minutes with three router threads beside CI, misses setup at the slow corner
by 64.5 ps (TNS -243.1 ps) on the same kind of path as its synthesis row,
from the shared-budget inputs through the issue step to `grant_o`, and has
no DRC error. Its version 1.3 layout (commit 8de1828, 1.3 budgets) had
+12.4 ps (see Known issues). The column Port budgets gives the constraints of the run: 1.4 for the
rule above, 1.3 for the same rule before the slice's `weight_i` had its
share, 1.2 before the slice's `plane_fence_i` had its share (both are ports
that only the slice has), and 1.1 for the earlier constraints,
with a fifth of the cycle on every port, a minimum input delay of 130 ps from
the ideal clock edge and no minimum output delay. The control block, whose
registers the wait weight adds to, was laid out again on 2026-12-23 from
commit 2de9f70, which has the RTL of version 1.4, in about an hour with two
router threads beside synthesis, coverage and CI. The slice, the multicast
scheduler and the dequeue sequencer, whose RTL single-plane operation
changed, were laid out again on 2026-12-22 from commits 8de1828 and e2bd109,
which have this version's RTL, each with two router threads beside other
jobs, and so was the control block from e2bd109, whose first start was
stopped in detailed routing when the machine ran out of memory beside a
whole-core synthesis. The engines and the egress scheduler changed only in a
lint sink of the new configuration field, which synthesis removes, so their
1.2 layouts stand. The eight units with 1.2 budgets were laid out on
2026-12-22 from commits 07b7d34 and 4a4d40d, which have the RTL of version
1.2 (4a4d40d adds the hold repair margin of 15 ps, which the slice and the
ingress port did not have). Each took 20 to 45 minutes with two router
threads beside other jobs. Their setup slack at the slow corner is lower
than with the earlier budgets, because the ports of paths that cross two
unit boundaries now leave each unit only its share of the cycle: the slice
by 89.8 ps, the engine by 655.1 ps, the credit unit by 1,099.6 ps, the
multicast scheduler by 476.1 ps, the ingress port by 187.7 ps, the
dequeue sequencer by 232.8 ps (these figures compare the 1.2 layouts with
those of version 1.1), the egress scheduler by 628.7 ps and the
control block by 384.8 ps. The first run of the control block, without the
hold margin, missed hold at the fast corner by 3.2 ps on an output
(`cfg_o[2]`, launched 16 ps earlier in the tree than the reference
flip-flop), and the second, with it, met. The statistics unit was not laid
out again with the 1.2 budgets, so its row is from version 1.1 (see Known issues). The dies of
the multicast scheduler and the control block are sized for their pins
(4,494 and 3,588 pins, `CORE_UTILIZATION` 11 and 10).

The statistics unit is laid out at 4 ports, the largest port count that the
core supports under `PNR_CELL_LIMIT`, because at 8 ports it is 89,507 cells.
Its counters are per port (45,324 cells after the flow's synthesis at 4
ports). It was laid out on 2026-12-22 from commit 52eeab8, which has the
release RTL, in 1 hour 47 minutes with two router threads, and its detailed
routing peaked at 13.9 GB. An earlier layout at 3 ports had +872.2 ps.

The other units have no finished layout:

| Unit | Cells after synthesis | Status |
| --- | --- | --- |
| `emb_voq_buffer` | 26,831 and 40 macros | a miss. With the 1.2 budgets (commit ed161a4) it passed placement, clock tree synthesis and global routing: after global routing setup is -177.1 ps at the slow corner (TNS -1,439 ps) and hold +15.0 ps at the fast corner after 585 hold buffers. The worst path runs from `row_data_i` through the row's SECDED encoder to a cell bank macro's write data. The clock tree puts 16 delay buffers ahead of the registers to balance them with the macros, so the flip-flop that the port delays are referenced to sees the clock 905 ps after the edge against 665 ps at the macros, and an input path into a macro loses that 240 ps of skew. Its detailed routing does not fit beside other jobs: two starts were stopped in the first iteration when the machine ran short of memory, at 20.5 GB with four threads and at 17.0 GB with one. It has no DRC count or power. Earlier runs with the 1.1 budgets reached -1.5 ps setup after global routing |
| `emb_crossbar` | 36,240 at 8 ports, 9,825 at 4 | a miss. With the 1.2 budgets (commit 01fdf3f, 8 ports, and 72d0838, 4 ports) hold no longer needs thousands of buffers per input: at 8 ports 3,236 hold buffers after clock tree synthesis, and after global routing setup +1,368.2 ps and hold -1.5 ps; at 4 ports 338 hold buffers, and after global routing setup +1,655.9 ps and no hold violation. At 8 ports its detailed routing does not fit in memory: it reached 15.6 GB at a tenth of its first iteration with two threads and 13.0 GB with one, still rising, and earlier passed 24 GB with four. At 4 ports it peaked at 9.6 GB with two threads and left 11,809 violations after its first iteration and 4,538 after its second, and was stopped 44 minutes in, during its third, when the machine ran short of memory beside other jobs. It has no DRC count or power |
| `emb_egress_buffer` | 45,589 and 6 macros | a miss. With the 1.3 budgets (commit e827f82, one router thread, alone on the machine) it passed placement and stopped in clock tree synthesis: after the tree was built, 1,461 endpoints missed hold, nearly all of them write-data pins of the bank macros, worst -203.3 ps and TNS -129,737 ps against the 15 ps margin, because the tree reaches the macros about 200 ps after the row registers that feed them and the macro's Liberty asks 50 ps of hold. Hold repair stopped at the flow's buffer limit after 10,022 buffers with -92.3 ps left (TNS -18,854 ps), so routing was not reached. The run took 13 minutes and peaked at 1.3 GB. With the 1.1 budgets its one finished run passed global routing with hold repaired to +0.006 ps, and its detailed routing peaked at 21.2 GB with four threads and was stopped with 1,950 violations after its third iteration |

The input buffer and egress buffer runs were made on 2026-12-21 and
2026-12-22 with the 1.1 budgets. Their RTL has changed since only in
comments and in the egress buffer's new flush output, and they were not laid
out again for this version (see Known issues). The whole core at
8 ports (about 1.16 million cells and 336 RAM macros) is not laid out on
this machine.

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
testbench, `test-top-mutant` (a list of top-level tests on the 8-port build),
`test-top-case-NAME` (the one top-level test `NAME` on the 8-port build)
or a proof. Each test also runs on the unchanged tree first, and a test that
fails there fails the run. The rows come from three draws with `shuf`, each
committed before its first run: `M01` to `M33` over every unit, `M85` to
`M88` over the output flush unit, and `M89` to `M118` over the eleven files
that had no rows or were written after the first draw (see the test plan).
The faults of the proofs (`M70` to `M72`, `M77` to `M84`, `M119` to `M122`,
`M126`)
were chosen by hand, one or more per proof, and `M123` to `M125` and `M127`
put the faults of first-draw rows whose lines were rewritten on the lines
that now do their jobs. `M128` to `M130` were chosen by hand for the
registered credit check and pause mask, each against the top-level test
written for it: every reader takes the credit check unregistered
(`credit_check_horizon`), every reader takes the pause mask unregistered,
and the fence copies load a cycle late (both `pause_flush_phases`).

A proof row runs the proof itself where it finishes in a few minutes
(`formal-secded`, `formal-flush-hold`, `formal-diag-step`,
`formal-class-rotation`, `formal-service-bound`). For the others it runs a bounded check from reset
of the same harness and assertions, deep enough to reach its fault:
`formal-valid-matching-bmc` (30 cycles), `formal-emm-bmc` (30 cycles),
`formal-conservation-bmc` (8 cycles of the input buffer, 24 of the egress
buffer, with SECDED) and `formal-order-bmc` (22, 24 and 4 cycles of the input
buffer, egress buffer and crossbar). A proof row counts as killed only with
a counterexample. A failed induction step, a time limit or an unreached cover
leaves it undecided, which fails the run.

Results of `make mutants` on version 1.4, on 2026-12-23: the CI run below
on commit 711eeef for `M01` to `M153`, and a run of `M154` to `M160` on their
own (`run.sh ... M154 ... M160`). Of the 120 rows, 105 are in play and every
one is accounted for:

| Result | Rows |
| --- | --- |
| Killed by its test | 99 |
| Proved equivalent | 4 (`M08` and `M92` by eqy, which only change what an assertion reads; `M131` and `M135` by sequential checks from reset, see the test plan) |
| Survived, waived | 2 (`M31`, equivalent from reset, and `M02`, reasons in the table) |
| Line gone after a rewrite, not in play | 14 (`M01`, `M03`, `M07`, `M10`, `M11`, `M24`, `M29`, `M30`, `M33`, `M103`, `M120`, `M121`, `M123`, `M126`) |
| Does not build, not in play | 1 (`M90`, which writes `'0` to a field of an enumerated type) |

`M131` to `M142` are the rows of single-plane operation and `M143` to
`M153` those of the wait weight, each set drawn over its feature's new
lines (see the test plan). `M153` survived its first run against the wait
tests and runs against `random_uniform_full`, which kills it. The wait
weight moved seven earlier rows' lines more than the 50 lines that
`run.sh` searches, or rewrote them (`M01`, `M10`, `M30`, `M120`, `M121`,
`M123`, `M126`), so CI counted them as line gone. `M154` to `M160` put the
same faults on the lines that now hold that text or do that job, each
against the test of the row it replaces.

The proof rows, with the step of the counterexample each gave:

| Row | Test | Counterexample |
| --- | --- | --- |
| `M70` | `formal-valid-matching-bmc` | `a_valid_matching`, step 27 |
| `M71` | `formal-emm-bmc` | `a_emm` of engine 1, step 26 |
| `M72` | `formal-diag-step` | `a_top_moves`, step 28 |
| `M77` | `formal-secded` | a correction flag of the 512-bit width |
| `M78` | `formal-flush-hold` | `a_start_outside_hold`, step 4 |
| `M80` | `formal-conservation-bmc` | `a_freed_push` of the egress buffer, step 21 |
| `M81` | `formal-order-bmc` | `a_committed_head` of the input buffer, step 20 |
| `M82` | `formal-order-bmc` | `a_first_in_turn` of the egress buffer, step 22 |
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
parallel make, the six fast proofs and `make mutants`. Measured on
2026-12-23 on a fresh clone of commit 711eeef with an empty HOME, pinned to
two CPUs (`taskset -c 6,7`, so `nproc` gives two jobs), while a whole-core
synthesis, two layouts, coverage and planted-fault runs shared the machine's
other six CPUs and its memory:

| Step | Time |
| --- | --- |
| Lint, elab and test | 2,315 s, passed |
| Fast proofs | 129 s, passed |
| Planted faults (every row, proofs included) | 3,326 s, passed |
| Total | 5,770 s (96 minutes), passed |

That is over the 75-minute limit for two CPUs. The same steps took 3,970 s
on 2026-12-22 for version 1.3 under the same kind of load, and the landing
CI of version 1.3 ran them in 1,554 s. Version 1.4 adds ten 32-port tests
(about 280 s of CPU), eleven planted-fault rows that each rebuild the slice,
and the seven rows added after this run (`M154` to `M160`), which were not
in it. How much of the rise is the load beside it was not measured, and
`.ci/run` was not run again on an idle machine or on the final commit (see
Known issues).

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

Measured by `make coverage COVERAGE_32=0 JOBS=2` on 2026-12-23 with
Verilator 5.052, on commit f778d1d, whose RTL is that of this release. The
32-port build was left out to save its hour of build and runs, so the runs
are every top-level test on the 8-port build (134 runs), the lean list on
the 8-port build without multicast, statistics and SECDED (10 runs) and the
unit testbenches at their small sizes, all passing. A point is one place in
an RTL source, hit when any run hit it. Excluded points are listed with their
reasons in `dv/coverage/line_exclusions.txt` and in the test plan, and the
report fails on an unhit point that no entry names. In that run the report
stopped on exclusions whose lines the wait weight had moved in the package,
the control block, the request builder and the egress scheduler. Those
entries were moved to the lines that now hold their text, entries were added
for two assertion helpers of the slice, and the report was run again on the
same merged data.

| Unit | Lines | Branches | Excluded | Raw | Covered |
| --- | --- | --- | --- | --- | --- |
| `emb_cioq` | 2/2 | 10/10 | 0 | 100.0% | 100.0% |
| `emb_crossbar` | 31/31 | 9/10 | 1 | 97.6% | 100.0% |
| `emb_ctrl` | 22/22 | 96/101 | 5 | 95.9% | 100.0% |
| `emb_dequeue_seq` | 15/15 | 69/69 | 0 | 100.0% | 100.0% |
| `emb_egress_buffer` | 28/44 | 113/114 | 17 | 89.2% | 100.0% |
| `emb_egress_flush` | 3/3 | 9/9 | 0 | 100.0% | 100.0% |
| `emb_egress_sched` | 16/18 | 48/49 | 3 | 95.5% | 100.0% |
| `emb_err_log` | 15/15 | 39/39 | 0 | 100.0% | 100.0% |
| `emb_fifo` | 2/2 | 13/13 | 0 | 100.0% | 100.0% |
| `emb_ingress_port` | 16/16 | 69/69 | 0 | 100.0% | 100.0% |
| `emb_match_engine` | 96/96 | 116/122 | 6 | 97.2% | 100.0% |
| `emb_mcast_sched` | 36/36 | 58/64 | 6 | 94.0% | 100.0% |
| `emb_pkg` | 4/10 | 2/5 | 9 | 40.0% | 100.0% |
| `emb_plane_status` | 5/5 | 12/12 | 0 | 100.0% | 100.0% |
| `emb_rb_credit` | 30/30 | 24/30 | 6 | 90.0% | 100.0% |
| `emb_rb_slice` | 49/49 | 113/117 | 4 | 97.6% | 100.0% |
| `emb_request_builder` | 23/23 | 21/30 | 9 | 83.0% | 100.0% |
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
| All units | | | 91 | 94.4% | 100.0% |

The target is 90% of the line and branch points of every unit. The raw
figures of `emb_pkg`, `emb_secded_enc`, `emb_secded_dec`, `emb_stats`,
`emb_request_builder` and `emb_egress_buffer` sit below it because of
constant functions that run only at elaboration, `if` arms whose only
statement is `return` (which Verilator does not count), blocks that
Verilator counts only before reset, and assertion helpers that are set only
when their assertion fails.

Port toggles, both edges of every bit of every port but `clk_i`: 8,618 of
8,618 points at 8 ports, none excluded.

| Functional covergroup | Bins hit | Missing bins and reason |
| --- | --- | --- |
| Band by iteration of every accept | 51/53 | Band 5 in iterations 6 and 7, reached only at 32 ports in the earlier run |
| Diagonal pair accepted in the first top-band iteration | 1/1 | |
| Band by class of every issue | 29/29 | |
| Multicast copies by residue and by plane | 24/34 | The fanouts of 9 to 32 copies, which need more than 8 ports |
| Credits left in each bank by cells moved | 27/27 | |
| Both engines on a queue of one and of two cells | 2/2 | |
| Promoted bit set and cleared in one cycle | 1/1 | |
| Deficit carried over, strict class over the group | 2/2 | |
| Commit in every cycle of each engine's run | 32/32 | |
| Error kind by memory by port position | 54/54 | |
| Input flush with a cell in reception, transfers in flight, a multicast residue, and reset | 4/4 | |
| Output flush with a cell in transmission, a residue, an arrival in the flush, and reset | 4/4 | |
| Pause raised and released in every phase, egress and ingress | 44/44 | |
| Every change of the plane fence | 6/6 | |
| Cells issued with a plane fenced, by plane, input bank and kind | 14/14 | |
| Beat discarded on each plane | 2/2 | |
| Every wait band of a request or issue | 5/5 | |
| Weight switch in each direction, with and without cells moved at the boundary | 8/8 | |
| Sweep and phase-0 issue on one queue under wait, queue emptied or not | 2/2 | |
| Sweep and enqueue notice on one queue under wait, band set or kept | 2/2 | |
| All | 314/326 (96.3%) | |

The tests and the report took 469 s, and the whole run about 11 minutes of
wall time with `JOBS=2` on CPUs shared with synthesis, layout and mutants,
builds included. `make coverage` runs outside CI, because it does not fit
CI's budget for two CPUs beside the other checks.

## Known issues

The known issues, each with its reason and the test, proof or run that shows
it, are listed in `doc/release_notes.rst`. None of them corrupts data or
hangs the core. The misses are the slice's own synthesis row at 32 ports
under the shared port budgets (-127 ps before placement) and the layouts of
the input buffer, the crossbar and the egress buffer. Some units keep
layouts made with the earlier port budgets (see Layout).
