// Request builder unit testbench

#include <algorithm>
#include <array>
#include <bit>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "Vemb_request_builder.h"
#include "Vemb_request_builder___024root.h"
#include "rb_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

#ifndef TB_PORTS
#define TB_PORTS 4
#endif

namespace {

constexpr int kPorts = TB_PORTS;
constexpr int kVoqCells = 1024;
constexpr int kEgressCells = 128;
constexpr int kBandW = 3;
constexpr int kXferW = 13;
constexpr int kEnqW = 10;
constexpr int kCreditW = 4;
constexpr int kCancelW = 35;
constexpr int kFlushCycles = 8;
constexpr int kHeadStampW = 18;
constexpr int kOccW = 11;
constexpr int kCreditFieldW = 7;
constexpr int kAgeW = 10;
constexpr int kMcastWindow = 3;
constexpr int kMcastCellW = 34;
constexpr int kMcastXferW = 70;

// Fields of emb_pkg::cfg_t, from the least significant end
constexpr int kWaitThreshLsb = 0;
constexpr int kWeightLsb = kWaitThreshLsb + 4 * kAgeW;
constexpr int kFenceLsb = kWeightLsb + 1;
constexpr int kQuantumLsb = kFenceLsb + 2;
constexpr int kStrictLsb = kQuantumLsb + 4 * 8;
constexpr int kAgeLimitLsb = kStrictLsb + 4;
constexpr int kXonLsb = kAgeLimitLsb + kAgeW;
constexpr int kXoffLsb = kXonLsb + kOccW;
constexpr int kReserveLsb = kXoffLsb + kOccW;
constexpr int kAdmitLsb = kReserveLsb + 4 * kCreditFieldW;
constexpr int kTotalCapLsb = kAdmitLsb + 16;
constexpr int kBandCapLsb = kTotalCapLsb + 4;
constexpr int kThreshLsb = kBandCapLsb + 4;
constexpr int kThreshCountLsb = kThreshLsb + 4 * kOccW;

// Fields of emb_pkg::slot_time_t, from the least significant end
constexpr int kPhaseW = 3;
constexpr int kSlotW = 16;
constexpr int kPortW = 5;
constexpr int kTimeSlotLsb = kPhaseW;
constexpr int kTimeDiagLsb = kTimeSlotLsb + kSlotW;
constexpr int kTimeIssueLsb = kTimeDiagLsb + kPortW;
constexpr int kTimeW = kTimeIssueLsb + 1;

// Read and write bit fields of Verilator signals of any width
template <class T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(signal) >> lsb) & ((uint64_t{1} << width) - 1);
  } else {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return value;
  }
}

template <class T>
void set_bits(T& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t mask = ((uint64_t{1} << width) - 1) << lsb;
    signal = static_cast<T>((static_cast<uint64_t>(signal) & ~mask) | ((value << lsb) & mask));
  } else {
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      uint32_t m = 1u << (bit % 32);
      if ((value >> b) & 1) {
        signal[bit / 32] |= m;
      } else {
        signal[bit / 32] &= ~m;
      }
    }
  }
}

template <class T>
void clear(T& signal) {
  if constexpr (std::is_integral_v<T>) {
    signal = 0;
  } else {
    for (size_t w = 0; w < sizeof(signal) / sizeof(uint32_t); w++) signal[w] = 0;
  }
}

// Command line, passed to every context so +verilator+rand+reset+2 applies
int g_argc = 0;
char** g_argv = nullptr;

// Stamp of a unicast queue's new head, as the input buffer sends it
struct HeadStamp {
  bool valid = false;
  uint64_t due = 0;
  int output = 0;
  int cls = 0;
  int stamp = 0;
};

