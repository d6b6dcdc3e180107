# Embrun-CIOQ

Embrun-CIOQ is a combined input/output-queued cell switch core in
SystemVerilog, at version 1.8. It has 32 ports of 98.3 Gb/s (a 256-bit
AXI4-Stream per port at 384 MHz, one 256-byte cell per 8-cycle slot), four
traffic classes, 1,024 cells of virtual output queue buffering per input in two
single-port banks, a banded request-grant-accept scheduler with two engines that
alternate slots, and a data speedup of two over a two-plane crossbar into
two-bank egress buffers.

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

| Document | Location | Contents |
| --- | --- | --- |
| Embrun-CIOQ interface specification | `doc/interface.rst` | Behaviour at the ports and registers, with the cycle of every event |
| Embrun-CIOQ microarchitecture | `doc/microarchitecture.rst` | The units and the signals between them |
| Top-level test plan | `doc/test_plan.rst` | Tests, proofs, coverage and planted faults |
| Design review findings | `doc/design_review.rst` | Each finding with its fix |
| Release notes | `doc/release_notes.rst` | Changes per version, tools, the runs behind the figures and every known issue |
| Synthesis and timing | `syn/README.rst` | Synthesis, layout and gate-level flows and the history of their runs |
| C register header | `sw/emb_cioq_regs.h` | Register offsets and fields |

## Features

- Unicast and multicast cells with CRC-32 header check, destination, framing
  and per-class admission drops, each counted per port and readable over APB.
- Dynamic-threshold admission per class with a programmable power-of-two
  factor, and per-class ingress pause (`ingress_xoff_o`) with XOFF and XON
  levels.
- Virtual output queues per (output, class) and one multicast queue per class
  as per-bank linked sublists, with bank alternation chosen at allocation so
  that every flow leaves in order.
- Committed occupancy per queue and up to four programmable thresholds. An
  engine applies a second band to the pairs held by its own previous matching
  and by the other engine, so that it does not match a queue those matchings
  may drain. Waiting queue heads are promoted into a top band after a
  programmable age limit.
- Two request-grant-accept engines with one grant and one accept pointer per
  band, per-band and total iteration caps, pointer moves dropped for pairs the
  issue finds drained, and a matching issued every slot. A rotating diagonal
  in the first iteration of the top band issues a promoted queue within its
  age limit plus `4 * NUM_PORTS + 3` slots (131 at 32 ports), whatever the
  other queues request, while its class is open and has room for two credits
  at its output. When the output frees its credits one at a time, the
  promoted queues of each class take the last free credit of their class in
  turn, the classes take the last free credit of the shared pool in turn,
  and a second, longer bound holds that depends on the queue's own class
  alone (interface specification, Age promotion and Credit turn).
- A multicast step ahead of each engine with fanout splitting, a residue
  carried to later slots, and a speculative head that looks past grants not
  yet issued. A multicast cell is stored and read once per slot and
  replicated by the crossbar.
- Egress credits per output, bank and class with per-class reserves, a shared
  pool and a total check, and downstream per-class pause (`egress_xoff_i`),
  which the scheduler takes into account once it has been high for a whole
  slot and which each issue reads as its snapshot did.
  Egress scheduling by strict priority and deficit round robin with quanta in
  cells, chosen per class, with full AXI4-Stream backpressure.
- 48-bit statistics counters per port and class of enqueued cells, drops,
  flush drops and disabled-output copy drops at each input, poison and flush
  drops at each output, transmitted cells and memory errors, read through two
  clear-on-read windows.
- SECDED on every memory of the cell and queue paths (input and egress cell
  banks, input link memories and free lists, the multicast fanout RAM, the
  egress link memory and free lists), with corrected errors counted per port.
  An uncorrectable row in an input bank poisons the cell, which is dropped at
  the egress buffer and counted, and its credit returns in the class chosen
  at issue. An uncorrectable egress row sets `m_axis_tuser_o` on the cell's
  last beat.
- Input flush after an uncorrectable link memory, free list or fanout RAM
  word. The input's transfers not yet reading are cancelled with their
  credits, its scheduling state and buffer are reset, its held cells are
  counted as flush drops, and every other port keeps running.
- Output flush after an uncorrectable egress link memory or free-list word.
  The scheduler treats the output as paused in every class for 20 cycles,
  cells issued to it before then are dropped and counted, cells already being
  transmitted finish intact, and its queues, free lists and credits are reset.
  It takes traffic again with no software action.
- Interrupt status with write-1-to-clear and enables (`irq_o`, and
  `irq_fatal_o` for input and output flushes), the flushed inputs and outputs,
  and an error log of the first error with its memory, port, bank, address and
  syndrome.
- Degraded single-plane operation. Software fences one crossbar plane
  (`PLANE_FENCE`, applied at a commit, or `plane_fence_i` from reset on), and
  the core runs on the other plane with one cell per matched pair while both
  egress banks keep filling. Every egress buffer discards, counts
  (`FENCED_BEATS`), logs and flags any beat on a plane out of use, and
  `PLANE_STATUS` gives the active fence and a drained bit with its interrupt.
- Head-of-line wait as an alternative weight. `WEIGHT` selects whether a
  queue's band comes from its committed occupancy or from the wait of its
  committed head, against four wait thresholds in slots (`WAIT_THRESH0` to
  `WAIT_THRESH3`) that share the active threshold count. Promotion, the
  service bound and every proof hold under both weights.
- Run-time port disable with drain. Bit `p` of `PORT_DISABLE` (0x040) takes
  effect without a commit and disables both directions of port `p`. Input
  `p` stops at its next cell boundary, with `s_axis_tready_o` low and every
  class of `ingress_xoff_o` high. No input admits a new cell to output `p`:
  a unicast cell for it is a destination drop, and a multicast cell loses it
  from its fanout, each removed copy counted in `DISABLED_DROP` and in
  statistics counters 32 to 35. Cells already queued are delivered.
  `PORT_IN_DRAINED` (0x048) and `PORT_OUT_DRAINED` (0x04C) tell when each
  direction holds no cell, from exact counts of the multicast copies every
  input still owes every output, and `IRQ_STATUS.PORT_DRAINED` is set when
  both are. `PORT_DISCARD` (0x044) ends a drain that the upstream or
  downstream device holds up: the input ends its cell in progress and
  discards the rest up to `tlast`, and the output becomes a sink that drops
  and counts what reaches it and ignores `egress_xoff_i`.
- Shadow configuration registers applied at a slot boundary after a commit.

## Build options

