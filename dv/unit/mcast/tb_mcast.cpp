// Multicast scheduler unit testbench

#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vemb_mcast_sched.h"
#include "mcast_model.h"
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
constexpr int kClasses = mcast::kClasses;
constexpr int kWindow = 3;
constexpr int kCellW = 34;
constexpr int kXferW = 70;
constexpr int kDrainLimit = 8000;
constexpr int kFlushCycles = 8;
constexpr int kOutputFenceCycles = 20;
constexpr int kOutputFenceOdds = 2000;
constexpr uint32_t kPortMask = kPorts == 32 ? 0xFFFFFFFFu : ((1u << kPorts) - 1);

// Bit fields of Verilator signals of any width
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

int g_argc = 0;
char** g_argv = nullptr;

// Traffic and gate settings of one run
struct Profile {
  std::string name;
  double link_rate;      // cells per input and slot
  double open_rate;      // chance that a credit bit is set in a cycle
  double pause_rate;     // chance that a pause bit is set in a cycle
  int class_count;       // classes used, from the top class down
  int max_fanout;        // 1 to kPorts
  int queue_limit;       // cells per queue in the buffer
  int slots;             // before the drain
  int reset_slot;        // a reset in mid-traffic, or -1
  double flush_rate;     // chance that a flush of some input starts in a cycle
  double fence_rate;     // chance that a commit changes the plane fence at a slot boundary
};

// A cell as the input buffer holds it
struct BufferCell {
  mcast::Cell cell;
  bool popped = false;
  uint64_t reflect_cycle = 0;
};

class Bench {
 public:
  explicit Bench(const Profile& profile)
      : profile_(profile), model_(kPorts), rng_(std::hash<std::string>{}(profile.name) + kPorts),
        fence_rng_(std::hash<std::string>{}(profile.name + "/fence") + kPorts),
        output_fence_rng_(std::hash<std::string>{}(profile.name + "/output fence") + kPorts) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(g_argc, g_argv);
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    dut_ = std::make_unique<Vemb_mcast_sched>(context_.get());
    gates_.paused.assign(kPorts, {});
    gates_.fenced.assign(kPorts, false);
    gates_.can_take.assign(kPorts, {});
    fence_left_.assign(kPorts, 0);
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

  int errors() const { return errors_; }

  void fail(const std::string& what) {
    if (errors_ < 10) {
      std::printf("  FAIL %s cycle %llu: %s\n", profile_.name.c_str(),
                  static_cast<unsigned long long>(cycle_), what.c_str());
    }
    errors_++;
  }

  // Hold reset over two edges, then count from cycle 0
  void reset() {
    dut_->rst_ni = 0;
    dut_->eval();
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
    buffer_.assign(kPorts, std::vector<std::deque<BufferCell>>(kClasses));
    last_bank_.assign(kPorts, std::vector<int>(kClasses, 1));
    flush_left_.assign(kPorts, 0);
    flush_since_.assign(kPorts, kFlushCycles + 1);
    flushing_.assign(kPorts, false);
    fence_left_.assign(kPorts, 0);
    cycle_ = 0;
    expect_xfer_.assign(kPorts, mcast::Issued{});
    expect_taken_inputs_ = 0;
    expect_held_ = 0;
  }