class Bench {
 public:
  explicit Bench(const std::string& name)
      : name_(name), model_(kPorts, kEgressCells) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(g_argc, g_argv);
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    dut_ = std::make_unique<Vemb_request_builder>(context_.get());
    in_.enq.resize(kPorts);
    in_.credit.resize(kPorts);
    in_.drop.resize(kPorts);
    in_.cancel.resize(kPorts);
    in_.flush.assign(kPorts, false);
    in_.pause.assign(kPorts, {false, false, false, false});
    in_.fence.assign(kPorts, false);
    in_.fence_next.assign(kPorts, false);
    in_.credit_reset.assign(kPorts, false);
    in_.match.assign(kPorts, -1);
    in_.mcast_held.assign(kPorts, false);
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    // Write the coverage data to EMB_COVERAGE_DIR, one file per bench
    static int bench_count = 0;
    const char* directory = std::getenv("EMB_COVERAGE_DIR");
    context_->coveragep()->write(std::string(directory ? directory : ".") + "/unit." + std::to_string(getpid()) + "." +
                              std::to_string(bench_count++) + ".dat");
#endif
  }

  rb::Model& model() { return model_; }
  rb::Inputs& in() { return in_; }

  // Next state of the active set, as the control block presents it. It becomes in().cfg at the
  // next clock edge, which the design's copies of it follow.
  rb::Config& next_cfg() { return cfg_next_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t slot() const { return cycle_ / 8; }
  int phase() const { return static_cast<int>(cycle_ % 8); }
  int errors() const { return errors_; }
  const std::vector<rb::Xfer>& last_xfer() const { return last_xfer_; }

  void fail(const std::string& what) {
    if (errors_ < 10) std::printf("  FAIL %s cycle %llu: %s\n", name_.c_str(),
                                  static_cast<unsigned long long>(cycle_), what.c_str());
    errors_++;
  }

  void expect(bool condition, const std::string& what) {
    if (!condition) fail(what);
  }

  // Hold reset for two edges and start counting cycles from 0
  void reset() {
    buffer_.assign(kPorts * kPorts * rb::kClasses, {});
    head_stamp_.assign(kPorts, HeadStamp{});
    flush_left_.assign(kPorts, 0);
    flush_start_.assign(kPorts, -100);
    in_.flush.assign(kPorts, false);
    in_.cfg = rb::Config{};
    cfg_next_ = in_.cfg;

    // The registered pause and the output flush are low in reset, as in the core
    in_.pause.assign(kPorts, {false, false, false, false});
    in_.fence.assign(kPorts, false);
    in_.fence_next.assign(kPorts, false);
    fence_next_q_.assign(kPorts, false);
    sent_cycle_ = -100;
    sent_xfer_.assign(kPorts, rb::Xfer{});
    window_.assign(kPorts * rb::kClasses, {});
    due_copies_.clear();
    held_.clear();
    in_.mcast_held.assign(kPorts, false);
    copies_issued_.assign(kPorts, 0);
    announced_ = false;
    handed_over_ = false;
    dut_->rst_ni = 0;
    drive();
    for (int k = 0; k < 2; k++) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
    }
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    cycle_ = 0;
    expect_valid_ = false;
    have_req_ = false;
  }

  // Run one cycle with the inputs in in()
  void step() {
    if (in_.issue) {
      if (!handed_over_ || in_.match != announced_match_) {
        fail("testbench issued a matching that no engine handed over in phase 7");
      }
      announced_ = false;
    }
    if (in_.issue && cycle_ < 16) fail("testbench issued before slot 2");
    flush_inputs();
    cancel_transfers();
    fence_outputs();
    hold_inputs();
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    check_outputs();
    buffer_step();

    // Predict the snapshot from the state of the cycle before it
    if (phase() == 6) {
      model_.requests(in_, expect_req_, expect_req2_);
      have_req_ = true;
    }
    issue_copies();
    expect_valid_ = in_.issue;
    if (in_.issue) {
      issue_fence_ = in_.cfg.plane_fence;
      issue_weight_ = in_.cfg.weight;
    }
    expect_xfer_ = model_.step(in_);
    if (in_.issue) {
      sent_cycle_ = static_cast<int64_t>(cycle_);
      sent_xfer_ = expect_xfer_;
      expect_keep_.assign(kPorts, false);
      for (int i = 0; i < kPorts; i++) expect_keep_[i] = model_.keep(i);
    }

    handed_over_ = phase() == 7 && announced_;

    dut_->clk_i = 1;
    dut_->eval();
    cycle_++;
    in_.cfg = cfg_next_;
    if (context_->errorCount() != assertion_errors_) {
      assertion_errors_ = context_->errorCount();
      fail("assertion fired");
    }

    // Clear one-cycle inputs
    for (auto& e : in_.enq) e = rb::Enq{};
    for (auto& c : in_.credit) c = rb::Credit{};
    for (auto& d : in_.drop) d = {};
    for (auto& x : in_.cancel) x = {};
    for (int i = 0; i < kPorts; i++) {
      if (flush_left_[i] > 0) flush_left_[i]--;
    }
    in_.issue = false;
    in_.match.assign(kPorts, -1);
    in_.credit_reset.assign(kPorts, false);
    in_.copies.clear();
  }

  void run(int cycles) {
    for (int k = 0; k < cycles; k++) step();
  }

  void run_to_phase(int target) {
    while (phase() != target) step();
  }

  void run_slots(int slots) { run(8 * slots); }

  // Hand a matching to the slices in every phase 7 from now on, as the engine that ends its
  // run there does, until a phase 0 issues it
  void announce(const std::vector<int>& match) {
    announced_ = true;
    announced_match_ = match;
  }

  bool handed_over() const { return handed_over_; }

  // Issue the matching handed over in the phase 7 just stepped
  void issue_handed_over() {
    in_.issue = true;
    in_.match = announced_match_;
  }

  // Issue a matching at the next phase 0 and return the transfers seen in phase 1. A test that
  // issues in the phase 0 it stands at announces the matching before the phase 7 ahead of it.
  std::vector<rb::Xfer> issue(const std::vector<int>& match) {
    if (!(handed_over_ && announced_match_ == match)) {
      if (phase() == 0) fail("issue at phase 0 with no matching handed over in the phase 7 before");
      announce(match);
      run_to_phase(7);
      while (cycle_ < 15) run(8);
      step();
    }
    issue_handed_over();
    step();
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    return read_xfer();
  }

  // Request band of a pair in the design, meaningful in phase 7
  int dut_req(int i, int j) const {
    return static_cast<int>(get_bits(dut_->req_band_o, (i * kPorts + j) * kBandW, kBandW));
  }

  // Second request band of a pair in the design, meaningful in phase 7
  int dut_req2(int i, int j) const {
    return static_cast<int>(get_bits(dut_->req_band2_o, (i * kPorts + j) * kBandW, kBandW));
  }

  // Snapshot band the model predicted for a pair
  int model_req(int i, int j) const { return have_req_ ? expect_req_[i * kPorts + j] : 0; }

  // Sum of every credit counter in the design, whatever order Verilator packs them in
  int dut_used_sum() const {
    const auto& used = dut_->rootp->emb_request_builder__DOT__u_credit__DOT__used;
    int sum = 0;
    for (int k = 0; k < kPorts * 2 * rb::kClasses; k++) {
      sum += static_cast<int>(get_bits(used, kCreditFieldW * k, kCreditFieldW));
    }
    return sum;
  }

  uint64_t stamps_sent() const { return stamps_sent_; }

  // Make the next stepped cycle the first of a flush of input i
  void start_flush(int i) {
    flush_left_[i] = kFlushCycles;
    flushes_++;
  }

  bool flushing(int i) const { return flush_left_[i] > 0; }

  // Whether a new flush of input i may start in the next cycle, as the buffer allows
  bool can_flush(int i) const {
    return flush_left_[i] == 0 && static_cast<int64_t>(cycle_) >= flush_start_[i] + kFlushCycles + 1;
  }

  // Credits of the last issue that a cancel may still return, so not returnable by egress
  int fresh(int j, int e, int c) const {
    if (static_cast<int64_t>(cycle_) > sent_cycle_ + 2) return 0;
    int count = 0;
    for (const rb::Xfer& x : sent_xfer_) {
      if (x.count == 0 || x.output != j || x.cls != c) continue;
      if (x.head_bank == e || x.count == 2) count++;
    }
    return count;
  }

  // Show one multicast cell at the head of the window of (input, class), or none
  void set_window(int i, int c, bool valid, int bank, uint32_t dest) {
    window_[i * rb::kClasses + c] = McastCell{valid, bank, dest};
  }

  // Name a multicast grant due at the issue of a cycle. The copies go to the outputs of dest
  // where the class can take a credit in the model at that issue, and the model takes those
  // credits. The step that made the grant, for the engine that issues 16 cycles earlier, holds
  // the input in the eight cycles of that engine's slot.
  void expect_copies(uint64_t cycle, int i, int c, int bank, uint32_t dest) {
    due_copies_.push_back(DueCopy{cycle, i, c, bank, dest});
    held_.push_back({cycle - 16, i});
  }

  // Outputs that the model gave copies at the last issue, per input
  uint32_t copies_issued(int i) const { return copies_issued_[i]; }

  // Outputs of the multicast transfer the design registered for input i
  uint32_t dut_copy_dest(int i) const {
    return static_cast<uint32_t>(get_bits(dut_->mcast_xfer_o, kMcastXferW * i, 32));
  }

  // Send enqueue notices and head stamps of flushing inputs anyway, which the design ignores
  void set_flush_noise(bool on) { flush_noise_ = on; }
  void set_auto_cancel(bool on) { auto_cancel_ = on; }
  uint64_t cancels_sent() const { return cancels_sent_; }
  uint64_t flushes() const { return flushes_; }

 private:
  // Pack a configuration into the design's cfg_t
  template <class T>
  static void pack_cfg(T& signal, const rb::Config& cfg) {
    clear(signal);
    set_bits(signal, kThreshCountLsb, 3, cfg.thresh_count);
    for (int k = 0; k < rb::kMaxThresh; k++) {
      set_bits(signal, kThreshLsb + kOccW * k, kOccW, cfg.thresh[k]);
    }
    set_bits(signal, kBandCapLsb, 4, 4);
    set_bits(signal, kTotalCapLsb, 4, 8);
    set_bits(signal, kAdmitLsb, 16, 0x3333);
    for (int c = 0; c < rb::kClasses; c++) {
      set_bits(signal, kReserveLsb + kCreditFieldW * c, kCreditFieldW, cfg.reserve[c]);
    }
    set_bits(signal, kXoffLsb, kOccW, 512);
    set_bits(signal, kXonLsb, kOccW, 384);
    set_bits(signal, kAgeLimitLsb, kAgeW, cfg.age_limit);
    set_bits(signal, kStrictLsb, 4, 0xF);
    set_bits(signal, kQuantumLsb, 32, 0x01010101);
    set_bits(signal, kFenceLsb, 2, cfg.plane_fence);
    set_bits(signal, kWeightLsb, 1, cfg.weight);
    for (int k = 0; k < rb::kMaxThresh; k++) {
      set_bits(signal, kWaitThreshLsb + kAgeW * k, kAgeW, cfg.wait_thresh[k]);
    }
  }

  // Inputs held by a multicast grant in this cycle
  void hold_inputs() {
    in_.mcast_held.assign(kPorts, false);
    for (const auto& [first, input] : held_) {
      if (cycle_ >= first && cycle_ < first + 8) in_.mcast_held[input] = true;
    }
  }

  // Compare the design's credit turns and pool turns with the model's in every cycle
  void check_turn() {
    const auto& root = *dut_->rootp;
    const auto& owner = root.emb_request_builder__DOT__u_credit__DOT__turn_q;
    const auto& valid = root.emb_request_builder__DOT__u_credit__DOT__turn_valid_q;
    const auto& pool = root.emb_request_builder__DOT__u_credit__DOT__pool_turn_q;
    const auto& pool_valid = root.emb_request_builder__DOT__u_credit__DOT__pool_valid_q;
    constexpr int kTurnW = kPorts > 1 ? std::bit_width(static_cast<unsigned>(kPorts - 1)) : 1;
    const rb::Model& m = model_;
    for (int j = 0; j < kPorts; j++) {
      for (int c = 0; c < rb::kClasses; c++) {
        const int flat = j * rb::kClasses + c;
        bool dut_valid = get_bits(valid, flat, 1) != 0;
        int dut_owner = static_cast<int>(get_bits(owner, kTurnW * flat, kTurnW));
        if (dut_valid != m.turn_valid(j, c) || dut_owner != m.turn(j, c)) {
          char text[160];
          std::snprintf(text, sizeof text, "credit turn of output %d class %d: dut (%d, %d), model (%d, %d)", j, c,
                        dut_owner, dut_valid, m.turn(j, c), m.turn_valid(j, c));
          fail(text);
        }
        if (m.turn_valid(j, c)) turn_cycles_++;
      }
      for (int e = 0; e < rb::kBanks; e++) {
        const int flat = j * rb::kBanks + e;
        bool dut_valid = get_bits(pool_valid, flat, 1) != 0;
        int dut_cls = static_cast<int>(get_bits(pool, 2 * flat, 2));
        if (dut_valid != m.pool_valid(j, e) || dut_cls != m.pool_turn(j, e)) {
          char text[160];
          std::snprintf(text, sizeof text, "pool turn of output %d bank %d: dut (%d, %d), model (%d, %d)", j, e,
                        dut_cls, dut_valid, m.pool_turn(j, e), m.pool_valid(j, e));
          fail(text);
        }
        if (m.pool_valid(j, e)) {
          pool_cycles_++;
          pool_class_cycles_[m.pool_turn(j, e)]++;
        }
      }
    }
  }

  // Compare every reader's copy of the credit check with the model in every cycle: the unicast
  // form for each input and the multicast form for the last reader
  void check_credit_reads() {
    const auto& reads = dut_->rootp->emb_request_builder__DOT__u_credit__DOT__can_take_o;
    const rb::Model& m = model_;
    int faults = 0;
    for (int reader = 0; reader <= kPorts; reader++) {
      for (int j = 0; j < kPorts; j++) {
        for (int e = 0; e < rb::kBanks; e++) {
          for (int c = 0; c < rb::kClasses; c++) {
            const int bit = ((reader * kPorts + j) * rb::kBanks + e) * rb::kClasses + c;
            bool dut = get_bits(reads, bit, 1) != 0;
            bool expected = reader < kPorts ? m.can_take(reader, j, e, c) : m.mcast_can_take(j, e, c);
            if (dut == expected) continue;
            if (faults++ < 2) {
              char text[160];
              std::snprintf(text, sizeof text, "credit check of reader %d, output %d, bank %d, class %d: dut %d, model %d",
                            reader, j, e, c, dut, expected);
              fail(text);
            }
          }
        }
      }
    }
    read_checks_++;
  }

  // Apply the multicast grants due in this cycle to the model's credits
  void issue_copies() {
    if (in_.issue) copies_issued_.assign(kPorts, 0);
    for (auto it = due_copies_.begin(); it != due_copies_.end();) {
      if (it->cycle != cycle_) {
        ++it;
        continue;
      }
      if (!in_.issue) fail("multicast grant due in a cycle with no issue");
      for (int j = 0; j < kPorts; j++) {
        if (((it->dest >> j) & 1u) == 0) continue;
        if (in_.fence[j] || !model_.mcast_can_take(j, it->bank, it->cls)) continue;
        in_.copies.push_back(rb::Copy{j, it->bank, it->cls});
        copies_issued_[it->input] |= 1u << j;
      }
      it = due_copies_.erase(it);
    }
  }

  void drive() {
    pack_cfg(dut_->cfg_i, in_.cfg);
    pack_cfg(dut_->cfg_next_i, cfg_next_);

    dut_->phase_i = phase();
    clear(dut_->mcast_time_i);
    clear(dut_->slice_time_i);
    set_time(dut_->mcast_time_i, 0);
    for (int p = 0; p < kPorts; p++) set_time(dut_->slice_time_i, p);
    clear(dut_->enq_i);
    clear(dut_->head_stamp_i);
    clear(dut_->mcast_window_i);
    for (int i = 0; i < kPorts; i++) {
      for (int c = 0; c < rb::kClasses; c++) {
        const McastCell& cell = window_[i * rb::kClasses + c];
        if (!cell.valid) continue;
        uint64_t value = (uint64_t{1} << 33) | (uint64_t(cell.bank) << 32) | cell.dest;
        set_bits(dut_->mcast_window_i, kMcastCellW * ((i * rb::kClasses + c) * kMcastWindow), kMcastCellW,
                 value);
      }
    }
    clear(dut_->credit_i);
    clear(dut_->drop_credit_i);
    clear(dut_->cancel_i);
    clear(dut_->flush_i);
    clear(dut_->fence_i);
    clear(dut_->fence_next_i);
    clear(dut_->credit_reset_i);
    clear(dut_->pause_i);
    clear(dut_->match_valid_i);
    clear(dut_->match_output_i);
    clear(dut_->match_output_next_i);
    for (int p = 0; p < kPorts; p++) {
      const rb::Enq& e = in_.enq[p];
      uint64_t enq = (uint64_t(e.valid) << 9) | (uint64_t(e.mcast) << 8) | (uint64_t(e.output) << 3) |
                     (uint64_t(e.cls) << 1) | e.bank;
      set_bits(dut_->enq_i, kEnqW * p, kEnqW, e.valid ? enq : 0);
      bool send_stamp = !in_.flush[p] || flush_noise_;
      if (head_stamp_[p].valid && head_stamp_[p].due == cycle_ && send_stamp) {
        const HeadStamp& s = head_stamp_[p];
        uint64_t notice = (uint64_t{1} << 17) | (uint64_t(s.output) << 12) | (uint64_t(s.cls) << 10) | s.stamp;
        set_bits(dut_->head_stamp_i, kHeadStampW * p, kHeadStampW, notice);
      }
      const rb::Credit& r = in_.credit[p];
      uint64_t credit = (uint64_t(r.valid) << 3) | (uint64_t(r.bank) << 2) | r.cls;
      set_bits(dut_->credit_i, kCreditW * p, kCreditW, r.valid ? credit : 0);
      set_bits(dut_->flush_i, p, 1, in_.flush[p]);
      for (int e = 0; e < rb::kBanks; e++) {
        const rb::Credit& d = in_.drop[p][e];
        uint64_t drop = (uint64_t{1} << 3) | (uint64_t(e) << 2) | d.cls;
        set_bits(dut_->drop_credit_i, kCreditW * (2 * p + e), kCreditW, d.valid ? drop : 0);
        const rb::Cancel& x = in_.cancel[p][e];
        uint64_t cancel = (uint64_t{1} << 34) | (uint64_t(x.cls) << 32) | x.dest;
        set_bits(dut_->cancel_i, kCancelW * (2 * p + e), kCancelW, x.valid ? cancel : 0);
      }
      for (int c = 0; c < rb::kClasses; c++) set_bits(dut_->pause_i, 4 * p + c, 1, in_.pause[p][c]);
      set_bits(dut_->fence_i, p, 1, in_.fence[p]);
      set_bits(dut_->fence_next_i, p, 1, in_.fence_next[p]);
      set_bits(dut_->credit_reset_i, p, 1, in_.credit_reset[p]);
      if (in_.match[p] >= 0) {
        set_bits(dut_->match_valid_i, p, 1, 1);
        set_bits(dut_->match_output_i, 5 * p, 5, in_.match[p]);
      }

      // An engine's early result changes in every cycle of its run, and a slice must take it
      // in phase 7 only
      int next = static_cast<int>((cycle_ * 5 + 3 * p) % kPorts);
      if (phase() == 7 && announced_ && announced_match_[p] >= 0) next = announced_match_[p];
      set_bits(dut_->match_output_next_i, 5 * p, 5, next);
    }
    dut_->issue_i = in_.issue;
  }

  // Every unit's copy of the slot timer reads the same as the timer
  template <class T>
  void set_time(T& signal, int index) {
    const int lsb = kTimeW * index;
    set_bits(signal, lsb, kPhaseW, phase());
    set_bits(signal, lsb + kTimeSlotLsb, kSlotW, slot() & 0xFFFF);
    set_bits(signal, lsb + kTimeDiagLsb, kPortW, slot() % kPorts);
    set_bits(signal, lsb + kTimeIssueLsb, 1, in_.issue);
  }

  // Input buffer seen by the request builder: pops in the cycle after an issue, then links, and
  // a head stamp two cycles after a pop that leaves linked cells behind (cycle y+3)
  void buffer_step() {
    const int stamp = static_cast<int>(slot() % rb::kStampRange);
    for (int i = 0; i < kPorts; i++) {
      if (head_stamp_[i].valid && head_stamp_[i].due == cycle_) head_stamp_[i].valid = false;
    }
    buffer_pop();
    for (int i = 0; i < kPorts; i++) {
      const rb::Enq& e = in_.enq[i];
      if (e.valid && !e.mcast && !in_.flush[i]) buffer_[index(i, e.output, e.cls)].push_back(stamp);
    }
  }

  // Pop the issued cells, which does not see a link of the same cycle
  void buffer_pop() {
    if (!dut_->xfer_valid_o) return;
    for (int i = 0; i < kPorts; i++) {
      uint64_t v = get_bits(dut_->xfer_o, kXferW * i, kXferW);
      int count = static_cast<int>((v >> 3) & 3);
      if (count == 0 || in_.flush[i]) continue;
      int output = static_cast<int>((v >> 7) & 31);
      int cls = static_cast<int>((v >> 5) & 3);
      auto& cells = buffer_[index(i, output, cls)];
      if (static_cast<int>(cells.size()) < count) {
        fail("transfer pops more cells than the buffer holds");
        cells.clear();
        continue;
      }
      cells.erase(cells.begin(), cells.begin() + count);
      if (cells.empty()) continue;
      head_stamp_[i] = HeadStamp{true, cycle_ + 2, output, cls, cells.front()};
      stamps_sent_++;
    }
  }

  static int index(int i, int j, int c) { return (i * kPorts + j) * rb::kClasses + c; }

  // Flush level of this cycle. The buffer forgets the input's cells in its first cycle, as
  // far as the request builder can tell, and sends no notice until the flush ends.
  void flush_inputs() {
    for (int i = 0; i < kPorts; i++) {
      in_.flush[i] = flush_left_[i] > 0;
      if (in_.flush[i] && in_.enq[i].valid) {
        if (flush_noise_) {
          flush_notices_++;
        } else {
          in_.enq[i] = rb::Enq{};
        }
      }
      if (flush_left_[i] != kFlushCycles) continue;
      flush_start_[i] = static_cast<int64_t>(cycle_);
      for (int j = 0; j < kPorts; j++)
        for (int c = 0; c < rb::kClasses; c++) buffer_[index(i, j, c)].clear();
    }
  }

  // Each output's flush unit registers its next state, which the test sets in fence_next
  void fence_outputs() {
    in_.fence = fence_next_q_;
    fence_next_q_ = in_.fence_next;
  }

  // The dequeue sequencer cancels a transfer issued in cycle y when the flush of its input
  // starts in y+1 or y+2, and returns its credits in y+2
  void cancel_transfers() {
    if (!auto_cancel_ || static_cast<int64_t>(cycle_) != sent_cycle_ + 2) return;
    for (int i = 0; i < kPorts; i++) {
      const rb::Xfer& x = sent_xfer_[i];
      if (x.count == 0) continue;
      if (flush_start_[i] != sent_cycle_ + 1 && flush_start_[i] != sent_cycle_ + 2) continue;
      in_.cancel[i][x.head_bank] = rb::Cancel{true, x.cls, 1u << x.output};
      if (x.count == 2) in_.cancel[i][1 - x.head_bank] = rb::Cancel{true, x.cls, 1u << x.output};
      cancels_sent_++;
    }
  }

  std::vector<rb::Xfer> read_xfer() const {
    std::vector<rb::Xfer> xfer(kPorts);
    for (int i = 0; i < kPorts; i++) {
      uint64_t v = get_bits(dut_->xfer_o, kXferW * i, kXferW);
      xfer[i].matched = (v >> 12) & 1;
      xfer[i].output = (v >> 7) & 31;
      xfer[i].cls = (v >> 5) & 3;
      xfer[i].count = (v >> 3) & 3;
      xfer[i].head_bank = (v >> 2) & 1;
      xfer[i].plane = v & 3;
    }
    return xfer;
  }

  void check_outputs() {
    check_turn();
    check_credit_reads();
    if (dut_->xfer_valid_o != expect_valid_) fail("xfer_valid_o differs from the model");
    if (expect_valid_ && dut_->xfer_valid_o) {
      last_xfer_ = read_xfer();
      for (int i = 0; i < kPorts; i++) {
        const rb::Xfer& d = last_xfer_[i];
        const rb::Xfer& m = expect_xfer_[i];
        if (!(d == m)) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "xfer input %d: dut m%d o%d c%d n%d h%d p%d, model m%d o%d c%d n%d h%d p%d",
                        i, d.matched, d.output, d.cls, d.count, d.head_bank, d.plane, m.matched,
                        m.output, m.cls, m.count, m.head_bank, m.plane);
          fail(text);
        }
      }
      for (int i = 0; i < kPorts; i++) {
        bool keep = get_bits(dut_->keep_o, i, 1) != 0;
        if (keep != expect_keep_[i]) fail("keep of input " + std::to_string(i) + " differs from the model");
      }
      xfer_checks_++;
      for (const rb::Xfer& m : expect_xfer_) {
        if (m.matched) count_seen_[m.count]++;
        if (m.count >= 1 && issue_fence_ != 0) single_plane_cells_++;
        if (issue_weight_ != 0) wait_cells_ += static_cast<uint64_t>(m.count);
        if (m.count >= 1 && m.plane != m.head_bank) crossed_cells_++;
      }
    }
    if (phase() == 7 && have_req_) {
      for (int i = 0; i < kPorts; i++) {
        for (int j = 0; j < kPorts; j++) {
          int bit = (i * kPorts + j) * kBandW;
          int band = static_cast<int>(get_bits(dut_->req_band_o, bit, kBandW));
          int band2 = static_cast<int>(get_bits(dut_->req_band2_o, bit, kBandW));
          if (band != expect_req_[i * kPorts + j] || band2 != expect_req2_[i * kPorts + j]) {
            char text[160];
            std::snprintf(text, sizeof text, "request %d->%d: dut %d/%d, model %d/%d", i, j, band,
                          band2, expect_req_[i * kPorts + j], expect_req2_[i * kPorts + j]);
            fail(text);
          }
          if (band == rb::kTopBand) top_band_seen_++;
        }
      }
      req_checks_++;
    }
  }

  struct McastCell {
    bool valid = false;
    int bank = 0;
    uint32_t dest = 0;
  };
  struct DueCopy {
    uint64_t cycle = 0;
    int input = 0;
    int cls = 0;
    int bank = 0;
    uint32_t dest = 0;
  };

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_request_builder> dut_;
  rb::Model model_;
  rb::Inputs in_;
  rb::Config cfg_next_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int assertion_errors_ = 0;
  bool have_req_ = false;
  bool expect_valid_ = false;
  std::vector<int> expect_req_;
  std::vector<int> expect_req2_;
  std::vector<rb::Xfer> expect_xfer_;
  std::vector<rb::Xfer> last_xfer_;
  std::vector<std::deque<int>> buffer_;
  std::vector<HeadStamp> head_stamp_;
  uint64_t stamps_sent_ = 0;
  std::vector<int> flush_left_;
  std::vector<int64_t> flush_start_;
  std::vector<bool> fence_next_q_;
  std::vector<bool> expect_keep_ = std::vector<bool>(kPorts, false);
  int64_t sent_cycle_ = -100;
  std::vector<rb::Xfer> sent_xfer_ = std::vector<rb::Xfer>(kPorts);
  int issue_fence_ = 0;
  int issue_weight_ = 0;
  bool announced_ = false;
  bool handed_over_ = false;
  std::vector<int> announced_match_;
  bool flush_noise_ = false;
  bool auto_cancel_ = true;
  uint64_t cancels_sent_ = 0;
  uint64_t flushes_ = 0;
  std::vector<McastCell> window_ = std::vector<McastCell>(kPorts * rb::kClasses);
  std::vector<DueCopy> due_copies_;
  std::vector<std::pair<uint64_t, int>> held_;  // first cycle held and input
  std::vector<uint32_t> copies_issued_ = std::vector<uint32_t>(kPorts, 0);

 public:
  uint64_t req_checks_ = 0;
  uint64_t xfer_checks_ = 0;
  uint64_t top_band_seen_ = 0;
  uint64_t turn_held_ = 0;
  uint64_t turn_held_other_ = 0;
  uint64_t turn_cycles_ = 0;
  uint64_t pool_cycles_ = 0;
  std::array<uint64_t, rb::kClasses> pool_class_cycles_{};
  uint64_t read_checks_ = 0;
  uint64_t flush_notices_ = 0;
  uint64_t single_plane_cells_ = 0;
  uint64_t crossed_cells_ = 0;
  uint64_t wait_cells_ = 0;
  std::array<uint64_t, 3> count_seen_{};
};

