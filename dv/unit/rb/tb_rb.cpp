// Request builder unit testbench

#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "Vemb_request_builder.h"
#include "Vemb_request_builder___024root.h"
#include "rb_model.h"
#include "verilated.h"

#ifndef TB_PORTS
#define TB_PORTS 4
#endif

namespace {

constexpr int kPorts = TB_PORTS;
constexpr int kVoqCells = 1024;
constexpr int kEgressCells = 128;
constexpr int kBandW = 3;
constexpr int kXferW = 11;
constexpr int kEnqW = 9;
constexpr int kCreditW = 4;
constexpr int kOccW = 11;
constexpr int kCreditFieldW = 7;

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

class Bench {
 public:
  explicit Bench(const std::string& name)
      : name_(name), model_(kPorts, kVoqCells, kEgressCells) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(g_argc, g_argv);
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    dut_ = std::make_unique<Vemb_request_builder>(context_.get());
    in_.enq.resize(kPorts);
    in_.credit.resize(kPorts);
    in_.pause.assign(kPorts, {false, false, false, false});
    in_.match.assign(kPorts, -1);
  }

  ~Bench() { dut_->final(); }

  rb::Model& model() { return model_; }
  rb::Inputs& in() { return in_; }
  uint64_t cycle() const { return cycle_; }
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
    if (in_.issue && cycle_ < 16) fail("testbench issued before slot 2");
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    check_outputs();

    // Predict next-cycle outputs from this cycle's state and inputs
    model_.requests(in_, expect_req_, expect_req2_);
    have_req_ = true;
    expect_valid_ = in_.issue;
    expect_xfer_ = model_.step(in_);

    dut_->clk_i = 1;
    dut_->eval();
    cycle_++;
    if (context_->gotError()) {
      fail("assertion fired");
      context_->gotError(false);
    }