| Parameter | Default | Meaning |
| --- | --- | --- |
| `NUM_PORTS` | 32 | Ports, a power of two from 2 to 32 |
| `VOQ_CELLS` | 1024 | Cells per input buffer |
| `EGRESS_CELLS` | 128 | Cells per egress buffer |
| `MCAST_EN` | 1 | Multicast queues, scheduler and replication |
| `STATS_EN` | 1 | Statistics counters |
| `ECC_EN` | 1 | SECDED on the cell and queue memories, poisoned cells, input and output flushes and the error log |

Three builds are shipped, each with its own file list.

| File list | Build |
| --- | --- |
| `rtl/emb_cioq.f` | 32 ports, the default build |
| `rtl/emb_cioq_8p.f` | 8 ports |
| `rtl/emb_cioq_8p_lean.f` | 8 ports without multicast, statistics and SECDED (the lean build) |

## Make targets

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds |
| `make elab` | Yosys reads the same three builds and rejects latches, loops and driver faults, and checks at 8 and 32 ports that synthesis keeps every copy of the slot timer, the pause mask and the fence apart |
| `make test` | The unit testbenches, every top-level test against the reference model on the 8-port build, the target measurements and every test whose outcome depends on the port count on the 32-port build (`TOP_32_TESTS`, reasons in the test plan), and a list of them on the lean build |
| `make formal` | SymbiYosys proofs at 4 ports of `dv/formal`, outside CI but for the eight fast proofs. `make formal-NAME` runs one. The bounded check `formal-service-engines` is undecided and runs only on its own (see the known issues) |
| `make mutants` | Runs every planted fault of `dv/mutants/mutants.tsv`, each on a copy of the tree against the smallest test or proof that catches it |
| `make synth` | Synthesis for ASAP7 and static timing at the slow corner, outside CI |
| `make coverage` | Line, branch, port toggle and functional coverage of the top-level tests on the 32-port, 8-port and lean builds and of the unit testbenches, outside CI. `COVERAGE_32=0` leaves out the 32-port build (test plan, section Coverage) |
| `make pnr` | Layout of the units with the OpenROAD flow for ASAP7, each at 8 ports but `emb_stats` and `emb_crossbar` at 4, outside CI. `build/pnr/results.txt` gives each unit's port count and RTL commit and keeps the rows of earlier runs |
| `make gls` | Gate-level checks of the core synthesized in the lean build at 4 ports (`GLS_BUILD=default` and `GLS_PORTS` for others), outside CI: reset from X in Icarus followed by deficit round robin traffic, `random_uniform_moderate` and `random_uniform_full` on three seeds each in Verilator against the reference model, and the same reset and traffic check on a word-level netlist that keeps x, which needs no PDK (`make gls-xprop`) |
| `.ci/run` | The command CI runs (see Tools and continuous integration) |

The test plan (Running the tests) tells you how to run one test, and the
synthesis and timing guide gives the variables of `make synth`, `make pnr` and
`make gls`.

## Tools and continuous integration

You need Verilator 5.040 or newer, slang, Yosys with `read_slang`, SymbiYosys
with the yices and bitwuzla solvers for the proofs, GNU make, g++ and, to speed
up the mutant builds, ccache. `make synth`, `make pnr` and `make gls` also need
`FLOW_HOME` pointing at an OpenROAD flow installation with the ASAP7 platform,
and `make gls` needs Icarus. The release notes (Tools) give the versions the
release was checked with.

`.ci/run` installs make, g++, Python, Perl and ccache when they are missing,
and stops with a message when an EDA tool is missing. It then runs
`make test lint elab` and the eight fast proofs (`formal-secded`,
`formal-flush-hold`, `formal-diag-step`, `formal-class-rotation`,
`formal-plane-isolation`, `formal-band2`, `formal-owed-copies` and
`formal-drain-status`) as one parallel make, and then `make mutants`, which
runs bounded checks of the other proofs' harnesses.

## Measured results

Every figure below is given with the make target that measured it and the
commit of the RTL it read. The release notes (Measured figures of version 1.4)
and the synthesis and timing guide (Results) describe how each run went.

### Targets

The targets are measured on the 32-port build with multicast, statistics,
SECDED and age promotion on at their reset settings, against the reference
model cycle for cycle. Each throughput and latency figure comes from 20,000
slots after 2,000 slots of warm-up of unicast traffic, with classes drawn
uniformly from all four, and is also written to `build/top/targets.txt`.
Delivered over offered is the number of cells that leave during the 20,000
measured slots over the number of cells offered during them. A
target run fails when its figure misses the requirement. The requirements'
targets are those of two-plane operation under the occupancy weight, the reset
weight, so the rows with a plane fenced or under the wait weight (`WEIGHT` 1
with the reset wait thresholds) are for information.

| Figure | Traffic | Measured | Requirement | Status | Target | Commit |
| --- | --- | --- | --- | --- | --- | --- |
| Delivered over offered | Uniform Bernoulli, 95% | 0.9998, no admission drop | at least 0.99, no admission drop | met | `make test` (`test-top`) | bdf4fbd |
| Delivered over offered | Nonuniform, w = 0.6, 95% | 1.0000, no admission drop | at least 0.99, no admission drop | met | `make test` (`test-top`) | bdf4fbd |
| Delivered over offered | Bursty, mean burst 10, 95% | 0.9951, no admission drop | at least 0.99, no admission drop | met | `make test` (`test-top`) | bdf4fbd |
| Mean latency over ideal output-queued switch | Uniform Bernoulli, 80% | 1.182 (77.25 against 65.36 cycles) | at most 1.5 | met | `make test` (`test-top`) | bdf4fbd |
| Queueing delay over ideal | Uniform Bernoulli, 80% | 1.77 (27.25 against 15.36 cycles) | for information | | `make test` (`test-top`) | bdf4fbd |
| Zero-load latency, worst arrival phase | Single cells | 53 cycles | at most 56 cycles | met | `make test` (`test-top`) | bdf4fbd |
| Matchings issued | Every target run | one in every slot | one per slot | met | `make test` (`test-top`) | bdf4fbd |
| Delivered over offered, plane 0 fenced | Uniform Bernoulli, 95% | 0.9998, no admission drop | for information | | `make target-plane-fenced` | 2d14f87 |
| Delivered over offered, plane 0 fenced | Uniform Bernoulli, 50% | 1.0000, no admission drop | for information | | `make target-plane-fenced` | 2d14f87 |
| Delivered over offered, wait weight | Uniform Bernoulli, 95% | 0.9998, no admission drop | for information | | `make target-wait-weight` | 77ef5a1 |
| Delivered over offered, wait weight | Nonuniform, w = 0.6, 95% | 1.0000, no admission drop | for information | | `make target-wait-weight` | 77ef5a1 |
| Delivered over offered, wait weight | Bursty, mean burst 10, 95% | 0.9951, no admission drop | for information | | `make target-wait-weight` | 77ef5a1 |
| Mean latency over ideal, wait weight | Uniform Bernoulli, 80% | 1.217 (79.54 against 65.36 cycles) | for information | | `make target-wait-weight` | 77ef5a1 |