// Enqueue one cell and step
void enq(Bench& b, int i, int j, int c, int bank) {
  b.in().enq[i] = rb::Enq{true, j, c, bank};
  b.step();
}

std::vector<int> single_match(int i, int j) {
  std::vector<int> match(kPorts, -1);
  match[i] = j;
  return match;
}

// All thresholds, reserves and the age limit set for a directed case
rb::Config config(int count, std::array<int, 4> thresh, std::array<int, 4> reserve,
                  int age_limit = 64) {
  rb::Config cfg;
  cfg.thresh_count = count;
  cfg.thresh = thresh;
  cfg.reserve = reserve;
  cfg.age_limit = age_limit;
  return cfg;
}

// Slot of the first snapshot from now at which the design requests band 5 for a pair
int first_top_slot(Bench& b, int i, int j, int max_slots) {
  for (int k = 0; k < max_slots; k++) {
    b.run_to_phase(7);
    if (b.dut_req(i, j) == rb::kTopBand) return static_cast<int>(b.slot());
    b.step();
  }
  return -1;
}

// Change the active set at a slot boundary, as the control unit does: its next state carries
// the new set in phase 7
void commit(Bench& b, const rb::Config& cfg) {
  b.run_to_phase(7);
  b.next_cfg() = cfg;
  b.step();
}

// Directed: a single cell matched by two consecutive issues
bool test_single_cell_twice(Bench& b) {
  b.reset();
  b.run(16);
  enq(b, 0, 1, 2, 0);
  auto first = b.issue(single_match(0, 1));
  auto second = b.issue(single_match(0, 1));
  b.expect(first[0].matched && first[0].count == 1 && first[0].cls == 2 && first[0].head_bank == 0,
           "first issue moves the single cell");
  b.expect(second[0].matched && second[0].count == 0 && second[0].cls == 0 && second[0].head_bank == 0,
           "second issue moves nothing");
  b.expect(b.model().cocc(0, 1, 2) == 0, "queue empty after the issues");
  b.run(16);
  return b.errors() == 0;
}

// Fill one output bank for one class with isolated single cells from input 1
void fill_bank(Bench& b, int j, int bank, int cells) {
  for (int k = 0; k < cells; k++) {
    b.run_to_phase(4);
    enq(b, 1, j, 0, bank);
    auto x = b.issue(single_match(1, j));
    b.expect(x[1].count == 1 && x[1].head_bank == bank, "fill cell moves");
  }
}

// Directed: one free credit in bank h and a two-cell queue gives g = 1
bool test_one_credit_pair(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {0, 0, 0, 0}));
  b.run(16);
  fill_bank(b, j, 1, kEgressCells / 2);
  fill_bank(b, j, 0, kEgressCells / 2 - 1);
  b.expect(b.model().used(j, 1, 0) == kEgressCells / 2, "bank 1 full");
  b.expect(b.dut_used_sum() == kEgressCells - 1, "design holds the same credits");
  b.run_to_phase(3);
  enq(b, 0, j, 0, 0);
  enq(b, 0, j, 0, 1);
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 0 && x[0].cls == 0, "pair cut to one cell");
  auto y = b.issue(single_match(0, j));
  b.expect(y[0].matched && y[0].count == 0, "remaining cell waits for bank 1 credit");
  b.expect(b.model().cocc(0, j, 0) == 1 && b.model().head(0, j, 0) == 1, "one cell left in bank 1");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a paused higher-band class beside an eligible lower class
bool test_paused_class(Bench& b) {
  b.reset();
  b.run(16);
  for (int k = 0; k < 3; k++) enq(b, 0, 1, 2, k & 1);
  enq(b, 0, 1, 0, 0);

  // Hold the pause long enough that the snapshot of the issue's engine sees it
  b.in().pause[1][2] = true;
  b.run_slots(4);
  auto x = b.issue(single_match(0, 1));
  b.expect(x[0].count == 1 && x[0].cls == 0, "lower class chosen while class 2 is paused");
  b.expect(b.model().cocc(0, 1, 2) == 3, "paused class keeps its cells");
  b.in().pause[1][2] = false;
  b.run(16);
  return b.errors() == 0;
}

// Run to the phase 7 before the issue of cycle y, with the registered pause of (j, c) set by
// a rule of the cycle, and issue the matching in cycle y
std::vector<rb::Xfer> issue_under_pause(Bench& b, const std::vector<int>& match, uint64_t y,
                                        int j, int c, const std::function<bool(uint64_t)>& paused) {
  while (b.cycle() < y) {
    b.in().pause[j][c] = paused(b.cycle());
    if (b.cycle() + 1 == y) b.announce(match);
    b.step();
  }
  b.in().pause[j][c] = paused(b.cycle());
  b.issue_handed_over();
  b.step();
  b.in().pause[j][c] = paused(b.cycle());
  b.step();
  return b.last_xfer();
}

// Directed: a pause counts once it has been high in each of the eight cycles before, and the
// issue uses the pause that its snapshot, 18 cycles earlier, used
bool test_pause_window(Bench& b) {
  const int j = 1 % kPorts;
  const int c = 1;
  for (int length : {7, 8}) {
    for (int snapshot_offset : {-1, 0, 1}) {
      std::printf("  pause of %d cycles ending %d cycles from the snapshot's last sample\n", length,
                  snapshot_offset);
      b.reset();
      b.run(16);
      for (int n = 0; n < 4; n++) enq(b, 0, j, c, n & 1);

      // The snapshot of the issue in cycle y reads the held pause of cycle y - 18, which
      // covers the registered pause of cycles y - 26 to y - 19
      b.run_to_phase(0);
      const uint64_t y = b.cycle() + 32;
      const uint64_t last = y - 19 + snapshot_offset;
      auto paused = [&](uint64_t cycle) { return cycle + length > last && cycle <= last; };
      auto x = issue_under_pause(b, single_match(0, j), y, j, c, paused);
      const bool held = length == 8 && snapshot_offset == 0;
      if (held) {
        b.expect(x[0].matched && x[0].count == 0, "a pause held at the snapshot stops the issue");
        b.expect(b.model().keep(0), "a paused pair keeps its pointer moves");
      } else {
        b.expect(x[0].count == 2 && x[0].cls == c, "a pause not held at the snapshot moves the pair");
      }
      b.run(16);
      if (b.errors() != 0) return false;
    }
  }
  return true;
}

// Directed: a pause raised after a snapshot does not stop its issue, and the first issue whose
// snapshot saw it held for eight cycles moves nothing
bool test_pause_after_snapshot(Bench& b) {
  b.reset();
  const int j = 2 % kPorts;
  const int c = 3;
  b.run(16);
  for (int n = 0; n < 6; n++) enq(b, 0, j, c, n & 1);
  b.run_to_phase(0);
  const uint64_t y = b.cycle() + 32;
  auto paused = [&](uint64_t cycle) { return cycle >= y - 17; };
  auto x = issue_under_pause(b, single_match(0, j), y, j, c, paused);
  b.expect(x[0].count == 2 && x[0].cls == c, "pause raised after the snapshot: the pair moves");
  auto w = issue_under_pause(b, single_match(0, j), y + 8, j, c, paused);
  b.expect(w[0].count == 2 && w[0].cls == c, "pause high for seven cycles at the next snapshot: the pair moves");
  auto z = issue_under_pause(b, single_match(0, j), y + 16, j, c, paused);
  b.expect(z[0].matched && z[0].count == 0, "pause held at the third snapshot: nothing moves");
  b.expect(b.model().cocc(0, j, c) == 2, "paused class keeps the rest of its cells");
  b.in().pause[j][c] = false;
  b.run(16);
  return b.errors() == 0;
}

// Directed: a pause high in one cycle of every slot never reaches the scheduler, so every
// cell of the paused class leaves at the rate of its matches
bool test_pause_pulse(Bench& b) {
  b.reset();
  const int j = 2 % kPorts;
  const int c = 1;
  b.run(16);
  for (int n = 0; n < 16; n++) enq(b, 0, j, c, n & 1);

  // The registered pause follows egress_xoff_i sampled high in cycles n mod 8 = 6
  auto paused = [](uint64_t cycle) { return cycle % 8 == 7; };
  int moved = 0;
  b.run_to_phase(0);
  uint64_t y = b.cycle();
  for (int k = 0; k < 8; k++) {
    y += 8;
    auto x = issue_under_pause(b, single_match(0, j), y, j, c, paused);
    moved += x[0].count;
  }
  b.expect(moved == 16, "every cell of the pulsed class leaves in eight issues");
  b.expect(b.model().cocc(0, j, c) == 0, "queue empty after the pulses");
  b.in().pause[j][c] = false;
  b.run(16);
  return b.errors() == 0;
}

// Directed: reserves raised at run time while class 0 holds many credits
bool test_reserve_raise(Bench& b) {
  b.reset();
  const int j = 2 % kPorts;
  commit(b, config(2, {1, 2, 4, 8}, {0, 0, 0, 0}));
  b.run(16);

  // Class 0 takes 50 credits in each bank through pairs
  for (int k = 0; k < 100; k++) enq(b, 0, j, 0, k & 1);
  for (int k = 0; k < 50; k++) {
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count == 2 && x[0].cls == 0, "class 0 pair moves");
  }

  // Reserves now sum past the bank, leaving no pool
  commit(b, config(2, {1, 2, 4, 8}, {20, 20, 20, 20}));
  b.announce(single_match(1, j));
  for (int k = 0; k < 40; k++) enq(b, 1, j, 1, k & 1);
  int moved = 0;
  for (int k = 0; k < 20; k++) {
    auto x = b.issue(single_match(1, j));
    moved += x[1].count;
  }
  b.expect(moved == 2 * (kEgressCells / 2 - 50), "class 1 stops at the bank total, below its reserve");

  // Class 2 is below its reserve but the banks are full
  for (int k = 0; k < 4; k++) enq(b, 2, j, 2, k & 1);
  auto z = b.issue(single_match(2, j));
  b.expect(z[2].matched && z[2].count == 0, "class 2 gets nothing from full banks");
  for (int e = 0; e < 2; e++) {
    int total = 0;
    for (int c = 0; c < 4; c++) total += b.model().used(j, e, c);
    b.expect(total == kEgressCells / 2, "bank filled exactly to capacity");
  }
  b.run(16);
  return b.errors() == 0;
}

// Directed: thousands of isolated single cells, credits returned, then idle
bool test_isolated_cells(Bench& b, std::mt19937_64& rng) {
  b.reset();
  b.run(16);
  struct Pending {
    uint64_t due;
    int output;
    rb::Credit credit;
  };
  std::vector<Pending> pending;

  // Return the credits that are due, one per output per cycle
  auto return_due = [&](bool all) {
    std::vector<bool> busy(kPorts, false);
    for (auto it = pending.begin(); it != pending.end();) {
      if ((all || it->due <= b.cycle()) && !busy[it->output]) {
        b.in().credit[it->output] = it->credit;
        busy[it->output] = true;
        it = pending.erase(it);
      } else {
        ++it;
      }
    }
  };

  for (int k = 0; k < 2000; k++) {
    int i = static_cast<int>(rng() % kPorts);
    int j = static_cast<int>(rng() % kPorts);
    int c = static_cast<int>(rng() % 4);
    b.run_to_phase(3);
    enq(b, i, j, c, 0);
    auto x = b.issue(single_match(i, j));
    b.expect(x[i].count == 1 && x[i].head_bank == 0, "isolated cell moves from bank 0");
    if (x[i].count >= 1) pending.push_back({b.cycle() + 20, j, rb::Credit{true, x[i].head_bank, x[i].cls}});
    return_due(false);
    if (k % 500 == 499) std::printf("  isolated cells: %d issued\n", k + 1);
  }
  while (!pending.empty()) {
    return_due(true);
    b.step();
  }
  b.run(32);
  b.expect(b.dut_used_sum() == 0, "every design credit counter back at 0");
  for (int j = 0; j < kPorts; j++) {
    for (int e = 0; e < 2; e++) {
      for (int c = 0; c < 4; c++) {
        b.expect(b.model().used(j, e, c) == 0, "model used counter back at 0");
      }
    }
  }
  return b.errors() == 0;
}

// Directed: a head is promoted when it has waited exactly the age limit
bool test_promotion_at_limit(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 5));
  b.run_slots(3);

  // One cell of class 3, stamped in the slot of its notice
  b.run_to_phase(2);
  const int stamp_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 3, 0);
  int promoted_at = first_top_slot(b, 0, j, 20);
  b.expect(promoted_at == stamp_slot + 5, "promoted in the slot the age reaches the limit");
  b.expect(b.model_req(0, j) == rb::kTopBand, "model requests the top band");
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].cls == 3, "promoted cell moves");

  // A limit of 0 acts as 1, so a notice in phase 0 is not promoted by the sweep of its own slot
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 0));
  const int zero_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 2, 1);
  promoted_at = first_top_slot(b, 0, j, 20);
  b.expect(promoted_at == zero_slot + 1, "limit 0 promotes after one slot");
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].cls == 2 && x[0].head_bank == 1, "cell moves from bank 1");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a paused head waits past the stamp range and stays promoted
bool test_sticky_wrap(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  const int limit = 100;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, limit));
  b.in().pause[j][2] = true;
  b.run_slots(2);
  b.run_to_phase(5);
  const int stamp_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 2, 1);

  // Two later cells, so the issue leaves a head whose stamp has also wrapped
  b.run_slots(600);
  enq(b, 0, j, 2, 0);
  b.run_slots(300);
  b.run_to_phase(4);
  const int third_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 2, 1);
  while (static_cast<int>(b.slot()) < stamp_slot + rb::kStampRange + limit / 2) b.run_slots(1);
  b.expect(b.model().promoted(0, j, 2), "model keeps the head promoted past the wrap");
  b.expect((static_cast<int>(b.slot()) - stamp_slot) % rb::kStampRange < limit,
           "wrapped age is below the limit");

  // Release the pause, look at the next snapshot and issue that snapshot's matching, two slots
  // after it
  b.run_to_phase(0);
  b.in().pause[j][2] = false;
  b.run_to_phase(7);
  b.expect(b.dut_req(0, j) == rb::kTopBand, "design requests the top band after the wrap");
  b.run(10);
  auto x = b.issue(single_match(0, j));
  const int issue_slot = static_cast<int>(b.slot());
  b.expect(x[0].count == 2 && x[0].cls == 2 && x[0].head_bank == 1, "oldest two cells move");

  // The third cell's stamp comes from the buffer and has waited past the limit
  int promoted_at = first_top_slot(b, 0, j, 4);
  b.expect(issue_slot > third_slot + limit, "third cell waited past the limit");
  b.expect(promoted_at == issue_slot + 1, "new head promoted in the slot after the issue");
  b.expect(b.stamps_sent() >= 1, "buffer sent a head stamp");
  b.run(16);
  return b.errors() == 0;
}

// Directed: the bit clears when the committed head changes, and the new head ages anew
bool test_clear_on_head_change(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  const int k = 2 % kPorts;
  const int limit = 20;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, limit));
  b.run_slots(2);

  // Three cells of class 1 at slots s, s+2 and s+12, one of class 0 elsewhere
  b.run_to_phase(4);
  const int first_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 1, 0);
  enq(b, 0, k, 0, 0);
  b.run_slots(2);
  enq(b, 0, j, 1, 1);
  b.run_slots(10);
  b.run_to_phase(4);
  const int third_slot = static_cast<int>(b.slot());
  enq(b, 0, j, 1, 0);
  int promoted_at = first_top_slot(b, 0, j, 30);
  b.expect(promoted_at == first_slot + limit, "first head promoted at the limit");

  // A pair leaves, and the sweep must not use the old stamp before the buffer sends the new one
  b.run_slots(1);
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 1, "pair moves");
  b.expect(!b.model().promoted(0, j, 1), "model clears the bit on the head change");
  promoted_at = first_top_slot(b, 0, j, 30);
  b.expect(promoted_at == third_slot + limit, "new head promoted at its own limit");

  // A lone promoted cell leaves, and a new cell ages from its own notice
  x = b.issue(single_match(0, k));
  b.expect(x[0].count == 1 && x[0].cls == 0, "lone cell moves");
  b.run_to_phase(1);
  const int again_slot = static_cast<int>(b.slot());
  enq(b, 0, k, 0, 0);
  promoted_at = first_top_slot(b, 0, k, 30);
  b.expect(promoted_at == again_slot + limit, "refilled queue promoted at its own limit");
  b.run(16);
  return b.errors() == 0;
}

