// Request builder reference model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace rb {

constexpr int kClasses = 4;
constexpr int kBanks = 2;
constexpr int kMaxThresh = 4;

struct Config {
  int thresh_count = 2;
  std::array<int, kMaxThresh> thresh{1, 2, 4, 8};
  std::array<int, kClasses> reserve{8, 8, 8, 8};
};

struct Xfer {
  bool matched = false;
  int output = 0;
  int cls = 0;
  int count = 0;
  int head_bank = 0;
  bool operator==(const Xfer&) const = default;
};

struct Enq {
  bool valid = false;
  int output = 0;
  int cls = 0;
  int bank = 0;
};

struct Credit {
  bool valid = false;
  int bank = 0;
  int cls = 0;
};

// Inputs of one cycle
struct Inputs {
  Config cfg;
  std::vector<Enq> enq;
  std::vector<Credit> credit;
  std::vector<std::array<bool, kClasses>> pause;
  bool issue = false;
  std::vector<int> match;  // output per input, or -1
};

class Model {
 public:
  Model(int ports, int voq_cells, int egress_cells)
      : ports_(ports), voq_cells_(voq_cells), bank_cells_(egress_cells / 2) {
    reset();
  }

  void reset() {
    cocc_.assign(ports_ * ports_ * kClasses, 0);
    head_.assign(ports_ * ports_ * kClasses, 0);
    used_.assign(ports_ * kBanks * kClasses, 0);
  }

  int ports() const { return ports_; }
  int cocc(int i, int j, int c) const { return cocc_[q(i, j, c)]; }
  int head(int i, int j, int c) const { return head_[q(i, j, c)]; }
  int used(int j, int e, int c) const { return used_[u(j, e, c)]; }

  static int band_of(int x, const Config& cfg) {
    if (x == 0) return 0;
    int band = 0;
    for (int k = 0; k < cfg.thresh_count; k++) {
      if (x >= cfg.thresh[k]) band++;
    }
    return band;
  }

  static int band2_of(int x, const Config& cfg) { return band_of(x - std::min(2, x), cfg); }

  bool can_take(int j, int e, int c, const Config& cfg) const {
    int total = 0;
    int reserve_sum = 0;
    int pool_used = 0;
    for (int k = 0; k < kClasses; k++) {
      total += used(j, e, k);
      reserve_sum += cfg.reserve[k];
      pool_used += std::max(0, used(j, e, k) - cfg.reserve[k]);
    }
    int pool = std::max(0, bank_cells_ - reserve_sum);
    return total < bank_cells_ && (used(j, e, c) < cfg.reserve[c] || pool_used < pool);
  }

  bool eligible(int i, int j, int c, const Inputs& in) const {
    return band_of(cocc(i, j, c), in.cfg) >= 1 && !in.pause[j][c] &&
           can_take(j, head(i, j, c), c, in.cfg);
  }

  // Class the issue step takes, or -1
  int choose(int i, int j, const Inputs& in) const {
    int best = -1;
    int best_band = 0;
    for (int c = 0; c < kClasses; c++) {
      if (!eligible(i, j, c, in)) continue;
      int band = band_of(cocc(i, j, c), in.cfg);
      if (best < 0 || band >= best_band) {
        best = c;
        best_band = band;
      }
    }
    return best;
  }

  // Request bands seen in the next cycle
  void requests(const Inputs& in, std::vector<int>& req, std::vector<int>& req2) const {
    req.assign(ports_ * ports_, 0);
    req2.assign(ports_ * ports_, 0);
    for (int i = 0; i < ports_; i++) {
      for (int j = 0; j < ports_; j++) {
        int best = choose(i, j, in);
        if (best < 0) continue;
        req[i * ports_ + j] = band_of(cocc(i, j, best), in.cfg);
        int second = 0;
        for (int c = 0; c < kClasses; c++) {
          if (!eligible(i, j, c, in)) continue;
          int band = (c == best) ? band2_of(cocc(i, j, c), in.cfg) : band_of(cocc(i, j, c), in.cfg);
          second = std::max(second, band);
        }
        req2[i * ports_ + j] = second;
      }
    }
  }

  // Apply one cycle of events; returns the issue result when issuing
  std::vector<Xfer> step(const Inputs& in) {
    std::vector<Xfer> xfer(ports_);
    std::vector<int> delta_used(ports_ * kBanks * kClasses, 0);

    // Issue step on the state of this cycle
    if (in.issue) {
      for (int i = 0; i < ports_; i++) {
        int j = in.match[i];
        if (j < 0) continue;
        xfer[i].matched = true;
        xfer[i].output = j;
        int c = choose(i, j, in);
        if (c < 0) continue;
        int h = head(i, j, c);
        int g = std::min(2, cocc(i, j, c));
        if (g == 2 && !can_take(j, 1 - h, c, in.cfg)) g = 1;
        xfer[i].cls = c;
        xfer[i].count = g;
        xfer[i].head_bank = h;
      }
      for (int i = 0; i < ports_; i++) {
        const Xfer& x = xfer[i];
        if (x.count == 0) continue;
        cocc_[q(i, x.output, x.cls)] -= x.count;
        delta_used[u(x.output, x.head_bank, x.cls)]++;
        if (x.count == 2) delta_used[u(x.output, 1 - x.head_bank, x.cls)]++;
        if (x.count & 1) head_[q(i, x.output, x.cls)] ^= 1;
      }
    }

    // Enqueue notices after any same-cycle issue
    for (int i = 0; i < ports_; i++) {
      const Enq& e = in.enq[i];
      if (!e.valid) continue;
      int index = q(i, e.output, e.cls);
      if (cocc_[index] == 0) head_[index] = e.bank;
      cocc_[index]++;
    }

    // Credit returns
    for (int j = 0; j < ports_; j++) {
      const Credit& r = in.credit[j];
      if (r.valid) delta_used[u(j, r.bank, r.cls)]--;
    }
    for (size_t k = 0; k < used_.size(); k++) used_[k] += delta_used[k];
    return xfer;
  }

 private:
  int q(int i, int j, int c) const { return (i * ports_ + j) * kClasses + c; }
  int u(int j, int e, int c) const { return (j * kBanks + e) * kClasses + c; }

  int ports_;
  int voq_cells_;
  int bank_cells_;
  std::vector<int> cocc_;
  std::vector<int> head_;
  std::vector<int> used_;
};

}  // namespace rb
