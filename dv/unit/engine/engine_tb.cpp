// Matching engine unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vemb_match_engine_pair_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

#ifndef NUM_PORTS
#error "NUM_PORTS must be defined"
#endif

namespace {

constexpr int kPorts = NUM_PORTS;
constexpr int kBandTop = 5;
constexpr int kSlotCycles = 8;
constexpr int kBandWidth = 3;
constexpr int kPortWidth = 5;

using Matrix = std::vector<std::vector<int>>;

Matrix make_matrix() { return Matrix(kPorts, std::vector<int>(kPorts, 0)); }

// Configuration fields the engine reads, as written by software
struct Config {
  unsigned thresh_count = 2;
  unsigned band_cap = 4;
  unsigned total_cap = 8;
};

// Matching: output of each input, or -1
using Matching = std::vector<int>;
using PortSet = std::vector<bool>;

// Pointer move recorded in the first iteration of a phase, per input
struct Move {
  int band = 0;  // 0: none
  int output = -1;
};

// What the issue step reports for a matched pair: the cells it moved, and
// whether the pair keeps its pointer moves (it was not drained). The input of
// a flushed pair is reported as unmatched, and the pair counts as drained.
struct Outcome {
  int count = 0;
  bool keep = false;
  bool flushed = false;
};

// Reference model of one engine, written from the scheduling rules
class EngineModel {
 public:
  EngineModel() { reset(); }

  void reset() {
    for (auto& set : grant_ptr_) set.assign(kPorts, 0);
    for (auto& set : accept_ptr_) set.assign(kPorts, 0);
    visible_.assign(kPorts, -1);
    pending_.assign(kPorts, -1);
    previous_.assign(kPorts, -1);
    visible_moves_.assign(kPorts, Move{});
    pending_moves_.assign(kPorts, Move{});
    visible_outcomes_.assign(kPorts, Outcome{});
    pending_outcomes_.assign(kPorts, Outcome{});
    for (auto& matching : history_) matching.assign(kPorts, -1);
    kept_moves_ = 0;
    dropped_moves_ = 0;
  }

  // Snapshot edge: the previous run completes and a new one starts on its diagonal
  void snapshot(const Matrix& req, const Matrix& req2, const Config& raw, const PortSet& taken_in,
                const PortSet& taken_out, const EngineModel& other, int diagonal) {
    visible_ = pending_;
    visible_moves_ = pending_moves_;
    visible_outcomes_ = pending_outcomes_;
    previous_ = visible_;
    unsigned thresh_count = raw.thresh_count == 0 ? 1 : (raw.thresh_count > 4 ? 4 : raw.thresh_count);
    unsigned band_cap = limit_cap(raw.band_cap);
    unsigned total_cap = limit_cap(raw.total_cap);
    last_thresh_count_ = thresh_count;
    last_band_cap_ = band_cap;
    last_total_cap_ = total_cap;
    last_diagonal_ = diagonal;
    pending_ = run(req, req2, thresh_count, band_cap, total_cap, taken_in, taken_out, other, diagonal);
    pending_outcomes_.assign(kPorts, Outcome{});
  }

  // Issue outcomes that the testbench will report for the run just computed
  void set_pending_outcomes(const std::vector<Outcome>& outcomes) { pending_outcomes_ = outcomes; }

  // Matching of the last run after its first k iterations
  const Matching& matched_after(unsigned k) const { return history_[k]; }

  const Matching& visible() const { return visible_; }
  const Matching& pending() const { return pending_; }
  const std::vector<Outcome>& visible_outcomes() const { return visible_outcomes_; }
  const Matrix& last_effective() const { return effective_; }
  const Matrix& first_effective() const { return first_effective_; }
  int last_diagonal() const { return last_diagonal_; }
  bool last_cut() const { return cut_; }
  unsigned last_thresh_count() const { return last_thresh_count_; }
  unsigned last_band_cap() const { return last_band_cap_; }
  unsigned last_total_cap() const { return last_total_cap_; }
  uint64_t kept_moves() const { return kept_moves_; }
  uint64_t dropped_moves() const { return dropped_moves_; }

 private:
  static unsigned limit_cap(unsigned cap) { return cap == 0 ? 1 : (cap > 8 ? 8 : cap); }

  bool any_request(int band, const PortSet& in_used, const PortSet& out_used) const {
    for (int i = 0; i < kPorts; i++)
      for (int j = 0; j < kPorts; j++)
        if (!in_used[i] && !out_used[j] && effective_[i][j] >= band) return true;
    return false;
  }