// Directed: under thresholds (2, 4) a lone cell is served only through promotion
bool test_lone_cell(Bench& b) {
  b.reset();
  const int limit = 12;
  commit(b, config(2, {2, 4, 8, 8}, {8, 8, 8, 8}, limit));
  b.run_slots(2);
  std::vector<int> match(kPorts);
  for (int i = 0; i < kPorts; i++) match[i] = (i + 1) % kPorts;
  b.announce(match);
  std::vector<int> stamp(kPorts);
  for (int i = 0; i < kPorts; i++) {
    b.run_to_phase(i % 8);
    stamp[i] = static_cast<int>(b.slot());
    enq(b, i, (i + 1) % kPorts, i % 4, i & 1);
  }
  std::vector<int> moved_at(kPorts, -1);
  for (int s = 0; s < limit + 8; s++) {
    auto x = b.issue(match);
    int issue_slot = static_cast<int>(b.slot());
    for (int i = 0; i < kPorts; i++) {
      if (x[i].count > 0 && moved_at[i] < 0) moved_at[i] = issue_slot;
    }
  }
  for (int i = 0; i < kPorts; i++) {
    b.expect(moved_at[i] > stamp[i] + limit, "lone cell waits for its promotion");
    b.expect(moved_at[i] >= 0 && moved_at[i] <= stamp[i] + limit + 2, "lone cell served after promotion");
  }
  b.run(16);
  return b.errors() == 0;
}

// Directed: promoted classes of one pair are served in turn from the class pointer
bool test_top_band_ties(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  commit(b, config(2, {1, 2, 4, 8}, {30, 30, 30, 30}, 1));
  b.run_slots(2);
  for (int c : {0, 2, 3}) {
    for (int n = 0; n < 10; n++) enq(b, 0, j, c, n & 1);
  }
  b.run_slots(3);
  std::array<int, 4> served{};
  int previous = -1;
  int repeats = 0;
  for (int n = 0; n < 9; n++) {
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count == 2, "promoted class moves a pair");
    served[x[0].cls]++;
    if (x[0].cls == previous) repeats++;
    previous = x[0].cls;
  }
  b.expect(served[0] == 3 && served[2] == 3 && served[3] == 3 && served[1] == 0,
           "each promoted class served in turn");
  b.expect(repeats == 0, "no class served twice in a row");

  // Every second slot the served class is promoted again by the next issue
  served = {};
  for (int n = 0; n < 6; n++) {
    b.run_slots(1);
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count >= 1, "promoted class moves");
    served[x[0].cls]++;
    if (x[0].cls == previous) repeats++;
    previous = x[0].cls;
  }
  b.expect(served[0] == 2 && served[2] == 2 && served[3] == 2, "pointer passes the served class");
  b.expect(repeats == 0, "no class served twice in a row with gaps");
  b.run(16);
  return b.errors() == 0;
}

// Directed: thresholds and the age limit rewritten while queues are promoted and issues run
bool test_rewrite_promoted(Bench& b, std::mt19937_64& rng) {
  b.reset();
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 6));
  b.run_slots(2);
  auto random_match = [&]() {
    std::vector<int> match(kPorts, -1);
    std::vector<int> outputs(kPorts);
    for (int j = 0; j < kPorts; j++) outputs[j] = j;
    std::shuffle(outputs.begin(), outputs.end(), rng);
    for (int i = 0; i < kPorts; i++) {
      if (rng() % 3 != 0) match[i] = outputs[i];
    }
    return match;
  };
  auto traffic = [&](int slots) {
    for (int s = 0; s < slots; s++) {
      for (int p = 0; p < 8; p++) {
        int i = static_cast<int>(rng() % kPorts);
        b.in().enq[i] = rb::Enq{true, static_cast<int>(rng() % 4), static_cast<int>(rng() % 4),
                                static_cast<int>(rng() % 2)};
        if (p == 0 && b.handed_over()) b.issue_handed_over();
        if (p == 7 && b.cycle() >= 15) b.announce(random_match());
        b.step();
      }
    }
  };
  traffic(20);
  int promoted_before = 0;
  for (int i = 0; i < kPorts; i++)
    for (int j = 0; j < 4 && j < kPorts; j++)
      for (int c = 0; c < 4; c++) promoted_before += b.model().promoted(i, j, c);
  b.expect(promoted_before > 0, "some queues promoted before the rewrite");

  // Raise thresholds and the age limit, keep the set bits, then lower everything
  commit(b, config(4, {3, 6, 9, 12}, {8, 8, 8, 8}, 500));
  traffic(12);
  commit(b, config(1, {1, 8, 8, 8}, {8, 8, 8, 8}, 2));
  traffic(12);
  commit(b, config(3, {2, 2, 5, 8}, {8, 8, 8, 8}, 1023));
  traffic(12);
  b.run(16);
  return b.errors() == 0;
}

// Directed: a flush starting at each offset from an issue that moves a pair
bool test_flush_issue(Bench& b) {
  const int j = 1 % kPorts;
  const int k = 2 % kPorts;
  for (int offset : {-8, -7, -3, 0, 1, 2, 3, 7}) {
    std::printf("  flush starts %d cycles after the issue\n", offset);
    b.reset();
    b.run(16);
    for (int n = 0; n < 3; n++) enq(b, 0, j, 2, n & 1);
    enq(b, 0, k, 1, 0);
    b.run_to_phase(0);
    const uint64_t y = b.cycle() + 8;
    b.set_flush_noise(true);
    b.announce(single_match(0, j));
    while (b.cycle() <= y + 12) {
      if (static_cast<int64_t>(b.cycle()) == static_cast<int64_t>(y) + offset) b.start_flush(0);
      if (b.cycle() == y) b.issue_handed_over();
      // A notice sent during the flush is ignored, also one in the phase 7 before the issue
      if (b.flushing(0) && (b.cycle() == y + 4 || b.cycle() + 1 == y)) {
        b.in().enq[0] = rb::Enq{true, j, 2, 0};
      }
      b.step();
      if (b.cycle() == y + 2) {
        const rb::Xfer& x = b.last_xfer()[0];
        if (offset == -8) {
          b.expect(x.matched && x.count == 0, "issue after a flush that ends in phase 7 finds nothing");
        } else if (offset <= 0) {
          b.expect(!x.matched && x.count == 0, "issue in a flush gives the input nothing");
        } else {
          b.expect(x.matched && x.count == 2 && x.cls == 2, "pair moves before the flush");
        }
      }
    }
    const bool cancelled = offset == 1 || offset == 2;
    const int held = (offset <= 0 || cancelled) ? 0 : 2;
    b.expect(b.dut_used_sum() == held, "credits held after the flush");
    b.set_flush_noise(false);

    // Nothing is committed after the flush, so a stale match is drained
    b.run_slots(2);
    for (int c = 0; c < 4; c++) b.expect(b.model().cocc(0, j, c) == 0, "queue empty after the flush");
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].matched && x[0].count == 0, "stale match moves nothing");

    // A new cell starts afresh in its own bank
    enq(b, 0, j, 2, 0);
    x = b.issue(single_match(0, j));
    b.expect(x[0].count == 1 && x[0].cls == 2 && x[0].head_bank == 0, "new cell moves");
    b.run(16);
    if (b.errors() != 0) return false;
  }
  return b.cancels_sent() > 0;
}

// Directed: a flush clears promoted bits and the class pointer of every pair
bool test_flush_promoted(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  commit(b, config(2, {1, 2, 4, 8}, {30, 30, 30, 30}, 1));
  b.run_slots(2);
  for (int c : {1, 3}) {
    for (int n = 0; n < 4; n++) enq(b, 0, j, c, n & 1);
  }
  b.announce(single_match(0, j));
  b.run_slots(3);
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 1, "first promoted class from pointer 0");
  b.expect(b.model().rr(0, j) == 2, "pointer passes the served class");

  // Flush in phase 2, while the sweep visits class 2 and just after it visits class 1
  b.run_to_phase(2);
  b.start_flush(0);
  b.run(kFlushCycles);
  b.expect(b.model().rr(0, j) == 0 && !b.model().promoted(0, j, 3), "flush clears the pair");
  b.run_slots(1);
  for (int c : {1, 3}) {
    for (int n = 0; n < 4; n++) enq(b, 0, j, c, n & 1);
  }
  b.run_slots(3);
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 1, "pointer starts again from class 0");
  b.run(16);
  return b.errors() == 0;
}

// Directed: an issue, a transmit return, two drop returns and cancels meet on counters
bool test_returns_meet(Bench& b) {
  b.reset();
  b.set_auto_cancel(false);
  const int j = 1 % kPorts;
  const int k = 3 % kPorts;
  const int c = 1;
  b.run(16);
  for (int n = 0; n < 3; n++) {
    enq(b, 1, j, c, 0);
    b.issue(single_match(1, j));
  }
  enq(b, 1, j, c, 1);
  b.issue(single_match(1, j));
  enq(b, 1, k, c, 0);
  b.issue(single_match(1, k));
  b.expect(b.model().used(j, 0, c) == 3 && b.model().used(j, 1, c) == 1 && b.model().used(k, 0, c) == 1,
           "credits taken before the meeting");
  b.expect(b.dut_used_sum() == 5, "design holds the same credits");

  // One cycle: a bank 0 issue at output j, returns of every kind at j, a two-output cancel
  enq(b, 0, j, c, 0);
  b.announce(single_match(0, j));
  b.run_to_phase(0);
  b.in().credit[j] = rb::Credit{true, 0, c};
  b.in().drop[j][0] = rb::Credit{true, 0, c};
  b.in().drop[j][1] = rb::Credit{true, 1, c};
  b.in().cancel[2 % kPorts][0] = rb::Cancel{true, c, (1u << j) | (1u << k)};
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 0, "issue takes a bank 0 credit");
  b.expect(b.model().used(j, 0, c) == 1, "model applies the issue and three returns");
  b.expect(b.model().used(j, 1, c) == 0 && b.model().used(k, 0, c) == 0, "other counters returned");
  b.expect(b.dut_used_sum() == 1, "design applies every change of the cycle");
  b.run(16);
  return b.errors() == 0;
}

// Directed: an output fenced for 20 cycles and its credits reset in the last one
bool test_output_fence(Bench& b) {
  const int j = 1 % kPorts;
  const int k = 2 % kPorts;
  const int c = 2;
  for (int offset : {-1, 0, 1, 7, 19, 20}) {
    std::printf("  fence starts %d cycles before the issue\n", offset);
    b.reset();
    b.set_auto_cancel(false);
    b.run(16);
    for (int n = 0; n < 6; n++) enq(b, 0, j, c, n & 1);
    enq(b, 1, k, c, 0);
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count == 2, "pair moves before the fence");
    b.expect(b.model().used(j, 0, c) == 1 && b.model().used(j, 1, c) == 1, "two credits held");

    // Fence output j so that the next issue falls at the given offset into it, from the
    // phase 0 before it at the earliest. The flush unit knows the fence a cycle ahead.
    b.run_to_phase(7);
    const uint64_t y = b.cycle() + 9;
    const uint64_t fence_start = y - offset;
    std::vector<int> match(kPorts, -1);
    match[0] = j;
    match[1] = k;
    auto fenced = [&](uint64_t cycle) {
      return cycle >= std::max(fence_start, y - 8) && cycle < fence_start + 20;
    };
    while (b.cycle() <= std::max(y, fence_start + 20) + 2) {
      b.in().fence_next[j] = fenced(b.cycle() + 1);
      if (b.cycle() == fence_start + 19) b.in().credit_reset[j] = true;
      if (b.cycle() == fence_start + 4) b.in().credit[j] = rb::Credit{true, 0, c};
      if (b.cycle() + 1 == y) b.announce(match);
      if (b.cycle() == y) b.issue_handed_over();
      b.step();
      if (b.cycle() == y + 2) {
        const rb::Xfer& fenced_pair = b.last_xfer()[0];
        const rb::Xfer& other = b.last_xfer()[1];
        if (offset >= 0 && offset < 20) {
          b.expect(fenced_pair.matched && fenced_pair.count == 0, "a fenced output gets nothing");
          b.expect(b.model().keep(0), "a fenced pair keeps its pointer moves");
        } else {
          b.expect(fenced_pair.count >= 1, "an output outside its fence is served");
        }
        b.expect(other.count == 1, "another output is served during the fence");
      }
    }
    b.in().fence_next[j] = false;
    b.announce(single_match(0, j));
    b.run(4);
    int held = 0;
    for (int e = 0; e < 2; e++) held += b.model().used(j, e, c);
    const int moved_after = offset == 20 ? 2 : 0;
    b.expect(held == moved_after, "credits of the output full after the fence");
    b.expect(b.dut_used_sum() == held + 1, "design credits match after the fence");

    // The output takes cells again
    auto z = b.issue(single_match(0, j));
    b.expect(z[0].count == 2 && z[0].cls == c, "fenced output served after the fence");
    b.run(16);
    if (b.errors() != 0) return false;
  }
  return true;
}

// Active set with one plane fenced, 0 for none, 1 for plane 0 and 2 for plane 1
rb::Config fence_config(int fence) {
  rb::Config cfg;
  cfg.plane_fence = fence;
  return cfg;
}

// Directed: with a plane fenced a pair moves min(1, cocc) cells, each on the plane in use
bool test_single_plane_issue(Bench& b) {
  b.reset();
  const int j = 1 % kPorts;
  const int c = 1;
  b.run(16);
  for (int n = 0; n < 5; n++) enq(b, 0, j, c, n & 1);

  // The issue of the commit cycle already uses the new fence
  b.announce(single_match(0, j));
  commit(b, fence_config(2));
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 0 && x[0].plane == 0,
           "plane 1 fenced: one bank 0 cell on plane 0");
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 1 && x[0].plane == 0,
           "plane 1 fenced: one bank 1 cell on plane 0");

  // Move the fence to the other plane in one commit
  b.announce(single_match(0, j));
  commit(b, fence_config(1));
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 0 && x[0].plane == 1,
           "plane 0 fenced: one bank 0 cell on plane 1");

  // Back on two planes the last two cells move as a pair, each on its own bank's plane
  b.announce(single_match(0, j));
  commit(b, fence_config(0));
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].head_bank == 1 && x[0].plane == 1,
           "two planes: pair from banks 1 and 0 on planes 1 and 0");

  // An empty queue moves nothing and a single cell moves alone under a fence
  b.announce(single_match(0, j));
  commit(b, fence_config(2));
  x = b.issue(single_match(0, j));
  b.expect(x[0].matched && x[0].count == 0 && x[0].plane == 0, "fenced empty queue moves nothing");
  enq(b, 0, j, c, 1);
  enq(b, 0, j, c, 0);
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 1 && x[0].plane == 0, "fenced queue of two moves one");
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].head_bank == 0 && x[0].plane == 0, "last cell moves alone");
  b.expect(b.model().cocc(0, j, c) == 0, "queue empty after the fenced issues");
  b.expect(b.dut_used_sum() == 7, "one credit per moved cell");
  b.run(16);
  return b.errors() == 0;
}