  void run() {
    reset();
    for (int64_t slot = 0; slot < profile_.slots; slot++) {
      if (slot == profile_.reset_slot) {
        std::printf("  %s: reset in mid-traffic at slot %lld\n", profile_.name.c_str(),
                    static_cast<long long>(slot));
        reset();
      }
      for (int phase = 0; phase < 8; phase++) cycle(false);
    }

    // Drain with every gate open, then let the last issues land
    int drain_slots = 0;
    while (model_.cells_waiting() != 0 && drain_slots < kDrainLimit) {
      for (int phase = 0; phase < 8; phase++) cycle(true);
      drain_slots++;
    }
    for (int k = 0; k < 4 * 8; k++) cycle(true);
    std::printf("  %s: drained in %d slots\n", profile_.name.c_str(), drain_slots);
    if (model_.cells_waiting() != 0) {
      fail("cells left after the drain: " + std::to_string(model_.cells_waiting()));
    }
    std::printf("  %s: %llu copies, %llu last copies, %llu partial, %llu stale grants, "
                "%llu step grants, %d speculative advances\n",
                profile_.name.c_str(), static_cast<unsigned long long>(copies_),
                static_cast<unsigned long long>(lasts_), static_cast<unsigned long long>(partials_),
                static_cast<unsigned long long>(stale_), static_cast<unsigned long long>(grants_),
                model_.advances_seen());
    if (copies_ == 0 || lasts_ == 0 || grants_ == 0) fail("run moved nothing");
    std::printf("  %s: %llu cycles with an input held by a step\n", profile_.name.c_str(),
                static_cast<unsigned long long>(held_cycles_));
    if (held_cycles_ == 0) fail("run never held an input");
    std::printf("  %s: %llu output fence cycles, %llu granted outputs fenced at their issue\n",
                profile_.name.c_str(), static_cast<unsigned long long>(output_fenced_cycles_),
                static_cast<unsigned long long>(closed_by_fence_));
    if (output_fenced_cycles_ == 0) fail("run never fenced an output");
    if (profile_.flush_rate > 0.0) {
      std::printf("  %s: %llu flushes, %llu steps with a hidden window, %d grants dropped in a flush\n",
                  profile_.name.c_str(), static_cast<unsigned long long>(flushes_),
                  static_cast<unsigned long long>(hidden_steps_), model_.flushed_grants());
      if (flushes_ == 0 || hidden_steps_ == 0 || model_.flushed_grants() == 0) {
        fail("run never hid a window or dropped a grant in a flush");
      }
    }
    if (profile_.fence_rate > 0.0) {
      std::printf("  %s: %llu fence changes, cells sent with no fence, plane 0 fenced, plane 1 "
                  "fenced: %llu, %llu, %llu, on the other plane %llu\n",
                  profile_.name.c_str(), static_cast<unsigned long long>(fence_changes_),
                  static_cast<unsigned long long>(fenced_copies_[0]),
                  static_cast<unsigned long long>(fenced_copies_[1]),
                  static_cast<unsigned long long>(fenced_copies_[2]),
                  static_cast<unsigned long long>(crossed_));
      if (fence_changes_ == 0 || fenced_copies_[0] == 0 || fenced_copies_[1] == 0 ||
          fenced_copies_[2] == 0 || crossed_ == 0) {
        fail("run never sent a cell under every fence or on the other plane");
      }
    }
    if (profile_.open_rate < 1.0 && (partials_ == 0 || stale_ == 0)) {
      fail("run never split a fanout or sent an empty grant");
    }
  }

 private:
  int phase() const { return static_cast<int>(cycle_ % 8); }
  int64_t slot() const { return static_cast<int64_t>(cycle_ / 8); }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  // Draw the pauses and credits of this cycle. Output flushes fence an output for 20 cycles,
  // drawn from a generator of their own so the rest of the traffic is as before, and the pause
  // mask holds the fence.
  void draw_gates(bool draining) {
    for (int j = 0; j < kPorts; j++) {
      if (fence_left_[j] > 0) fence_left_[j]--;
      if (!draining && output_fence_rng_() % kOutputFenceOdds == 0) fence_left_[j] = kOutputFenceCycles;
      gates_.fenced[j] = fence_left_[j] > 0;
      if (gates_.fenced[j]) output_fenced_cycles_++;
      for (int c = 0; c < kClasses; c++) {
        gates_.paused[j][c] = (!draining && chance(profile_.pause_rate)) || gates_.fenced[j];
        for (int e = 0; e < 2; e++) {
          gates_.can_take[j][e][c] = draining || chance(profile_.open_rate);
        }
      }
    }
  }

  uint32_t draw_dest() {
    int fanout = 1 + pick(profile_.max_fanout);
    uint32_t dest = 0;
    if (fanout >= kPorts) return kPortMask;
    while (__builtin_popcount(dest) < fanout) dest |= 1u << pick(kPorts);
    return dest;
  }