  // Second band on pairs of the own previous matching and on pairs the other
  // engine's older run holds after its first 4+k iterations
  void set_effective(const Matrix& req, const Matrix& req2, const EngineModel& other, unsigned k) {
    const Matching& held = other.matched_after(k + 4 > 8 ? 8 : k + 4);
    effective_ = make_matrix();
    for (int i = 0; i < kPorts; i++)
      for (int j = 0; j < kPorts; j++)
        effective_[i][j] = (previous_[i] == j || held[i] == j) ? req2[i][j] : req[i][j];
  }

  // Moves of the held result take effect after the first iteration of the new
  // run, except for pairs that the issue found drained
  void apply_held_moves() {
    for (int i = 0; i < kPorts; i++) {
      const Move& move = visible_moves_[i];
      if (move.band == 0) continue;
      if (visible_outcomes_[i].keep) {
        grant_ptr_[move.band][move.output] = (i + 1) % kPorts;
        accept_ptr_[move.band][i] = (move.output + 1) % kPorts;
        kept_moves_++;
      } else {
        dropped_moves_++;
      }
    }
  }

  Matching run(const Matrix& req, const Matrix& req2, unsigned thresh_count, unsigned band_cap,
               unsigned total_cap, const PortSet& taken_in, const PortSet& taken_out,
               const EngineModel& other, int diagonal) {
    std::vector<Matching> history(9, Matching(kPorts, -1));

    std::vector<int> phases = {kBandTop};
    for (int b = static_cast<int>(thresh_count); b >= 1; b--) phases.push_back(b);

    Matching result(kPorts, -1);
    std::vector<Move> moves(kPorts);
    PortSet in_used = taken_in, out_used = taken_out;
    unsigned total = 0;
    bool applied = false;
    cut_ = false;
    set_effective(req, req2, other, 0);
    first_effective_ = effective_;
    for (int band : phases) {
      unsigned in_phase = 0;
      while (true) {
        set_effective(req, req2, other, total);
        bool pending = any_request(band, in_used, out_used);
        if (!pending) break;
        if (in_phase >= band_cap || total >= total_cap) {
          cut_ = true;
          break;
        }
        // The first top-band iteration searches from the diagonal, the others from the pointers
        bool on_diagonal = band == kBandTop && in_phase == 0;

        // Grant
        std::vector<int> grant(kPorts, -1);
        for (int j = 0; j < kPorts; j++) {
          if (out_used[j]) continue;
          int start = on_diagonal ? (j - diagonal + kPorts) % kPorts : grant_ptr_[band][j];
          for (int k = 0; k < kPorts; k++) {
            int i = (start + k) % kPorts;
            if (!in_used[i] && effective_[i][j] >= band) {
              grant[j] = i;
              break;
            }
          }
        }
        // Accept
        for (int i = 0; i < kPorts; i++) {
          if (in_used[i]) continue;
          int start = on_diagonal ? (i + diagonal) % kPorts : accept_ptr_[band][i];
          for (int k = 0; k < kPorts; k++) {
            int j = (start + k) % kPorts;
            if (grant[j] == i) {
              result[i] = j;
              in_used[i] = true;
              out_used[j] = true;
              if (in_phase == 0) moves[i] = Move{band, j};
              break;
            }
          }
        }
        in_phase++;
        total++;
        history[total] = result;
        if (!applied) {
          apply_held_moves();
          applied = true;
        }
      }
    }
    if (!applied) apply_held_moves();
    for (unsigned k = total + 1; k <= 8; k++) history[k] = result;
    history_ = history;
    pending_moves_ = moves;
    set_effective(req, req2, other, total);
    return result;
  }

  std::vector<int> grant_ptr_[kBandTop + 1];
  std::vector<int> accept_ptr_[kBandTop + 1];
  Matching visible_, pending_, previous_;
  std::vector<Move> visible_moves_, pending_moves_;
  std::vector<Outcome> visible_outcomes_, pending_outcomes_;
  std::vector<Matching> history_ = std::vector<Matching>(9);
  Matrix effective_;
  Matrix first_effective_;
  int last_diagonal_ = 0;
  bool cut_ = false;
  unsigned last_thresh_count_ = 2, last_band_cap_ = 4, last_total_cap_ = 8;
  uint64_t kept_moves_ = 0, dropped_moves_ = 0;
};

// Packed port access for any Verilator port type
template <typename T>
void write_words(T& port, const std::vector<uint32_t>& words) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t value = words[0];
    if (words.size() > 1) value |= static_cast<uint64_t>(words[1]) << 32;
    port = static_cast<T>(value);
  } else {
    constexpr size_t count = sizeof(T) / sizeof(uint32_t);
    for (size_t w = 0; w < count; w++) port[w] = w < words.size() ? words[w] : 0;
  }
}