    // Clear one-cycle inputs
    for (auto& e : in_.enq) e = rb::Enq{};
    for (auto& c : in_.credit) c = rb::Credit{};
    in_.issue = false;
    in_.match.assign(kPorts, -1);
  }

  void run(int cycles) {
    for (int k = 0; k < cycles; k++) step();
  }

  void run_to_phase(int target) {
    while (phase() != target) step();
  }

  // Issue a matching at the next phase 0 and return the transfers seen in phase 1
  std::vector<rb::Xfer> issue(const std::vector<int>& match) {
    run_to_phase(0);
    while (cycle_ < 16) run(8);
    in_.issue = true;
    in_.match = match;
    step();
    drive();
    dut_->clk_i = 0;
    dut_->eval();
    return read_xfer();
  }

  // Sum of every credit counter in the design, whatever order Verilator packs them in
  int dut_used_sum() const {
    const auto& used = dut_->rootp->emb_request_builder__DOT__u_credit__DOT__used_q;
    int sum = 0;
    for (int k = 0; k < kPorts * 2 * rb::kClasses; k++) {
      sum += static_cast<int>(get_bits(used, kCreditFieldW * k, kCreditFieldW));
    }
    return sum;
  }

 private:
  void drive() {
    clear(dut_->cfg_i);
    set_bits(dut_->cfg_i, 118, 3, in_.cfg.thresh_count);
    for (int k = 0; k < rb::kMaxThresh; k++) set_bits(dut_->cfg_i, 74 + kOccW * k, kOccW, in_.cfg.thresh[k]);
    set_bits(dut_->cfg_i, 70, 4, 4);
    set_bits(dut_->cfg_i, 66, 4, 8);
    set_bits(dut_->cfg_i, 50, 16, 0x3333);
    for (int c = 0; c < rb::kClasses; c++) {
      set_bits(dut_->cfg_i, 22 + kCreditFieldW * c, kCreditFieldW, in_.cfg.reserve[c]);
    }
    set_bits(dut_->cfg_i, 11, kOccW, 512);
    set_bits(dut_->cfg_i, 0, kOccW, 384);

    dut_->phase_i = phase();
    clear(dut_->enq_i);
    clear(dut_->credit_i);
    clear(dut_->pause_i);
    clear(dut_->match_valid_i);
    clear(dut_->match_output_i);
    for (int p = 0; p < kPorts; p++) {
      const rb::Enq& e = in_.enq[p];
      uint64_t enq = (uint64_t(e.valid) << 8) | (uint64_t(e.output) << 3) | (uint64_t(e.cls) << 1) | e.bank;
      set_bits(dut_->enq_i, kEnqW * p, kEnqW, e.valid ? enq : 0);
      const rb::Credit& r = in_.credit[p];
      uint64_t credit = (uint64_t(r.valid) << 3) | (uint64_t(r.bank) << 2) | r.cls;
      set_bits(dut_->credit_i, kCreditW * p, kCreditW, r.valid ? credit : 0);
      for (int c = 0; c < rb::kClasses; c++) set_bits(dut_->pause_i, 4 * p + c, 1, in_.pause[p][c]);
      if (in_.match[p] >= 0) {
        set_bits(dut_->match_valid_i, p, 1, 1);
        set_bits(dut_->match_output_i, 5 * p, 5, in_.match[p]);
      }
    }
    dut_->issue_i = in_.issue;
  }

  std::vector<rb::Xfer> read_xfer() const {
    std::vector<rb::Xfer> xfer(kPorts);
    for (int i = 0; i < kPorts; i++) {
      uint64_t v = get_bits(dut_->xfer_o, kXferW * i, kXferW);
      xfer[i].matched = (v >> 10) & 1;
      xfer[i].output = (v >> 5) & 31;
      xfer[i].cls = (v >> 3) & 3;
      xfer[i].count = (v >> 1) & 3;
      xfer[i].head_bank = v & 1;
    }
    return xfer;
  }

  void check_outputs() {
    if (dut_->xfer_valid_o != expect_valid_) fail("xfer_valid_o differs from the model");
    if (expect_valid_ && dut_->xfer_valid_o) {
      last_xfer_ = read_xfer();
      for (int i = 0; i < kPorts; i++) {
        const rb::Xfer& d = last_xfer_[i];
        const rb::Xfer& m = expect_xfer_[i];
        if (!(d == m)) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "xfer input %d: dut m%d o%d c%d n%d h%d, model m%d o%d c%d n%d h%d", i,
                        d.matched, d.output, d.cls, d.count, d.head_bank, m.matched, m.output,
                        m.cls, m.count, m.head_bank);
          fail(text);
        }
      }
      xfer_checks_++;
      for (const rb::Xfer& m : expect_xfer_) {
        if (m.matched) count_seen_[m.count]++;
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
        }
      }
      req_checks_++;
    }
  }

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_request_builder> dut_;
  rb::Model model_;
  rb::Inputs in_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool have_req_ = false;
  bool expect_valid_ = false;
  std::vector<int> expect_req_;
  std::vector<int> expect_req2_;
  std::vector<rb::Xfer> expect_xfer_;
  std::vector<rb::Xfer> last_xfer_;

 public:
  uint64_t req_checks_ = 0;
  uint64_t xfer_checks_ = 0;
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

// All thresholds and reserves set for a directed case
rb::Config config(int count, std::array<int, 4> thresh, std::array<int, 4> reserve) {
  rb::Config cfg;
  cfg.thresh_count = count;
  cfg.thresh = thresh;
  cfg.reserve = reserve;
  return cfg;
}