// Directed: the second band uses K = 1 with a plane fenced, from the sweep of the commit slot on
bool test_single_plane_band2(Bench& b) {
  b.reset();
  rb::Config cfg = config(4, {1, 2, 3, 4}, {8, 8, 8, 8});
  commit(b, cfg);
  b.run_slots(2);

  // Queues of 1 to 4 cells of classes 0 to 3 at outputs 0 to 3 of input 1
  const int input = 1 % kPorts;
  for (int c = 0; c < 4; c++) {
    for (int n = 0; n <= c; n++) enq(b, input, c % kPorts, c, n & 1);
  }
  auto check = [&](int fence, const char* what) {
    b.run_to_phase(7);
    for (int c = 0; c < 4; c++) {
      const int j = c % kPorts;
      const int cells = c + 1;
      const int expect2 = std::max(0, cells - (fence != 0 ? 1 : 2));
      b.expect(b.dut_req(input, j) == cells, std::string(what) + ": band of the queue");
      b.expect(b.dut_req2(input, j) == expect2, std::string(what) + ": second band of the queue");
    }
    b.step();
  };
  check(0, "two planes");

  // The sweep of the commit slot rewrites every class before the next snapshot
  cfg.plane_fence = 2;
  commit(b, cfg);
  check(2, "plane 1 fenced");
  cfg.plane_fence = 1;
  commit(b, cfg);
  check(1, "fence moved to plane 0");
  cfg.plane_fence = 0;
  commit(b, cfg);
  check(0, "fence removed");
  b.run(16);
  return b.errors() == 0;
}

// Active set under the wait weight, with occupancy thresholds for a later switch
rb::Config wait_config(int count, std::array<int, 4> wait_thresh, int age_limit,
                       std::array<int, 4> thresh = {1, 2, 4, 8}) {
  rb::Config cfg = config(count, thresh, {8, 8, 8, 8}, age_limit);
  cfg.weight = 1;
  cfg.wait_thresh = wait_thresh;
  return cfg;
}

// Wait band counted from the thresholds, for the expectations of the directed cases
int wait_band(int wait, int count, const std::array<int, 4>& wait_thresh) {
  int band = 0;
  for (int k = 0; k < count; k++) band += wait >= wait_thresh[k] ? 1 : 0;
  return band;
}

// Step to a phase of a slot that has not passed
void run_to(Bench& b, int slot, int phase) {
  b.expect(static_cast<int>(b.slot()) <= slot, "directed case reached its slot late");
  while (static_cast<int>(b.slot()) < slot || b.phase() != phase) b.step();
}

// Run to phase 0 of a slot, with the matching of its issue handed over in the phase 7 before
void run_to_issue(Bench& b, int slot, const std::vector<int>& match) {
  b.announce(match);
  run_to(b, slot, 0);
}

// Directed: a queue's snapshot band follows its head's wait through bands 0 to 4
bool test_wait_bands(Bench& b) {
  b.reset();
  const std::array<int, 4> wt{2, 5, 17, 40};
  commit(b, wait_config(4, wt, 200));
  b.run_slots(2);
  const int j0 = 1 % kPorts;
  const int j1 = 2 % kPorts;

  // Three cells at input 0 and one at input 1, all in one slot
  b.run_to_phase(4);
  const int s = static_cast<int>(b.slot());
  for (int n = 0; n < 3; n++) {
    b.in().enq[0] = rb::Enq{true, j0, 1, n & 1};
    if (n == 0) b.in().enq[1] = rb::Enq{true, j1, 2, 0};
    b.step();
  }
  std::array<bool, 5> seen{};
  for (int w = 0; w <= 42; w++) {
    run_to(b, s + w, 7);
    const int band = wait_band(w, 4, wt);
    seen[band] = true;
    b.expect(b.dut_req(0, j0) == band, "three-cell queue in the band of its wait " + std::to_string(w));
    b.expect(b.dut_req2(0, j0) == band, "three cells keep their band after one pair");
    b.expect(b.dut_req(1, j1) == band, "single cell in the band of its wait " + std::to_string(w));
    b.expect(b.dut_req2(1, j1) == 0, "one pair drains a single cell");
  }
  for (int band = 0; band <= 4; band++) b.expect(seen[band], "every wait band reached");
  b.run(16);
  return b.errors() == 0;
}

// Directed: the issue takes the class with the higher wait band, whatever its number
bool test_wait_issue_band(Bench& b) {
  b.reset();
  const std::array<int, 4> wt{2, 5, 17, 40};
  commit(b, wait_config(4, wt, 500));
  b.run_slots(2);
  const int j = 1 % kPorts;

  // Six cells of class 0 in slot s and six of class 3 in slot s + 4
  b.run_to_phase(1);
  const int s = static_cast<int>(b.slot());
  for (int n = 0; n < 6; n++) enq(b, 0, j, 0, n & 1);
  run_to(b, s + 4, 1);
  for (int n = 0; n < 6; n++) enq(b, 0, j, 3, n & 1);

  // The issue of slot s + n reads the bands that the sweep of slot s + n - 1 stored: class 0
  // in band wait_band(n - 1) and class 3 in band wait_band(n - 5), ties to class 3
  struct Step {
    int slot;
    int cls;
    int count;
  };
  const std::vector<Step> steps{{6, 0, 2},  {10, 3, 2}, {18, 0, 2},
                                {22, 3, 2}, {41, 0, 2}, {42, 3, 2}};
  for (const Step& step : steps) {
    run_to_issue(b, s + step.slot, single_match(0, j));
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count == step.count && x[0].cls == step.cls,
             "issue in slot s+" + std::to_string(step.slot) + " takes the class of the higher wait band");
  }
  b.expect(b.model().cocc(0, j, 0) == 0 && b.model().cocc(0, j, 3) == 0, "both queues issued");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a band-0 head under wait is not eligible at the issue
bool test_wait_band_zero(Bench& b) {
  b.reset();
  commit(b, wait_config(2, {3, 6, 16, 48}, 500));
  b.run_slots(2);
  const int j = 1 % kPorts;
  b.run_to_phase(5);
  const int s = static_cast<int>(b.slot());
  enq(b, 0, j, 2, 0);

  // Wait 0 to 2 gives band 0, and wait 3 band 1
  for (int w = 1; w <= 3; w++) {
    run_to_issue(b, s + w + 1, single_match(0, j));
    auto x = b.issue(single_match(0, j));
    if (w < 3) {
      b.expect(x[0].matched && x[0].count == 0, "band-0 head moves nothing");
    } else {
      b.expect(x[0].count == 1 && x[0].cls == 2, "band-1 head moves");
    }
  }
  b.run(16);
  return b.errors() == 0;
}

// Directed: a weight switch in each direction with the issue at the commit boundary
bool test_weight_switch(Bench& b) {
  const int j = 1 % kPorts;

  // Occupancy to wait. The boundary issue reads the stored occupancy bands of the old
  // thresholds, where the new thresholds would give no band and the wait bands a tie.
  b.reset();
  rb::Config occupancy = config(2, {1, 3, 4, 8}, {8, 8, 8, 8}, 500);
  occupancy.wait_thresh = {0, 200, 300, 400};
  commit(b, occupancy);
  b.run_slots(2);
  b.run_to_phase(1);
  for (int n = 0; n < 3; n++) enq(b, 0, j, 0, n & 1);
  enq(b, 0, j, 3, 0);
  b.run_slots(2);
  b.run_to_phase(7);
  b.expect(b.dut_req(0, j) == 2, "occupancy snapshot before the switch");
  b.step();
  rb::Config wait = occupancy;
  wait.weight = 1;
  wait.thresh = {5, 6, 8, 8};
  b.announce(single_match(0, j));
  commit(b, wait);
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 0, "boundary issue reads the old occupancy bands");
  b.run_to_phase(7);
  b.expect(b.dut_req(0, j) == 1, "first snapshot after the switch holds wait bands");
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].cls == 3, "next issue breaks the wait-band tie by class");
  b.run(16);
  if (b.errors() != 0) return false;

  // Wait to occupancy. The boundary issue computes occupancy bands with the new thresholds.
  b.reset();
  wait = wait_config(2, {0, 8, 16, 48}, 500, {1, 2, 4, 8});
  commit(b, wait);
  b.run_slots(2);
  b.run_to_phase(1);
  const int s = static_cast<int>(b.slot());
  enq(b, 0, j, 0, 0);
  run_to(b, s + 5, 1);
  for (int n = 0; n < 3; n++) enq(b, 0, j, 3, n & 1);
  run_to(b, s + 9, 7);
  b.expect(b.dut_req(0, j) == 2, "wait snapshot before the switch");
  b.step();
  occupancy = config(2, {2, 3, 4, 8}, {8, 8, 8, 8}, 500);
  occupancy.wait_thresh = wait.wait_thresh;
  b.announce(single_match(0, j));
  commit(b, occupancy);
  x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 3, "boundary issue computes occupancy bands");
  b.run_to_phase(7);
  b.expect(b.dut_req(0, j) == 0, "first snapshot after the switch holds the new occupancy bands");
  x = b.issue(single_match(0, j));
  b.expect(x[0].matched && x[0].count == 0, "single cells are below the new first threshold");
  b.run(16);
  return b.errors() == 0;
}

// Directed: queues emptied by the phase-0 issue have band 0 at the next snapshot, under both
// weights, whichever phase sweeps their class
bool test_emptied_by_issue(Bench& b) {
  const int j = 1 % kPorts;
  const int k = 2 % kPorts;
  for (int weight = 0; weight < 2; weight++) {
    std::printf("  weight %s\n", weight ? "wait" : "occupancy");
    b.reset();
    rb::Config cfg = wait_config(2, {0, 4, 16, 48}, 500, {1, 2, 4, 8});
    cfg.weight = weight;
    commit(b, cfg);
    b.run_slots(2);
    b.run_to_phase(1);
    for (int n = 0; n < 2; n++) {
      b.in().enq[0] = rb::Enq{true, j, 0, n};
      b.in().enq[1] = rb::Enq{true, k, 2, n};
      b.step();
    }
    b.run_slots(6);
    b.run_to_phase(7);
    b.expect(b.dut_req(0, j) == 2 && b.dut_req(1, k) == 2, "both queues in band 2");
    std::vector<int> match(kPorts, -1);
    match[0] = j;
    match[1] = k;
    auto x = b.issue(match);
    b.expect(x[0].count == 2 && x[1].count == 2, "both queues drained by one issue");
    if (weight == 1) {
      b.expect(b.model().sband(0, j, 0) == 2, "the sweep beside the issue stored the old band");
    }
    b.run_to_phase(7);
    b.expect(b.dut_req(0, j) == 0 && b.dut_req(1, k) == 0, "emptied queues request nothing");
    x = b.issue(match);
    b.expect(x[0].matched && x[0].count == 0 && x[1].matched && x[1].count == 0,
             "stale matches move nothing");
    b.run(16);
    if (b.errors() != 0) return false;
  }
  return true;
}

// Directed: a moved head keeps the band of the old stamp until the sweep of the next slot
bool test_new_head_band(Bench& b) {
  const std::array<int, 4> wt{0, 10, 20, 48};
  const int j = 1 % kPorts;
  for (int issue_next : {0, 1}) {
    std::printf("  %s\n", issue_next ? "issue in the next slot" : "no issue in the next slot");
    b.reset();
    commit(b, wait_config(3, wt, 500));
    b.run_slots(2);

    // Class 3: two cells in slot s and one in s + 30. Class 0: one cell in s + 20.
    b.run_to_phase(4);
    const int s = static_cast<int>(b.slot());
    enq(b, 0, j, 3, 0);
    enq(b, 0, j, 3, 1);
    run_to(b, s + 20, 4);
    enq(b, 0, j, 0, 0);
    run_to(b, s + 30, 4);
    enq(b, 0, j, 3, 0);

    // Class 3 in band 3 takes the issue of slot s + 35 over class 0 in band 2
    const int x_slot = s + 35;
    run_to_issue(b, x_slot, single_match(0, j));
    auto x = b.issue(single_match(0, j));
    b.expect(x[0].count == 2 && x[0].cls == 3, "older class moves a pair");
    b.run_to_phase(7);
    b.expect(b.dut_req(0, j) == 3, "new head keeps the old stamp's band in the issue slot");
    b.expect(wait_band(x_slot - (s + 30), 3, wt) == 1, "new head's own wait band is 1");
    b.announce(single_match(0, j));
    b.step();
    if (issue_next) {
      x = b.issue(single_match(0, j));
      b.expect(x[0].count == 1 && x[0].cls == 3, "next issue reads the kept band");
    } else {
      b.run_to_phase(7);
      b.expect(b.dut_req(0, j) == 2, "the next sweep reads the new stamp");
      b.announce(single_match(0, j));
      b.step();
      x = b.issue(single_match(0, j));
      b.expect(x[0].count == 1 && x[0].cls == 0, "class 0 now holds the higher band");
    }
    b.run(16);
    if (b.errors() != 0) return false;
  }
  return true;
}

// Directed: the wait reads modulo 1024 slots, so a head uncovered after over 1023 slots reads
// a short wait, and promotion outlasts the wrap
bool test_wait_wrap(Bench& b) {
  b.reset();
  const std::array<int, 4> wt{0, 4, 16, 48};
  const int j = 1 % kPorts;
  commit(b, wait_config(4, wt, 1023));
  b.run_slots(2);
  b.run_to_phase(4);
  const int s = static_cast<int>(b.slot());
  enq(b, 0, j, 2, 0);
  enq(b, 0, j, 2, 1);
  run_to(b, s + 10, 4);
  enq(b, 0, j, 2, 0);

  // The head is promoted when its wait reaches the limit and stays so past the wrap
  run_to(b, s + 1022, 7);
  b.expect(b.dut_req(0, j) == 4, "head in band 4 one slot before the limit");
  run_to(b, s + 1023, 7);
  b.expect(b.dut_req(0, j) == rb::kTopBand, "head promoted at the limit");
  run_to(b, s + 1030, 7);
  b.expect(b.dut_req(0, j) == rb::kTopBand, "head stays promoted when its wait wraps");

  // The pair leaves, and the third cell, 1,031 slots old, reads a wait of 7
  run_to_issue(b, s + 1040, single_match(0, j));
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 2, "promoted pair moves");
  run_to(b, s + 1041, 7);
  b.expect(b.dut_req(0, j) == wait_band(7, 4, wt), "uncovered head reads its wrapped wait");
  run_to(b, s + 1050, 7);
  b.expect(b.dut_req(0, j) == wait_band(16, 4, wt), "wrapped wait keeps counting");
  b.run(16);
  return b.errors() == 0;
}

// Directed: under wait the second band drains one cell with a plane fenced and two without
bool test_wait_single_plane(Bench& b) {
  b.reset();
  rb::Config cfg = wait_config(2, {0, 4, 16, 48}, 500);
  commit(b, cfg);
  b.run_slots(2);

  // Queues of 1 to 4 cells of classes 0 to 3 at outputs 0 to 3 of input 1, in one slot
  const int input = 1 % kPorts;
  b.run_to_phase(1);
  for (int c = 0; c < 4; c++) {
    for (int n = 0; n <= c; n++) enq(b, input, c % kPorts, c, n & 1);
  }
  b.run_slots(6);
  auto check = [&](int fence, const char* what) {
    b.run_to_phase(7);
    for (int c = 0; c < 4; c++) {
      const int j = c % kPorts;
      const int cells = c + 1;
      const int expect2 = cells > (fence != 0 ? 1 : 2) ? 2 : 0;
      b.expect(b.dut_req(input, j) == 2, std::string(what) + ": wait band of the queue");
      b.expect(b.dut_req2(input, j) == expect2, std::string(what) + ": second band of the queue");
    }
    b.step();
  };
  check(0, "two planes");

  // Hand over the matching of the issue after the last commit
  b.announce(single_match(input, 1 % kPorts));
  for (int fence : {2, 1, 0, 1}) {
    cfg.plane_fence = fence;
    commit(b, cfg);
    check(fence, fence == 0 ? "fence removed" : "plane fenced");
  }

  // With plane 0 fenced a two-cell queue moves one cell, on plane 1
  auto x = b.issue(single_match(input, 1 % kPorts));
  b.expect(x[input].count == 1 && x[input].cls == 1 && x[input].head_bank == 0 && x[input].plane == 1,
           "fenced pair moves one cell on the plane in use");
  b.run_to_phase(7);
  b.expect(b.dut_req(input, 1 % kPorts) == 2 && b.dut_req2(input, 1 % kPorts) == 0,
           "remaining cell keeps its band and drains");
  b.run(16);
  return b.errors() == 0;
}

// Reserve one credit per bank for class 0 and leave no shared pool, so an output frees its class
// 0 credits one at a time. The age limit of one slot promotes every waiting head at once.
rb::Config scarce_config(std::array<int, 4> reserve = {1, 21, 21, 21}) {
  return config(2, {1, 2, 4, 8}, reserve, 1);
}