The rows of `make test` were measured on 2026-12-25, and the wait weight runs
issued a matching in every slot. Multicast traffic is run by the `mcast_*` and
`random_mcast_*` tests.

### Formal proofs

The proofs run with SymbiYosys at 4 ports, with 8 input buffer cells and 4
egress buffer cells in the buffer proofs. Each target runs its tasks in turn
on one CPU and stops at the first that does not pass. The run column gives the
commit and date of the run whose depth and time are shown. Commit 2d14f87 has
the RTL of version 1.3, 77ef5a1 that of version 1.4, d78bb16 that of
version 1.5 (103622d has its slice), and f3f9a47 that of version 1.7 with the
first part of port disable. The runs on f3f9a47 shared the machine with
synthesis, gate-level runs and a layout. On commit 85d50a2, which adds the
credit turn, `formal-band2`, `formal-class-rotation`, `formal-diag-step`,
`formal-service-bound` and `formal-valid-matching` passed again. On commit
bdf4fbd, which has the credit turn per output and the new multicast issue
path, `formal-valid-matching` passed again in 453 s. On commit b15fa50,
which has the credit turn per output and class and the pool turn per output
and bank, `formal-band2`, `formal-class-rotation`, `formal-service-bound` and
`formal-valid-matching` passed again, run four at a time beside synthesis
(prove tasks 132 s, 6 s, 41 s and 266 s).

| Target | Property and task | Engine | Depth | Run time | Status | Run |
| --- | --- | --- | --- | --- | --- | --- |
| `formal-valid-matching` | Issued pairs and multicast copies use each input and output once | smtbmc Bitwuzla | unbounded (k-induction, k = 19) | 275 s | passed | f3f9a47, 2026-12-24 |
| `formal-emm` | EMM(k) at every active threshold, caps of at least 4, with free requests whose second band never exceeds the band, so under either weight | smtbmc Bitwuzla | unbounded (k-induction, k = 18) | 65 s | passed | f3f9a47, 2026-12-24 |
| `formal-diag-step` | Steps of the service bound in the engines: diagonal match, pointer moves, masked request, kept work | smtbmc Yices | unbounded (k-induction, k = 20) | 41 s | passed | f3f9a47, 2026-12-24 |
| `formal-class-rotation` | A promoted, eligible class of a pair is issued within four issues of the pair | smtbmc Yices | unbounded (k-induction, k = 2) | 36 s | passed | f3f9a47, 2026-12-24 |
| `formal-credit-turn` | The credit and pool turns in the credit unit: every reader's credit check has its specified form, a take by another input leaves the owner of the class's turn room in its head bank, a take by another class leaves the pool turn's class room in its bank, and both turns hold, pass to the first contender in order and clear as specified, with covers of turns passed or left by an issued, paused, multicast-held and unfunded owner, a pool turn passed between classes and a take beside a pool turn whose class has no credit | smtbmc Bitwuzla | unbounded (k-induction, k = 4) | 287 s (prove 265 s) | passed | 21af2e0, 2026-12-25 |
| `formal-service-bound` | The whole service bound at 4 ports for every age limit (the age limit plus 19 slots), on one request slice with the diagonal step assumed and the class rotation checked again, under both weights | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction, k = 2) | 314 s | passed | f3f9a47, 2026-12-24 |
| `formal-service-engines` (outside `make formal`) | The same bound at age limit 1 (20 slots) with both engines in the harness | smtbmc Yices | 200 cycles (bmc) | over 43 min (2026-12-21, not run again) | undecided at 161 cycles (see the known issues) | 2026-12-21 |
| `formal-secded` | SECDED codec, widths 512, 32, 19, 9, 8, 7, 6, 4 and covers | smtbmc Bitwuzla | unbounded | 35 s | passed | 2d14f87, 2026-12-22 |
| `formal-flush-hold` | Input and output flush units, with covers | abc pdr | unbounded | 4 s | passed | 2d14f87, 2026-12-22 |
| `formal-conservation` | Free plus queued cells is each bank's capacity: input and egress buffers, each with and without SECDED, the egress buffer with the plane fence free at every issue, and covers | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction with lemmas, k = 2); covers 30 and 48 cycles | 280 s | passed | f3f9a47, 2026-12-24 |
| `formal-order` | Each cell of a queue leaves once and after the cells before it: input buffer without multicast, egress buffer with SECDED, its flush and the plane fence free at every issue, crossbar with the bank bit, and covers | smtbmc Bitwuzla (crossbar and covers Yices) | input buffer 32 cycles, egress buffer 40 cycles (bmc), crossbar unbounded (k-induction) | 400 s | passed | f3f9a47, 2026-12-24 |
| `formal-plane-isolation` | No valid beat of a plane out of use in its arrival window reaches an egress bank: every bank write is a real cell's row on its schedule, with the fence free at every issue, with and without SECDED, and covers | smtbmc Bitwuzla (covers Yices) | unbounded (k-induction, k = 2); covers 40 cycles | 79 s | passed | 2d14f87, 2026-12-22 |
| `formal-band2` | The second band never exceeds the band, in both plane modes and both weights, on one request slice | abc pdr (covers Yices) | unbounded | 66 s | passed | f3f9a47, 2026-12-24 |
| `formal-owed-copies` | Owed copies of one input equal an independent record of the remaining fanout per output, never wrap or pass `VOQ_CELLS`, and `owes` and `empty` are their registered non-zero tests, with covers | smtbmc Yices | unbounded (k-induction, k = 12) | 9 s | passed | cd9f5bd, 2026-12-24 |
| `formal-drain-status` | `PORT_IN_DRAINED`, `PORT_OUT_DRAINED`, the drained event and `IRQ_STATUS.PORT_DRAINED` exactly as Drain status states, with covers, and an idle port drained at `a+4` with `irq_o` from `a+7` | smtbmc Yices | unbounded (k-induction, k = 28); idle port 24 cycles (bmc) | 10 s | passed | cd9f5bd, 2026-12-24 |