template <typename T>
std::vector<uint32_t> read_words(const T& port) {
  std::vector<uint32_t> words;
  if constexpr (std::is_integral_v<T>) {
    uint64_t value = static_cast<uint64_t>(port);
    words.push_back(static_cast<uint32_t>(value));
    words.push_back(static_cast<uint32_t>(value >> 32));
  } else {
    constexpr size_t count = sizeof(T) / sizeof(uint32_t);
    for (size_t w = 0; w < count; w++) words.push_back(port[w]);
  }
  return words;
}

void put_field(std::vector<uint32_t>& words, unsigned offset, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = offset + b;
    if (words.size() <= bit / 32) words.resize(bit / 32 + 1, 0);
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

uint64_t get_field(const std::vector<uint32_t>& words, unsigned offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = offset + b;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= uint64_t{1} << b;
  }
  return value;
}

std::vector<uint32_t> pack_matrix(const Matrix& m) {
  std::vector<uint32_t> words((kPorts * kPorts * kBandWidth + 31) / 32, 0);
  for (int i = 0; i < kPorts; i++)
    for (int j = 0; j < kPorts; j++) put_field(words, (i * kPorts + j) * kBandWidth, kBandWidth, m[i][j]);
  return words;
}

// cfg_t fields from the first (most significant) to the last, with widths
struct Field {
  const char* name;
  unsigned width;
};
constexpr Field kConfigFields[] = {
    {"thresh_count", 3}, {"thresh", 44},    {"band_cap", 4}, {"total_cap", 4},
    {"admit_shift", 16}, {"credit_reserve", 28}, {"xoff_level", 11}, {"xon_level", 11},
    {"age_limit", 10},   {"strict", 4},     {"quantum", 32}, {"plane_fence", 2},
    {"weight", 1},       {"wait_thresh", 40},
};

unsigned config_width() {
  unsigned width = 0;
  for (const Field& f : kConfigFields) width += f.width;
  return width;
}

unsigned config_offset(const std::string& name) {
  unsigned offset = config_width();
  for (const Field& f : kConfigFields) {
    offset -= f.width;
    if (name == f.name) return offset;
  }
  std::fprintf(stderr, "unknown cfg_t field %s\n", name.c_str());
  std::exit(2);
}

// Fields the engine reads get their values, every other field gets noise
std::vector<uint32_t> pack_config(const Config& c, std::mt19937_64& rng) {
  std::vector<uint32_t> words((config_width() + 31) / 32, 0);
  for (const Field& f : kConfigFields)
    for (unsigned b = 0; b < f.width; b += 32)
      put_field(words, config_offset(f.name) + b, std::min(32u, f.width - b), rng());
  put_field(words, config_offset("thresh_count"), 3, c.thresh_count);
  put_field(words, config_offset("band_cap"), 4, c.band_cap);
  put_field(words, config_offset("total_cap"), 4, c.total_cap);
  return words;
}

// emb_pkg::xfer_t: matched, output_port, cls, count, head_bank, plane
constexpr unsigned kXferWidth = 13;

std::vector<uint32_t> pack_issued(const Matching& m, const std::vector<Outcome>& outcomes, std::mt19937_64& rng) {
  std::vector<uint32_t> words((kPorts * kXferWidth + 31) / 32, 0);
  for (int i = 0; i < kPorts; i++) {
    unsigned base = i * kXferWidth;
    if (m[i] < 0 || outcomes[i].flushed) continue;
    put_field(words, base + 12, 1, 1);
    put_field(words, base + 7, 5, m[i]);
    if (outcomes[i].count >= 1) {
      put_field(words, base + 5, 2, rng());
      put_field(words, base + 3, 2, outcomes[i].count);
      put_field(words, base + 0, 3, rng());
    }
  }
  return words;
}

std::vector<uint32_t> pack_keep(const Matching& m, const std::vector<Outcome>& outcomes) {
  std::vector<uint32_t> words((kPorts + 31) / 32, 0);
  for (int i = 0; i < kPorts; i++) put_field(words, i, 1, m[i] >= 0 && outcomes[i].keep ? 1 : 0);
  return words;
}

