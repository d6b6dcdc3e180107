// Top-level test environment

#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "emb_cioq_regs.h"
#include "emb_model.h"
#include "traffic.h"

#ifdef EMB_WITH_RTL
#include "dut.h"
#endif

// Build options of the core under test, 1 unless the build says otherwise
#ifndef EMB_MCAST_EN
#define EMB_MCAST_EN 1
#endif
#ifndef EMB_STATS_EN
#define EMB_STATS_EN 1
#endif
#ifndef EMB_ECC_EN
#define EMB_ECC_EN 1
#endif

namespace tb {

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Env;

// Fail the test for a port index outside the build (defined with Env)
[[noreturn]] void port_out_of_range(const Env& env, const std::string& what, int port);

// Per-port vector whose index is checked against the build. A test that names a port beyond
// the build then fails with that port's number instead of reading past the end.
template <typename T>
class PortVector {
 public:
  void attach(const Env* env, std::string what, int ports, const T& value) {
    env_ = env;
    what_ = std::move(what);
    values_.assign(static_cast<size_t>(ports), value);
  }
  T& operator[](int port) {
    check(port);
    return values_[static_cast<size_t>(port)];
  }
  const T& operator[](int port) const {
    check(port);
    return values_[static_cast<size_t>(port)];
  }
  int size() const { return static_cast<int>(values_.size()); }
  auto begin() { return values_.begin(); }
  auto end() { return values_.end(); }
  auto begin() const { return values_.begin(); }
  auto end() const { return values_.end(); }

 private:
  void check(int port) const {
    if (port < 0 || port >= size()) port_out_of_range(*env_, what_, port);
  }

  const Env* env_ = nullptr;
  std::string what_;
  std::vector<T> values_;
};

// Register map
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kBuild = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kSlot = 0x00C;
constexpr uint16_t kIrqStatus = 0x014;
constexpr uint16_t kIrqEnable = 0x018;
constexpr uint16_t kFlushPorts = 0x01C;
constexpr uint16_t kErrLog = 0x020;
constexpr uint16_t kErrAddr = 0x024;
constexpr uint16_t kErrSyndrome = 0x028;
constexpr uint16_t kFlushOutputs = 0x02C;
constexpr uint16_t kPlaneStatus = 0x030;
constexpr uint16_t kThreshCount = 0x100;
constexpr uint16_t kThresh0 = 0x104;
constexpr uint16_t kCaps = 0x114;
constexpr uint16_t kAdmitShift = 0x118;
constexpr uint16_t kCreditReserve = 0x11C;
constexpr uint16_t kXoffLevel = 0x120;
constexpr uint16_t kXonLevel = 0x124;
constexpr uint16_t kAgeLimit = 0x128;
constexpr uint16_t kEgressMode = 0x12C;
constexpr uint16_t kQuantum = 0x130;
constexpr uint16_t kPlaneFence = 0x134;
constexpr uint16_t kWeight = 0x138;
constexpr uint16_t kWaitThresh0 = 0x13C;
constexpr uint16_t kStatPort = emb::kRegStatPort;
constexpr uint16_t kStatWindow = emb::kRegStatWindow;
constexpr uint16_t kActive = 0x100;  // offset from a shadow register to its active copy
constexpr uint16_t kDrop = 0x400;
constexpr uint16_t kDropStride = 0x20;
constexpr uint16_t kDropFlush = 0x1C;  // offset in a port's DROP block
constexpr uint16_t kPortDisable = emb::kRegPortDisable;
constexpr uint16_t kPortDiscard = EMB_CIOQ_PORT_DISCARD_OFFSET;
constexpr uint16_t kPortInDrained = EMB_CIOQ_PORT_IN_DRAINED_OFFSET;
constexpr uint16_t kPortOutDrained = EMB_CIOQ_PORT_OUT_DRAINED_OFFSET;
constexpr uint16_t kDisabledDrop = emb::kRegDisabledDrop;
constexpr uint16_t kDisabledDropStride = emb::kDisabledDropStride;
constexpr uint16_t kFencedBeats = 0x900;
constexpr uint16_t kFencedBeatsStride = 0x8;
}  // namespace reg