### Synthesis and timing

`make synth` maps each unit of the default build, with SECDED, at its 32-port
parameters to the ASAP7 RVT cells and RAM macros with Yosys (`read_slang`), and
OpenSTA times it at the slow corner against the 384 MHz clock (2,604 ps) with
no wire load. A port has a fifth of the cycle (521 ps) outside the unit, except
the ports of paths that cross two unit boundaries in one cycle, and the
engine's early matching into the slices, which have their share of one
cycle. The whole core at 8 ports is built flat. The request
builder and the whole core at 32 ports are timed from timing models of their
units, so their figures are approximate. `make synth SYNTH_UNITS=NAME` builds
one row, and the target fails on a row with negative slack. The constraints
charge 20 ps of setup uncertainty for the skew between two units' clock trees
(synthesis and timing guide, Port budgets). Every unit row below was
synthesized against them on 2026-12-24, one or two at a time beside other jobs:
on commit 899de3e, whose RTL is that of version 1.8 with the credit unit's
repair, and again on commit 360bd50 for the units that the later repairs
changed. The credit unit was synthesized again on 2026-12-25 on commit
865af40, which has the credit turn per output and class and the pool turn
per output and bank, and the slice, the multicast scheduler and the request
builder from their models on b15fa50, whose RTL is the same, beside
top-level tests and a layout. Every unit row meets the clock. The two whole-core rows are
from commit f3f9a47 (version 1.7 with the first part of
port disable), before the setup uncertainty, and were not run again.

| Unit | Worst setup slack (ps) | Cells | Area (um2) | RAM macros | Commit |
| --- | --- | --- | --- | --- | --- |
| `emb_ingress_port` | 112 | 4,264 | 632 | 0 | 899de3e |
| `emb_voq_buffer` | 296 | 90,383 | 109,117 | 40 | 899de3e |
| `emb_dequeue_seq` | 223 | 17,116 | 2,651 | 0 | 899de3e |
| `emb_rb_slice` (one of 32 in the request builder) | 221 | 60,191 | 7,003 | 0 | b15fa50 |
| `emb_rb_credit` | 257 | 169,836 | 19,920 | 0 | 865af40 |
| `emb_mcast_sched` | 54 | 146,078 | 16,905 | 0 | b15fa50 |
| `emb_match_engine` (engine A) | 247 | 128,025 | 15,962 | 0 | 899de3e |
| `emb_match_engine_b` (engine B, `ENGINE_ID` 1) | 243 | 128,159 | 16,096 | 0 | 899de3e |
| `emb_crossbar` | 1,946 | 527,254 | 63,245 | 0 | 899de3e |
| `emb_egress_buffer` | 274 | 45,631 | 22,534 | 6 | 899de3e |
| `emb_egress_sched` | 174 | 21,795 | 3,065 | 0 | 360bd50 |
| `emb_ctrl` (with `emb_err_log` and `emb_plane_status`) | 539 | 41,169 | 4,709 | 0 | 360bd50 |
| `emb_port_drain` | 1,687 | 5,085 | 657 | 0 | 899de3e |
| `emb_input_drain` (one of 32) | 1,759 | 2,815 | 423 | 0 | 899de3e |
| `emb_stats` | 1,124 | 383,805 | 54,572 | 0 | 899de3e |
| `emb_request_builder` (32 slices, credit unit and multicast scheduler, from unit models) | 541 | 2,256,921 | 263,916 | 0 | b15fa50 |
| `emb_cioq` at 8 ports (the whole core, flat) | 826 | 1,199,739 | 1,066,352 | 336 | f3f9a47 |
| `emb_cioq` at 32 ports (the whole core, from unit models) | 593 | 8,752,356 | 4,793,350 | 1,472 | f3f9a47 |

The worst slack of each path group of the larger builds, from the runs above,
is given below in ps. Neither whole-core build has a path from input to output.

| Build | reg2reg | in2reg | reg2out | Commit |
| --- | --- | --- | --- | --- |
| `emb_cioq` at 8 ports | +826 | +1,316 | +1,545 | f3f9a47 |
| `emb_cioq` at 32 ports | +593 | +1,355 | +1,545 | f3f9a47 |
| `emb_request_builder` | +1,008 | +541 | +1,120 | b15fa50 |

### Layout

`make pnr` lays out each unit alone with the stock OpenROAD flow for ASAP7, at
8 ports (the statistics unit and the crossbar at 4), as a hardened block of a
hierarchical flow. After routing it times the unit with extracted parasitics
against the 384 MHz clock, setup and hold at the slow (SS) and fast (FF)
corners. Cells exclude fill and tap cells, and the power is the total at SS.
The column Port budgets gives the constraints of the run: 1.5 for the current
rule (synthesis and timing guide, Port budgets), 1.4 before the slice
registered its thresholds, weight and fence, 1.3 before the slice's
`weight_i` had its share, 1.2 before the slice's `plane_fence_i` had its share
(ports that only the slice has), and 1.1 for the earlier constraints, with a
fifth of the cycle on every port, a minimum input delay of 130 ps from the
ideal clock edge and no minimum output delay.
The current constraints charge the skew between two units' clock trees to
setup as 20 ps of clock uncertainty as well as to hold. The rows of
`emb_rb_slice`, `emb_match_engine`, `emb_rb_credit`, `emb_mcast_sched`,
`emb_ctrl` and `emb_egress_sched` were laid out against them. The rows of
`emb_voq_buffer`, `emb_ingress_port`, `emb_dequeue_seq`, `emb_input_drain`,
`emb_port_drain`, `emb_egress_buffer`, `emb_crossbar` and `emb_stats` were
not laid out against the current constraints. They were
timed with the skew charged to hold alone, so each of their setup figures is
20 ps better than the same layout gives now.

