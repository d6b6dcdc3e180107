// Request builder reference model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <utility>
#include <vector>

namespace rb {

constexpr int kClasses = 4;
constexpr int kBanks = 2;
constexpr int kMaxThresh = 4;
constexpr int kTopBand = 5;
constexpr int kStampRange = 1024;
constexpr int kSlotCycles = 8;
constexpr int kSweepPhases = 4;

// A downstream pause reaches the scheduler once it has lasted a slot, and an issue reads the
// pause of its snapshot, which was taken this many cycles before it
constexpr int kHeldCycles = 8;
constexpr int kIssueLag = 18;

struct Config {
  int thresh_count = 2;
  std::array<int, kMaxThresh> thresh{1, 2, 4, 8};
  std::array<int, kClasses> reserve{8, 8, 8, 8};
  int age_limit = 64;
  int plane_fence = 0;  // 0 none, 1 plane 0, 2 plane 1
  int weight = 0;       // 0 occupancy, 1 wait
  std::array<int, kMaxThresh> wait_thresh{0, 4, 16, 48};
};

struct Xfer {
  bool matched = false;
  int output = 0;
  int cls = 0;
  int count = 0;
  int head_bank = 0;
  int plane = 0;  // plane of the first cell in bit 0, of the second in bit 1
  bool operator==(const Xfer&) const = default;
};

struct Enq {
  bool valid = false;
  int output = 0;
  int cls = 0;
  int bank = 0;
  bool mcast = false;
};

struct Credit {
  bool valid = false;
  int bank = 0;
  int cls = 0;
};

// Credits of a cancelled transfer in one egress bank: one per output in dest
struct Cancel {
  bool valid = false;
  int cls = 0;
  uint32_t dest = 0;
};

// One multicast copy issued in this cycle, which takes a credit of its class
struct Copy {
  int output = 0;
  int bank = 0;
  int cls = 0;
};

// Inputs of one cycle
struct Inputs {
  Config cfg;
  std::vector<Enq> enq;
  std::vector<Credit> credit;
  std::vector<std::array<Credit, kBanks>> drop;     // per output and egress bank
  std::vector<std::array<Cancel, kBanks>> cancel;   // per input and bank
  std::vector<bool> flush;                          // per input, high from D to D+7
  std::vector<std::array<bool, kClasses>> pause;   // registered downstream pause
  std::vector<bool> fence;                          // per output, high from E to E+19
  std::vector<bool> fence_next;                     // per output, fence of the next cycle
  std::vector<bool> credit_reset;                   // per output, high in E+19
  bool issue = false;
  std::vector<int> match;  // output per input, or -1
  std::vector<Copy> copies;  // multicast copies issued in this cycle
  std::vector<bool> mcast_held;  // per input, granted by the multicast step of this slot's engine
};

class Model {
 public:
  Model(int ports, int egress_cells) : ports_(ports), bank_cells_(egress_cells / 2) {
    reset();
  }

  // Cycle 0 is the first cycle out of reset
  void reset() {
    cells_.assign(ports_ * ports_ * kClasses, {});
    head_.assign(ports_ * ports_ * kClasses, 0);
    promoted_.assign(ports_ * ports_ * kClasses, false);
    stamp_.assign(ports_ * ports_ * kClasses, 0);
    sband_.assign(ports_ * ports_ * kClasses, 0);
    stamp_due_.clear();
    used_.assign(ports_ * kBanks * kClasses, 0);
    check_.assign(ports_ * kBanks * kClasses, true);
    check2_.assign(ports_ * kBanks * kClasses, true);
    check_owner_.assign(ports_ * kBanks * kClasses, true);
    turn_.assign(ports_ * kClasses, 0);
    turn_valid_.assign(ports_ * kClasses, false);
    seen_turn_.assign(ports_ * kClasses, 0);
    seen_valid_.assign(ports_ * kClasses, false);
    seen_head_.assign(ports_ * kClasses, 0);
    pool_.assign(ports_ * kBanks, 0);
    pool_valid_.assign(ports_ * kBanks, false);
    seen_pool_.assign(ports_ * kBanks, 0);
    seen_pool_valid_.assign(ports_ * kBanks, false);
    rr_.assign(ports_ * ports_, 0);
    moved_.assign(ports_, -1);
    flushing_.assign(ports_, false);
    keep_.assign(ports_, false);
    pause_log_.assign(kHeldCycles, std::vector<std::array<bool, kClasses>>(ports_));
    held_log_.assign(kIssueLag, std::vector<std::array<bool, kClasses>>(ports_));
    cycle_ = 0;
  }