  // Present the window of the buffer as it stands in this cycle
  void drive_window() {
    for (int i = 0; i < kPorts; i++) {
      for (int c = 0; c < kClasses; c++) {
        auto& queue = buffer_[i][c];
        while (!queue.empty() && queue.front().popped && queue.front().reflect_cycle <= cycle_) {
          queue.pop_front();
        }
        for (int k = 0; k < kWindow; k++) {
          int lsb = (((i * kClasses) + c) * kWindow + k) * kCellW;
          uint64_t value = 0;
          if (k < static_cast<int>(queue.size())) {
            const auto& entry = queue[k].cell;
            value = (uint64_t{1} << 33) | (uint64_t(entry.bank) << 32) | entry.dest;
          }
          set_bits(dut_->window_i, lsb, kCellW, value);
        }
      }
    }
  }

  void drive_gates() {
    for (int j = 0; j < kPorts; j++) {
      for (int c = 0; c < kClasses; c++) {
        set_bits(dut_->pause_i, j * kClasses + c, 1, gates_.paused[j][c]);
        set_bits(dut_->fence_i, j, 1, gates_.fenced[j]);
        for (int e = 0; e < 2; e++) {
          set_bits(dut_->can_take_i, (j * 2 + e) * kClasses + c, 1, gates_.can_take[j][e][c]);
        }
      }
    }
  }

  mcast::Issued read_xfer(bool registered, int input) {
    mcast::Issued seen;
    int lsb = input * kXferW;
    auto field = [&](int offset, int width) {
      return registered ? get_bits(dut_->xfer_o, lsb + offset, width)
                        : get_bits(dut_->issue_o, lsb + offset, width);
    };
    seen.valid = field(69, 1);
    seen.cls = static_cast<int>(field(67, 2));
    seen.head_bank = static_cast<int>(field(66, 1));
    seen.plane = static_cast<int>(field(65, 1));
    seen.last = field(64, 1);
    seen.grant = static_cast<uint32_t>(field(32, 32));
    seen.dest = static_cast<uint32_t>(field(0, 32));
    return seen;
  }

  static std::string describe(const mcast::Issued& x) {
    char text[128];
    std::snprintf(text, sizeof text, "valid %d cls %d bank %d plane %d last %d grant %08x dest %08x",
                  x.valid, x.cls, x.head_bank, x.plane, x.last, x.grant, x.dest);
    return text;
  }

  // Start flushes at random, never within 9 cycles of the last one of the same input
  void draw_flushes(bool draining) {
    for (int i = 0; i < kPorts; i++) {
      flushing_[i] = flush_left_[i] > 0;
      if (flushing_[i]) flush_since_[i] = 0;
    }
    if (draining || !chance(profile_.flush_rate)) return;
    int i = pick(kPorts);
    if (flushing_[i] || flush_since_[i] < kFlushCycles + 1) return;
    flush_left_[i] = kFlushCycles;
    flushing_[i] = true;
    flush_since_[i] = 0;
    flushes_++;
  }

  // End of a cycle: the first flush cycle empties the committed state, the last the buffer
  void advance_flushes() {
    for (int i = 0; i < kPorts; i++) {
      if (flush_left_[i] == kFlushCycles) model_.flush(i);
      if (flush_left_[i] == 1) {
        for (int c = 0; c < kClasses; c++) {
          buffer_[i][c].clear();
          last_bank_[i][c] = 1;
        }
      }
      if (flush_left_[i] > 0) flush_left_[i]--;
      if (flush_since_[i] <= kFlushCycles) flush_since_[i]++;
    }
  }

  // A commit copies a new fence at the end of phase 7, so it holds from phase 0 on. The fence
  // has a generator of its own, so the rest of the traffic is as before.
  void draw_fence() {
    if (phase() != 0) return;
    const double draw = std::uniform_real_distribution<double>(0.0, 1.0)(fence_rng_);
    if (draw >= profile_.fence_rate) return;
    int fence = std::uniform_int_distribution<int>(0, 2)(fence_rng_);
    if (fence != fence_) fence_changes_++;
    fence_ = fence;
  }