struct Options {
  std::string test;
  uint64_t seed = 1;
  int num_ports = 32;
  bool model_only = false;
  bool verbose = false;
  bool check_power_up = false;
  bool mcast_en = EMB_MCAST_EN != 0;
  bool stats_en = EMB_STATS_EN != 0;
  bool ecc_en = EMB_ECC_EN != 0;
  int slots = -1;
  int warmup = -1;
  double load = -1;
  double gap = -1;
  double backpressure = -1;
  std::string targets_out;
  int argc = 0;
  char** argv = nullptr;
};

// Record of a well-formed cell the core should deliver
struct Expected {
  CellDesc desc;
  uint64_t last_beat_cycle = 0;
  bool dropped = false;
  uint32_t dest_map = 0;   // multicast destinations still expected, 0 for unicast
  uint32_t bitmap = 0;     // multicast bitmap as sent, which the cell carries
  uint32_t delivered = 0;  // multicast copies delivered so far
  uint32_t disabled = 0;   // PORT_DISABLE in the cycle its beat 0 was accepted
  int64_t first_beat_cycle = -1;  // beat 0 accepted
};

// Bytes of a multicast cell: the unicast bytes of desc with type 1, the bitmap and a new CRC
Cell make_multicast_cell(const CellDesc& desc, uint32_t bitmap, int num_ports);

constexpr int kApbWaitBound = 32;
constexpr int kInputBankCells = 512;  // cells per input bank of the builds under test
constexpr int kEgressBankCells = 64;
constexpr int kLinkBits = 9 + 10;  // next cell of the sublist and its arrival stamp

// A valid beat forced onto the crossbar's output for one plane at one output
struct BeatForce {
  int output = 0;
  int plane = 0;
  bool sop = false;
  bool first = false;
  bool poison = false;
  int bank = 0;
  int cls = 0;
  emb::Beat data{};
};

// A change of the active plane fence, copied at the end of a phase-7 cycle
struct FenceChange {
  int64_t copy_cycle;
  int from;
  int to;
};

struct Delivery {
  uint64_t id;
  int input;
  int output;
  uint64_t last_beat_cycle;
  uint64_t first_beat_cycle;
  bool multicast = false;
};

class Env {
 public:
  explicit Env(const Options& options);