  int ports() const { return ports_; }
  uint64_t cycle() const { return cycle_; }
  int phase() const { return static_cast<int>(cycle_ % kSlotCycles); }
  uint64_t slot() const { return cycle_ / kSlotCycles; }
  int cocc(int i, int j, int c) const { return static_cast<int>(cells_[q(i, j, c)].size()); }
  int head(int i, int j, int c) const { return head_[q(i, j, c)]; }
  bool promoted(int i, int j, int c) const { return promoted_[q(i, j, c)]; }
  int used(int j, int e, int c) const { return used_[u(j, e, c)]; }
  bool credit_check(int j, int e, int c) const { return check_[u(j, e, c)]; }
  bool credit_check2(int j, int e, int c) const { return check2_[u(j, e, c)]; }

  // Registered check for room for the pool turn: class k of the pool turn K[j][e] of the cycle
  // before could still take a credit after class c takes one
  bool credit_check_owner(int j, int e, int c) const { return check_owner_[u(j, e, c)]; }

  // Credit turn O[j][c] of this cycle: the owner's input and its flag
  int turn(int j, int c) const { return turn_[o(j, c)]; }
  bool turn_valid(int j, int c) const { return turn_valid_[o(j, c)]; }

  // Pool turn K[j][e] of this cycle: the class and its flag
  int pool_turn(int j, int e) const { return pool_[b(j, e)]; }
  bool pool_valid(int j, int e) const { return pool_valid_[b(j, e)]; }

  // Whether class c waits in bank e of output j in this cycle: its owner contends with its
  // committed head in bank e
  bool waits(int j, int e, int c, const Inputs& in) const {
    return turn_valid_[o(j, c)] && contends(turn_[o(j, c)], j, c, in) && head(turn_[o(j, c)], j, c) == e;
  }

  // The class turn of the cycle before lets input i take a credit of class c in bank e: clear,
  // owned by input i, the owner's head in the other bank, or room for two
  bool class_open(int i, int j, int e, int c) const {
    return !seen_valid_[o(j, c)] || seen_turn_[o(j, c)] == i || seen_head_[o(j, c)] != e ||
           check2_[u(j, e, c)];
  }

  // The pool turn of the cycle before lets class c take a credit in bank e: clear, of class c,
  // its class without room there, or room left for its class after the take
  bool pool_open(int j, int e, int c) const {
    int k = seen_pool_[b(j, e)];
    return !seen_pool_valid_[b(j, e)] || k == c || !check_[u(j, e, k)] || check_owner_[u(j, e, c)];
  }

  // Whether the unicast queues of input i can take a credit of class c in this cycle
  bool can_take(int i, int j, int e, int c) const {
    return check_[u(j, e, c)] && class_open(i, j, e, c) && pool_open(j, e, c);
  }

  // Whether the class turn keeps a credit of class c in bank e of output j from the other
  // inputs in this cycle
  bool class_blocks(int j, int e, int c) const {
    return check_[u(j, e, c)] && seen_valid_[o(j, c)] && seen_head_[o(j, c)] == e && !check2_[u(j, e, c)];
  }

  // Whether the pool turn keeps a credit of bank e of output j from class c in this cycle
  bool pool_blocks(int j, int e, int c) const { return check_[u(j, e, c)] && !pool_open(j, e, c); }

  // Pause mask of this cycle: the held pause or the fence of an output flush
  bool pause_mask(int j, int c, const Inputs& in) const { return held(j, c) || in.fence[j]; }

  // Whether class c can be given a credit at all under these reserves: a reserve of its own or a
  // shared pool
  bool funded(int c, const Config& cfg) const {
    int reserve_sum = 0;
    for (int k = 0; k < kClasses; k++) {
      reserve_sum += cfg.reserve[k];
    }
    return cfg.reserve[c] >= 1 || bank_cells_ - reserve_sum >= 1;
  }

  // Whether queue (i, j, c) contends for the turn of output j in this cycle
  bool contends(int i, int j, int c, const Inputs& in) const {
    bool taken = !in.mcast_held.empty() && in.mcast_held[i];
    return promoted(i, j, c) && !pause_mask(j, c, in) && !taken && funded(c, in.cfg);
  }

  // Whether a multicast copy can take a credit in this cycle, which the turn does not bind
  bool mcast_can_take(int j, int e, int c) const { return check_[u(j, e, c)]; }
  int rr(int i, int j) const { return rr_[i * ports_ + j]; }