| Unit | RTL | Port budgets | Setup WNS, SS (ps) | Setup TNS, SS (ps) | Hold WNS, FF (ps) | Setup WNS, FF (ps) | Hold WNS, SS (ps) | Utilization | Cells | RAM macros | DRC errors | Power (mW) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `emb_rb_slice` (one slice) | b15fa50 | 1.5 | 140.4 | 0 | 10.0 | 460.7 | 39.2 | 47% | 18,357 | 0 | 0 | 1.83 |
| `emb_match_engine` (one of two) | 55935a5 | 1.5 | 211.0 | 0 | 11.2 | 380.4 | 33.9 | 49% | 10,202 | 0 | 0 | 2.16 |
| `emb_rb_credit` | b15fa50 | 1.5 | 295.6 | 0 | 18.4 | 438.0 | 27.1 | 49% | 24,528 | 0 | 0 | 5.56 |
| `emb_mcast_sched` | bdf4fbd | 1.5 | 68.8 | 0 | 6.1 | 414.8 | 29.7 | 11% | 13,409 | 0 | 0 | 1.29 |
| `emb_voq_buffer` (one port) | 8b648ef | 1.5 | -23.3 | -187.7 | 10.1 | 403.8 | 49.7 | 31% | 41,574 | 36 | 0 | 59.7 |
| `emb_ingress_port` (one port) | 2661221 | 1.5 | 134.7 | 0 | 9.6 | 292.8 | 18.4 | 55% | 5,755 | 0 | 0 | 3.07 |
| `emb_ctrl` (with `emb_err_log` and `emb_plane_status`) | 0c22b76 | 1.5 | 488.7 | 0 | 10.6 | 552.0 | 27.9 | 13% | 17,063 | 0 | 0 | 1.58 |
| `emb_dequeue_seq` | f3f9a47 | 1.5 | 140.4 | 0 | 11.3 | 452.1 | 28.0 | 49% | 19,238 | 0 | 0 | 38.3 |
| `emb_egress_sched` (one port) | dbc08e5 | 1.5 | 204.7 | 0 | 10.5 | 443.7 | 32.5 | 47% | 22,817 | 0 | 0 | 9.30 |
| `emb_input_drain` (one input) | 2661221 | 1.5 | 1,670.0 | 0 | 13.2 | 1,893.7 | 21.9 | 51% | 1,069 | 0 | 0 | 0.159 |
| `emb_port_drain` | 97dfedf | 1.5 | 1,706.4 | 0 | 13.4 | 1,916.2 | 22.0 | 44% | 1,601 | 0 | 0 | 0.120 |
| `emb_egress_buffer` (one port) | 2b6ea17 | 1.5 | 61.5 | 0 | 10.3 | 433.0 | 60.4 | 41% | 47,640 | 6 | 0 | 28.0 |
| `emb_crossbar` at 4 ports (reduced size) | 7ce4236 | 1.4 | 1,724.6 | 0 | 7.4 | 1,929.1 | 22.2 | 20% | 16,463 | 0 | 0 | 4.18 |
| `emb_stats` at 4 ports (reduced size) | 52eeab8 | 1.1 | 813.2 | 0 | 35.4 | 1,548.4 | 70.3 | 47% | 46,418 | 0 | 0 | 12.0 |

Every unit in the table routes with no DRC error and meets hold at both
corners. The rows laid out against the setup uncertainty have the RTL of
version 1.8 with its repairs (commit 360bd50). The slice's row also has the
promoted bits and head banks of the credit turns, the credit unit's row has
the credit turn per output and class and the pool turn per output and bank
(both laid out on 2026-12-25, beside other jobs), and the multicast scheduler's row its held inputs and the
issue path of commit bdf4fbd. The commits in their
rows differ from those only in `syn/`, the testbenches and the documents.
The rows with commits 2661221 and 97dfedf have the RTL of version
1.8 (those commits change only the layout configuration and its notes). The
egress buffer and the statistics unit, which version 1.8 also changed, keep
layouts of earlier RTL. All but the input buffer meet setup. The input buffer misses setup
at the slow corner by 23.3 ps on the write data of a free list's RAM, which
was then driven through logic from `alloc_req_i`. Every pin of those RAMs
now comes from a register, and the pop selects among registers. The two
layouts since were stopped in detailed routing. After global routing the
latest misses setup by 316.5 ps on the row path from `row_data_next_i`
through the row's SECDED encoder, which is mostly wire from the input pins
(second table, and release notes, Known issues).
The egress buffer's layout buffers its macro clock wires after clock tree
synthesis (`syn/pnr/emb_egress_buffer/cts_macro_clock.tcl`). The
crossbar at 8 ports has no finished layout, and the whole core at 8 ports
(about 1.16 million cells and 336 RAM macros) is not laid out on this
machine.

| Unit | Cells after synthesis | Port budgets | RTL | Furthest step | Figures there |
| --- | --- | --- | --- | --- | --- |
| `emb_crossbar` at 8 ports | 36,240 | 1.2 | 01fdf3f | detailed routing, stopped at a tenth of its first iteration | after global routing setup +1,368.2 ps, hold -1.5 ps |
| `emb_voq_buffer` (one port) | 29,135 | 1.5 | 49de185 | detailed routing, stopped at 60% of its first iteration (21.2 GB, four threads) | after global routing setup -68.1 ps at SS, one endpoint (`pop_output_i` to `pop_addr_o`), no free-list RAM pin failing |
| `emb_voq_buffer` (one port) | 31,112 | 1.5 | c79abd3 | detailed routing, stopped at the start of its first iteration (14.1 GB, four threads) | after global routing setup -316.5 ps at SS (TNS -1,615.4 ps), 11 endpoints, worst from `row_data_next_i` through the row's SECDED encoder; the pop path meets (+0.8 ps) and no free-list RAM pin fails |

### Gate-level simulation

`make gls` synthesizes the whole core with the script of `make synth`, in the
lean build at 4 ports unless `GLS_BUILD` and `GLS_PORTS` say otherwise. The
reset check runs the netlist in Icarus from X in every flip-flop and RAM word,
and every control output must leave reset known and at the value the
interface specification gives it. The traffic check runs the harness and the
reference model in Verilator on the netlist and compares every output and
issued matching with the model in every cycle, on `random_uniform_moderate`
(50% load, 5% egress backpressure) and `random_uniform_full` (full load, 10%
egress backpressure), seeds 1 to 3, each 500 slots of unicast traffic on
every port and then drained. The two builds below were run on 2026-12-24 on
the RTL of commit f3f9a47 (version 1.7 with the first part of port disable),
with two build jobs and beside synthesis, a layout and a `.ci/run`
measurement, and each passed the reset check and 6 of 6 runs: `make gls`
(lean, 4 ports) and `make gls GLS_BUILD=default GLS_PORTS=4` (multicast,
statistics and SECDED). The default build at 2 ports last ran on commit
88103b9 (version 1.6) and passed there. On the RTL of version 1.8 (commit
ad19169) `make gls` (lean, 4 ports) passed 6 of 6 runs and the reset check,
with synthesis taking 7 min 8 s for 351,747 cells. Its reset check first
failed on the `ID` value that its testbench expects, which still named
version 1.7, and passed once that constant was updated. The default build
was not run on version 1.8.