// Change the active set at a slot boundary, as the control unit does
void commit(Bench& b, const rb::Config& cfg) {
  b.run_to_phase(0);
  b.in().cfg = cfg;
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
  b.in().pause[1][2] = true;
  b.run_to_phase(7);
  b.step();
  auto x = b.issue(single_match(0, 1));
  b.expect(x[0].count == 1 && x[0].cls == 0, "lower class chosen while class 2 is paused");
  b.expect(b.model().cocc(0, 1, 2) == 3, "paused class keeps its cells");
  b.in().pause[1][2] = false;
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
  for (int k = 0; k < 2000; k++) {
    int i = static_cast<int>(rng() % kPorts);
    int j = static_cast<int>(rng() % kPorts);
    int c = static_cast<int>(rng() % 4);
    b.run_to_phase(3);
    enq(b, i, j, c, 0);
    auto x = b.issue(single_match(i, j));
    b.expect(x[i].count == 1 && x[i].head_bank == 0, "isolated cell moves from bank 0");
    if (x[i].count >= 1) pending.push_back({b.cycle() + 20, j, rb::Credit{true, x[i].head_bank, x[i].cls}});

    // Return credits that are due, one per output per cycle
    std::vector<bool> busy(kPorts, false);
    for (auto it = pending.begin(); it != pending.end();) {
      if (it->due <= b.cycle() && !busy[it->output]) {
        b.in().credit[it->output] = it->credit;
        busy[it->output] = true;
        it = pending.erase(it);
      } else {
        ++it;
      }
    }
    if (k % 500 == 499) std::printf("  isolated cells: %d issued\n", k + 1);
  }
  while (!pending.empty()) {
    std::vector<bool> busy(kPorts, false);
    for (auto it = pending.begin(); it != pending.end();) {
      if (!busy[it->output]) {
        b.in().credit[it->output] = it->credit;
        busy[it->output] = true;
        it = pending.erase(it);
      } else {
        ++it;
      }
    }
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

// Random traffic, pauses, returns and configuration changes
bool test_random(Bench& b, uint64_t seed, int slots) {
  std::mt19937_64 rng(seed);
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); };
  b.reset();
  double enq_rate = 0.2;
  double return_rate = 0.2;
  double match_rate = 0.9;
  for (int slot = 0; slot < slots; slot++) {
    // Change rates from time to time, so banks fill and drain
    if (slot % 150 == 0) {
      enq_rate = 0.02 + 0.4 * chance(0.5) * std::uniform_real_distribution<double>(0, 1)(rng);
      return_rate = chance(0.3) ? 0.01 : 0.05 + 0.5 * std::uniform_real_distribution<double>(0, 1)(rng);
      match_rate = 0.3 + 0.7 * std::uniform_real_distribution<double>(0, 1)(rng);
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
        in.enq[i] = rb::Enq{true, j, c, pick(2)};
      }

      // Credit returns from what the model holds in use
      for (int j = 0; j < kPorts; j++) {
        if (!chance(return_rate)) continue;
        int e = pick(2);
        int c = pick(4);
        for (int t = 0; t < 8; t++) {
          int ee = (e + t / 4) % 2;
          int cc = (c + t) % 4;
          if (m.used(j, ee, cc) > 0) {
            in.credit[j] = rb::Credit{true, ee, cc};
            break;
          }
        }
      }

      // Pause flips
      if (chance(0.05)) {
        int j = pick(kPorts);
        int c = pick(4);
        in.pause[j][c] = !in.pause[j][c];
      }

      // Random valid matching, biased toward queues with cells
      if (p == 0 && b.cycle() >= 16) {
        in.issue = true;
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
          in.match[i] = j;
        }
      }

      // New active set at a slot boundary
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
        in.cfg = cfg;
      }
      b.step();
    }
    if (slot % 1000 == 999) std::printf("  seed %llu: %d slots\n", static_cast<unsigned long long>(seed), slot + 1);
  }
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
  report("reserve_raise", [&] { Bench b("reserve_raise"); return test_reserve_raise(b); });
  report("isolated_cells", [&] { Bench b("isolated_cells"); return test_isolated_cells(b, rng); });
  const int slots = kPorts <= 8 ? 6000 : 1200;
  for (uint64_t seed : {1ull, 2ull, 3ull}) {
    std::string name = "random_seed_" + std::to_string(seed);
    report(name.c_str(), [&] {
      Bench b(name);
      bool ok = test_random(b, seed, slots);
      std::printf("  %llu request checks, %llu transfer checks\n",
                  static_cast<unsigned long long>(b.req_checks_),
                  static_cast<unsigned long long>(b.xfer_checks_));
      std::printf("  matched transfers of 0, 1, 2 cells: %llu, %llu, %llu\n",
                  static_cast<unsigned long long>(b.count_seen_[0]),
                  static_cast<unsigned long long>(b.count_seen_[1]),
                  static_cast<unsigned long long>(b.count_seen_[2]));
      bool covered = b.count_seen_[0] > 0 && b.count_seen_[1] > 0 && b.count_seen_[2] > 0;
      if (!covered) std::printf("  FAIL traffic did not reach every transfer size\n");
      return ok && covered && b.req_checks_ > 0 && b.xfer_checks_ > 0;
    });
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