  void cycle(bool draining) {
    draw_gates(draining);
    draw_flushes(draining);
    draw_fence();
    bool issue = phase() == 0 && slot() >= 2;
    dut_->phase_i = static_cast<uint8_t>(phase());
    dut_->issue_i = issue;
    dut_->plane_fence_i = static_cast<uint8_t>(fence_);
    for (int i = 0; i < kPorts; i++) set_bits(dut_->flush_i, i, 1, flushing_[i]);
    drive_window();
    drive_gates();
    dut_->clk_i = 0;
    dut_->eval();

    // Registered transfer of the last issue
    for (int i = 0; i < kPorts; i++) {
      mcast::Issued seen = read_xfer(true, i);
      if (!(seen == expect_xfer_[i])) {
        fail("xfer of input " + std::to_string(i) + ": seen " + describe(seen) + ", expected " +
             describe(expect_xfer_[i]));
      }
    }
    expect_xfer_.assign(kPorts, mcast::Issued{});

    // Inputs granted by the newest step are held from the first cycle of its engine's slot to
    // the next step
    if (phase() == 0) expect_held_ = expect_taken_inputs_;
    uint32_t held = static_cast<uint32_t>(get_bits(dut_->held_input_o, 0, kPorts));
    if (held != expect_held_) {
      char text[96];
      std::snprintf(text, sizeof text, "held inputs %08x, expected %08x", held, expect_held_);
      fail(text);
    }
    if (held != 0) held_cycles_++;

    // Multicast step on the state of phase 6, taken ports seen in phase 7
    if (phase() == 6) {
      model_.step(slot() + 1, gates_, flushing_, &expect_taken_inputs_, &expect_taken_outputs_);
      for (int i = 0; i < kPorts; i++) {
        bool shown = false;
        for (int c = 0; c < kClasses; c++) shown = shown || !buffer_[i][c].empty();
        if (flushing_[i] && shown) hidden_steps_++;
      }
    }
    if (phase() == 7) {
      uint32_t inputs = static_cast<uint32_t>(get_bits(dut_->taken_input_o, 0, kPorts));
      uint32_t outputs = static_cast<uint32_t>(get_bits(dut_->taken_output_o, 0, kPorts));
      if (inputs != expect_taken_inputs_ || outputs != expect_taken_outputs_) {
        char text[128];
        std::snprintf(text, sizeof text, "taken inputs %08x outputs %08x, expected %08x %08x",
                      inputs, outputs, expect_taken_inputs_, expect_taken_outputs_);
        fail(text);
      }
    }

    // Issue against the committed state of this cycle
    if (issue) {
      expect_xfer_ = model_.issue(slot(), gates_, flushing_, fence_);
      for (int i = 0; i < kPorts; i++) {
        mcast::Issued seen = read_xfer(false, i);

        // Ignore the bank and plane of a grant that sends nothing, which the unit drives for
        // timing and the credit unit never reads without a copy. The registered transfer is
        // checked whole in the next cycle.
        if (expect_xfer_[i].dest == 0) {
          seen.head_bank = expect_xfer_[i].head_bank;
          seen.plane = expect_xfer_[i].plane;
        }
        if (!(seen == expect_xfer_[i])) {
          fail("issue of input " + std::to_string(i) + ": seen " + describe(seen) +
               ", expected " + describe(expect_xfer_[i]));
        }
        const auto& x = expect_xfer_[i];
        if (x.valid) grants_++;
        if (x.valid && x.dest == 0) stale_++;
        if (x.dest != 0 && !x.last) partials_++;
        if (x.last) lasts_++;
        copies_ += __builtin_popcount(x.dest);
        if (x.dest != 0) fenced_copies_[fence_]++;
        if (x.dest != 0 && x.plane != x.head_bank) crossed_++;
        for (int j = 0; j < kPorts; j++) {
          if (((x.grant >> j) & 1u) && gates_.fenced[j]) closed_by_fence_++;
        }
      }
      // The buffer pops a head after its last copy and shows it within six cycles
      for (const auto& [input, cls] : model_.take_pops()) {
        for (auto& entry : buffer_[input][cls]) {
          if (!entry.popped) {
            entry.popped = true;
            entry.reflect_cycle = cycle_ + 2 + pick(5);
            break;
          }
        }
      }
    }

    // Link new cells at the end of this cycle
    if (!draining) {
      for (int i = 0; i < kPorts; i++) {
        if (flushing_[i] || !chance(profile_.link_rate / 8.0)) continue;
        int cls = kClasses - 1 - pick(profile_.class_count);
        auto& queue = buffer_[i][cls];
        int live = 0;
        for (const auto& entry : queue) live += entry.popped ? 0 : 1;
        if (live >= profile_.queue_limit) continue;
        mcast::Cell cell;
        cell.bank = live == 0 ? 0 : 1 - last_bank_[i][cls];
        cell.dest = draw_dest();
        last_bank_[i][cls] = cell.bank;
        queue.push_back({cell, false, 0});
        model_.link(i, cls, cell);
      }
    }

    advance_flushes();
    dut_->clk_i = 1;
    dut_->eval();
    cycle_++;
    // Assertion failures are counted by the context, which never stops the run
    if (context_->errorCount() != assertion_errors_) {
      assertion_errors_ = context_->errorCount();
      fail("assertion fired");
    }
  }