  // Whether each input's pair kept its pointer moves at the last issue
  bool keep(int i) const { return keep_[i]; }

  // Arrival stamp of the committed head cell, or -1 for an empty queue
  int stamp(int i, int j, int c) const {
    const auto& cells = cells_[q(i, j, c)];
    return cells.empty() ? -1 : cells.front();
  }

  // Stamp as the committed state holds it, which follows a moved head three cycles late
  int stored_stamp(int i, int j, int c) const { return stamp_[q(i, j, c)]; }
  int sband(int i, int j, int c) const { return sband_[q(i, j, c)]; }

  static int band_of(int x, const Config& cfg) {
    if (x == 0) return 0;
    int band = 0;
    for (int k = 0; k < cfg.thresh_count; k++) {
      if (x >= std::max(1, cfg.thresh[k])) band++;
    }
    return band;
  }

  // Number of active wait thresholds that a wait in slots reaches
  static int wait_band_of(int wait, const Config& cfg) {
    int band = 0;
    for (int k = 0; k < cfg.thresh_count; k++) {
      if (wait >= cfg.wait_thresh[k]) band++;
    }
    return band;
  }

  // Most cells one pair moves: two on two planes, one while a plane is fenced
  static int pair_limit(const Config& cfg) { return cfg.plane_fence != 0 ? 1 : 2; }

  static int band2_of(int x, const Config& cfg) {
    return band_of(x - std::min(pair_limit(cfg), x), cfg);
  }

  // Plane that carries a cell read from a bank: the bank's own on two planes, else the one in use
  static int plane_of(int bank, const Config& cfg) {
    if (cfg.plane_fence == 1) return 1;
    if (cfg.plane_fence == 2) return 0;
    return bank;
  }

  int band(int i, int j, int c, const Config& cfg) const {
    int x = cocc(i, j, c);
    if (cfg.weight == 0) return (promoted(i, j, c) && x >= 1) ? kTopBand : band_of(x, cfg);
    if (x == 0) return 0;
    return promoted(i, j, c) ? kTopBand : sband(i, j, c);
  }

  // Band of the queue after the largest drain of one pair, without promotion
  int band2(int i, int j, int c, const Config& cfg) const {
    int x = cocc(i, j, c);
    if (cfg.weight == 0) return band2_of(x, cfg);
    return x <= pair_limit(cfg) ? 0 : sband(i, j, c);
  }

  // Credit rule for class c on this cycle's counters and reserves, registered as the check of
  // the next cycle. With an extra class it is the same rule with one more credit of that class
  // in use: room for two when it is c, room for the owner when c is the owner's class.
  bool credit_rule(int j, int e, int c, const Config& cfg, int extra = -1) const {
    int total = 0;
    int reserve_sum = 0;
    int pool_used = 0;
    std::array<int, kClasses> in_use{};
    for (int k = 0; k < kClasses; k++) {
      in_use[k] = used(j, e, k) + (k == extra ? 1 : 0);
      total += in_use[k];
      reserve_sum += cfg.reserve[k];
      pool_used += std::max(0, in_use[k] - cfg.reserve[k]);
    }
    int pool = std::max(0, bank_cells_ - reserve_sum);
    return total < bank_cells_ && (in_use[c] < cfg.reserve[c] || pool_used < pool);
  }

  // Held pause of this cycle: the registered pause was high in each of the eight cycles before
  bool held(int j, int c) const {
    for (const auto& pause : pause_log_) {
      if (!pause[j][c]) return false;
    }
    return true;
  }

  // Pause of an issue in this cycle: held at its snapshot, 18 cycles ago, or fenced now
  bool issue_paused(int j, int c, const Inputs& in) const {
    return held_log_[kIssueLag - 1][j][c] || in.fence[j];
  }

  // Eligibility for the requests of this cycle, or for an issue in this cycle
  bool eligible(int i, int j, int c, const Inputs& in, bool at_issue = false) const {
    bool paused = at_issue ? issue_paused(j, c, in) : pause_mask(j, c, in);
    return band(i, j, c, in.cfg) >= 1 && !paused && can_take(i, j, head(i, j, c), c);
  }