std::vector<uint32_t> pack_ports(const PortSet& set) {
  std::vector<uint32_t> words((kPorts + 31) / 32, 0);
  for (int p = 0; p < kPorts; p++) put_field(words, p, 1, set[p] ? 1 : 0);
  return words;
}

// Check of one result once it is visible: the ports left free by multicast
// get no request of an active band (when maximality is due), and the
// multicast ports stay out of the matching
struct ResultCheck {
  uint64_t due = 0;
  int engine = 0;
  bool maximal = false;
  Matrix effective;
  unsigned thresh_count = 1;
  PortSet taken_in, taken_out;
  std::vector<std::pair<int, int>> diagonal_pairs;  // pairs the result must hold
};

// Directed stretches between random traffic
enum class Scene { kRandom, kDrained, kHeld };

class Testbench {
 public:
  Testbench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    // Count assertion failures as failed checks instead of stopping
    context_->errorLimit(1 << 30);
    dut_ = std::make_unique<Vemb_match_engine_pair_tb>(context_.get());
    rows_.assign(2, make_matrix());
    taken_in_.assign(kPorts, false);
    taken_out_.assign(kPorts, false);
  }

  ~Testbench() {
    dut_->final();
#if VM_COVERAGE
    // Write the coverage data to EMB_COVERAGE_DIR, one file per bench
    static int bench_count = 0;
    const char* directory = std::getenv("EMB_COVERAGE_DIR");
    context_->coveragep()->write(std::string(directory ? directory : ".") + "/unit." + std::to_string(getpid()) + "." +
                              std::to_string(bench_count++) + ".dat");
#endif
  }

  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }
  uint64_t maximal_checks() const { return maximal_checks_; }
  uint64_t diagonal_checks() const { return diagonal_checks_; }
  uint64_t taken_runs() const { return taken_runs_; }
  uint64_t flushed_pairs() const { return flushed_pairs_; }
  uint64_t kept_moves() const { return model_[0].kept_moves() + model_[1].kept_moves() + kept_before_reset_; }
  uint64_t dropped_moves() const {
    return model_[0].dropped_moves() + model_[1].dropped_moves() + dropped_before_reset_;
  }

 private:
  void check(bool ok, const std::string& what) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      if (failed_ <= 20) std::printf("  FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    }
  }

  void apply_reset(int cycles) {
    finish_held();
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int c = 0; c < cycles; c++) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    // Outputs clear while in reset
    auto valid = read_words(dut_->match_valid_o);
    check(get_field(valid, 0, 2 * kPorts) == 0, "match_valid_o not clear in reset");
    dut_->rst_ni = 1;
    dut_->eval();
    for (auto& e : model_) {
      kept_before_reset_ += e.kept_moves();
      dropped_before_reset_ += e.dropped_moves();
      e.reset();
    }
    cycle_ = 0;
  }

  // Close the held period of every engine
  void finish_held() {
    for (int e = 0; e < 2; e++) finish_engine_period(e);
  }

  int random_band(int density_percent, int top_percent) {
    if (static_cast<int>(rng_() % 100) >= density_percent) return 0;
    if (static_cast<int>(rng_() % 100) < top_percent) return kBandTop;
    return 1 + static_cast<int>(rng_() % 4);
  }

  // New request matrices for a snapshot cycle
  void draw_snapshot_requests() {
    if (scene_ != Scene::kRandom) {
      // Inputs 0 and 1 both request output 0 in the scene's band, nothing else
      for (int i = 0; i < kPorts; i++)
        for (int j = 0; j < kPorts; j++) rows_[0][i][j] = rows_[1][i][j] = 0;
      rows_[0][0][0] = rows_[1][0][0] = scene_band_;
      rows_[0][1][0] = rows_[1][1][0] = scene_band_;
      have_rows_ = true;
      return;
    }
    int mode = static_cast<int>(rng_() % 8);
    if (mode == 0 && have_rows_) return;  // keep the matrices, so only pointers change
    static const int kDensity[] = {10, 30, 60, 95, 100};
    int density = kDensity[rng_() % 5];
    int top = static_cast<int>(rng_() % 3) * 15;
    for (int i = 0; i < kPorts; i++) {
      for (int j = 0; j < kPorts; j++) {
        rows_[0][i][j] = random_band(density, top);
        // Second band mostly at or below the first, sometimes anything
        if (rng_() % 4 == 0)
          rows_[1][i][j] = static_cast<int>(rng_() % 6);
        else
          rows_[1][i][j] = rows_[0][i][j] == 0 ? 0 : static_cast<int>(rng_() % (rows_[0][i][j] + 1));
      }
    }
    have_rows_ = true;
  }

  // Ports the multicast step takes: a few inputs, each with its own outputs
  void draw_taken() {
    taken_in_.assign(kPorts, false);
    taken_out_.assign(kPorts, false);
    if (scene_ != Scene::kRandom || rng_() % 3 == 0) return;
    int inputs = 1 + static_cast<int>(rng_() % (kPorts <= 4 ? 2 : 6));
    for (int n = 0; n < inputs; n++) {
      int i = static_cast<int>(rng_() % kPorts);
      int fanout = 1 + static_cast<int>(rng_() % 3);
      bool any = false;
      for (int f = 0; f < fanout; f++) {
        int j = static_cast<int>(rng_() % kPorts);
        if (taken_out_[j]) continue;
        taken_out_[j] = true;
        any = true;
      }
      if (any) taken_in_[i] = true;
    }
  }

  // Issue outcome of each pair of a result: mostly cells moved, sometimes
  // drained (no move kept), sometimes held by a pause or credit (moves kept)
  std::vector<Outcome> draw_outcomes(const Matching& m) {
    std::vector<Outcome> outcomes(kPorts);
    int drained_percent = static_cast<int>(rng_() % 3) * 25;
    int held_percent = static_cast<int>(rng_() % 3) * 10;
    for (int i = 0; i < kPorts; i++) {
      if (m[i] < 0) continue;
      int draw = static_cast<int>(rng_() % 100);
      if (scene_ == Scene::kRandom && draw >= 95) {
        outcomes[i] = Outcome{0, false, true};
        flushed_pairs_++;
      } else if (scene_ == Scene::kDrained || (scene_ == Scene::kRandom && draw < drained_percent)) {
        outcomes[i] = Outcome{0, false};
      } else if (scene_ == Scene::kHeld || draw < drained_percent + held_percent) {
        outcomes[i] = Outcome{0, true};
      } else {
        outcomes[i] = Outcome{1 + static_cast<int>(rng_() % 2), true};
      }
    }
    return outcomes;
  }

  Config draw_config() {
    Config c;
    if (scene_ != Scene::kRandom) return c;
    switch (rng_() % 4) {
      case 0:  // defaults
        break;
      case 1:  // caps large enough for EMM at 4 ports
        c.thresh_count = 1 + rng_() % 4;
        c.band_cap = 4 + rng_() % 5;
        c.total_cap = 4 + rng_() % 5;
        break;
      case 2:  // caps that cut phases short
        c.thresh_count = 1 + rng_() % 4;
        c.band_cap = 1 + rng_() % 3;
        c.total_cap = 1 + rng_() % 8;
        break;
      default:  // any field value, limited by the engine
        c.thresh_count = rng_() % 8;
        c.band_cap = rng_() % 16;
        c.total_cap = rng_() % 16;
        break;
    }
    return c;
  }

  void step() {
    int phase = static_cast<int>(cycle_ % kSlotCycles);
    uint64_t slot = cycle_ / kSlotCycles;
    int parity = static_cast<int>(slot & 1);
    bool snapshot_cycle = (phase == kSlotCycles - 1);
    bool issued_cycle = (phase == 1) && slot >= 2;

    // Drive this cycle: real requests on snapshot cycles, noise elsewhere
    Matrix req = make_matrix(), req2 = make_matrix();
    Config cfg;
    PortSet taken_in(kPorts), taken_out(kPorts);
    if (snapshot_cycle) {
      draw_snapshot_requests();
      draw_taken();
      req = rows_[0];
      req2 = rows_[1];
      cfg = draw_config();
      taken_in = taken_in_;
      taken_out = taken_out_;
    } else {
      for (int i = 0; i < kPorts; i++)
        for (int j = 0; j < kPorts; j++) {
          req[i][j] = static_cast<int>(rng_() % 8);
          req2[i][j] = static_cast<int>(rng_() % 8);
        }
      cfg.thresh_count = rng_() % 8;
      cfg.band_cap = rng_() % 16;
      cfg.total_cap = rng_() % 16;
      for (int p = 0; p < kPorts; p++) {
        taken_in[p] = rng_() & 1;
        taken_out[p] = rng_() & 1;
      }
    }
    dut_->phase_i = phase;
    dut_->slot_parity_i = parity;
    write_words(dut_->req_band_i, pack_matrix(req));
    write_words(dut_->req_band2_i, pack_matrix(req2));
    write_words(dut_->cfg_i, pack_config(cfg, rng_));
    write_words(dut_->mcast_taken_input_i, pack_ports(taken_in));
    write_words(dut_->mcast_taken_output_i, pack_ports(taken_out));

    // The issue outcome of the engine whose result was issued in the last cycle
    if (issued_cycle) {
      const EngineModel& m = model_[parity];
      dut_->issued_valid_i = 1;
      write_words(dut_->issued_xfer_i, pack_issued(m.visible(), m.visible_outcomes(), rng_));
      write_words(dut_->issued_keep_i, pack_keep(m.visible(), m.visible_outcomes()));
    } else {
      dut_->issued_valid_i = 0;
      std::vector<uint32_t> noise((kPorts * kXferWidth + 31) / 32);
      for (auto& w : noise) w = static_cast<uint32_t>(rng_());
      write_words(dut_->issued_xfer_i, noise);
      std::vector<uint32_t> keep_noise((kPorts + 31) / 32);
      for (auto& w : keep_noise) w = static_cast<uint32_t>(rng_());
      write_words(dut_->issued_keep_i, keep_noise);
    }

    dut_->clk_i = 0;
    dut_->eval();

    // Compare the held results during this cycle
    compare_outputs();

    dut_->clk_i = 1;
    dut_->eval();

    // Collect RTL assertion failures of this cycle
    int errors = context_->errorCount();
    for (; assertion_errors_ < errors; assertion_errors_++) check(false, "RTL assertion failed");

    // Model the edge that closes this cycle
    if (snapshot_cycle) {
      int engine = 1 - parity;
      finish_engine_period(engine);
      int diagonal = static_cast<int>((slot + 1) % kPorts);
      model_[engine].snapshot(req, req2, cfg, taken_in, taken_out, model_[1 - engine], diagonal);
      model_[engine].set_pending_outcomes(draw_outcomes(model_[engine].pending()));
      check_scene(engine);
      queue_result_check(engine, taken_in, taken_out);
    }
    cycle_++;
  }

  void finish_engine_period(int engine) {
    if (held_cycles_[engine] > 0)
      check(held_ok_[engine], "engine " + std::to_string(engine) + " result differs from the model while held");
    held_cycles_[engine] = 0;
    held_ok_[engine] = true;
  }

  void compare_outputs() {
    auto valid = read_words(dut_->match_valid_o);
    auto output = read_words(dut_->match_output_o);
    for (int e = 0; e < 2; e++) {
      const Matching& expect = model_[e].visible();
      bool ok = true;
      std::string detail;
      for (int i = 0; i < kPorts; i++) {
        bool v = get_field(valid, e * kPorts + i, 1);
        int o = static_cast<int>(get_field(output, (e * kPorts + i) * kPortWidth, kPortWidth));
        bool match = (v == (expect[i] >= 0)) && (!v || o == expect[i]);
        if (!match) {
          ok = false;
          if (detail.empty())
            detail = "input " + std::to_string(i) + " dut " + (v ? std::to_string(o) : "-") + " model " +
                     (expect[i] >= 0 ? std::to_string(expect[i]) : "-");
        }
      }
      if (!ok && held_ok_[e] && failed_ < 20)
        std::printf("  engine %d cycle %llu: %s\n", e, (unsigned long long)cycle_, detail.c_str());
      held_ok_[e] = held_ok_[e] && ok;
      held_cycles_[e]++;
    }
  }

  // The directed stretches must show what they are for in the model. In a
  // threshold band a drained pair keeps its pointer and a held one passes it
  // on. In the top band output 0 searches from input 1 only on diagonal
  // NUM_PORTS - 1, whatever the stored pointers hold.
  void check_scene(int engine) {
    if (scene_ == Scene::kRandom) return;
    const Matching& m = model_[engine].pending();
    if (m[0] == 0) scene_winner_[0]++;
    if (m[1] == 0) scene_winner_[1]++;
    if (scene_band_ == kBandTop) {
      int winner = model_[engine].last_diagonal() == kPorts - 1 ? 1 : 0;
      check(m[winner] == 0, "model: top-band scene not won by the diagonal's first input " + std::to_string(winner));
    }
  }

  void queue_result_check(int engine, const PortSet& taken_in, const PortSet& taken_out) {
    const EngineModel& m = model_[engine];
    bool caps_ok = m.last_band_cap() >= 4 && m.last_total_cap() >= 4;
    // Caps of at least 4 never cut a phase at 4 ports
    if (kPorts == 4 && caps_ok) check(!m.last_cut(), "model cut a phase short at 4 ports with caps >= 4");
    ResultCheck pending;
    pending.due = cycle_ + 2 * kSlotCycles + 1;
    pending.engine = engine;
    pending.maximal = (kPorts == 4 && caps_ok) || !m.last_cut();
    pending.effective = m.last_effective();
    pending.thresh_count = m.last_thresh_count();
    pending.taken_in = taken_in;
    pending.taken_out = taken_out;

    // List the diagonal pairs with a top-band request between free ports in the first iteration
    int diagonal = m.last_diagonal();
    for (int i = 0; i < kPorts; i++) {
      int j = (i + diagonal) % kPorts;
      if (!taken_in[i] && !taken_out[j] && m.first_effective()[i][j] >= kBandTop) pending.diagonal_pairs.push_back({i, j});
    }
    if (std::count(taken_in.begin(), taken_in.end(), true) > 0) taken_runs_++;
    result_queue_.push_back(pending);
  }

 public:
  // Called after every step: check each DUT result once it lands
  void poll_results() {
    while (!result_queue_.empty() && result_queue_.front().due <= cycle_) {
      ResultCheck pending = result_queue_.front();
      result_queue_.pop_front();
      if (pending.due != cycle_) {
        check(false, "result check missed its cycle");
        continue;
      }
      int e = pending.engine;
      auto valid = read_words(dut_->match_valid_o);
      auto output = read_words(dut_->match_output_o);
      PortSet in_used = pending.taken_in, out_used = pending.taken_out;
      bool clear_of_multicast = true;
      for (int i = 0; i < kPorts; i++) {
        if (get_field(valid, e * kPorts + i, 1)) {
          if (pending.taken_in[i]) clear_of_multicast = false;
          in_used[i] = true;
          int o = static_cast<int>(get_field(output, (e * kPorts + i) * kPortWidth, kPortWidth));
          if (o < kPorts) {
            if (pending.taken_out[o]) clear_of_multicast = false;
            out_used[o] = true;
          }
        }
      }
      check(clear_of_multicast, "engine " + std::to_string(e) + " matched a port taken by multicast");

      // Check that every diagonal pair with a top-band request was matched
      for (auto [i, j] : pending.diagonal_pairs) {
        bool held = get_field(valid, e * kPorts + i, 1) &&
                    static_cast<int>(get_field(output, (e * kPorts + i) * kPortWidth, kPortWidth)) == j;
        diagonal_checks_++;
        check(held, "engine " + std::to_string(e) + " left diagonal pair (" + std::to_string(i) + "," +
                        std::to_string(j) + ") with a top-band request unmatched");
      }
      if (!pending.maximal) continue;
      std::vector<int> bands = {kBandTop};
      for (int b = static_cast<int>(pending.thresh_count); b >= 1; b--) bands.push_back(b);
      bool maximal = true;
      for (int b : bands)
        for (int i = 0; i < kPorts; i++)
          for (int j = 0; j < kPorts; j++)
            if (!in_used[i] && !out_used[j] && pending.effective[i][j] >= b) maximal = false;
      maximal_checks_++;
      check(maximal, "engine " + std::to_string(e) + " result not maximal on every band");
    }
  }

  void run_cycles(int cycles) {
    for (int c = 0; c < cycles; c++) {
      step();
      poll_results();
    }
  }

  // A pair matched again and again while the issue finds it drained keeps
  // its pointers, so in a threshold band the same input keeps winning. When
  // the pair moves nothing because of a pause or a credit, it is not drained
  // and the pointer passes the other input its turn. In the top band the
  // diagonal decides the first iteration either way.
  void run_scene(Scene scene, int band, int slots) {
    std::printf("  directed: band %d pair matched with count 0 and %s, %d slots\n", band,
                scene == Scene::kDrained ? "drained" : "held by a pause", slots);
    result_queue_.clear();
    apply_reset(2);
    scene_ = scene;
    scene_band_ = band;
    scene_winner_[0] = scene_winner_[1] = 0;
    run_cycles(slots * kSlotCycles);
    std::printf("  directed: input 0 won %llu runs, input 1 won %llu\n", (unsigned long long)scene_winner_[0],
                (unsigned long long)scene_winner_[1]);
    std::string counts = " (" + std::to_string(scene_winner_[0]) + ", " + std::to_string(scene_winner_[1]) + ")";
    if (band == kBandTop) {
      check(scene_winner_[0] > 0 && scene_winner_[1] > 0, "model: both inputs should win on their diagonals" + counts);
    } else if (scene == Scene::kDrained) {
      check(scene_winner_[0] > 0 && scene_winner_[1] == 0,
            "model: input 0 should win every run while the pair is drained" + counts);
    } else {
      check(scene_winner_[0] > 0 && scene_winner_[1] > 0, "model: both inputs should win while the pair is held" + counts);
    }
    scene_ = Scene::kRandom;
  }

  void run(int slots, int reset_every) {
    apply_reset(3);
    for (int slot = 0; slot < slots; slot++) {
      if (reset_every > 0 && slot > 0 && slot % reset_every == 0) {
        int phase = static_cast<int>(rng_() % kSlotCycles);
        run_cycles(phase);
        std::printf("  reset in slot %d phase %d\n", slot, phase);
        result_queue_.clear();
        apply_reset(1 + static_cast<int>(rng_() % 3));
      }
      run_cycles(kSlotCycles);
      if ((slot + 1) % 500 == 0)
        std::printf("  slot %d: %llu passed, %llu failed\n", slot + 1, (unsigned long long)passed_,
                    (unsigned long long)failed_);
    }
    run_cycles(3 * kSlotCycles);
    finish_held();
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_match_engine_pair_tb> dut_;
  EngineModel model_[2];
  std::vector<Matrix> rows_;
  bool have_rows_ = false;
  PortSet taken_in_, taken_out_;
  Scene scene_ = Scene::kRandom;
  int scene_band_ = kBandTop;
  uint64_t scene_winner_[2] = {0, 0};
  uint64_t cycle_ = 0;
  int assertion_errors_ = 0;
  uint64_t passed_ = 0, failed_ = 0, maximal_checks_ = 0, taken_runs_ = 0, flushed_pairs_ = 0;
  uint64_t diagonal_checks_ = 0;
  uint64_t kept_before_reset_ = 0, dropped_before_reset_ = 0;
  bool held_ok_[2] = {true, true};
  uint64_t held_cycles_[2] = {0, 0};
  std::deque<ResultCheck> result_queue_;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int slots = kPorts <= 8 ? 6000 : 1500;
  for (int a = 1; a < argc; a++) {
    if (std::strncmp(argv[a], "+seed=", 6) == 0) seed = std::strtoull(argv[a] + 6, nullptr, 0);
    if (std::strncmp(argv[a], "+slots=", 7) == 0) slots = std::atoi(argv[a] + 7);
  }
  std::printf("engine unit test: %d ports, seed %llu, %d slots\n", kPorts, (unsigned long long)seed, slots);

  Testbench tb(seed, argc, argv);
  tb.run(slots, slots / 3);
  for (int band : {2, kBandTop}) {
    tb.run_scene(Scene::kDrained, band, 64);
    tb.run_scene(Scene::kHeld, band, 64);
  }

  std::printf("engine unit test: %llu maximality checks, %llu runs with multicast ports\n",
              (unsigned long long)tb.maximal_checks(), (unsigned long long)tb.taken_runs());
  std::printf("engine unit test: %llu diagonal pairs checked matched\n", (unsigned long long)tb.diagonal_checks());
  std::printf("engine unit test: %llu pointer moves kept, %llu dropped on drained pairs\n",
              (unsigned long long)tb.kept_moves(), (unsigned long long)tb.dropped_moves());
  std::printf("engine unit test: %llu pairs reported unmatched by a flush\n", (unsigned long long)tb.flushed_pairs());
  const bool covered = tb.flushed_pairs() > 0 && tb.diagonal_checks() > 0;
  if (tb.flushed_pairs() == 0) std::printf("engine unit test: FAIL no pair was reported flushed\n");
  if (tb.diagonal_checks() == 0) std::printf("engine unit test: FAIL no diagonal pair was checked\n");
  std::printf("%llu passed, %llu failed\n", (unsigned long long)tb.passed(), (unsigned long long)tb.failed());
  return (tb.failed() == 0 && covered) ? 0 : 1;
}