// Enqueue class 0 cells for output j at several inputs in the same cycles, banks alternating
void fill_queues(Bench& b, const std::vector<int>& inputs, int j, int cells) {
  for (int k = 0; k < cells; k++) {
    for (int i : inputs) b.in().enq[i] = rb::Enq{true, j, 0, k & 1};
    b.step();
  }
}

// Check the credit turn of output j and a class, class 0 unless named, in the model against
// the expected owner. The bench compares the design's turns with the model's in every cycle.
void expect_turn(Bench& b, int j, int owner, const std::string& what, int cls = 0) {
  const rb::Model& m = b.model();
  b.expect(m.turn_valid(j, cls) && m.turn(j, cls) == owner,
           what + ": model turn of class " + std::to_string(cls) + " (" + std::to_string(m.turn(j, cls)) +
               "), valid " + std::to_string(m.turn_valid(j, cls)) + ", expected " + std::to_string(owner));
}

// Check the pool turn of output j and bank e in the model against the expected class, or
// against a clear turn for a class of -1
void expect_pool(Bench& b, int j, int e, int cls, const std::string& what) {
  const rb::Model& m = b.model();
  bool ok = cls < 0 ? !m.pool_valid(j, e) : (m.pool_valid(j, e) && m.pool_turn(j, e) == cls);
  b.expect(ok, what + ": model pool turn of bank " + std::to_string(e) + " (" +
                   std::to_string(m.pool_turn(j, e)) + "), valid " + std::to_string(m.pool_valid(j, e)) +
                   ", expected " + std::to_string(cls));
}

// Serve output j as an engine that matches the favored input whenever it requests, else the
// lowest requesting input, until a source input runs dry at j. Every credit taken comes back
// in order, one in phase 3 of every return_every slots, so the output frees its credits one
// at a time. Returns the inputs served, in order.
std::vector<int> serve_scarce(Bench& b, int j, int favored, const std::vector<int>& sources, int slots,
                              int return_every = 1) {
  std::deque<std::pair<int, int>> owed;  // bank and class
  std::vector<int> served;
  for (int s = 0; s < slots; s++) {
    bool dry = false;
    for (int i : sources) {
      int cells = 0;
      for (int c = 0; c < rb::kClasses; c++) cells += b.model().cocc(i, j, c);
      dry = dry || cells == 0;
    }
    if (dry) break;
    b.run_to_phase(3);
    if (!owed.empty() && s % return_every == 0) {
      b.in().credit[j] = rb::Credit{true, owed.front().first, owed.front().second};
      owed.pop_front();
    }
    b.run_to_phase(7);
    int chosen = b.dut_req(favored, j) != 0 ? favored : -1;
    for (int i = 0; i < kPorts && chosen < 0; i++) {
      if (b.dut_req(i, j) != 0) chosen = i;
    }
    if (chosen < 0) continue;
    auto x = b.issue(single_match(chosen, j));
    if (x[chosen].count == 0) continue;
    served.push_back(chosen);
    owed.push_back({x[chosen].head_bank, x[chosen].cls});
    if (x[chosen].count == 2) owed.push_back({1 - x[chosen].head_bank, x[chosen].cls});
  }
  return served;
}

std::string served_text(const std::vector<int>& served) {
  std::string text;
  for (int i : served) text += std::to_string(i) + " ";
  return text;
}

// Check that the sources share the issues from the first one counted on. A credit turn keeps
// the last credit of its class only in its owner's head bank, so another input can take the
// credit of the other bank, and one turn can hold two issues. Every run of twice as many issues
// as sources must therefore serve each source, and no source may get more than two issues
// beyond any other.
void expect_shared(Bench& b, const std::vector<int>& served, const std::vector<int>& sources, size_t first) {
  const size_t window = 2 * sources.size();
  for (size_t k = first; k + window <= served.size(); k++) {
    for (int i : sources) {
      if (std::find(served.begin() + k, served.begin() + k + window, i) == served.begin() + k + window) {
        b.fail("issue " + std::to_string(k) + " starts a run of " + std::to_string(window) +
               " issues that misses input " + std::to_string(i));
        return;
      }
    }
  }
  int most = 0;
  int fewest = 1 << 30;
  for (int i : sources) {
    int count = static_cast<int>(std::count(served.begin() + std::min(first, served.size()), served.end(), i));
    most = std::max(most, count);
    fewest = std::min(fewest, count);
  }
  b.expect(most - fewest <= 2, "the sources' shares differ by more than two issues");
}

// Directed: promoted inputs of one output take its last free credit in turn, against an engine
// that would give it to input 0 every time
bool test_turn_rotation(Bench& b, int inputs) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config());
  b.run(16);
  std::vector<int> sources;
  for (int i = 0; i < inputs; i++) sources.push_back(i);
  fill_queues(b, sources, j, 24);
  b.run_slots(2);
  auto served = serve_scarce(b, j, 0, sources, 40 * inputs);
  std::printf("  inputs served in order: %s\n", served_text(served).c_str());
  b.expect(static_cast<int>(served.size()) >= 6 * inputs, "too few issues under scarce credits");
  expect_shared(b, served, sources, 0);
  b.run(16);
  return b.errors() == 0;
}

// Directed: flushing the owner's input clears its promoted bit, and the turn passes
bool test_turn_flush(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config());
  b.run(16);
  fill_queues(b, {0, 1}, j, 4);
  b.run_slots(2);
  b.run_to_phase(7);

  // Both were promoted in one sweep, so the search from input 0 plus one gives input 1
  expect_turn(b, j, 1, "both promoted");
  b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(0, j) == 0,
           "only the owner requests the last credit of each bank");
  b.step();
  b.start_flush(1);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "owner flushed");
  b.expect(b.dut_req(0, j) == rb::kTopBand && b.dut_req(1, j) == 0, "the new owner requests");
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 0, "the new owner takes the last credit of both banks");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a queue promoted at an input ahead of the owner in order does not take the turn
bool test_turn_ahead(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config());
  b.run(16);
  fill_queues(b, {1}, j, 1);
  b.run_slots(2);
  expect_turn(b, j, 1, "input 1 promoted alone");
  fill_queues(b, {0, 2}, j, 2);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 1, "inputs 0 and 2 promoted later");
  b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(0, j) == 0 && b.dut_req(2, j) == 0,
           "only the owner requests while it stays promoted");
  auto x = b.issue(single_match(1, j));
  b.expect(x[1].count == 1 && x[1].head_bank == 0, "the owner takes the last credit of bank 0");

  // The turn passes at the end of y+1 to the first promoted input after the owner
  b.step();
  expect_turn(b, j, 2, "owner issued");
  b.run_to_phase(3);
  b.in().credit[j] = rb::Credit{true, 0, 0};
  b.run_to_phase(7);
  b.expect(b.dut_req(2, j) == rb::kTopBand && b.dut_req(0, j) == 0,
           "the credit returned goes to the new owner");
  x = b.issue(single_match(2, j));
  b.expect(x[2].count == 2, "the new owner takes both banks");
  b.step();
  expect_turn(b, j, 0, "second owner issued");
  b.run(16);
  return b.errors() == 0;
}

// Directed: CT2 at the edges of a reserve and of the shared pool. Inputs 0 and 2 hold two cells
// and input 1 one, all promoted in one sweep, so input 1 owns the turn, takes the last credit
// of bank 0 alone, and passes the turn to input 2.
bool test_turn_edges(Bench& b) {
  struct Edge {
    const char* name;
    std::array<int, 4> reserve;
    bool two_at_zero;  // room for two with no credit in use
    bool one_at_one;   // room for one with one credit in use
    bool two_at_one;   // room for two with one credit in use
  };
  const Edge edges[] = {
      {"reserve 1, no pool", {1, 21, 21, 21}, false, false, false},
      {"reserve 2, no pool", {2, 21, 21, 21}, true, true, false},
      {"reserve 0, pool 1", {0, 21, 21, 21}, false, false, false},
      {"reserve 0, pool 2", {0, 21, 21, 20}, true, true, false},
  };
  const int j = kPorts - 1;
  for (const Edge& edge : edges) {
    std::printf("  %s\n", edge.name);
    b.reset();
    commit(b, scarce_config(edge.reserve));
    b.run(16);
    b.in().enq[1] = rb::Enq{true, j, 0, 0};
    fill_queues(b, {0, 2}, j, 2);
    b.run_slots(2);
    b.run_to_phase(7);
    expect_turn(b, j, 1, edge.name);
    b.expect(b.model().credit_check(j, 0, 0) && b.model().credit_check2(j, 0, 0) == edge.two_at_zero,
             "model checks with no credit in use");
    int other = edge.two_at_zero ? rb::kTopBand : 0;
    b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(0, j) == other && b.dut_req(2, j) == other,
             "requests with no credit in use");
    auto x = b.issue(single_match(1, j));
    b.expect(x[1].count == 1 && x[1].head_bank == 0, "owner takes one credit in bank 0");
    b.run_to_phase(7);
    expect_turn(b, j, 2, edge.name);
    b.expect(b.model().used(j, 0, 0) == 1 && b.model().credit_check(j, 0, 0) == edge.one_at_one &&
                 b.model().credit_check2(j, 0, 0) == edge.two_at_one,
             "model checks with one credit in use");
    b.expect(b.dut_req(2, j) == (edge.one_at_one ? rb::kTopBand : 0) &&
                 b.dut_req(0, j) == (edge.two_at_one ? rb::kTopBand : 0),
             "requests with one credit in use");
    b.run(16);
  }
  return b.errors() == 0;
}

// Directed: a multicast copy takes the last free credit of a bank that a unicast owner waits
// for, because the turn binds unicast queues only
bool test_turn_mcast(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  const int mcast_input = 2;
  commit(b, scarce_config());
  b.run(16);
  fill_queues(b, {0}, j, 2);
  b.run_slots(2);
  fill_queues(b, {1}, j, 1);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "input 0 promoted first");
  b.expect(b.dut_req(0, j) == rb::kTopBand && b.dut_req(1, j) == 0, "only the owner requests");

  // Show the cell from phase 1 of slot X. The step of phases 6 and 7 of slot X offers it to
  // the engine of slot X+1, whose matching issues in phase 0 of slot X+3.
  const std::vector<int> idle(kPorts, -1);
  b.issue(idle);
  b.set_window(mcast_input, 0, true, 0, 1u << j);
  const uint64_t due = 8 * (b.slot() + 3);
  b.expect_copies(due, mcast_input, 0, 0, 1u << j);
  bool seen = false;
  for (int s = 0; s < 3; s++) {
    b.issue(idle);
    if (b.cycle() == due + 1) {
      seen = true;
      b.expect(b.copies_issued(mcast_input) == (1u << j), "model gives the copy the last credit");
      b.expect(b.dut_copy_dest(mcast_input) == (1u << j), "design issues the copy");
    } else {
      b.expect(b.dut_copy_dest(mcast_input) == 0, "no copy before its issue");
    }
  }
  b.expect(seen, "the copy's issue was not reached");

  // The buffer removes the cell at the end of y+1
  b.step();
  b.set_window(mcast_input, 0, false, 0, 0);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "after the copy");
  b.expect(b.model().used(j, 0, 0) == 1 && b.dut_req(0, j) == 0,
           "the owner waits for bank 0 after the copy took its credit");
  b.run_to_phase(3);
  b.in().credit[j] = rb::Credit{true, 0, 0};
  b.run_to_phase(7);
  b.expect(b.dut_req(0, j) == rb::kTopBand && b.dut_req(1, j) == 0, "the returned credit goes to the owner");
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2, "the owner takes both banks");
  b.run(16);
  return b.errors() == 0;
}

// Enqueue cells of one class for output j at one input, banks alternating
void fill_queue(Bench& b, int i, int j, int c, int cells) {
  for (int k = 0; k < cells; k++) {
    b.in().enq[i] = rb::Enq{true, j, c, k & 1};
    b.step();
  }
}

// Directed: a promoted class 1 queue of input 1 and a promoted class 2 queue of input 2 share a
// pool of two credits per bank, with no reserve for either class. The output frees one credit
// every eight slots and the engine favors input 1, yet the turn keeps each freed credit for its
// owner's class, so the two queues are served in turn.
bool test_turn_two_classes(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config({31, 0, 0, 31}));
  b.run(16);
  fill_queue(b, 1, j, 1, 16);
  fill_queue(b, 2, j, 2, 16);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 1, "class 1 promoted first", 1);
  auto served = serve_scarce(b, j, 1, {1, 2}, 160, 8);
  std::printf("  inputs served in order: %s\n", served_text(served).c_str());
  b.expect(served.size() >= 12, "too few issues under scarce credits");

  // The first issues share the free pool. From the fifth on, every credit comes back alone.
  expect_shared(b, served, {1, 2}, 4);
  b.expect(b.pool_class_cycles_[1] > 0 && b.pool_class_cycles_[2] > 0, "the pool turn names both classes");
  b.run(16);
  return b.errors() == 0;
}

// Directed: class 0 owns the turn but has used its reserve and the pool is empty, so a queue of
// class 1 takes the last credit of its own reserve in each bank without room for two
bool test_turn_other_reserve(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {1, 4, 30, 29}, 64));
  b.run(16);

  // Class 0 takes its reserve in both banks and class 1 three credits in each, all before any
  // promotion
  fill_queue(b, 1, j, 0, 4);
  fill_queue(b, 2, j, 1, 8);
  auto x = b.issue(single_match(1, j));
  b.expect(x[1].count == 2 && x[1].cls == 0, "class 0 takes its reserve");
  for (int k = 0; k < 3; k++) {
    x = b.issue(single_match(2, j));
    b.expect(x[2].count == 2 && x[2].cls == 1, "class 1 takes one credit per bank");
  }

  // Promote both: class 0 first in order, so input 1 owns the turn
  commit(b, config(2, {1, 2, 4, 8}, {1, 4, 30, 29}, 1));
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 1, "class 0 owns the turn");
  const rb::Model& m = b.model();
  for (int e = 0; e < 2; e++) {
    b.expect(!m.credit_check(j, e, 0) && m.credit_check(j, e, 1) && !m.credit_check2(j, e, 1) &&
                 !m.credit_check_owner(j, e, 1) && m.can_take(2, j, e, 1),
             "model: class 0 without room, class 1 with its last reserve credit");
  }
  b.expect(b.dut_req(2, j) == rb::kTopBand && b.dut_req(1, j) == 0,
           "class 1 requests while the owner's class cannot take");
  x = b.issue(single_match(2, j));
  b.expect(x[2].count == 2 && x[2].cls == 1, "class 1 takes the last credit of its reserve in both banks");
  b.step();
  expect_turn(b, j, 1, "the owner keeps the turn");
  b.run(16);
  return b.errors() == 0;
}

// Directed: the multicast step takes the owner's input, so the owner stops contending in the
// first cycle of that engine's slot and the turn passes to the next contender at its end
bool test_turn_mcast_held(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  const int copy_output = 0;
  commit(b, scarce_config());
  b.run(16);
  fill_queues(b, {0}, j, 2);
  b.run_slots(2);
  fill_queues(b, {1}, j, 2);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "input 0 promoted first");

  // Show a multicast cell at input 0 from phase 1 of slot X. The step of slot X grants it for
  // the engine of slot X+1, which holds input 0 in cycles 8X+8 to 8X+15 and issues the copy in
  // phase 0 of slot X+3.
  const std::vector<int> idle(kPorts, -1);
  b.issue(idle);
  b.set_window(0, 2, true, 0, 1u << copy_output);
  const uint64_t held_from = 8 * (b.slot() + 1);
  const uint64_t due = held_from + 16;
  b.expect_copies(due, 0, 2, 0, 1u << copy_output);
  b.announce(idle);
  b.run_to_phase(7);
  b.step();
  b.expect(b.cycle() == held_from, "testbench reached the first held cycle");
  expect_turn(b, j, 0, "the owner contended in the cycle before");
  b.issue(idle);
  expect_turn(b, j, 1, "held owner loses the turn at the end of its first held cycle");
  b.run_to_phase(7);
  expect_turn(b, j, 1, "the turn holds after the hold ends");
  b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(0, j) == 0, "only the new owner requests");
  bool seen = false;
  for (int s = 0; s < 2; s++) {
    b.issue(idle);
    if (b.cycle() == due + 1) {
      seen = true;
      b.expect(b.copies_issued(0) == (1u << copy_output), "model issues the copy");
      b.expect(b.dut_copy_dest(0) == (1u << copy_output), "design issues the copy");
    }
  }
  b.expect(seen, "the copy's issue was not reached");
  b.step();
  b.set_window(0, 2, false, 0, 0);
  auto x = b.issue(single_match(1, j));
  b.expect(x[1].count == 2, "the new owner takes the last credit of both banks");
  b.step();
  expect_turn(b, j, 0, "the turn comes back to input 0");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a pause of the owner's class at its output stops it contending, so its credit turn