  Profile profile_;
  mcast::Model model_;
  std::mt19937_64 rng_;
  std::mt19937_64 fence_rng_;
  std::mt19937_64 output_fence_rng_;
  std::vector<int> fence_left_;
  uint64_t output_fenced_cycles_ = 0;
  uint64_t closed_by_fence_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_mcast_sched> dut_;
  mcast::Gates gates_;
  std::vector<std::vector<std::deque<BufferCell>>> buffer_;
  std::vector<std::vector<int>> last_bank_;
  std::vector<int> flush_left_;
  std::vector<int> flush_since_;
  std::vector<bool> flushing_;
  uint64_t flushes_ = 0;
  uint64_t hidden_steps_ = 0;
  std::vector<mcast::Issued> expect_xfer_;
  uint32_t expect_taken_inputs_ = 0;
  uint32_t expect_held_ = 0;
  uint64_t held_cycles_ = 0;
  uint32_t expect_taken_outputs_ = 0;
  uint64_t cycle_ = 0;
  uint64_t copies_ = 0;
  uint64_t lasts_ = 0;
  uint64_t partials_ = 0;
  uint64_t stale_ = 0;
  uint64_t grants_ = 0;
  int fence_ = 0;
  uint64_t fence_changes_ = 0;
  std::array<uint64_t, 3> fenced_copies_{};
  uint64_t crossed_ = 0;
  int assertion_errors_ = 0;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;

  // Each profile runs on its own fixed seed
  const std::vector<Profile> profiles = {
      {"open_broadcast", 1.0, 1.0, 0.0, 4, kPorts, 6, 1500, -1, 0.0, 0.0},
      {"tight_credit", 0.9, 0.6, 0.0, 4, kPorts, 6, 1500, -1, 0.0, 0.02},
      {"paused_classes", 0.9, 0.85, 0.15, 4, kPorts / 2 + 1, 6, 1500, 700, 0.0, 0.02},
      {"one_class_deep", 1.0, 0.7, 0.05, 1, kPorts, 8, 1500, -1, 0.0, 0.02},
      {"small_fanout", 0.95, 0.8, 0.05, 2, 2, 4, 1500, 400, 0.0, 0.02},
      {"flush_open", 1.0, 1.0, 0.0, 4, kPorts, 6, 1500, -1, 0.02, 0.02},
      {"flush_tight", 0.9, 0.6, 0.05, 4, kPorts / 2 + 1, 6, 1500, 900, 0.01, 0.02},
      {"fence_moves", 0.95, 0.8, 0.05, 4, kPorts / 2 + 1, 6, 1500, 800, 0.0, 0.3},
  };

  int passed = 0;
  int failed = 0;
  for (const auto& profile : profiles) {
    std::printf("mcast: %s at %d ports\n", profile.name.c_str(), kPorts);
    Bench bench(profile);
    bench.run();
    if (bench.errors() == 0) {
      passed++;
    } else {
      std::printf("  %s: %d mismatches\n", profile.name.c_str(), bench.errors());
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