  // Eligible class with the highest band, ties by class number or, in the top band, from the pair's rr
  int choose(int i, int j, const Inputs& in, bool at_issue = false) const {
    int best = -1;
    int best_band = 0;
    for (int k = 0; k < kClasses; k++) {
      int c = (rr_[i * ports_ + j] + k) % kClasses;
      if (!eligible(i, j, c, in, at_issue)) continue;
      int b = band(i, j, c, in.cfg);
      bool wins = best < 0 || b > best_band ||
                  (b == best_band && b != kTopBand && c > best);
      if (wins) {
        best = c;
        best_band = b;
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
        req[i * ports_ + j] = band(i, j, best, in.cfg);
        int second = 0;
        for (int c = 0; c < kClasses; c++) {
          if (!eligible(i, j, c, in)) continue;
          int b = (c == best) ? band2(i, j, c, in.cfg) : band(i, j, c, in.cfg);
          second = std::max(second, b);
        }
        req2[i * ports_ + j] = second;
      }
    }
  }

  // Apply one cycle of events and return the issue result when issuing
  std::vector<Xfer> step(const Inputs& in) {
    std::vector<Xfer> xfer(ports_);
    std::vector<int> delta_used(ports_ * kBanks * kClasses, 0);
    const int slot_stamp = static_cast<int>(slot() % kStampRange);
    const int limit = std::max(1, in.cfg.age_limit);
    const bool wait = in.cfg.weight != 0;

    // Stored band writes of this cycle in the order of the rules, so a later one wins
    std::vector<std::pair<int, int>> band_writes;

    // Credit check of the next cycle from the counters and reserves before this cycle's changes
    std::vector<bool> next_check(check_.size());
    std::vector<bool> next_check2(check2_.size());
    std::vector<bool> next_check_owner(check_owner_.size());
    for (int j = 0; j < ports_; j++) {
      for (int e = 0; e < kBanks; e++) {
        for (int c = 0; c < kClasses; c++) {
          next_check[u(j, e, c)] = credit_rule(j, e, c, in.cfg);
          next_check2[u(j, e, c)] = credit_rule(j, e, c, in.cfg, c);
          next_check_owner[u(j, e, c)] = credit_rule(j, e, pool_[b(j, e)], in.cfg, c);
        }
      }
    }

    // Credit turns of the next cycle from the contenders of this cycle: hold while the owner
    // contends, else the first contending input from the owner plus one, the owner last
    std::vector<int> next_turn = turn_;
    std::vector<bool> next_turn_valid(turn_valid_.size(), false);
    std::vector<int> owner_head(turn_.size(), 0);
    for (int j = 0; j < ports_; j++) {
      for (int c = 0; c < kClasses; c++) {
        const int t = turn_[o(j, c)];
        owner_head[o(j, c)] = head(t, j, c);
        if (turn_valid_[o(j, c)] && contends(t, j, c, in)) {
          next_turn_valid[o(j, c)] = true;
          continue;
        }
        for (int k = 1; k <= ports_; k++) {
          int i = (t + k) % ports_;
          if (contends(i, j, c, in)) {
            next_turn[o(j, c)] = i;
            next_turn_valid[o(j, c)] = true;
            break;
          }
        }
      }
    }

    // Pool turns of the next cycle from the classes that wait in this cycle: hold while the
    // class waits in the bank, else the first waiting class from k plus one, k last
    std::vector<int> next_pool = pool_;
    std::vector<bool> next_pool_valid(pool_valid_.size(), false);
    for (int j = 0; j < ports_; j++) {
      for (int e = 0; e < kBanks; e++) {
        const int k = pool_[b(j, e)];
        if (pool_valid_[b(j, e)] && waits(j, e, k, in)) {
          next_pool_valid[b(j, e)] = true;
          continue;
        }
        for (int n = 1; n <= kClasses; n++) {
          int c = (k + n) % kClasses;
          if (waits(j, e, c, in)) {
            next_pool[b(j, e)] = c;
            next_pool_valid[b(j, e)] = true;
            break;
          }
        }
      }
    }

    // Sweep decisions on the state of this cycle, before any issue
    std::vector<int> promote;
    if (phase() < kSweepPhases) {
      int c = phase();
      for (int i = 0; i < ports_; i++) {
        for (int j = 0; j < ports_; j++) {
          int index = q(i, j, c);
          int x = cocc(i, j, c);
          int age = (slot_stamp - stamp_[index] + kStampRange) % kStampRange;
          band_writes.push_back({index, wait ? wait_band_of(age, in.cfg) : band_of(x, in.cfg)});
          if (x >= 1 && age >= limit) promote.push_back(index);
        }
      }
    }

    // Refresh under occupancy of the queue that this slot's issue moved
    if (phase() == 1 && !wait) {
      for (int i = 0; i < ports_; i++) {
        if (moved_[i] >= 0) {
          band_writes.push_back({moved_[i], band_of(static_cast<int>(cells_[moved_[i]].size()), in.cfg)});
        }
      }
    }

    // Notice bands from the count before any issue of this cycle
    for (int i = 0; i < ports_; i++) {
      const Enq& e = in.enq[i];
      if (!e.valid || e.mcast || in.flush[i]) continue;
      int x = cocc(i, e.output, e.cls);
      int index = q(i, e.output, e.cls);
      if (!wait) {
        band_writes.push_back({index, band_of(x + 1, in.cfg)});
      } else if (x == 0) {
        band_writes.push_back({index, wait_band_of(0, in.cfg)});
      }
    }

    // Issue step on the state of this cycle
    if (phase() == 0) moved_.assign(ports_, -1);
    if (in.issue) {
      keep_.assign(ports_, false);
      for (int i = 0; i < ports_; i++) {
        int j = in.match[i];
        if (j < 0 || in.flush[i]) continue;
        for (int c = 0; c < kClasses; c++) keep_[i] = keep_[i] || cocc(i, j, c) > 0;
        xfer[i].matched = true;
        xfer[i].output = j;
        int c = choose(i, j, in, true);
        if (c < 0) continue;
        int h = head(i, j, c);
        int g = std::min(pair_limit(in.cfg), cocc(i, j, c));
        if (g == 2 && !can_take(i, j, 1 - h, c)) g = 1;
        xfer[i].cls = c;
        xfer[i].count = g;
        xfer[i].head_bank = h;
        if (g >= 1) xfer[i].plane = plane_of(h, in.cfg);
        if (g == 2) xfer[i].plane |= plane_of(1 - h, in.cfg) << 1;
        if (band(i, j, c, in.cfg) == kTopBand) rr_[i * ports_ + j] = (c + 1) % kClasses;
      }
      for (int i = 0; i < ports_; i++) {
        const Xfer& x = xfer[i];
        if (x.count == 0) continue;
        int index = q(i, x.output, x.cls);
        auto& cells = cells_[index];
        cells.erase(cells.begin(), cells.begin() + x.count);
        promoted_[index] = false;
        moved_[i] = index;
        delta_used[u(x.output, x.head_bank, x.cls)]++;
        if (x.count == 2) delta_used[u(x.output, 1 - x.head_bank, x.cls)]++;
        if (x.count & 1) head_[index] ^= 1;
      }
    }

    // Set promoted bits, skipping queues whose head moved in phase 0 of this slot
    for (int index : promote) {
      int i = index / (ports_ * kClasses);
      if (moved_[i] != index) promoted_[index] = true;
    }

    // Unicast enqueue notices after any same-cycle issue
    for (int i = 0; i < ports_; i++) {
      const Enq& e = in.enq[i];
      if (!e.valid || e.mcast || in.flush[i]) continue;
      int index = q(i, e.output, e.cls);
      if (cells_[index].empty()) {
        head_[index] = e.bank;
        stamp_[index] = slot_stamp;
      }
      cells_[index].push_back(slot_stamp);
    }
    for (const auto& write : band_writes) sband_[write.first] = write.second;

    // A moved queue that still holds a cell takes its new head's stamp at the end of cycle y+3
    if (in.issue) {
      for (int i = 0; i < ports_; i++) {
        const Xfer& x = xfer[i];
        if (x.count == 0) continue;
        int index = q(i, x.output, x.cls);
        if (!cells_[index].empty()) stamp_due_.push_back({index, cycle_ + 3});
      }
    }
    for (auto it = stamp_due_.begin(); it != stamp_due_.end();) {
      if (it->second != cycle_) {
        ++it;
        continue;
      }
      if (!cells_[it->first].empty()) stamp_[it->first] = cells_[it->first].front();
      it = stamp_due_.erase(it);
    }

    // Credit returns
    for (int j = 0; j < ports_; j++) {
      const Credit& r = in.credit[j];
      if (r.valid) delta_used[u(j, r.bank, r.cls)]--;
      for (int e = 0; e < kBanks; e++) {
        const Credit& d = in.drop[j][e];
        if (d.valid) delta_used[u(j, e, d.cls)]--;
      }
    }
    for (int i = 0; i < ports_; i++) {
      for (int e = 0; e < kBanks; e++) {
        const Cancel& x = in.cancel[i][e];
        if (!x.valid) continue;
        for (int j = 0; j < ports_; j++) {
          if ((x.dest >> j) & 1u) delta_used[u(j, e, x.cls)]--;
        }
      }
    }
    for (const Copy& copy : in.copies) delta_used[u(copy.output, copy.bank, copy.cls)]++;
    for (size_t k = 0; k < used_.size(); k++) used_[k] += delta_used[k];

    // An output flush returns every credit of its output at once
    for (int j = 0; j < ports_; j++) {
      if (!in.credit_reset[j]) continue;
      for (int e = 0; e < kBanks; e++) {
        for (int c = 0; c < kClasses; c++) used_[u(j, e, c)] = 0;
      }
    }

    // The first flush cycle empties the input's committed state, and every flush cycle
    // clears its stored bands
    for (int i = 0; i < ports_; i++) {
      if (in.flush[i] && !flushing_[i]) {
        for (int j = 0; j < ports_; j++) {
          rr_[i * ports_ + j] = 0;
          for (int c = 0; c < kClasses; c++) {
            cells_[q(i, j, c)].clear();
            head_[q(i, j, c)] = 0;
            stamp_[q(i, j, c)] = 0;
            promoted_[q(i, j, c)] = false;
          }
        }
        moved_[i] = -1;
      }
      if (in.flush[i]) {
        for (int j = 0; j < ports_; j++) {
          for (int c = 0; c < kClasses; c++) sband_[q(i, j, c)] = 0;
        }
      }
      flushing_[i] = in.flush[i];
    }
    check_ = next_check;
    check2_ = next_check2;
    check_owner_ = next_check_owner;
    seen_turn_ = turn_;
    seen_valid_ = turn_valid_;
    seen_head_ = owner_head;
    seen_pool_ = pool_;
    seen_pool_valid_ = pool_valid_;
    turn_ = next_turn;
    turn_valid_ = next_turn_valid;
    pool_ = next_pool;
    pool_valid_ = next_pool_valid;

    // Shift the held pause of this cycle into its log, then the registered pause into its own
    std::vector<std::array<bool, kClasses>> held_now(ports_);
    for (int j = 0; j < ports_; j++) {
      for (int c = 0; c < kClasses; c++) held_now[j][c] = held(j, c);
    }
    held_log_.push_front(held_now);
    held_log_.pop_back();
    pause_log_.push_front(in.pause);
    pause_log_.pop_back();
    cycle_++;
    return xfer;
  }