// clears and the pool turn that names its class passes, both at the end of the first cycle of
// the pause mask
bool test_turn_paused(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 1));
  b.run(16);
  fill_queue(b, 1, j, 0, 2);
  b.run_slots(2);
  fill_queue(b, 2, j, 1, 2);
  b.run_slots(2);
  expect_turn(b, j, 1, "input 1 promoted first");
  expect_turn(b, j, 2, "input 2 promoted later", 1);
  expect_pool(b, j, 0, 0, "class 0 waited first");
  for (int c = 0; c < 4; c++) b.in().pause[j][c] = c == 0;
  int cycles = 0;
  while (!b.model().pause_mask(j, 0, b.in()) && cycles < 16) {
    expect_turn(b, j, 1, "the owner keeps the turn until the mask closes its class");
    b.step();
    cycles++;
  }
  b.expect(cycles == 8, "the pause reaches the mask after eight cycles");
  expect_turn(b, j, 1, "the owner contended in the cycle before");
  expect_pool(b, j, 0, 0, "class 0 waited in the cycle before");
  b.step();
  b.expect(!b.model().turn_valid(j, 0) && b.model().turn(j, 0) == 1,
           "paused owner loses the turn, which clears with no other contender");
  expect_pool(b, j, 0, 1, "the pool turn passes to the class that still waits");
  expect_turn(b, j, 2, "the other class keeps its turn", 1);
  b.in().pause[j][0] = false;
  b.run_slots(2);
  expect_turn(b, j, 1, "the owner takes the turn again once its class opens");
  expect_pool(b, j, 0, 1, "the pool turn holds while its class waits");
  b.run(16);
  return b.errors() == 0;
}

// Directed: a credit turn passes in input order from one past its owner and wraps, a pool turn
// passes to the next class that waits, and with no contender a credit turn clears and keeps
// its input
bool test_turn_order(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 1));
  b.run(16);
  enq(b, 2, j, 1, 0);
  b.run_slots(2);
  expect_turn(b, j, 2, "input 2 class 1 promoted alone", 1);
  expect_pool(b, j, 0, 1, "class 1 waits in bank 0");
  b.in().enq[0] = rb::Enq{true, j, 1, 0};
  b.in().enq[3] = rb::Enq{true, j, 1, 0};
  b.in().enq[1] = rb::Enq{true, j, 2, 0};
  b.step();
  b.run_slots(2);
  expect_turn(b, j, 2, "later promotions leave the turn", 1);
  expect_turn(b, j, 1, "class 2 has a turn of its own", 2);
  expect_pool(b, j, 0, 1, "the pool turn holds while class 1 waits");
  struct Pass {
    int input;
    int next_input;
  };
  const Pass passes[] = {{2, 3}, {3, 0}};
  for (const Pass& pass : passes) {
    auto x = b.issue(single_match(pass.input, j));
    b.expect(x[pass.input].count == 1 && x[pass.input].cls == 1, "the owner's class is issued");
    b.step();
    expect_turn(b, j, pass.next_input, "next in order", 1);
    expect_pool(b, j, 0, 2, "the pool turn passes to class 2 with the owner's issue");
  }
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 1 && x[0].cls == 1, "the last owner is issued");
  b.step();
  const rb::Model& m = b.model();
  b.expect(!m.turn_valid(j, 1) && m.turn(j, 1) == 0, "with no contender the turn clears and keeps its input");
  expect_turn(b, j, 1, "class 2 keeps its turn", 2);
  x = b.issue(single_match(1, j));
  b.expect(x[1].count == 1 && x[1].cls == 2, "the class 2 owner is issued");
  b.step();
  expect_pool(b, j, 0, -1, "with no class waiting the pool turn clears");
  b.expect(m.pool_turn(j, 0) == 2, "a clear pool turn keeps its class");
  b.run(16);
  return b.errors() == 0;
}

// Directed: class 1 has no reserve and the reserves fill the bank, so it can never be given a
// credit. Its promoted queue at input 0 comes first in order but never takes the turn, which
// goes to the class 0 queues of inputs 1 and 2. They share the last credit of each bank in turn.
bool test_turn_unfunded(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config({1, 0, 32, 31}));
  b.run(16);
  fill_queue(b, 0, j, 1, 2);
  b.run_slots(2);
  b.run_to_phase(7);
  b.expect(!b.model().turn_valid(j, 1), "an unfunded class leaves the turn clear");
  b.expect(b.dut_req(0, j) == 0, "the unfunded class requests nothing");
  fill_queue(b, 1, j, 0, 16);
  fill_queue(b, 2, j, 0, 16);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 1, "the first funded queue in order takes the turn");
  auto served = serve_scarce(b, j, 1, {1, 2}, 240, 8);
  std::printf("  inputs served in order: %s\n", served_text(served).c_str());
  b.expect(served.size() >= 12, "too few issues under scarce credits");
  expect_shared(b, served, {1, 2}, 2);
  b.expect(b.model().cocc(0, j, 1) == 2, "the unfunded queue keeps its cells");
  b.run(16);
  return b.errors() == 0;
}

// Directed: classes 0 and 2 keep 60 and one credit per bank, the shared pool holds three per
// bank and class 3 fills it. The class 1 queue of input 0 has no reserve and finds the pool
// full, so it can never take a credit, yet it keeps its credit turn and the pool turn of its
// bank. The class 2 queues of inputs 1 and 2 take class 2's freed credit in turn all the same,
// against an engine that favors input 1.
bool test_turn_pool_full(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config({60, 0, 1, 0}));
  b.run(16);
  fill_queue(b, 3, j, 3, 6);
  for (int k = 0; k < 3; k++) {
    auto x = b.issue(single_match(3, j));
    b.expect(x[3].count == 2 && x[3].cls == 3, "class 3 takes one pool credit per bank");
  }
  fill_queue(b, 0, j, 1, 2);
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "the class 1 queue owns its turn", 1);
  expect_pool(b, j, 0, 1, "class 1 waits in bank 0");
  b.expect(b.dut_req(0, j) == 0, "class 1 finds no credit");
  fill_queue(b, 1, j, 2, 16);
  fill_queue(b, 2, j, 2, 16);
  b.run_slots(2);
  auto served = serve_scarce(b, j, 1, {1, 2}, 200, 8);
  std::printf("  inputs served in order: %s\n", served_text(served).c_str());
  b.expect(served.size() >= 12, "too few issues under scarce credits");
  expect_shared(b, served, {1, 2}, 0);
  expect_turn(b, j, 0, "the class 1 owner keeps its turn", 1);
  b.expect(b.model().cocc(0, j, 1) == 2, "the class 1 queue keeps its cells");
  b.expect(b.model().used(j, 0, 3) == 3 && b.model().used(j, 1, 3) == 3, "class 3 still holds the pool");
  b.run(16);
  return b.errors() == 0;
}

// Directed: class 0 keeps one credit per bank and there is no pool. Input 0 moves two class 0
// cells, which take class 0's credit in each bank, and its third cell owns class 0's turn with
// no credit to take. The class 3 queues of inputs 1 and 2 take class 3's freed credits in turn
// against an engine that favors input 1.
bool test_turn_reserve_used(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config({1, 29, 30, 4}));
  b.run(16);
  fill_queue(b, 0, j, 0, 3);
  auto x = b.issue(single_match(0, j));
  b.expect(x[0].count == 2 && x[0].cls == 0, "class 0 takes its credit in each bank");
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 0, "the third class 0 cell owns the turn");
  expect_pool(b, j, 0, 0, "class 0 waits in bank 0");
  b.expect(b.dut_req(0, j) == 0, "class 0 finds no credit");
  fill_queue(b, 1, j, 3, 16);
  fill_queue(b, 2, j, 3, 16);
  b.run_slots(2);
  auto served = serve_scarce(b, j, 1, {1, 2}, 240, 8);
  std::printf("  inputs served in order: %s\n", served_text(served).c_str());
  b.expect(served.size() >= 12, "too few issues under scarce credits");
  expect_shared(b, served, {1, 2}, 4);
  expect_turn(b, j, 0, "the class 0 owner keeps its turn");
  b.expect(b.model().cocc(0, j, 0) == 1, "the class 0 queue keeps its last cell");
  b.run(16);
  return b.errors() == 0;
}

// Directed: class 0 keeps one credit per bank and there is no pool. Input 1 owns class 0's turn
// with its head in bank 0, so input 3, whose head is in bank 0 too, is kept from the last credit
// there, while input 2, whose head is in bank 1, takes the last credit of bank 1.
bool test_turn_other_bank(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config());
  b.run(16);
  b.in().enq[1] = rb::Enq{true, j, 0, 0};
  b.in().enq[2] = rb::Enq{true, j, 0, 1};
  b.in().enq[3] = rb::Enq{true, j, 0, 0};
  b.step();
  b.run_slots(2);
  b.run_to_phase(7);
  expect_turn(b, j, 1, "input 1 owns the turn");
  expect_pool(b, j, 0, 0, "class 0 waits in bank 0");
  expect_pool(b, j, 1, -1, "no class waits in bank 1");
  b.expect(!b.model().credit_check2(j, 1, 0), "no room for two in bank 1");
  b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(2, j) == rb::kTopBand && b.dut_req(3, j) == 0,
           "the owner and the queue with its head in the other bank request");
  auto x = b.issue(single_match(2, j));
  b.expect(x[2].count == 1 && x[2].head_bank == 1, "input 2 takes the last credit of bank 1");
  b.step();
  expect_turn(b, j, 1, "the owner keeps the turn");
  b.run_to_phase(7);
  b.expect(b.dut_req(1, j) == rb::kTopBand && b.dut_req(3, j) == 0, "the owner still finds its credit");
  x = b.issue(single_match(1, j));
  b.expect(x[1].count == 1 && x[1].head_bank == 0, "the owner takes the last credit of bank 0");
  b.run(16);
  return b.errors() == 0;
}

// Directed: the pool turn of bank 0 names class 1, whose owner is issued in cycle y. It holds
// through y and passes to class 2 at the end of y+1, with the credit turn of class 1.
bool test_pool_turn_pass(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 1));
  b.run(16);
  fill_queue(b, 1, j, 1, 1);
  b.run_slots(2);
  fill_queue(b, 2, j, 2, 1);
  b.run_slots(2);
  expect_pool(b, j, 0, 1, "class 1 waited first");
  auto x = b.issue(single_match(1, j));
  b.expect(x[1].count == 1 && x[1].cls == 1, "the class 1 owner is issued");
  const uint64_t y = b.cycle() - 1;
  expect_pool(b, j, 0, 1, "the pool turn holds at the end of the issue cycle");
  expect_turn(b, j, 1, "the credit turn holds at the end of the issue cycle", 1);
  b.step();
  b.expect(b.cycle() == y + 2, "testbench reached cycle y+2");
  expect_pool(b, j, 0, 2, "the pool turn passes at the end of y+1");
  b.expect(!b.model().turn_valid(j, 1), "the credit turn of class 1 clears at the end of y+1");
  b.run(16);
  expect_pool(b, j, 0, 2, "the pool turn holds while class 2 waits");
  return b.errors() == 0;
}

// Directed: input 1 owns class 0's turn with its head in bank 0, and input 2 has its head in
// bank 1. When input 1 is issued in cycle y, the credit turn passes at the end of y+1, the pool
// turn of bank 0 clears at the same edge, and the pool turn of bank 1 names class 0 one cycle
// later, at the end of y+2.
bool test_pool_turn_new_owner(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, config(2, {1, 2, 4, 8}, {8, 8, 8, 8}, 1));
  b.run(16);
  b.in().enq[1] = rb::Enq{true, j, 0, 0};
  b.in().enq[2] = rb::Enq{true, j, 0, 1};
  b.step();
  b.run_slots(2);
  expect_turn(b, j, 1, "input 1 owns the turn");
  expect_pool(b, j, 0, 0, "class 0 waits in bank 0");
  expect_pool(b, j, 1, -1, "no class waits in bank 1");
  auto x = b.issue(single_match(1, j));
  b.expect(x[1].count == 1, "the owner is issued");
  expect_turn(b, j, 1, "cycle y+1: the turn holds");
  b.step();
  expect_turn(b, j, 2, "cycle y+2: the turn has passed");
  expect_pool(b, j, 0, -1, "cycle y+2: the pool turn of bank 0 has cleared");
  expect_pool(b, j, 1, -1, "cycle y+2: the new owner is not yet named in bank 1");
  b.step();
  expect_pool(b, j, 1, 0, "cycle y+3: the pool turn of bank 1 names class 0");
  b.run(16);
  return b.errors() == 0;
}

// Directed: inputs 1 and 2 hold one class 0 cell each with the head in bank 1, and input 1
// owns the turn. A flush of input 1 starting in cycle D resets its head bank at the end of D,
// and the turn passes at the end of D+1, so in cycle D+2 input 2 reads the check of bank 1
// from a turn that names input 1 with its head in bank 0. The bench compares every reader's
// check with the model in each of these cycles.
bool test_turn_flush_head(Bench& b) {
  b.reset();
  const int j = kPorts - 1;
  commit(b, scarce_config());
  b.run(16);
  b.in().enq[1] = rb::Enq{true, j, 0, 1};
  b.in().enq[2] = rb::Enq{true, j, 0, 1};
  b.step();
  b.run_slots(2);
  b.run_to_phase(2);
  expect_turn(b, j, 1, "input 1 owns the turn");
  expect_pool(b, j, 1, 0, "class 0 waits in bank 1");
  b.expect(!b.model().can_take(2, j, 1, 0), "input 2 is kept from the last credit of bank 1");
  b.start_flush(1);
  b.step();
  expect_turn(b, j, 1, "cycle D+1: the turn still names the flushed input");
  b.expect(!b.model().can_take(2, j, 1, 0), "cycle D+1: the check reads the head bank of cycle D");
  b.step();
  expect_turn(b, j, 2, "cycle D+2: the turn has passed");
  b.expect(b.model().can_take(2, j, 1, 0), "cycle D+2: input 2 reads the check of bank 1");
  b.run(16);
  return b.errors() == 0;
}