The reset check also drives traffic with classes in the deficit round robin
group, and both Icarus builds fail on a floating input of the core. The RTL
of the credit turn per output (commit bdf4fbd) was checked on 2026-12-25 on
the lean 4-port netlist (353,507 cells) with `make gls JOBS=3`, beside a
`.ci/run` measurement and top-level tests: the reset check passed,
delivering all 32 cells by cycle 396, the traffic check passed 6 of 6 runs,
and the reset check on the netlist that keeps x (`make gls-xprop`) passed.
The whole target took 1,627 s. The RTL of the credit turn per output and
class and the pool turn per output and bank (commit b15fa50) was checked the
same way on 2026-12-25 on the lean 4-port netlist (353,404 cells), on CPUs of
its own beside a `.ci/run`: the reset check passed, delivering all 32 cells
by cycle 396, the traffic check passed 6 of 6 runs, and the reset check on
the netlist that keeps x passed. The whole target took about 40 minutes. The
last two columns below give those runs. The default build, which holds the
multicast scheduler, was last run as gates on commit f3f9a47 and not on this
RTL.

| Step | Lean, 4 ports (f3f9a47) | Default, 4 ports (f3f9a47) | Lean, 4 ports (bdf4fbd) | Lean, 4 ports (b15fa50) |
| --- | --- | --- | --- | --- |
| Synthesis (Yosys) | 5 min 49 s, 1.57 GB: 343,812 cells, 64,769 flip-flops, 152 RAM macros | 15 min 18 s, 2.77 GB: 705,608 cells, 114,949 flip-flops, 160 RAM macros | 7 min 38 s, 1.60 GB: 353,507 cells | 10 min 40 s, 1.58 GB: 353,404 cells |
| Compile (Icarus 13) | 38 s, 3.71 GB | 1 min 3 s, 7.30 GB | 39 s, 3.83 GB | 54 s, 3.82 GB |
| Reset from X (Icarus 13) | 42 s, 1.41 GB, passed | 57 s, 2.74 GB, passed | 1 min 56 s, 1.45 GB, passed with traffic | 2 min 43 s, 1.45 GB, passed with traffic |
| Netlist as plain logic (Yosys) | 2 min 7 s, 4.26 GB | 3 min 29 s, 8.51 GB | 2 min 15 s, 4.44 GB | 2 min 49 s, 4.42 GB |
| Build of harness, model and netlist (Verilator 5.052) | 7 min 3 s, 4.33 GB, 2 jobs | 16 min 13 s, 8.93 GB, 2 jobs | 8 min 11 s, 4.57 GB, 3 jobs | 9 min 55 s, 4.49 GB, 3 jobs |
| Six runs (Verilator 5.052) | 5 s, 6 of 6 passed | 12 s, 6 of 6 passed | 8 s, 6 of 6 passed | 17 s, 6 of 6 passed |
| Reset check on the netlist that keeps x (Yosys and Icarus 13) | not yet in the target | not yet in the target | 6 min 1 s (word-level synthesis 29 s, Icarus compile 5 min 31 s, run 21 s), passed | 11 min 23 s (word-level synthesis 56 s, Icarus compile 9 min 45 s, run 42 s), passed |

Not checked: timing (the simulation has zero delay and no SDF), the 8-port
and 32-port builds as gates, multicast traffic on the netlist (the default
netlist holds the multicast logic, but both tests send unicast cells), port
disable on the netlist (neither test writes `PORT_DISABLE`), and the
platform's own RAM models.

### Planted faults

`make mutants` runs every planted fault of `dv/mutants/mutants.tsv`, each on
its own copy of the tree, against the smallest check that catches it. Each
test also runs on the unchanged tree first, and a test that fails there fails
the run. A proof row counts as killed only with a counterexample. A failed
induction step, a time limit or an unreached cover leaves it undecided, which
fails the run. The results below are from the measured run of `.ci/run` on
commit a3a9fe8 on 2026-12-26 (CI run time).
Of the 203 rows, 139 are in play and every one is accounted for. `M185` to `M192` carry the faults of rows whose lines
version 1.7 and the first part of port disable moved more than 50 lines or
rewrote, and `M193` to `M205` those of rows that the rest of port disable
moved or rewrote. `M206` to `M217` were drawn over the lines of port disable,
`M218`, `M219` and `M228` carry the faults of rows whose lines the repairs
after version 1.8 moved or rewrote, `M220` to `M227` were drawn over the
repairs' lines, `M229` to `M236` over the lines of the credit turn, `M237`
carries the fault of `M127`, whose assertion the credit turn rewrote, and
`M238` to `M245` were drawn over the lines of the credit turn per output,
and `M246` to `M253` over those of the credit turn per output and class and
the pool turn per output and bank (test plan, Planted faults).

| Result | Rows |
| --- | --- |
| Killed by its test | 133 |
| Proved equivalent | 5 (`M185`, `M92` and `M239` by eqy, which only change what an assertion reads; `M131` and `M135` by sequential checks from reset, see the test plan) |
| Survived, waived | 1 (`M193`, the fault of `M31`, equivalent from reset, reason in the table) |
| Line gone after a rewrite or split, not in play | 64 (`M01`, `M02`, `M03`, `M07`, `M08`, `M10`, `M11`, `M12`, `M16`, `M17`, `M18`, `M20`, `M24`, `M27`, `M29`, `M30`, `M31`, `M32`, `M33`, `M72`, `M81`, `M82`, `M84`, `M89`, `M90`, `M103`, `M107`, `M108`, `M109`, `M110`, `M111`, `M113`, `M114`, `M115`, `M119`, `M120`, `M121`, `M122`, `M123`, `M126`, `M127`, `M130`, `M132`, `M133`, `M134`, `M136`, `M142`, `M143`, `M145`, `M147`, `M148`, `M151`, `M153`, `M159`, `M225`, `M227`, `M231`, `M232`, `M233`, `M234`, `M235`, `M238`, `M241`, `M242`) |

The proof rows, each killed again in that run, with the step of the
counterexample each gave in the run on commit 67ddf1c:

| Row | Test | Counterexample |
| --- | --- | --- |
| `M70` | `formal-valid-matching-bmc` | `a_valid_matching`, step 27 |
| `M71` | `formal-emm-bmc` | `a_emm` of engine 1, step 26 |
| `M77` | `formal-secded` | a correction flag of the 512-bit width |
| `M78` | `formal-flush-hold` | `a_start_outside_hold`, step 4 |
| `M80` | `formal-conservation-bmc` | `a_freed_push` of the egress buffer, step 21 |
| `M194` (the fault of `M82`) | `formal-order-bmc` | `a_first_in_turn` of the egress buffer, step 22 (run on commit ad19169) |
| `M83` | `formal-order-bmc` | `a_no_invented_copy` of the crossbar, step 3 |
| `M157` | `formal-class-rotation` | `a_rotation_distance`, step 19 |
| `M160` | `formal-service-bound` | `a_stamp`, the proof's promotion step, step 11 |
| `M167` | `formal-diag-step` | `a_top_moves`, step 28 |
| `M168` | `formal-diag-step` | `a_diag_step`, step 12 |
| `M169` | `formal-valid-matching-bmc` | `a_run_state_1` of the engine pair, step 10 |
| `M183` | `formal-order-bmc` | `a_committed_head` of the input buffer, step 20 |
| `M184` | `formal-conservation-bmc` | `a_conservation_0` of the input buffer, step 5 |

### CI run time

Measured on 2026-12-26 on a fresh clone of commit a3a9fe8 with an empty HOME,
pinned to two CPUs of the machine. For its first 25 minutes a 32-port test
build and three one-CPU test runs used other CPUs beside it, and nothing
else ran after that.

| Step | Time |
| --- | --- |
| Lint, elab, test and the eight fast proofs, in one make | 8,611 s, passed |
| Planted faults (every row, proofs included), the rest of the run | 5,828 s, passed |
| Total | 14,439 s (240.7 minutes) |

That is over the 100-minute limit for two CPUs (known issues). The same
machine ran slower that day than on 2026-12-25, when a run of commit 77ffa9f
with nothing else running took 3,180 s and 2,941 s for the two steps
(102.0 minutes). The 32-port test binary of commit bfc4a9b ran
`zero_load_latency` on one CPU in 17 s on the afternoon of 2026-12-25 and in
24.1 s that night. The four 32-port target runs took
841 s to 1,269 s each in the run above.

The credit turn per output and class and the pool turn per output and bank
add three top-level tests (two of them on the 32-port build, 52 s and 56 s
in the run above) and eight planted-fault rows, and take four rows out of play. They
also slow a loaded 32-port run. On one CPU each, side by side, `target_uniform`
with 4,000 measured slots took 270 s on this RTL and 240 s on that of commit
bfc4a9b, about 12% more. Lightly loaded runs showed no clear difference
(`zero_load_latency` took 25.4 s against 24.1 s, and `random_uniform_moderate`
25.0 s against 28.8 s).

Most of the planted-fault time is builds of copies and the proofs behind
proof rows, whose unchanged-tree baselines alone took 651 s
(`formal-service-bound`) and 623 s (`formal-valid-matching-bmc`) in the run
above. The reads of the statistics counters, each with six wait states, are
still most of a 32-port run that reads back every counter.

Each top-level run is stopped by a wall-clock limit of one hour, which only
catches a process that hangs outside simulated time (the testbench's cycle
watchdog catches a stuck core). Two of the target runs above took longer
than the 900 s limit that the script had before.

### Coverage

Measured by `make coverage JOBS=3` on 2026-12-23 with Verilator 5.052, on
commit ffa1e2b. The runs are every top-level test but the four 20,000-slot
target measurements on the 32-port build (130 runs), every top-level test on
the 8-port build (134 runs), the lean list on the lean build (10 runs) and the
unit testbenches at their small sizes, all passing; they took 16 minutes. The
report step first failed on an exclusion of `emb_rb_slice` that no longer
matched an unhit point (the request builder's unit testbench now reaches that
arm) and on the new `emb_crc32`'s constant function; the stale exclusion was
removed, the function's three points were excluded with their reason, and the
report step was run again on the same merged data. The target is 90% of the
line and branch points of every unit, after the exclusions that
`dv/coverage/line_exclusions.txt` and the test plan list with their reasons.