 private:
  int q(int i, int j, int c) const { return (i * ports_ + j) * kClasses + c; }
  int u(int j, int e, int c) const { return (j * kBanks + e) * kClasses + c; }
  int o(int j, int c) const { return j * kClasses + c; }
  int b(int j, int e) const { return j * kBanks + e; }

  int ports_;
  int bank_cells_;
  uint64_t cycle_ = 0;

  // Stamps of the committed cells of each queue, head first
  std::vector<std::deque<int>> cells_;
  std::vector<int> head_;
  std::vector<int> stamp_;   // stamp of the committed state, loaded by notices and late after issues
  std::vector<int> sband_;   // stored band
  std::vector<std::pair<int, uint64_t>> stamp_due_;  // queue and cycle of a new head's stamp
  std::vector<bool> promoted_;
  std::vector<int> used_;
  std::vector<bool> check_;   // registered credit check, high in cycle 0
  std::vector<bool> check2_;  // registered check for room for two, high in cycle 0
  std::vector<bool> check_owner_;  // registered check for room for the pool turn, high in cycle 0

  // Credit turn per output and class and pool turn per output and bank, and both turns and the
  // owners' head banks of the cycle before, which the unicast credit checks of this cycle read
  std::vector<int> turn_;
  std::vector<bool> turn_valid_;
  std::vector<int> pool_;
  std::vector<bool> pool_valid_;
  std::vector<int> seen_turn_;
  std::vector<bool> seen_valid_;
  std::vector<int> seen_head_;
  std::vector<int> seen_pool_;
  std::vector<bool> seen_pool_valid_;
  // Registered pause of the last eight cycles and held pause of the last 18, newest first, both
  // low before cycle 0
  std::deque<std::vector<std::array<bool, kClasses>>> pause_log_;
  std::deque<std::vector<std::array<bool, kClasses>>> held_log_;
  std::vector<int> rr_;

  // Queue each input's issue moved in phase 0 of the current slot
  std::vector<int> moved_;

  // Flush seen in the cycle before, and the keep flags of the last issue
  std::vector<bool> flushing_;
  std::vector<bool> keep_;
};

}  // namespace rb