// Random traffic, pauses, returns, flushes and configuration changes
bool test_random(Bench& b, uint64_t seed, int slots, bool mix_weight = false) {
  std::mt19937_64 rng(seed);
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); };
  b.reset();
  b.set_flush_noise(true);
  b.next_cfg().age_limit = 1 + pick(30);
  b.run_slots(1);
  double enq_rate = 0.2;
  double return_rate = 0.2;
  double drop_rate = 0.02;
  double flush_rate = 0.0;
  double match_rate = 0.9;

  // Draw the fence from a generator of its own, so the rest of the traffic is as before
  std::mt19937_64 fence_rng(seed + 0x9e3779b97f4a7c15ull);
  auto fence_draw = [&]() {
    return fence_rng() % 2 == 0 ? 0 : 1 + static_cast<int>(fence_rng() % 2);
  };
  uint64_t fence_changes = 0;

  // Draw the weight and the wait thresholds from a third generator, only where they are mixed
  std::mt19937_64 weight_rng(seed + 0x3c6ef372fe94f82bull);
  auto wait_draw = [&](rb::Config& cfg) {
    cfg.weight = static_cast<int>(weight_rng() % 2);
    int w = static_cast<int>(weight_rng() % 3);
    for (int k = 0; k < 4; k++) {
      cfg.wait_thresh[k] = weight_rng() % 25 == 0 ? static_cast<int>(weight_rng() % 1024) : w;
      w += static_cast<int>(weight_rng() % 12);
    }
  };
  uint64_t weight_changes = 0;

  // Lay short pause pulses from a fourth generator over the long pauses that the flips set
  std::mt19937_64 pulse_rng(seed + 0xdaa66d2c7ddf743full);
  std::vector<std::array<bool, 4>> base_pause(kPorts, {false, false, false, false});
  std::vector<std::array<int, 4>> pulse_left(kPorts, {0, 0, 0, 0});
  rb::Config staged;
  for (int slot = 0; slot < slots; slot++) {
    // Change rates from time to time, so banks fill and drain
    if (slot % 150 == 0) {
      enq_rate = 0.02 + 0.4 * chance(0.5) * std::uniform_real_distribution<double>(0, 1)(rng);
      return_rate = chance(0.3) ? 0.01 : 0.05 + 0.5 * std::uniform_real_distribution<double>(0, 1)(rng);
      match_rate = 0.3 + 0.7 * std::uniform_real_distribution<double>(0, 1)(rng);
      drop_rate = chance(0.5) ? 0.0 : 0.1 * return_rate;
      flush_rate = chance(0.5) ? 0.0 : 0.02;
    }
    for (int p = 0; p < 8; p++) {
      rb::Inputs& in = b.in();
      const rb::Model& m = b.model();

      // Enqueue notices, kept inside the buffer size
      for (int i = 0; i < kPorts; i++) {
        if (!chance(enq_rate)) continue;
        int j = pick(kPorts);
        int c = pick(4);
        int sum = 0;
        for (int jj = 0; jj < kPorts; jj++)
          for (int cc = 0; cc < 4; cc++) sum += m.cocc(i, jj, cc);
        if (sum >= kVoqCells - 8) continue;
        bool mcast = chance(0.1);
        in.enq[i] = rb::Enq{true, mcast ? pick(32) : j, c, pick(2), mcast};
      }

      // Transmit and drop returns of credits that no cancel can still return
      std::vector<int> avail(kPorts * 2 * 4);
      for (int j = 0; j < kPorts; j++)
        for (int e = 0; e < 2; e++)
          for (int c = 0; c < 4; c++) avail[(j * 2 + e) * 4 + c] = m.used(j, e, c) - b.fresh(j, e, c);
      for (int j = 0; j < kPorts; j++) {
        if (chance(return_rate)) {
          int e = pick(2);
          int c = pick(4);
          for (int t = 0; t < 8; t++) {
            int ee = (e + t / 4) % 2;
            int cc = (c + t) % 4;
            if (avail[(j * 2 + ee) * 4 + cc] > 0) {
              in.credit[j] = rb::Credit{true, ee, cc};
              avail[(j * 2 + ee) * 4 + cc]--;
              break;
            }
          }
        }
        for (int e = 0; e < 2; e++) {
          if (!chance(drop_rate)) continue;
          int c = pick(4);
          for (int t = 0; t < 4; t++) {
            int cc = (c + t) % 4;
            if (avail[(j * 2 + e) * 4 + cc] > 0) {
              in.drop[j][e] = rb::Credit{true, e, cc};
              avail[(j * 2 + e) * 4 + cc]--;
              break;
            }
          }
        }
      }

      // Flushes at any phase
      if (chance(flush_rate)) {
        int i = pick(kPorts);
        if (b.can_flush(i)) b.start_flush(i);
      }

      // Pause flips, and pulses of 1 to 12 cycles that invert the pause
      if (chance(0.05)) {
        int j = pick(kPorts);
        int c = pick(4);
        base_pause[j][c] = !base_pause[j][c];
      }
      if (pulse_rng() % 16 == 0) {
        int j = static_cast<int>(pulse_rng() % kPorts);
        int c = static_cast<int>(pulse_rng() % 4);
        pulse_left[j][c] = 1 + static_cast<int>(pulse_rng() % 12);
      }
      for (int j = 0; j < kPorts; j++) {
        for (int c = 0; c < 4; c++) {
          in.pause[j][c] = base_pause[j][c] != (pulse_left[j][c] > 0);
          if (pulse_left[j][c] > 0) pulse_left[j][c]--;
        }
      }

      // Random valid matching, biased toward queues with cells, handed over in phase 7 and
      // issued in the next phase 0
      if (p == 0 && b.handed_over()) b.issue_handed_over();
      if (p == 7 && b.cycle() >= 15) {
        std::vector<int> match(kPorts, -1);
        std::vector<bool> taken(kPorts, false);
        std::vector<int> order(kPorts);
        for (int i = 0; i < kPorts; i++) order[i] = i;
        std::shuffle(order.begin(), order.end(), rng);
        for (int i : order) {
          if (!chance(match_rate)) continue;
          std::vector<int> candidates;
          bool want_busy = chance(0.8);
          for (int j = 0; j < kPorts; j++) {
            if (taken[j]) continue;
            bool busy = false;
            for (int c = 0; c < 4; c++) busy |= m.cocc(i, j, c) > 0;
            if (!want_busy || busy) candidates.push_back(j);
          }
          if (candidates.empty()) continue;
          int j = candidates[pick(static_cast<int>(candidates.size()))];
          taken[j] = true;
          match[i] = j;
        }
        b.announce(match);
      }

      // Draw the changes of the active set in phase 0 and let the next state carry them in
      // phase 7, so that they take effect at the following slot boundary
      if (p == 0) staged = b.next_cfg();

      // New active set
      if (p == 0 && chance(0.05)) {
        rb::Config cfg;
        cfg.thresh_count = 1 + pick(4);
        int t = 1 + pick(3);
        for (int k = 0; k < 4; k++) {
          cfg.thresh[k] = t;
          t += chance(0.1) ? -pick(t) : 1 + pick(6);
          if (t < 1) t = 1;
        }
        for (int c = 0; c < 4; c++) cfg.reserve[c] = chance(0.1) ? 40 + pick(60) : pick(20);
        cfg.age_limit = chance(0.1) ? pick(1024) : pick(40);
        cfg.plane_fence = fence_draw();
        if (cfg.plane_fence != staged.plane_fence) fence_changes++;
        if (mix_weight) wait_draw(cfg);
        if (cfg.weight != staged.weight) weight_changes++;
        staged = cfg;
      }

      // Switch the weight alone
      if (mix_weight && p == 0 && weight_rng() % 20 == 0) {
        staged.weight ^= 1;
        weight_changes++;
      }

      // Fence, move or clear a plane alone
      if (p == 0 && fence_rng() % 25 == 0) {
        int fence = static_cast<int>(fence_rng() % 3);
        if (fence != staged.plane_fence) fence_changes++;
        staged.plane_fence = fence;
      }
      if (p == 7) b.next_cfg() = staged;

      // Count the credits that a class turn keeps from the other inputs of its class, and that
      // a pool turn keeps from the other classes
      for (int j = 0; j < kPorts; j++) {
        for (int e = 0; e < 2; e++) {
          for (int c = 0; c < 4; c++) {
            if (m.class_blocks(j, e, c)) b.turn_held_++;
            if (m.pool_blocks(j, e, c)) b.turn_held_other_++;
          }
        }
      }
      b.step();
    }
    if (slot % 1000 == 999) std::printf("  seed %llu: %d slots\n", static_cast<unsigned long long>(seed), slot + 1);
  }

  std::printf("  fence changes %llu, cells moved with a plane fenced %llu, on the other plane %llu\n",
              static_cast<unsigned long long>(fence_changes),
              static_cast<unsigned long long>(b.single_plane_cells_),
              static_cast<unsigned long long>(b.crossed_cells_));
  b.expect(fence_changes > 0 && b.single_plane_cells_ > 0 && b.crossed_cells_ > 0,
           "traffic missed a fence change or a cell on the other plane");
  if (mix_weight) {
    std::printf("  weight changes %llu, cells moved under wait %llu\n",
                static_cast<unsigned long long>(weight_changes),
                static_cast<unsigned long long>(b.wait_cells_));
    b.expect(weight_changes > 0 && b.wait_cells_ > 0, "traffic missed a weight change or a cell under wait");
  }

  // Compare every credit in use once the last returns have landed
  int model_sum = 0;
  for (int j = 0; j < kPorts; j++)
    for (int e = 0; e < 2; e++)
      for (int c = 0; c < 4; c++) model_sum += b.model().used(j, e, c);
  b.expect(b.dut_used_sum() == model_sum, "design and model hold the same credits at the end");
  return b.errors() == 0;
}

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  int passed = 0;
  int failed = 0;
  auto report = [&](const char* name, const std::function<bool()>& test) {
    std::printf("test %s, %d ports\n", name, kPorts);
    std::fflush(stdout);
    bool ok = test();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", name);
    std::fflush(stdout);
    (ok ? passed : failed)++;
  };

  std::mt19937_64 rng(0x5eed0001);
  report("single_cell_twice", [&] { Bench b("single_cell_twice"); return test_single_cell_twice(b); });
  report("one_credit_pair", [&] { Bench b("one_credit_pair"); return test_one_credit_pair(b); });
  report("paused_class", [&] { Bench b("paused_class"); return test_paused_class(b); });
  report("pause_window", [&] { Bench b("pause_window"); return test_pause_window(b); });
  report("pause_after_snapshot", [&] { Bench b("pause_after_snapshot"); return test_pause_after_snapshot(b); });
  report("pause_pulse", [&] { Bench b("pause_pulse"); return test_pause_pulse(b); });
  report("reserve_raise", [&] { Bench b("reserve_raise"); return test_reserve_raise(b); });
  report("isolated_cells", [&] { Bench b("isolated_cells"); return test_isolated_cells(b, rng); });
  report("promotion_at_limit", [&] { Bench b("promotion_at_limit"); return test_promotion_at_limit(b); });
  report("sticky_wrap", [&] { Bench b("sticky_wrap"); return test_sticky_wrap(b); });
  report("clear_on_head_change", [&] { Bench b("clear_on_head_change"); return test_clear_on_head_change(b); });
  report("lone_cell", [&] { Bench b("lone_cell"); return test_lone_cell(b); });
  report("top_band_ties", [&] { Bench b("top_band_ties"); return test_top_band_ties(b); });
  report("rewrite_promoted", [&] { Bench b("rewrite_promoted"); return test_rewrite_promoted(b, rng); });
  report("flush_issue", [&] { Bench b("flush_issue"); return test_flush_issue(b); });
  report("flush_promoted", [&] { Bench b("flush_promoted"); return test_flush_promoted(b); });
  report("returns_meet", [&] { Bench b("returns_meet"); return test_returns_meet(b); });
  report("output_fence", [&] { Bench b("output_fence"); return test_output_fence(b); });
  report("single_plane_issue", [&] { Bench b("single_plane_issue"); return test_single_plane_issue(b); });
  report("single_plane_band2", [&] { Bench b("single_plane_band2"); return test_single_plane_band2(b); });
  report("wait_bands", [&] { Bench b("wait_bands"); return test_wait_bands(b); });
  report("wait_issue_band", [&] { Bench b("wait_issue_band"); return test_wait_issue_band(b); });
  report("wait_band_zero", [&] { Bench b("wait_band_zero"); return test_wait_band_zero(b); });
  report("weight_switch", [&] { Bench b("weight_switch"); return test_weight_switch(b); });
  report("emptied_by_issue", [&] { Bench b("emptied_by_issue"); return test_emptied_by_issue(b); });
  report("new_head_band", [&] { Bench b("new_head_band"); return test_new_head_band(b); });
  report("wait_wrap", [&] { Bench b("wait_wrap"); return test_wait_wrap(b); });
  report("wait_single_plane", [&] { Bench b("wait_single_plane"); return test_wait_single_plane(b); });
  report("turn_two_inputs", [&] { Bench b("turn_two_inputs"); return test_turn_rotation(b, 2); });
  report("turn_three_inputs", [&] { Bench b("turn_three_inputs"); return test_turn_rotation(b, 3); });
  report("turn_flush", [&] { Bench b("turn_flush"); return test_turn_flush(b); });
  report("turn_ahead", [&] { Bench b("turn_ahead"); return test_turn_ahead(b); });
  report("turn_edges", [&] { Bench b("turn_edges"); return test_turn_edges(b); });
  report("turn_mcast", [&] { Bench b("turn_mcast"); return test_turn_mcast(b); });
  report("turn_two_classes", [&] { Bench b("turn_two_classes"); return test_turn_two_classes(b); });
  report("turn_other_reserve", [&] { Bench b("turn_other_reserve"); return test_turn_other_reserve(b); });
  report("turn_mcast_held", [&] { Bench b("turn_mcast_held"); return test_turn_mcast_held(b); });
  report("turn_paused", [&] { Bench b("turn_paused"); return test_turn_paused(b); });
  report("turn_order", [&] { Bench b("turn_order"); return test_turn_order(b); });
  report("turn_unfunded", [&] { Bench b("turn_unfunded"); return test_turn_unfunded(b); });
  report("turn_pool_full", [&] { Bench b("turn_pool_full"); return test_turn_pool_full(b); });
  report("turn_reserve_used", [&] { Bench b("turn_reserve_used"); return test_turn_reserve_used(b); });
  report("turn_other_bank", [&] { Bench b("turn_other_bank"); return test_turn_other_bank(b); });
  report("pool_turn_pass", [&] { Bench b("pool_turn_pass"); return test_pool_turn_pass(b); });
  report("pool_turn_new_owner", [&] { Bench b("pool_turn_new_owner"); return test_pool_turn_new_owner(b); });
  report("turn_flush_head", [&] { Bench b("turn_flush_head"); return test_turn_flush_head(b); });
  const int slots = kPorts <= 8 ? 6000 : 1200;
  uint64_t held_other = 0;
  for (uint64_t seed : {1ull, 2ull, 3ull, 4ull, 5ull}) {
    // Seeds 4 and 5 mix the two weights
    const bool mix_weight = seed >= 4;
    std::string name = (mix_weight ? "random_wait_seed_" : "random_seed_") + std::to_string(seed);
    report(name.c_str(), [&] {
      Bench b(name);
      bool ok = test_random(b, seed, slots, mix_weight);
      held_other += b.turn_held_other_;
      std::printf("  %llu request checks, %llu transfer checks\n",
                  static_cast<unsigned long long>(b.req_checks_),
                  static_cast<unsigned long long>(b.xfer_checks_));
      std::printf("  matched transfers of 0, 1, 2 cells: %llu, %llu, %llu\n",
                  static_cast<unsigned long long>(b.count_seen_[0]),
                  static_cast<unsigned long long>(b.count_seen_[1]),
                  static_cast<unsigned long long>(b.count_seen_[2]));
      std::printf("  top band requests %llu, head stamps %llu\n",
                  static_cast<unsigned long long>(b.top_band_seen_),
                  static_cast<unsigned long long>(b.stamps_sent()));
      std::printf("  cycles with a valid credit turn %llu, with a valid pool turn %llu, credits held by "
                  "a credit turn %llu, by a pool turn %llu\n",
                  static_cast<unsigned long long>(b.turn_cycles_),
                  static_cast<unsigned long long>(b.pool_cycles_),
                  static_cast<unsigned long long>(b.turn_held_),
                  static_cast<unsigned long long>(b.turn_held_other_));
      std::printf("  flushes %llu, cancelled transfers %llu, notices ignored in a flush %llu\n",
                  static_cast<unsigned long long>(b.flushes()),
                  static_cast<unsigned long long>(b.cancels_sent()),
                  static_cast<unsigned long long>(b.flush_notices_));
      bool covered = b.count_seen_[0] > 0 && b.count_seen_[1] > 0 && b.count_seen_[2] > 0 &&
                     b.top_band_seen_ > 0 && b.stamps_sent() > 0 && b.turn_held_ > 0 && b.flushes() > 0 &&
                     b.cancels_sent() > 0 && b.flush_notices_ > 0;
      if (!covered) {
        std::printf("  FAIL traffic missed a transfer size, a top-band request, a head stamp, a turn "
                    "holding a last credit, a flush, a cancel or a notice in a flush\n");
      }
      return ok && covered && b.req_checks_ > 0 && b.xfer_checks_ > 0 && b.read_checks_ > 0;
    });
  }

  // A pool turn keeps a credit from another class only where the pool runs short, which the
  // traffic of one seed can miss at 32 ports, so the seeds count together
  report("random_turn_other_class", [&] {
    std::printf("  credits held by a pool turn from other classes over every seed: %llu\n",
                static_cast<unsigned long long>(held_other));
    return held_other > 0;
  });
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