| Unit | Lines | Branches | Excluded | Raw | Covered |
| --- | --- | --- | --- | --- | --- |
| `emb_cioq` | 2/2 | 10/10 | 0 | 100.0% | 100.0% |
| `emb_crc32` | 0/3 | none | 3 | 0.0% | 100.0% |
| `emb_crossbar` | 31/31 | 9/10 | 1 | 97.6% | 100.0% |
| `emb_ctrl` | 22/22 | 96/101 | 5 | 95.9% | 100.0% |
| `emb_dequeue_seq` | 16/16 | 71/71 | 0 | 100.0% | 100.0% |
| `emb_egress_buffer` | 22/36 | 93/94 | 15 | 88.5% | 100.0% |
| `emb_egress_flush` | 3/3 | 9/9 | 0 | 100.0% | 100.0% |
| `emb_egress_link_check` | 2/4 | 2/2 | 2 | 66.7% | 100.0% |
| `emb_egress_read` | 4/4 | 18/18 | 0 | 100.0% | 100.0% |
| `emb_egress_sched` | 16/18 | 48/49 | 3 | 95.5% | 100.0% |
| `emb_err_log` | 15/15 | 39/39 | 0 | 100.0% | 100.0% |
| `emb_fifo` | 2/2 | 13/13 | 0 | 100.0% | 100.0% |
| `emb_ingress_port` | 16/16 | 67/67 | 0 | 100.0% | 100.0% |
| `emb_match_arbiters` | 13/13 | 6/6 | 0 | 100.0% | 100.0% |
| `emb_match_engine` | 57/57 | 79/84 | 5 | 96.5% | 100.0% |
| `emb_match_pointers` | 33/33 | 42/43 | 1 | 98.7% | 100.0% |
| `emb_mcast_sched` | 36/36 | 58/64 | 6 | 94.0% | 100.0% |
| `emb_pkg` | 4/10 | 2/5 | 9 | 40.0% | 100.0% |
| `emb_plane_status` | 5/5 | 12/12 | 0 | 100.0% | 100.0% |
| `emb_rb_credit` | 30/30 | 24/30 | 6 | 90.0% | 100.0% |
| `emb_rb_slice` | 50/50 | 116/119 | 3 | 98.2% | 100.0% |
| `emb_request_builder` | 24/24 | 23/32 | 9 | 83.9% | 100.0% |
| `emb_reset_sync` | 2/2 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_rf_1r1w` | 1/1 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_rr_arbiter` | 4/4 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_secded_dec` | 6/8 | 6/6 | 2 | 85.7% | 100.0% |
| `emb_secded_enc` | 2/4 | none | 2 | 50.0% | 100.0% |
| `emb_slot_copy` | 1/1 | 8/8 | 0 | 100.0% | 100.0% |
| `emb_sram_sp` | 2/2 | 5/5 | 0 | 100.0% | 100.0% |
| `emb_stats` | 16/17 | 50/68 | 19 | 77.6% | 100.0% |
| `emb_voq_banks` | 7/7 | 26/26 | 0 | 100.0% | 100.0% |
| `emb_voq_buffer` | 2/2 | 4/4 | 0 | 100.0% | 100.0% |
| `emb_voq_flush` | 6/6 | 13/13 | 0 | 100.0% | 100.0% |
| `emb_voq_free_list` | 7/7 | 26/27 | 1 | 97.1% | 100.0% |
| `emb_voq_link_step` | 3/3 | 8/8 | 0 | 100.0% | 100.0% |
| `emb_voq_mcast_window` | 15/15 | 38/38 | 0 | 100.0% | 100.0% |
| `emb_voq_occupancy` | 3/3 | 7/7 | 0 | 100.0% | 100.0% |
| `emb_voq_queues` | 18/18 | 57/58 | 1 | 98.7% | 100.0% |
| All units | | | 93 | 94.5% | 100.0% |

Port toggles, both edges of every bit of every port but `clk_i`, hit 33,914 of
33,914 points at 32 ports, none excluded.

| Functional covergroup | Bins hit | Missing bins and reason |
| --- | --- | --- |
| Band by iteration of every accept | 53/53 | |
| Diagonal pair accepted in the first top-band iteration | 1/1 | |
| Band by class of every issue | 29/29 | |
| Multicast copies by residue and by plane | 34/34 | |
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
| All | 326/326 (100.0%) | |

The units that version 1.8 changed or added were measured again by `make
coverage COVERAGE_32=0 JOBS=2` on 2026-12-24 on commit b598e49, without the
32-port build: every 8-port test (168 runs), the lean list (21 runs) and the
unit testbenches, all passing. Every unit meets the target after its
exclusions (95.0% raw, 100.0% covered over all units of those builds).

| Unit | Lines | Branches | Excluded | Raw | Covered |
| --- | --- | --- | --- | --- | --- |
| `emb_ctrl` | 26/26 | 109/114 | 5 | 96.4% | 100.0% |
| `emb_egress_buffer` | 26/40 | 104/105 | 15 | 89.7% | 100.0% |
| `emb_egress_sched` | 17/19 | 50/51 | 3 | 95.7% | 100.0% |
| `emb_err_log` | 15/15 | 39/39 | 0 | 100.0% | 100.0% |
| `emb_ingress_port` | 26/26 | 95/95 | 0 | 100.0% | 100.0% |
| `emb_input_drain` | 6/8 | 16/16 | 2 | 91.7% | 100.0% |
| `emb_port_drain` | 12/12 | 22/22 | 0 | 100.0% | 100.0% |
| `emb_voq_queues` | 25/25 | 72/73 | 1 | 99.0% | 100.0% |

The units that the credit turn per output and class and the pool turn per
output and bank changed were measured again by `make coverage COVERAGE_32=0
JOBS=3` on 2026-12-25 on commit 642276f, whose report step read the
exclusions of commit 6033700, without the 32-port build: every 8-port test
(192 runs), the lean list (33 runs) and the unit testbenches, all passing.
Every unit meets the target after its exclusions (94.8% raw, 100.0% covered
over all units of those builds). The covergroup of the credit turn hit 12 of
12 bins. Of the 389 functional bins, 13 were not hit on these builds: 12
need more than 8 ports (multicast fanouts of 9 or more, band-5 iterations 6
and 7), and one is the bin of an output whose class queues are the last
condition of its drain, which no test reaches.

| Unit | Lines | Branches | Excluded | Raw | Covered |
| --- | --- | --- | --- | --- | --- |
| `emb_mcast_sched` | 37/37 | 58/64 | 6 | 94.1% | 100.0% |
| `emb_rb_credit` | 99/99 | 76/94 | 18 | 90.7% | 100.0% |
| `emb_rb_slice` | 58/58 | 134/136 | 2 | 99.0% | 100.0% |
| `emb_request_builder` | 36/36 | 33/42 | 9 | 88.5% | 100.0% |

| Functional covergroup of port disable (commit b598e49) | Bins hit | Missing bins and reason |
| --- | --- | --- |
| Stop flag set and cleared in each input state | 6/7 | set at the `tlast` that ends a discard after a missing `tlast`: no test then |
| Header check against disabled outputs and removed copies counted | 4/4 | |
| Cell ended by a discard at the input in each state | 2/4 | cancelled by an earlier flush, and allocated as a flush starts: no test then |
| Discard meeting a `tlast` | 2/3 | a discard after a missing `tlast` taken over: no test then |
| Arriving and held cells dropped at a sink, by class | 14/14 | |
| Owed count to zero by issue, release and flush reset | 3/3 | |
| Input drained bit by the last condition to hold | 4/4 | |
| Output drained bit by the last condition to hold | 6/6 | |
| Enable with neither, one or both drained bits set | 3/3 | |
| `PORT_DRAINED` set, set as an enable applies, or not set | 2/3 | not set because the enable took effect at the edge that set the second bit: no test then |
| All groups of those builds | 360/377 | the 12 bins that only the 32-port build reaches, and the five above |

The tests `discard_missing_tlast`, `drain_enable_edge`, `discard_after_flush`
and `discard_flush_same_cycle` were written afterwards for the five missing
bins and pass, but coverage was not measured again with them.

## Known issues

The known issues, each with its reason and the test, proof or run that shows
it, are listed in the release notes, section Known issues. None of them
corrupts data or hangs the core. The input buffer's layout misses: on its current RTL it was stopped in detailed
routing, and after global routing 11 endpoints miss setup, worst by 316.5 ps,
on the row path from `row_data_next_i` through the row's SECDED encoder.
Eight of the fourteen layout rows were not laid out against the 20 ps setup
uncertainty of the current constraints, so each of them has that much less
setup slack than it shows, and some units keep layouts of earlier RTL (see
Layout). The whole core was not
synthesized again on version 1.8 or since.
The last measured `.ci/run` on two CPUs took 240.7 minutes, over its
100-minute limit, on a day when the machine ran slower than for the run
of 102.0 minutes before it (see CI run time).