  // Cycle control. cycle() counts cycles since reset and is -1 in reset.
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t bound, const std::string& what);
  void reset(int cycles = 4);
  // Reset with a write whose setup phase is the last cycle of internal reset and whose access phase
  // is cycle 0. Returns pslverr_o of its access phase.
  bool reset_with_write(uint16_t addr, uint32_t data, int cycles = 4);
  void run_to_phase(int phase);

  // Stimulus. send() and send_multicast() queue one cell and return its id. A multicast cell is
  // well formed (type 1, bitmap in bytes 4 to 7, valid CRC), and the scoreboard expects one copy
  // on every port of its bitmap, in order per (input, class, output).
  uint64_t send(int input, int output, int cls, CellKind kind = CellKind::kGood, int beats = 0);
  // A multicast cell of kind kCrc carries its bitmap and a wrong CRC, and is expected nowhere.
  uint64_t send_multicast(int input, uint32_t bitmap, int cls, CellKind kind = CellKind::kGood);
  void start_traffic(const TrafficConfig& config, uint64_t seed);
  void stop_traffic() { generator_.reset(); }
  bool ingress_idle() const;
  void drain(uint64_t bound);

  // Register access, blocking while traffic keeps running. Each call returns after the access and
  // waits out pready_o low (6 cycles on a window read) for at most kApbWaitBound cycles. pready_o
  // is compared with the model in every access phase. commit() writes CTRL.COMMIT and waits until
  // it applies.
  //
  // IRQ_STATUS, FLUSH_PORTS and the error log are set within 4 cycles, so the model marks a bit
  // unsure from its event until 5 cycles after it (egress rows until 10 cycles after the cell
  // start plus 2 per row). Those reads, irq_o and irq_fatal_o are compared only where the model
  // is sure, and a clear written while a bit is unsure leaves it unsure until the next event or
  // clear. Read them after the events settle to check them in full.
  uint32_t apb_read(uint16_t addr, bool* error = nullptr);
  // A read that drives write strobes and data, which the core must ignore
  uint32_t apb_read_strobed(uint16_t addr, uint8_t strobe, uint32_t data, bool* error = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  void commit();
  // A write made by the master when it is free, without blocking the test. Blocking accesses wait
  // for the writes queued before them.
  void post_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  bool writes_posted() const { return !posted_.empty(); }
  void check_drop_counters();
  // Statistics. read_stat() selects the port, reads the low then the high word of a 48-bit
  // clear-on-read counter and adds the value to stat_sum(). read_selected_stat() does the same
  // for the port that select_stat_port() wrote last, to read several counters of one port.
  // check_stat_counters() reads every counter and compares each sum with the model's total.
  // Counters 20 to 23 and 26 to 31 may count up to 24 cycles late, so read them with the core
  // idle.
  uint64_t read_stat(int port, int index);
  void select_stat_port(int port);
  uint64_t read_selected_stat(int port, int index);
  uint64_t stat_sum(int port, int index) const { return stat_sum_[port][index]; }
  void check_stat_counters();
  const emb::Model& model() const { return model_; }

  // Errors and flushes, in builds with SECDED. Each call returns false when the word is not where
  // it needs to be. flips are bit positions in the stored word {P, C, D}, data bits first: one bit
  // is a corrected error and two are uncorrectable. The RTL build flips bits in the RAM arrays
  // through public_flat_rw (a cell is found by scanning its bank for row 0) and checks the stored
  // code against emb::secded. The model then predicts every read.
  //
  // inject_cell_error flips a row (0 to 3) of a cell in its input bank, from its last row written
  // until its last transfer reads it. inject_egress_error flips a row of the copy queued at an
  // output, from y+20 until the copy starts. inject_link_error needs a successor: the cell is
  // linked and not issued, and a later cell of its queue in the same bank is already linked, so
  // the entry is read at the pop of the cell. The model predicts the resulting flush itself.
  // inject_fanout_error flips the bitmap of a multicast cell that is allocated and not yet
  // linked. Multicast link refills are not predicted, so inject those uncorrectable only.
  // inject_egress_link_error needs the next copy of the class queue behind the copy, and an
  // uncorrectable entry must flush the output by two cycles after the copy starts (the model-only
  // build starts it in that cycle).
  //
  // Which allocation reads a planted free-list word is not specified. A corrected free-list flip
  // therefore opens a window in which the error log, IRQ_STATUS.CORRECTED and the port's
  // corrected-word counter are unknown to the model, and settle_unplaced_errors() closes it once
  // the reads are done. The test then checks those registers itself, and check_stat_counters()
  // requires such a counter to be at least the model's count. Without the core,
  // settle_unplaced_errors() reports one read of the last planted word. An uncorrectable
  // free-list word flushes its input or output, and the model does not predict the ERR_ADDR of
  // that flush.
  //
  // find_cell() gives where a cell sits in its input buffer (cell 0 in the model-only build).
  // egress_link_entry() returns {bank, cell} of the next copy, or -1 without the core.
  bool inject_cell_error(uint64_t id, int row, const std::vector<int>& flips);
  bool inject_egress_error(uint64_t id, int output, int row, const std::vector<int>& flips);
  bool inject_link_error(uint64_t id, const std::vector<int>& flips);
  bool inject_fanout_error(uint64_t id, const std::vector<int>& flips);
  bool inject_free_error(int input, int bank, int position, const std::vector<int>& flips);
  bool inject_egress_free_error(int output, int bank, int position, const std::vector<int>& flips);
  bool inject_egress_link_error(uint64_t id, int output, const std::vector<int>& flips);
  void settle_unplaced_errors();
  bool find_cell(uint64_t id, int* bank, int* cell);
  bool egress_location(uint64_t id, int output, int* bank, int* cell);
  int egress_link_entry(int output, int bank, int cell);
  // Flushes of the model-only build, started in the next cycle
  void start_flush(int input);
  void start_output_flush(int output);

  // Port disable. The harness keeps its own record of PORT_DISABLE from the writes that complete
  // without pslverr_o, each holding from the cycle after its access phase, and takes the value of
  // the cycle of each cell's beat 0 as the one its header check uses. It checks every verdict of
  // the model against that record: a unicast cell for a disabled output and a multicast cell with
  // every output disabled are destination drops, and an accepted multicast cell loses exactly its
  // disabled outputs, each a copy drop of its input and class. It fails a run in which an input
  // accepts a beat 0 in a cycle after one in which its bit was set, because the stop flag is set
  // at the first cell boundary. set_port_disable() writes the register and checks the write.
  void set_port_disable(uint32_t value);
  uint32_t port_disable() const { return disable_now_; }
  PortVector<uint64_t> disabled_dest_drops;                  // cells dropped whole, per input
  PortVector<std::array<uint64_t, emb::kClasses>> copy_drops;  // removed copies, per input and class
  std::unordered_map<uint64_t, uint32_t> removed_copies;     // by id, outputs taken from the fanout
  std::unordered_map<uint64_t, bool> disabled_drop_ids;      // by id, cells dropped whole
  // Copies per output since reset: offered (every bitmap bit of a cell with a verdict), delivered,
  // and each kind of drop or loss. check_conservation() requires them to balance after a drain.
  struct OutputCopies {
    uint64_t offered = 0;
    uint64_t delivered = 0;
    uint64_t removed = 0;
    uint64_t disabled = 0;
    uint64_t admission = 0;
    uint64_t flushed = 0;
    uint64_t lost = 0;
    uint64_t ended = 0;      // cells ended in progress by a discard at their input
    uint64_t discarded = 0;  // copies dropped at this output while it discards
  };
  PortVector<OutputCopies> output_copies;
  void check_conservation();
  // Read counters 32 to 35 of every input and compare them with the copy drops and the model
  void check_copy_drop_stats();

  // Port discard. The harness keeps its own record of PORT_DISCARD as it does of PORT_DISABLE, and
  // port p discards in cycle n when both bits are set in cycle n-1. It fails a run in which the
  // model ends a cell at an input, or drops a copy at an output, in a cycle in which that port does
  // not discard by the record. A cell ended in progress is paired with the model's verdict in its
  // counting cycle n+1, and the driver then sends its remaining beats up to tlast, which belong to
  // no cell. ingress_hold[p] stops the upstream before the given beat of the cell in progress at
  // input p (-1 for none), so that a cell can stay in progress.
  void set_port_discard(uint32_t value);
  uint32_t port_discard() const { return discard_now_; }
  uint32_t discarding(int64_t cycle) const;
  PortVector<int> ingress_hold;
  std::unordered_map<uint64_t, bool> ended_ids;           // by id, cells ended in progress
  std::unordered_map<uint64_t, uint32_t> discarded_copies;  // by id, outputs that dropped a copy
  PortVector<std::array<uint64_t, emb::kClasses>> ended_drops;  // allocated cells ended, per input and class
  uint64_t discarded_cells = 0;  // copies dropped at discarding outputs

  // Drain status. Every read of PORT_IN_DRAINED and PORT_OUT_DRAINED is checked against the rules
  // of the specification that need no model: a bit reads 1 only while its port is disabled and,
  // once read as 1, reads 1 until the port is enabled again. When a read set up in cycle s finds a
  // bit set, no issue step of cycle s-22 or later issued a cell of that input, or a cell or copy to
  // that output, no beat 7 was accepted at that output and no copy was dropped there from cycle
  // s-3 on, and none of these may happen later while the port stays disabled. drained_seen gives
  // the setup cycle of the first such read since the port was last disabled, -1 for none.
  struct DrainSeen {
    int64_t in = -1;
    int64_t out = -1;
  };
  PortVector<DrainSeen> drained_seen;
  uint32_t disabled_at(int64_t cycle) const;
  // Last issue step y of a cell of an input and of a cell or copy to an output, last cycle in which
  // an output had beat 7 of a cell accepted, and last cycle in which it dropped a copy, -1 for none
  int64_t last_issue_from(int port) const { return last_issue_from_.at(port); }
  int64_t last_issue_to(int port) const { return last_issue_to_.at(port); }
  int64_t last_beat7(int port) const { return last_beat7_.at(port); }
  int64_t last_discard_drop(int port) const { return last_discard_drop_.at(port); }
  // Setup cycle of the latest APB access
  int64_t last_setup() const { return apb_setup_cycle_; }

  // Plane fence. plane_fence_input drives plane_fence_i, which a reset loads. The harness keeps
  // its own record of the fence from the PLANE_FENCE and CTRL.COMMIT writes it completes and the
  // copy rule of the specification, and fails a run in which an input drives a valid beat into
  // a plane that every issue step of the 16 cycles before had fenced, or an issue step gives a
  // plane or a count that the fence of its cycle rules out.
  //
  // force_beat() forces one valid beat onto the crossbar's output for a plane at an output in
  // the next cycle, and tells the model. It returns false, forcing nothing, when the model says
  // the plane is in use in that cycle's arrival window, where the outcome is not specified.
  //
  // With fence_churn_period above 0, the master posts a new PLANE_FENCE value and a commit at
  // phase 0 of every slot whose number it divides, when nothing is pending, cycling through
  // plane 0, plane 1 and none; with fence_churn_random it picks a random value (3 among them,
  // which is refused) and commits at random slots with a chance of one in the period.
  bool force_beat(const BeatForce& beat);
  int active_fence() const { return active_fence_; }
  int shadow_fence() const { return shadow_fence_; }
  bool fence_commit_pending() const { return fence_pending_; }
  int issue_fence(int64_t issue_cycle) const;
  uint8_t plane_fence_input = 0;
  int fence_churn_period = 0;
  bool fence_churn_random = false;
  std::vector<FenceChange> fence_changes;
  std::array<uint64_t, 2> plane_beats{};  // input beats seen on each plane, RTL only
  uint64_t plane_valid_now = 0;           // bit 2*i+p of this cycle, RTL only
  uint64_t forced_beats = 0;
  uint64_t fenced_issues = 0;  // issue steps made with a plane fenced

  // Checks. Every cycle the core is compared with the model, issue_xfer and issue_mcast included
  // at each issue_valid, and the first mismatch fails the test.
  [[noreturn]] void fail(const std::string& message) const;
  void check(bool condition, const std::string& message) const {
    if (!condition) fail(message);
  }
  size_t outstanding() const { return pending_count_; }
  int64_t cycle() const { return cycle_; }

  Options options;
  int num_ports;

  // Knobs the tests set directly
  double gap_probability = 0.0;
  int gap_max = 4;
  double backpressure = 0.0;
  int stall_max = 6;
  PortVector<uint8_t> egress_xoff;
  PortVector<int> tready_force;  // -1 random, 0 low, 1 high
  uint64_t watchdog_cycles = 20000;
  bool progress = true;
  int model_apb_wait_max = 0;  // extra wait states of model-only statistics accesses
  // Reads drive new pwdata_i and pstrb_i values in every cycle of their setup and access phases,
  // which the core must ignore, and count those cycles
  bool apb_read_churn = false;
  uint64_t read_churned_cycles = 0;

  // Observations
  std::vector<Delivery> deliveries;
  PortVector<PortVector<uint64_t>> issue_count;  // [input][output] cells issued
  uint64_t issue_pulses = 0;
  uint64_t zero_count_matches = 0;
  uint64_t mcast_copies_issued = 0;
  uint64_t mcast_grants_empty = 0;  // multicast grants that sent nothing
  std::function<void(const emb::CycleOut&)> on_cycle;
  // A second watcher, called after on_cycle, for a test that wraps another test which sets its own
  std::function<void(const emb::CycleOut&)> on_cycle_extra;
  std::map<uint64_t, Expected> expected;  // by id
  std::vector<emb::Arrival> arrivals;  // unicast only, for the ideal switch
  std::vector<uint64_t> arrival_ids;
  uint64_t generated = 0;
  std::function<void(uint64_t id)> on_generate;
  PortVector<std::array<uint64_t, 3>> injected_errors;  // [port] crc, dest, framing
  PortVector<std::array<uint64_t, emb::kClasses>> admission_drops;
  // In the RTL build every flush is read from emb_cioq.flush_start and output_flush_start and
  // passed to the model. A flushed or poisoned cell is taken off the scoreboard, and a flush counts
  // one uncorrectable queue word, logged as the last inject_* call on that port named it.
  std::vector<std::pair<int, int64_t>> flushes;  // (input, D) of every flush
  std::vector<std::pair<int, int64_t>> output_flushes;  // (output, E) of every output flush
  std::unordered_map<uint64_t, bool> input_flush_lost;       // by id
  std::unordered_map<uint64_t, uint32_t> output_flush_lost;  // by id, the outputs that lost a copy
  PortVector<std::array<uint64_t, emb::kClasses>> flush_drops;  // cells dropped at ingress in a flush
  uint64_t lost_cells = 0;                          // copies flushed or poisoned
  uint64_t tuser_cells = 0;                         // cells delivered with tuser

 private:
  struct IngressDriver {
    std::deque<CellDesc> queue;
    Cell cell{};
    int beat = -1;  // beat of queue.front() on the wire, -1 when none started
    int gap = 0;
    bool presenting = false;
    bool ended = false;  // the cell at the front was ended by a discard, its beats belong to no cell
    int64_t beat0 = -1;  // cycle in which beat 0 of the cell at the front was accepted
    std::deque<uint64_t> terminated;  // ids awaiting the model's verdict, oldest first
  };

  struct EgressMonitor {
    Cell cell{};
    int beat = 0;
    uint64_t first_beat_cycle = 0;
    int stall = 0;
    bool held_valid = false;
    emb::Beat held_data{};
    bool held_last = false;
    bool tuser = false;
  };

  void drive(emb::CycleIn& in);
  void compare(const emb::CycleOut& dut, const emb::CycleOut& model);
  void observe(const emb::CycleIn& in, const emb::CycleOut& out);
  void deliver(int port, const Cell& cell, uint64_t first_beat_cycle, bool tuser = false);
  void deliver_multicast(int port, const Cell& cell, uint64_t first_beat_cycle, Expected& record);
  Cell build_cell(const CellDesc& desc) const;
  void hold_apb(emb::CycleIn& in, const emb::CycleOut* dut_out);
  void check_issue(const emb::CycleOut& out);
  void track_fence(const emb::CycleIn& in, const emb::CycleOut& out);
  void count_copies(const Expected& record, uint32_t dest, uint64_t OutputCopies::*field);
  uint64_t pair_verdict(const emb::CellEvent& event);
  void end_cell(const emb::CellEvent& event, uint64_t id, bool good);
  void check_end_cycle(int input, int64_t beat0, int64_t n, const std::string& name) const;
  void check_drained_read(uint16_t addr, int64_t setup, uint32_t value);
  void check_after_drained(int port, bool input, int64_t cycle, const char* what);
  void check_plane_valid(uint64_t bits);
  void churn_fence();
  void take_model_events();
  void on_reset();
  std::string where() const;
  void lose(const emb::CellEvent& event);
  int scan_row0(const std::string& path, uint64_t id);
  void flip_word(const std::string& path, uint32_t address, int data_bits, const std::vector<int>& flips,
                 const char* name = "mem");
  int64_t peek_word(const std::string& path, uint32_t address, int data_bits, const char* name);
  std::string egress_path(int output) const;
  std::string input_path(int input, const std::string& unit, int bank) const;
  void check_flush_cause(uint32_t bits, const std::vector<bool>& planted, const char* kind) const;
  void check_port(int port, const std::string& what) const;

  emb::Model model_;
  emb::CycleIn compare_in_;
#ifdef EMB_WITH_RTL
  std::unique_ptr<Dut> dut_;
#endif
  std::mt19937_64 rng_;
  std::optional<Generator> generator_;
  std::vector<IngressDriver> ingress_;
  std::vector<EgressMonitor> egress_;
  bool rst_n_ = false;
  int high_cycles_ = 0;
  int64_t cycle_ = -1;
  uint64_t total_cycles_ = 0;
  uint64_t next_id_ = 1;
  size_t pending_count_ = 0;
  std::vector<uint64_t> flow_seq_;       // next sequence number per flow
  std::vector<uint64_t> flow_delivered_;  // last delivered sequence per flow, plus one
  std::vector<uint64_t> flow_issued_;
  std::vector<uint64_t> flow_departed_;
  std::unordered_map<uint64_t, uint32_t> multicast_dest_;  // by id, for cells not yet sent
  std::vector<uint64_t> mcast_seq_;        // next sequence per (input, class)
  std::vector<uint64_t> mcast_delivered_;  // last delivered sequence plus one per (input, output, class)
  std::vector<uint64_t> mcast_issued_;     // copies issued per (input, output, class)
  std::vector<uint64_t> mcast_departed_;
  PortVector<std::array<uint64_t, emb::kStatCounters>> stat_sum_;
  int stat_port_ = -1;  // written by select_stat_port(), -1 after reset or another STAT_PORT write
  std::unordered_map<uint64_t, uint64_t> model_id_;    // harness id to model id
  std::unordered_map<uint64_t, uint64_t> harness_id_;  // model id to harness id
  std::vector<bool> flush_request_;                    // model-only flushes for the next cycle
  std::vector<bool> output_flush_request_;
  // Ports with a planted queue-memory error since the start of the run, kept across resets
  // because the RAMs keep their words
  std::vector<bool> input_error_planted_;
  std::vector<bool> output_error_planted_;
  // Data bits of an egress copy flipped uncorrectably, by (output, harness id): expected bytes
  std::map<std::pair<int, uint64_t>, std::vector<int>> corrupt_;
  std::map<std::pair<std::string, uint32_t>, bool> flipped_;  // words already flipped
  // Corrected free-list flips whose reads the model cannot place: (port, memory, last word)
  struct Unplaced {
    int port;
    emb::Memory memory;
    emb::WordError error;
  };
  std::vector<Unplaced> unplaced_;
  bool open_unplaced(int port, emb::Memory memory, const emb::WordError& error);
  std::mt19937_64 wait_rng_{12345};

  // APB master state
  struct ApbOp {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xF;
  };
  std::optional<ApbOp> apb_op_;
  int apb_stage_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
  int apb_wait_ = 0;
  int model_wait_left_ = -1;
  std::deque<ApbOp> posted_;

  // PORT_DISABLE record: the value of this cycle and of the one before
  uint32_t disable_now_ = 0;
  uint32_t disable_prev_ = 0;

  // PORT_DISCARD record, and PORT_DISABLE and PORT_DISCARD of the last cycles by the record
  uint32_t discard_now_ = 0;
  struct PortRecord {
    int64_t cycle;
    uint32_t disable;
    uint32_t discard;
  };
  std::deque<PortRecord> port_history_;
  int64_t apb_setup_cycle_ = -1;
  std::unordered_map<uint64_t, bool> framing_ids_;  // framing errors terminated, awaiting their verdict

  // Last cycles of the events that a drained bit rules out
  std::vector<int64_t> last_issue_from_;
  std::vector<int64_t> last_issue_to_;
  std::vector<int64_t> last_beat7_;
  std::vector<int64_t> last_discard_drop_;

  // Fence record
  int shadow_fence_ = 0;
  int active_fence_ = 0;
  bool fence_pending_ = false;
  int64_t fence_commit_cycle_ = -1;
  std::deque<std::pair<int64_t, int>> issue_fences_;  // (issue cycle, active fence) of recent issues
  int churn_step_ = 0;
  std::mt19937_64 churn_rng_{977};
};

// Print one indented line of a test's progress
void say(const char* format, ...) __attribute__((format(printf, 1, 2)));

// Drain the core, then compare the drop counters with the model and the testbench
void finish(Env& env, uint64_t bound = 40000);

}  // namespace tb
