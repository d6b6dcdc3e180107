// Top-level tests of the credit turn

#include "tb_tests_turn.h"

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace {

// Scarce credit case
constexpr int kScarceOutput = 5;
constexpr int kScarceClass = 2;
constexpr std::array<int, 2> kScarceInputs = {1, 2};
constexpr uint32_t kScarceAgeLimit = 2;
constexpr uint32_t kScarceReserve = 0x15011515;
constexpr int kScarceWarmupSlots = 40;
constexpr int kTreadyPeriodSlots = 8;
constexpr int kScarceOffsetSlots = 1000;

struct ScarceResult {
  int offset = 0;
  int measured_slots = 0;
  std::array<int, 2> cells{};
  std::array<int, 2> empty_matches{};
  std::array<int64_t, 2> longest_gap{};
  bool bounded = true;
  bool fair = true;
};

// Service bound of the interface specification for a promoted queue, in slots
int64_t service_window(const Env& env) {
  const int64_t period = env.num_ports >= 3 ? env.num_ports : 4;
  return static_cast<int64_t>(kScarceAgeLimit) + 3 + 4 * period;
}

// Longest run of slots in [first, end) that holds no slot of served
int64_t longest_gap(const std::vector<int64_t>& served, int64_t first, int64_t end) {
  int64_t previous = first - 1;
  int64_t longest = 0;
  for (int64_t slot : served) {
    if (slot < first || slot >= end) continue;
    longest = std::max(longest, slot - previous - 1);
    previous = slot;
  }
  return std::max(longest, end - previous - 1);
}

ScarceResult run_scarce_offset(Env& env, int offset, int slots) {
  ScarceResult result;
  result.offset = offset;
  env.reset();

  // Give class 2 one credit per egress bank and leave no shared pool
  env.check(!env.apb_write(reg::kAgeLimit, kScarceAgeLimit), "AGE_LIMIT write failed");
  env.check(!env.apb_write(reg::kCreditReserve, kScarceReserve), "CREDIT_RESERVE write failed");
  env.commit();
  env.check(env.apb_read(reg::kCreditReserve + reg::kActive) == kScarceReserve,
            "active CREDIT_RESERVE differs from the committed value");
  env.check(env.apb_read(reg::kAgeLimit + reg::kActive) == kScarceAgeLimit,
            "active AGE_LIMIT differs from the committed value");

  // Open output 5 for one slot in every eight and log the issues of both inputs
  std::array<std::vector<int64_t>, 2> served;
  std::array<bool, 2> refill{};
  std::array<int, 2> cells{};
  const int64_t first = kScarceWarmupSlots;
  const int64_t end = slots;
  auto window_open = [offset](int64_t cycle) {
    return cycle >= 0 && (cycle / 8) % kTreadyPeriodSlots == offset;
  };
  env.tready_force[kScarceOutput] = window_open(env.cycle() + 1) ? 1 : 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    env.tready_force[kScarceOutput] = window_open(env.cycle() + 1) ? 1 : 0;
    if (!out.issue_valid) return;
    const int64_t slot = (env.cycle() - 1) / 8;
    for (int k = 0; k < 2; ++k) {
      const emb::Xfer& xfer = out.issue[kScarceInputs[k]];
      if (!xfer.matched || xfer.output != kScarceOutput) continue;
      if (xfer.count == 0) {
        if (slot >= first) ++result.empty_matches[k];
        continue;
      }
      served[k].push_back(slot);
      if (slot >= first) cells[k] += xfer.count;
      refill[k] = true;
    }
  };

  // Keep one class 2 cell queued at each input, sending the next once the last is issued
  for (int input : kScarceInputs) env.send(input, kScarceOutput, kScarceClass);
  while (env.cycle() < 8 * end) {
    env.step();
    for (int k = 0; k < 2; ++k) {
      if (!refill[k]) continue;
      env.send(kScarceInputs[k], kScarceOutput, kScarceClass);
      refill[k] = false;
    }
    if (env.cycle() % (8 * 250) == 0) {
      say("offset %d, slot %lld: input 1 issued %zu times, input 2 %zu times", offset,
          static_cast<long long>(env.cycle() / 8), served[0].size(), served[1].size());
    }
  }
  env.on_cycle = nullptr;
  env.tready_force[kScarceOutput] = 1;
  finish(env, 20000);
  env.tready_force[kScarceOutput] = -1;

  // Judge the measured slots
  result.measured_slots = static_cast<int>(end - first);
  result.cells = cells;
  const int total = cells[0] + cells[1];
  const int64_t window = service_window(env);
  for (int k = 0; k < 2; ++k) {
    result.longest_gap[k] = longest_gap(served[k], first, end);
    result.bounded = result.bounded && result.longest_gap[k] < window;
    result.fair = result.fair && 3 * cells[k] >= total;
  }

  say("offset %d, slots %d to %d: input 1 %d cells (%d matches moved nothing, longest gap %lld slots), "
      "input 2 %d cells (%d, %lld)",
      offset, kScarceWarmupSlots, slots - 1, cells[0], result.empty_matches[0],
      static_cast<long long>(result.longest_gap[0]), cells[1], result.empty_matches[1],
      static_cast<long long>(result.longest_gap[1]));

  // Check that the output took a cell in nearly every tready window, or the case was not reached
  const int windows = result.measured_slots / kTreadyPeriodSlots;
  env.check(total >= windows - 2, "output 5 took " + std::to_string(total) + " cells in " + std::to_string(windows) +
                                      " tready windows, so the scarce-credit case was not reached");
  return result;
}

// Credit turn tests

constexpr int kTurnOutput = 5;
constexpr int kTurnClass = 2;
constexpr int kTurnAgeLimit = 2;
constexpr int kBankCells = 64;
constexpr int kClasses = emb::kClasses;

// Class 2 given one credit per bank and no pool, and given no reserve with a pool of one and of two
constexpr uint32_t kReserveOne = 0x15011515;
constexpr uint32_t kPoolOne = 0x15001515;
constexpr uint32_t kPoolTwo = 0x14001515;

int service_period(const Env& env) { return env.num_ports >= 3 ? env.num_ports : 4; }

// First service bound: promoted and with room for two in every cycle
int64_t first_bound(const Env& env, int age_limit) { return age_limit + 3 + 4 * service_period(env); }

// Longest turn under scarce credits, and the service bound built from it. At most one turn of
// each of the output's 4 * NUM_PORTS queues comes before a head is issued.
int64_t turn_bound(const Env& env, int64_t f_slots) { return f_slots + 4 * service_period(env) + 3; }
int64_t scarce_bound(const Env& env, int age_limit, int64_t f_slots) {
  return age_limit + 1 + 4 * static_cast<int64_t>(env.num_ports) * turn_bound(env, f_slots);
}

// Bound on F for an output open in open_slots of every period_slots slots that holds up to held
// cells in the bank that the turn waits on. A cell issued as a turn starts is queued at the egress
// 19 cycles later and started within 2 more, its beats are ready 5 to 12 cycles after the start,
// the output sends one cell per open slot, and CT sees the last credit 3 cycles after its beat 7.
int64_t f_bound(int period_slots, int open_slots, int held) {
  const int64_t windows = (held + open_slots - 1) / open_slots;
  const int64_t cycles = 21 + 12 + 8 * period_slots * windows + 3;
  return (cycles + 7) / 8;
}

// Thresholds (2, 4), so that a lone cell requests only once promoted, the age limit and the reserves
void setup_turn(Env& env, uint32_t reserve, int age_limit) {
  env.reset();
  env.check(!env.apb_write(reg::kThreshCount, 2), "THRESH_COUNT write failed");
  env.check(!env.apb_write(reg::kThresh0, 2), "THRESH0 write failed");
  env.check(!env.apb_write(reg::kThresh0 + 4, 4), "THRESH1 write failed");
  env.check(!env.apb_write(reg::kAgeLimit, static_cast<uint32_t>(age_limit)), "AGE_LIMIT write failed");
  env.check(!env.apb_write(reg::kCreditReserve, reserve), "CREDIT_RESERVE write failed");
  env.commit();
  env.check(env.apb_read(reg::kCreditReserve + reg::kActive) == reserve,
            "active CREDIT_RESERVE differs from the committed value");
}

// One unicast queue of the watched output
struct WatchedQueue {
  int input = 0;
  int cls = 0;
};

std::vector<WatchedQueue> queues_of(const std::vector<int>& inputs, int cls) {
  std::vector<WatchedQueue> queues;
  for (int input : inputs) queues.push_back(WatchedQueue{input, cls});
  return queues;
}

// The credit turn of one output, followed by the test from the cells it sends and the issues and
// departures it sees, without the model. Each watched queue holds at most one cell at a time and
// no other queue sends a unicast cell to the output, so every cell arrives at an empty queue and
// sits in bank 0, and its queue is promoted by the sweep as the specification gives it. The watch
// counts the credits of every class in bank 0 and keeps O as a queue (input, class) and a valid
// flag. A queue contends while it is promoted, its class is not paused at the output (PM), and its
// class has a reserve or the reserves leave a shared pool. The reserves are those committed before
// the watch starts. The watch does not follow multicast holds, reserve changes, output flushes or
// a disabled output, and fails a run in which a watched input gets a multicast grant or the output
// is flushed or disabled.
//
// It checks every issue step: a watched input matched to the output moves one cell, of the class
// that the issue rule picks among its eligible watched queues, or none when no queue is eligible.
// A queue can take a credit when CT of its class is high and, with O of the cycle before, the turn
// is free or its own, the owner's class cannot take a credit (CT of that class low), or the
// owner's class keeps room after this take (CTO). A multicast copy to the output needs CT alone.
// The watch also drives the output's tready, so that it knows when each credit returns.
class TurnWatch {
 public:
  struct Config {
    int output = kTurnOutput;
    int age_limit = kTurnAgeLimit;
    uint32_t reserve = kReserveOne;  // CREDIT_RESERVE as committed before the watch starts
    std::vector<WatchedQueue> queues;
    bool lone_cell_band = false;  // THRESH0 of 1 puts a lone cell in band 1 before its promotion
  };

  // One issue of a cell or copy to the output
  struct Issue {
    int64_t cycle = 0;
    int input = 0;
    int cls = 0;
    bool multicast = false;
    bool room_for_two = false;  // CT2 of the class high
    bool turn_held = false;     // O of the cycle before valid
    bool owner = false;         // and naming this queue
    int64_t head_slot = 0;      // slot in which a unicast cell became the committed head
  };

  // One turn: the first cycle O names its owner, the cycle its owner's head was issued, its input
  // flushed or the last cycle it contended, and the first cycle of the turn with CT of its class high
  struct TurnRecord {
    int owner = 0;
    int cls = 0;
    int64_t start = 0;
    int64_t end = -1;
    bool flushed = false;
    int64_t credit = -1;
  };

  TurnWatch(Env& env, Config config) : env_(env), config_(std::move(config)) {
    const size_t queues = static_cast<size_t>(kClasses * env.num_ports);
    heads_.assign(queues, Head{});
    watched_.assign(queues, false);
    last_issue_slot_.assign(queues, -1);
    served_.assign(queues, 0);
    round_robin_.assign(static_cast<size_t>(env.num_ports), 0);
    for (const WatchedQueue& queue : config_.queues) {
      env.check(queue.input >= 0 && queue.input < env.num_ports && queue.cls >= 0 && queue.cls < kClasses,
                "watched queue outside the build");
      watched_[index(queue.input, queue.cls)] = true;
    }

    // Reserves and shared pool per bank
    int reserved = 0;
    for (int c = 0; c < kClasses; ++c) {
      reserve_[static_cast<size_t>(c)] = static_cast<int>(config_.reserve >> (8 * c) & 0x7F);
      reserved += reserve_[static_cast<size_t>(c)];
    }
    pool_ = std::max(0, kBankCells - reserved);
    for (size_t c = 0; c < kClasses; ++c) funded_[c] = reserve_[c] >= 1 || pool_ >= 1;

    // No cell has reached the output since reset, so O is at its reset value, and the watch
    // counts the pause samples before it starts as low
    env.check(env.egress_xoff[config_.output] == 0, "the watched output is paused as the watch starts");
    const int64_t now = env.cycle();
    for (int64_t n = now - 1; n <= now + 1; ++n) {
      turn_at(n) = emb::Turn{};
      used_at(n) = {};
    }
    flushes_seen_ = env.flushes.size();
    output_flushes_seen_ = env.output_flushes.size();
    open_ = [](int64_t) { return true; };
    env.tready_force[config_.output] = 1;
  }

  void set_open(std::function<bool(int64_t)> open) {
    open_ = std::move(open);
    env_.tready_force[config_.output] = open_(env_.cycle() + 1) ? 1 : 0;
  }

  uint64_t send(int input) { return send(input, only_class(input)); }
  uint64_t send(int input, int cls) {
    env_.check(input >= 0 && input < env_.num_ports && cls >= 0 && cls < kClasses && watched_[index(input, cls)],
               "queue (" + std::to_string(input) + ", " + std::to_string(cls) + ") is not watched");
    Head& head = heads_[index(input, cls)];
    env_.check(!head.present, "queue (" + std::to_string(input) + ", " + std::to_string(cls) +
                                  ") already has a cell waiting");
    head = Head{};
    head.present = true;
    head.id = env_.send(input, config_.output, cls);
    return head.id;
  }

  bool waiting(int input) const { return waiting(input, only_class(input)); }
  bool waiting(int input, int cls) const { return heads_.at(index(input, cls)).present; }
  bool promoted(int input) const { return promoted_at(index(input, only_class(input)), env_.cycle()); }
  emb::Turn owner() const { return turn_at(env_.cycle()); }
  emb::Turn next_owner() const { return turn_at(env_.cycle() + 1); }
  bool credit_free(int cls) const { return ct(env_.cycle(), cls); }

  void observe(const emb::CycleOut& out) {
    const int64_t n = env_.cycle();
    pause_at(n) = env_.egress_xoff[config_.output];
    check_scope();
    note_arrivals();
    note_flushes(n);
    note_departure(out, n);
    if (out.issue_valid) check_issue(out, n - 1);

    // Credits in use in this cycle, and the turn for the next from this cycle's contenders
    const size_t slot = ring(n);
    int total = 0;
    for (size_t c = 0; c < kClasses; ++c) {
      used_at(n)[c] = used_at(n - 1)[c] + taken_[slot][c] - returned_[slot][c];
      total += used_at(n)[c];
      env_.check(used_at(n)[c] >= 0 && used_at(n)[c] <= reserve_[c] + pool_,
                 "the watch counts " + std::to_string(used_at(n)[c]) + " credits of class " + std::to_string(c) +
                     " in use at output " + std::to_string(config_.output));
    }
    env_.check(total <= kBankCells, "the watch counts more credits in use than the bank holds");
    taken_[slot] = {};
    returned_[slot] = {};
    if (!turns_.empty() && turns_.back().end < 0 && turns_.back().credit < 0 && ct(n, turns_.back().cls)) {
      turns_.back().credit = n;
    }
    step_turn(n);

    // Heads flushed in this cycle lose their promoted bit at its end
    for (Head& head : heads_) {
      if (head.present && head.flushed >= 0 && head.flushed <= n) head = Head{};
    }
    env_.tready_force[config_.output] = open_(n + 1) ? 1 : 0;
  }

  const std::vector<Issue>& issues() const { return issues_; }
  const std::vector<TurnRecord>& turns() const { return turns_; }
  int served(int input) const {
    int total = 0;
    for (int c = 0; c < kClasses; ++c) total += served(input, c);
    return total;
  }
  int served(int input, int cls) const { return served_.at(index(input, cls)); }
  int withheld() const { return withheld_; }

  // Longest wait of a head until its issue, turn until it ended and wait of a turn for a credit (F),
  // in slots, each counted from its start or from cycle from, whichever is later
  int64_t worst_wait(int64_t from = 0) const {
    int64_t worst = 0;
    for (const Issue& issue : issues_) {
      if (!issue.multicast) worst = std::max(worst, issue.cycle / 8 - std::max(issue.head_slot, from / 8));
    }
    return worst;
  }
  int64_t worst_turn(int64_t from = 0) const {
    int64_t worst = 0;
    for (const TurnRecord& turn : turns_) {
      if (turn.end >= 0 && !turn.flushed && turn.end >= from) {
        worst = std::max(worst, turn.end / 8 - std::max(turn.start, from) / 8);
      }
    }
    return worst;
  }
  int64_t worst_f(int64_t from = 0) const {
    int64_t worst = 0;
    for (const TurnRecord& turn : turns_) {
      if (turn.credit >= from) worst = std::max(worst, (turn.credit - std::max(turn.start, from) + 7) / 8);
    }
    return worst;
  }

  // Count the issues of one kind in a range of cycles
  int count(const std::function<bool(const Issue&)>& kind, int64_t from = 0) const {
    int total = 0;
    for (const Issue& issue : issues_) total += issue.cycle >= from && kind(issue);
    return total;
  }

  // Inputs served by unicast issues from a cycle on, in order
  std::vector<int> order(int64_t from = 0) const {
    std::vector<int> inputs;
    for (const Issue& issue : issues_) {
      if (!issue.multicast && issue.cycle >= from) inputs.push_back(issue.input);
    }
    return inputs;
  }

  // Every turn ended within bound slots of its start and every cell issued within wait_limit
  // slots of becoming head, with F within its bound
  void check_bounds(int64_t f_slots, int64_t wait_limit, const std::string& what, int64_t from = 0) const {
    const int64_t f = worst_f(from);
    const int64_t turn = worst_turn(from);
    const int64_t wait = worst_wait(from);
    env_.check(f <= f_slots, what + ": a turn waited " + std::to_string(f) +
                                 " slots for a credit, beyond the test's bound on F of " + std::to_string(f_slots));
    const int64_t bound = turn_bound(env_, f_slots);
    env_.check(turn <= bound, what + ": a turn lasted " + std::to_string(turn) + " slots, beyond F + 4P + 3 = " +
                                  std::to_string(bound));
    env_.check(wait <= wait_limit, what + ": a cell waited " + std::to_string(wait) +
                                       " slots as head, beyond the bound of " + std::to_string(wait_limit));
  }

 private:
  static constexpr int kRing = 64;
  using ClassCounts = std::array<int, kClasses>;

  struct Head {
    bool present = false;
    uint64_t id = 0;
    int64_t linked = -1;    // cycle W+1, at whose end the enqueue notice is applied
    int64_t promote = -1;   // sweep cycle at whose end promoted is set
    int64_t head_slot = 0;  // slot in which the cell became the committed head
    int64_t flushed = -1;   // first cycle D of a flush of its input
  };

  size_t index(int input, int cls) const { return static_cast<size_t>(kClasses * input + cls); }
  static size_t ring(int64_t n) { return static_cast<size_t>((n % kRing + kRing) % kRing); }
  emb::Turn& turn_at(int64_t n) { return turns_ring_[ring(n)]; }
  const emb::Turn& turn_at(int64_t n) const { return turns_ring_[ring(n)]; }
  ClassCounts& used_at(int64_t n) { return used_ring_[ring(n)]; }
  const ClassCounts& used_at(int64_t n) const { return used_ring_[ring(n)]; }
  uint8_t& pause_at(int64_t n) { return pause_ring_[ring(n)]; }
  uint8_t pause_at(int64_t n) const { return pause_ring_[ring(n)]; }

  // The one watched class of an input, for tests that watch one class
  int only_class(int input) const {
    int found = -1;
    for (int c = 0; c < kClasses; ++c) {
      if (input >= 0 && input < env_.num_ports && watched_[index(input, c)]) {
        env_.check(found < 0, "input " + std::to_string(input) + " has several watched classes");
        found = c;
      }
    }
    env_.check(found >= 0, "input " + std::to_string(input) + " is not watched");
    return found;
  }

  bool watched_input(int input) const {
    for (int c = 0; c < kClasses; ++c) {
      if (watched_[index(input, c)]) return true;
    }
    return false;
  }

  // Credit rule for class cls with the counters of bank 0, after one more credit of class taker
  bool rule(const ClassCounts& used, int cls, int taker) const {
    int total = 0;
    int pool_used = 0;
    for (int c = 0; c < kClasses; ++c) {
      const int count = used[static_cast<size_t>(c)] + (c == taker ? 1 : 0);
      total += count;
      pool_used += std::max(0, count - reserve_[static_cast<size_t>(c)]);
    }
    const int own = used[static_cast<size_t>(cls)] + (cls == taker ? 1 : 0);
    return total < kBankCells && (own < reserve_[static_cast<size_t>(cls)] || pool_used < pool_);
  }
  bool ct(int64_t n, int cls) const { return rule(used_at(n - 1), cls, -1); }
  bool ct2(int64_t n, int cls) const { return rule(used_at(n - 1), cls, cls); }
  bool cto(int64_t n, int cls) const { return rule(used_at(n - 1), turn_at(n - 1).cls, cls); }
  bool can_take(int input, int cls, int64_t n) const {
    const emb::Turn& turn = turn_at(n - 1);
    if (!ct(n, cls)) return false;
    return !turn.valid || (turn.input == input && turn.cls == cls) || !ct(n, turn.cls) || cto(n, cls);
  }

  // Pause mask from the samples at the ends of cycles n-9 to n-2, and the issue pause of an issue
  // step, which is the pause of its engine's snapshot cycle 18 cycles before
  bool pm(int64_t n, int cls) const {
    for (int64_t m = n - 9; m <= n - 2; ++m) {
      if (!(pause_at(m) >> cls & 1)) return false;
    }
    return true;
  }
  bool issue_paused(int64_t y, int cls) const { return pm(y - 18, cls); }

  bool promoted_at(size_t queue, int64_t n) const {
    const Head& head = heads_.at(queue);
    if (!head.present || head.linked < 0) return false;
    if (head.flushed >= 0 && head.flushed < n) return false;
    return head.promote < n;
  }
  // A class with no reserve and no pool never gets a credit, so its queues never contend
  bool contends(size_t queue, int64_t n) const {
    const int cls = static_cast<int>(queue % kClasses);
    return watched_[queue] && promoted_at(queue, n) && !pm(n, cls) && funded_[static_cast<size_t>(cls)];
  }

  // Band of a watched queue at an issue step: 5 promoted, 1 for a lone cell when THRESH0 admits it
  int band_at(size_t queue, int64_t y) const {
    const Head& head = heads_.at(queue);
    if (!head.present || head.linked < 0 || head.linked >= y) return 0;
    if (promoted_at(queue, y)) return 5;
    return config_.lone_cell_band ? 1 : 0;
  }

  void check_scope() {
    for (; output_flushes_seen_ < env_.output_flushes.size(); ++output_flushes_seen_) {
      env_.check(env_.output_flushes[output_flushes_seen_].first != config_.output,
                 "the watched output was flushed, which the watch does not follow");
    }
    env_.check(!(env_.port_disable() >> config_.output & 1), "the watched output was disabled");
  }

  // Sweep that promotes a lone cell: the first sweep of its class after its notice with its
  // wait at the age limit
  void note_arrivals() {
    const int age = std::max(config_.age_limit, 1);
    for (size_t q = 0; q < heads_.size(); ++q) {
      Head& head = heads_[q];
      if (!head.present || head.linked >= 0) continue;
      auto it = env_.expected.find(head.id);
      if (it == env_.expected.end() || it->second.last_beat_cycle == 0) continue;
      const int cls = static_cast<int>(q % kClasses);
      const int64_t t = static_cast<int64_t>(it->second.last_beat_cycle);
      const int64_t write = t % 2 ? t + 1 : t + 2;
      head.linked = write + 1;
      const int64_t stamp = head.linked / 8;
      const int64_t first_slot = (head.linked + 1 - cls + 7) / 8;
      head.promote = 8 * std::max(stamp + age, first_slot) + cls;
      head.head_slot = std::max(stamp, last_issue_slot_[q]);
    }
  }

  void note_flushes(int64_t n) {
    for (; flushes_seen_ < env_.flushes.size(); ++flushes_seen_) {
      const auto& [input, start] = env_.flushes[flushes_seen_];
      env_.check(start == n, "a flush was seen late by the watch");
      for (int c = 0; c < kClasses; ++c) {
        Head& head = heads_[index(input, c)];
        if (head.present) head.flushed = start;
      }
      // A transfer of the input issued in D-1 or D-2 is cancelled and its credits return at y+2
      for (const Issue& issue : issues_) {
        if (issue.input == input && !issue.multicast && (issue.cycle == start - 1 || issue.cycle == start - 2)) {
          returned_[ring(issue.cycle + 3)][static_cast<size_t>(issue.cls)] += 1;
        }
      }
      if (!turns_.empty() && turns_.back().end < 0 && turns_.back().owner == input) {
        turns_.back().end = start;
        turns_.back().flushed = true;
      }
    }
  }

  // A class's credit returns at the end of the cycle after its beat 7 is accepted
  void note_departure(const emb::CycleOut& out, int64_t n) {
    const auto& port = out.port[config_.output];
    if (!port.m_tvalid || !open_(n)) return;
    if (beat_ == 0) departing_ = (port.m_tdata[0] >> 1) & 3;
    if (port.m_tlast) {
      returned_[ring(n + 2)][static_cast<size_t>(departing_)] += 1;
      beat_ = 0;
    } else {
      ++beat_;
    }
  }

  void check_issue(const emb::CycleOut& out, int64_t y) {
    const int j = config_.output;
    const emb::Turn turn = turn_at(y - 1);
    for (int i = 0; i < env_.num_ports; ++i) {
      env_.check(!watched_input(i) || !out.mcast[i].valid,
                 "watched input " + std::to_string(i) + " got a multicast grant, which the watch does not follow");
      const emb::Xfer& xfer = out.issue[i];
      if (!xfer.matched || xfer.output != j) continue;
      if (!watched_input(i)) {
        env_.check(xfer.count == 0, "input " + std::to_string(i) + ", which the watch does not follow, sent a cell of "
                                        "class " + std::to_string(xfer.cls) + " to output " + std::to_string(j));
        continue;
      }

      // Bands of the eligible watched queues of the pair, and the class the issue rule picks
      std::array<int, kClasses> band{};
      for (int c = 0; c < kClasses; ++c) {
        const size_t queue = index(i, c);
        if (!watched_[queue]) continue;
        const int own = band_at(queue, y);
        const bool open = own >= 1 && !issue_paused(y, c);
        band[static_cast<size_t>(c)] = open && can_take(i, c, y) ? own : 0;
        if (open && ct(y, c) && !can_take(i, c, y)) ++withheld_;
      }
      int chosen = -1;
      for (int k = 0; k < kClasses && chosen < 0; ++k) {
        const int c = (round_robin_[static_cast<size_t>(i)] + k) % kClasses;
        if (band[static_cast<size_t>(c)] == 5) chosen = c;
      }
      for (int c = kClasses - 1; c >= 0 && chosen < 0; --c) {
        if (band[static_cast<size_t>(c)] >= 1) chosen = c;
      }
      const int want = chosen >= 0 ? 1 : 0;
      if (xfer.count != want || (want == 1 && xfer.cls != chosen)) {
        std::string detail;
        for (int c = 0; c < kClasses; ++c) {
          if (!watched_[index(i, c)]) continue;
          detail += " class " + std::to_string(c) + ": band " + std::to_string(band_at(index(i, c), y)) + ", CT " +
                    std::to_string(ct(y, c)) + ", CT2 " + std::to_string(ct2(y, c)) + ", CTO " +
                    std::to_string(cto(y, c)) + ", in use " + std::to_string(used_at(y - 1)[static_cast<size_t>(c)]) +
                    ";";
        }
        env_.fail("issue of cycle " + std::to_string(y) + " moved " + std::to_string(xfer.count) + " cells of class " +
                  std::to_string(xfer.cls) + " from input " + std::to_string(i) + " to output " + std::to_string(j) +
                  ", the turn rule gives " + std::to_string(want) +
                  (want ? " of class " + std::to_string(chosen) : std::string()) + " (turn " +
                  (turn.valid ? "(" + std::to_string(turn.input) + ", " + std::to_string(turn.cls) + ")" : "free") +
                  ";" + detail + ")");
      }
      if (chosen < 0) continue;
      if (band[static_cast<size_t>(chosen)] == 5) round_robin_[static_cast<size_t>(i)] = (chosen + 1) % kClasses;
      env_.check(xfer.head_bank == 0, "a watched cell left from bank " + std::to_string(xfer.head_bank));
      const size_t queue = index(i, chosen);
      Head& head = heads_[queue];
      record_issue(y, i, chosen, false, turn, head.head_slot);

      // The head is issued, so its promoted bit clears at the end of y and the turn may pass
      last_issue_slot_[queue] = y / 8;
      head = Head{};
      ++served_[queue];
      if (!turns_.empty() && turns_.back().end < 0 && turns_.back().owner == i && turns_.back().cls == chosen) {
        turns_.back().end = y;
      }
    }

    // Multicast copies read CT alone
    for (int i = 0; i < env_.num_ports; ++i) {
      const emb::McastXfer& entry = out.mcast[i];
      if (!entry.valid || !(entry.dest >> j & 1)) continue;
      env_.check(entry.head_bank == 0, "a multicast copy to the watched output from bank " +
                                           std::to_string(entry.head_bank));
      env_.check(ct(y, entry.cls), "a multicast copy to output " + std::to_string(j) + " took a credit with CT low");
      record_issue(y, i, entry.cls, true, turn, 0);
    }
  }

  void record_issue(int64_t y, int input, int cls, bool multicast, const emb::Turn& turn, int64_t head_slot) {
    Issue issue;
    issue.head_slot = head_slot;
    issue.cycle = y;
    issue.input = input;
    issue.cls = cls;
    issue.multicast = multicast;
    issue.room_for_two = ct2(y, cls);
    issue.turn_held = turn.valid;
    issue.owner = !multicast && turn.valid && turn.input == input && turn.cls == cls;
    issues_.push_back(issue);
    taken_[ring(y + 1)][static_cast<size_t>(cls)] += 1;
  }

  // O at the end of cycle n from the contenders of cycle n, taken in the order 4 * i + c after
  // the owner
  void step_turn(int64_t n) {
    const emb::Turn held = turn_at(n);
    const int queues = kClasses * env_.num_ports;
    const int owner = kClasses * held.input + held.cls;
    const bool owner_contends = held.valid && contends(static_cast<size_t>(owner), n);
    emb::Turn next = held;
    if (!owner_contends) {
      next.valid = false;
      for (int step = 1; step <= queues && !next.valid; ++step) {
        const int queue = (owner + step) % queues;
        if (contends(static_cast<size_t>(queue), n)) next = emb::Turn{queue / kClasses, queue % kClasses, true};
      }
    }
    turn_at(n + 1) = next;

    // A turn ends in the last cycle its owner contends, unless its issue or a flush ended it
    if (held.valid && !owner_contends && !turns_.empty() && turns_.back().end < 0) turns_.back().end = n;
    if (next.valid && !owner_contends) turns_.push_back(TurnRecord{next.input, next.cls, n + 1});
  }

  Env& env_;
  Config config_;
  std::array<int, kClasses> reserve_{};
  int pool_ = 0;
  std::array<bool, kClasses> funded_{};
  std::vector<Head> heads_;
  std::vector<bool> watched_;
  std::vector<int64_t> last_issue_slot_;
  std::vector<int> served_;
  std::vector<int> round_robin_;
  std::array<emb::Turn, kRing> turns_ring_{};
  std::array<ClassCounts, kRing> used_ring_{};
  std::array<uint8_t, kRing> pause_ring_{};
  std::array<ClassCounts, kRing> taken_{};
  std::array<ClassCounts, kRing> returned_{};
  std::function<bool(int64_t)> open_;
  size_t flushes_seen_ = 0;
  size_t output_flushes_seen_ = 0;
  int beat_ = 0;
  int departing_ = 0;
  std::vector<Issue> issues_;
  std::vector<TurnRecord> turns_;
  int withheld_ = 0;
};

// Output open in open_slots of every period_slots slots, from the given offset
std::function<bool(int64_t)> periodic(int period_slots, int open_slots, int offset) {
  return [=](int64_t cycle) {
    if (cycle < 0) return false;
    const int64_t position = ((cycle / 8) - offset) % period_slots;
    return (position + period_slots) % period_slots < open_slots;
  };
}

// Run the watched inputs, each keeping one cell queued for the output and sending the next once
// the last is issued, for the given slots
void keep_queued(Env& env, TurnWatch& watch, const std::vector<int>& inputs, int64_t end_slot,
                 const std::function<bool(int)>& may_send = nullptr) {
  while (env.cycle() < 8 * end_slot) {
    env.step();
    for (int input : inputs) {
      if (!watch.waiting(input) && (!may_send || may_send(input))) watch.send(input);
    }
    if (env.cycle() % (8 * 200) == 0) {
      std::string line = "slot " + std::to_string(env.cycle() / 8) + ":";
      for (int input : inputs) line += " input " + std::to_string(input) + " " + std::to_string(watch.served(input));
      say("%s issued", line.c_str());
    }
  }
}

// Inputs in the order the turn visits their queues of one class, from the one after a given input
int next_in_order(const std::vector<int>& inputs, int after, int ports) {
  for (int step = 1; step <= ports; ++step) {
    const int input = (after + step) % ports;
    if (std::find(inputs.begin(), inputs.end(), input) != inputs.end()) return input;
  }
  return -1;
}

// Check that every unicast issue from a cycle on goes to the input after the last one served,
// which is how the turns pass while every input keeps a promoted cell and one credit is in play
void check_cyclic(Env& env, const TurnWatch& watch, const std::vector<int>& inputs, int64_t from,
                  const std::string& what) {
  const std::vector<int> order = watch.order(from);
  for (size_t k = 1; k < order.size(); ++k) {
    const int want = next_in_order(inputs, order[k - 1], env.num_ports);
    env.check(order[k] == want, what + ": issue " + std::to_string(k) + " after slot " + std::to_string(from / 8) +
                                    " went to input " + std::to_string(order[k]) + " after input " +
                                    std::to_string(order[k - 1]) + ", the turn passes to input " +
                                    std::to_string(want));
  }
}

struct RotationCase {
  uint32_t reserve_word = kReserveOne;
  int reserve = 1;
  int pool = 0;
  std::vector<int> offsets;
  int slots = 300;
};

constexpr int kRotationWarmupSlots = 40;
constexpr int kPoolRoundSlots = 25;
constexpr int kPoolSlowPeriod = 3;

// Three promoted inputs share output 5 for a class that has one credit per bank, and the output
// takes beats in one slot of every eight, so each credit returns alone
void run_rotation(Env& env, const RotationCase& test, const std::string& what) {
  const std::vector<int> inputs = {1, 2, 3};
  const int64_t f_slots = f_bound(kTreadyPeriodSlots, 1, test.reserve + test.pool);
  const int64_t wait_limit = scarce_bound(env, kTurnAgeLimit, f_slots);
  say("%s: F at most %lld slots, turns within %lld slots, each head within %lld slots", what.c_str(),
      static_cast<long long>(f_slots), static_cast<long long>(turn_bound(env, f_slots)),
      static_cast<long long>(wait_limit));
  for (int offset : test.offsets) {
    setup_turn(env, test.reserve_word, kTurnAgeLimit);
    TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, test.reserve_word, queues_of(inputs, kTurnClass)});
    watch.set_open(periodic(kTreadyPeriodSlots, 1, offset));
    env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };
    const int64_t start = env.cycle();
    keep_queued(env, watch, inputs, start / 8 + test.slots);
    watch.set_open([](int64_t) { return true; });
    finish(env, 20000);
    env.on_cycle = nullptr;

    // Judge the slots after the warm-up
    const int64_t from = 8 * (start / 8 + kRotationWarmupSlots);
    std::array<int, 3> cells{};
    for (const auto& issue : watch.issues()) {
      if (issue.cycle >= from && issue.cycle < 8 * (start / 8 + test.slots)) ++cells[static_cast<size_t>(issue.input - 1)];
    }
    const int most = *std::max_element(cells.begin(), cells.end());
    const int least = *std::min_element(cells.begin(), cells.end());
    const int last_credit = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two; }, from);
    say("%s, offset %d: inputs 1, 2 and 3 issued %d, %d and %d cells, %d by the last credit, %d withheld matches, "
        "worst turn %lld slots, worst F %lld, worst wait %lld",
        what.c_str(), offset, cells[0], cells[1], cells[2], last_credit, watch.withheld(),
        static_cast<long long>(watch.worst_turn()), static_cast<long long>(watch.worst_f()),
        static_cast<long long>(watch.worst_wait()));
    const int windows = (test.slots - kRotationWarmupSlots) / kTreadyPeriodSlots;
    env.check(cells[0] + cells[1] + cells[2] >= windows - 2,
              what + ": output 5 took fewer cells than its tready windows, so the case was not reached");
    env.check(last_credit > 0, what + ": no issue took the last credit, so the turn was never needed");
    check_cyclic(env, watch, inputs, from, what);
    env.check(most - least <= 1, what + ": shares of " + std::to_string(least) + " to " + std::to_string(most) +
                                     " cells differ by more than one cell");
    watch.check_bounds(f_slots, wait_limit, what);
  }
}

// Stop the output once a cell holds its one credit, and return the cycle of that issue
int64_t stop_on_issue(Env& env, TurnWatch& watch, int output) {
  const size_t before = watch.issues().size();
  env.run_until([&] { return watch.issues().size() > before; }, 8 * 200, "an issue to output " + std::to_string(output));
  watch.set_open([](int64_t) { return false; });
  return watch.issues().back().cycle;
}

// Input 1 owns the turn and input 2 waits behind it while output 5 is stopped. The output takes
// the eight beats of its held cell in cycles 8K-7 to 8K, so that CT is high from 8K+3, and input 1
// is flushed in D = 8K+4 by a bitmap error of a multicast cell whose last row is written in cycle
// 8K+2. The snapshot of 8K+6 still reads input 1 as the owner and its queue empty, so input 2 is
// first requested by the snapshot of 8K+14 and issued in cycle 8K+32. A core that reads the bitmap
// a cycle later flushes in 8K+5, which gives the same issue.
void flush_after_return(Env& env) {
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int owner = 1;
  const int waiting = 2;
  setup_turn(env, kReserveOne, kTurnAgeLimit);
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kReserveOne, queues_of({owner, waiting}, kTurnClass)});
  watch.set_open([](int64_t) { return false; });
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };
  watch.send(waiting);
  env.run_until([&] { return watch.served(waiting) == 1; }, 8 * 40, "the issue of the cell that holds the credit");
  watch.send(owner);
  env.run_until([&] { return watch.owner().valid && watch.owner().input == owner; }, 8 * 40,
                "input 1 to own the turn");
  watch.send(waiting);
  env.run_until([&] { return watch.promoted(waiting); }, 8 * 40, "input 2 to be promoted");

  // Start the multicast cell at phase 2, so that its last beat comes at phase 1 and D at phase 4
  while ((env.cycle() + 1) % 8 != 2) env.step();
  const int64_t start = env.cycle() + 1 + 16;
  const int64_t last = start + 6;
  watch.set_open([=](int64_t cycle) { return (cycle >= last - 7 && cycle <= last) || cycle >= last + 48; });
  while (env.cycle() < start - 1) env.step();
  const uint64_t cell = env.send_multicast(owner, 1u << 6 | 1u << 7, 0);
  while (env.cycle() < start + 7) env.step();
  env.check(env.expected.at(cell).last_beat_cycle == static_cast<uint64_t>(start + 7),
            "the multicast cell did not end in the cycle planned");
  env.check(env.inject_fanout_error(cell, {1, 4}), "cannot flip the bitmap of the multicast cell");
  const int64_t planned = start + 10;
  const size_t flushes = env.flushes.size();
  env.run_until(
      [&] {
        if (env.flushes.size() > flushes) return true;
        if (env.options.model_only && env.cycle() + 1 == planned) env.start_flush(owner);
        return false;
      },
      64, "the flush of input 1");
  const int64_t flush = env.flushes.back().second;
  env.check(env.flushes.back().first == owner, "another input was flushed");
  env.check(flush == planned || flush == planned + 1, "the bitmap read for linking flushed in cycle " +
                                                          std::to_string(flush) + ", not in W+2 or W+3");
  env.run_until([&] { return watch.served(waiting) == 2; }, 8 * 40, "the issue of input 2's second cell");
  const int64_t issued = watch.issues().back().cycle;
  say("credit back from cycle %lld, input 1 flushed from cycle %lld (phase %lld), input 2 issued in cycle %lld",
      static_cast<long long>(last + 3), static_cast<long long>(flush), static_cast<long long>(flush % 8),
      static_cast<long long>(issued));
  env.check(issued == last + 32, "input 2 was issued in cycle " + std::to_string(issued) + ", the turn read a cycle " +
                                     "after it passes gives cycle " + std::to_string(last + 32));
  watch.set_open([](int64_t) { return true; });
  finish(env, 20000);
  env.on_cycle = nullptr;
}

}  // namespace

// Two promoted queues contend for one class credit that an output returns every eight slots.
// Each input must be served in every service-bound window and get a third of the cells, at every
// phase of the tready window.
void test_promo_scarce_credit(Env& env) {
  const int slots = env.options.slots > 0 ? env.options.slots : kScarceOffsetSlots;
  const int64_t window = service_window(env);
  say("age limit %u, reserve 0x%08X, window %lld slots, %d slots per offset", kScarceAgeLimit, kScarceReserve,
      static_cast<long long>(window), slots);
  env.check(slots - kScarceWarmupSlots >= 2 * window, "the run is too short to hold two service windows");

  std::vector<ScarceResult> results;
  for (int offset = 0; offset < kTreadyPeriodSlots; ++offset) results.push_back(run_scarce_offset(env, offset, slots));

  // Print one line per offset, then fail on any offset that missed
  std::string missed;
  say("offset  input 1  input 2  gap 1  gap 2  verdict");
  for (const ScarceResult& result : results) {
    const bool pass = result.bounded && result.fair;
    say("%6d  %7d  %7d  %5lld  %5lld  %s", result.offset, result.cells[0], result.cells[1],
        static_cast<long long>(result.longest_gap[0]), static_cast<long long>(result.longest_gap[1]),
        pass ? "ok" : (result.bounded ? "unfair" : "starved"));
    if (!pass) missed += (missed.empty() ? "" : ", ") + std::to_string(result.offset);
  }
  env.check(missed.empty(), "offsets " + missed + " of the tready window left an input unserved for " +
                                std::to_string(window) + " slots or below a third of the cells");
}

// Three promoted inputs take the one credit of class 2 at output 5 in turn, at every phase of the
// output's tready window
void test_turn_three_inputs(Env& env) {
  RotationCase test;
  test.offsets = {0, 1, 2, 3, 4, 5, 6, 7};
  test.slots = env.options.slots > 0 ? env.options.slots : 300;
  run_rotation(env, test, "one credit per bank");
}

// No reserve and a shared pool of one: CT2 is never high, so every credit is a last credit
void test_turn_pool_one(Env& env) {
  RotationCase test;
  test.reserve_word = kPoolOne;
  test.reserve = 0;
  test.pool = 1;
  test.offsets = {0, 3, 6};
  test.slots = env.options.slots > 0 ? env.options.slots : 300;
  run_rotation(env, test, "pool of one");
}

// No reserve and a shared pool of two. In rounds the three inputs send a cell together to an idle
// output, so that all three are promoted with both credits free: any of them can take the first
// credit by room for two, and the second goes only to the owner of the turn. Between rounds the
// output takes beats in one slot of every three, so that credits also come back one at a time.
void test_turn_pool_two(Env& env) {
  const std::vector<int> inputs = {1, 2, 3};
  const int rounds = env.options.slots > 0 ? env.options.slots / kPoolRoundSlots : 24;
  setup_turn(env, kPoolTwo, kTurnAgeLimit);
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kPoolTwo, queues_of(inputs, kTurnClass)});
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };
  for (int round = 0; round < rounds; ++round) {
    const bool slow = round % 2 == 1;
    watch.set_open(slow ? periodic(kPoolSlowPeriod, 1, 0) : [](int64_t) { return true; });
    env.run_until([&] { return !watch.waiting(1) && !watch.waiting(2) && !watch.waiting(3); }, 8 * 200,
                  "the cells of the round before");
    env.run_to_phase(0);
    for (int input : inputs) watch.send(input);
    env.run(8 * kPoolRoundSlots);
  }
  watch.set_open([](int64_t) { return true; });
  finish(env, 20000);
  env.on_cycle = nullptr;

  const int room = watch.count([](const TurnWatch::Issue& issue) { return issue.room_for_two; });
  const int room_other = watch.count(
      [](const TurnWatch::Issue& issue) { return issue.room_for_two && issue.turn_held && !issue.owner; });
  const int last = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two; });
  const int last_owner = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two && issue.owner; });
  const int64_t f_slots = f_bound(kPoolSlowPeriod, 1, 2);
  const int64_t wait_limit = scarce_bound(env, kTurnAgeLimit, f_slots);
  say("%zu issues: %d with room for two (%d to an input other than the owner), %d by the last credit (%d to the "
      "owner), %d withheld matches; inputs 1, 2 and 3 issued %d, %d and %d cells",
      watch.issues().size(), room, room_other, last, last_owner, watch.withheld(), watch.served(1), watch.served(2),
      watch.served(3));
  say("worst turn %lld slots (bound %lld), worst F %lld (bound %lld), worst wait %lld (bound %lld)",
      static_cast<long long>(watch.worst_turn()), static_cast<long long>(turn_bound(env, f_slots)),
      static_cast<long long>(watch.worst_f()), static_cast<long long>(f_slots),
      static_cast<long long>(watch.worst_wait()), static_cast<long long>(wait_limit));
  env.check(static_cast<int>(watch.issues().size()) == 3 * rounds, "not every cell of the rounds was issued");
  env.check(room_other > 0, "no input other than the owner took a credit with room for two");
  env.check(last_owner > 0, "no owner took the last credit of the pool");
  env.check(watch.withheld() > 0, "no match of an input other than the owner was kept from the last credit");
  watch.check_bounds(f_slots, wait_limit, "pool of two");
}

// An input flushed while it holds the turn: the turn passes at the end of D+1 to the next input in
// order, which the output serves first once it takes beats again, and the flushed input is served
// again once it sends a new cell. A second run flushes the owner one cycle after its credit returns.
void test_turn_owner_flushed(Env& env) {
  env.check(env.options.ecc_en, "this test needs a build with ECC_EN set");
  const std::vector<int> inputs = {1, 2, 3};
  setup_turn(env, kReserveOne, kTurnAgeLimit);
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kReserveOne, queues_of(inputs, kTurnClass)});
  watch.set_open(periodic(kTreadyPeriodSlots, 1, 0));
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };
  keep_queued(env, watch, inputs, env.cycle() / 8 + 100);

  // Stop the output while the cell just issued holds the credit, and wait for the turn to pass
  const int64_t issued = stop_on_issue(env, watch, kTurnOutput);
  const int served = watch.issues().back().input;
  env.run(16);
  const emb::Turn owner = watch.owner();
  env.check(owner.valid && owner.input == next_in_order(inputs, served, env.num_ports),
            "the turn did not pass to the input after input " + std::to_string(served));
  say("output %d stopped after the issue of cycle %lld to input %d, input %d owns the turn", kTurnOutput,
      static_cast<long long>(issued), served, owner.input);

  // Flush the owner through a double-bit error in the link entry of a class 1 queue to output 6,
  // which its pop reads, while its class 2 cell waits for the credit
  const int flushed = owner.input;
  const int side_output = 6;
  const int side_class = 1;
  env.egress_xoff[side_output] = static_cast<uint8_t>(1 << side_class);
  std::vector<uint64_t> side;
  for (int k = 0; k < 3; ++k) side.push_back(env.send(flushed, side_output, side_class));
  env.run_until(
      [&] {
        for (uint64_t id : side) {
          auto it = env.expected.find(id);
          if (it == env.expected.end() || it->second.last_beat_cycle == 0) return false;
          if (env.cycle() < static_cast<int64_t>(it->second.last_beat_cycle) + 8) return false;
        }
        return true;
      },
      4000, "the class 1 cells to be stored");
  env.check(env.inject_link_error(side[0], {3, 11}), "cannot flip the link entry of a stored cell");
  const size_t flushes = env.flushes.size();
  env.egress_xoff[side_output] = 0;
  env.run_until([&] { return env.flushes.size() > flushes; }, 4000, "the flush of input " + std::to_string(flushed));
  const int64_t flush = env.flushes.back().second;
  env.check(env.flushes.back().first == flushed, "another input was flushed");
  env.check(!watch.credit_free(kTurnClass), "output 5 got its credit back while stopped");
  env.run(3);
  const emb::Turn next = watch.owner();
  const int want = next_in_order(inputs, flushed, env.num_ports);
  env.check(next.valid && next.input == want, "the turn did not pass from the flushed input " +
                                                  std::to_string(flushed) + " to input " + std::to_string(want));
  say("input %d flushed from cycle %lld, the turn passed to input %d", flushed, static_cast<long long>(flush), want);

  // Open the output again and let the flushed input send once its flush is over
  const size_t before = watch.issues().size();
  const int64_t reopened = env.cycle() + 1;
  watch.set_open(periodic(kTreadyPeriodSlots, 1, static_cast<int>((env.cycle() / 8 + 1) % kTreadyPeriodSlots)));
  keep_queued(env, watch, inputs, env.cycle() / 8 + 160, [&](int input) { return input != flushed || env.cycle() > flush + 9; });
  watch.set_open([](int64_t) { return true; });
  finish(env, 20000);
  env.on_cycle = nullptr;

  env.check(watch.issues().size() > before, "nothing was issued to output 5 after the flush");
  env.check(watch.issues()[before].input == want,
            "the first issue after the flush went to input " + std::to_string(watch.issues()[before].input) +
                ", not to the owner, input " + std::to_string(want));
  int again = 0;
  for (size_t k = before; k < watch.issues().size(); ++k) again += watch.issues()[k].input == flushed;
  env.check(again > 0, "the flushed input was not served again");
  say("after the flush input %d was served first, and the flushed input %d was served %d times", want, flushed, again);
  const int64_t f_slots = f_bound(kTreadyPeriodSlots, 1, 1);
  watch.check_bounds(f_slots, scarce_bound(env, kTurnAgeLimit, f_slots), "after the flush", reopened);
  env.on_cycle = nullptr;
  flush_after_return(env);
}

// A queue promoted while another input owns the turn, ahead of the owner in input order: the turn
// holds, the owner is served first, and the turn then visits the others in order
void test_turn_promoted_ahead(Env& env) {
  const std::vector<int> inputs = {1, 2, 3, 4};
  setup_turn(env, kReserveOne, kTurnAgeLimit);
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kReserveOne, queues_of(inputs, kTurnClass)});
  watch.set_open([](int64_t) { return false; });
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };

  // Input 4's cell takes the credit and stays at the stopped output
  watch.send(4);
  env.run_until([&] { return watch.served(4) == 1; }, 8 * 40, "the issue of input 4's cell");
  env.run(8 * 4);

  // Input 3 is promoted alone and takes the turn, then inputs 1 and 2 are promoted
  watch.send(3);
  env.run_until([&] { return watch.owner().valid && watch.owner().input == 3; }, 8 * 40, "input 3 to own the turn");
  env.run(8 * 4);
  watch.send(1);
  watch.send(2);
  env.run_until([&] { return watch.promoted(1) && watch.promoted(2); }, 8 * 40, "inputs 1 and 2 to be promoted");
  env.run(8 * 6);
  env.check(watch.served(1) == 0 && watch.served(2) == 0 && watch.served(3) == 0,
            "a cell was issued to the stopped output without a credit");
  say("input 3 owns the turn while inputs 1 and 2, ahead of it, are promoted");

  // Let the output take beats: the credit goes to the owner first, then in order from input 4
  watch.set_open([](int64_t) { return true; });
  env.run_until([&] { return watch.served(1) + watch.served(2) + watch.served(3) == 3; }, 8 * 200,
                "the three promoted cells to be issued");
  finish(env, 20000);
  env.on_cycle = nullptr;
  const std::vector<int> order = watch.order();
  const std::vector<int> want = {4, 3, 1, 2};
  std::string seen;
  for (int input : order) seen += " " + std::to_string(input);
  say("inputs served in the order%s", seen.c_str());
  env.check(order == want, "inputs served in the order" + seen + ", the turn gives 4 3 1 2");
}

// A multicast copy takes the last credit of an output whose turn another input owns, because
// multicast reads CT alone, and the owner is served once that copy's credit returns
void test_turn_mcast_last_credit(Env& env) {
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const std::vector<int> inputs = {3, 4};
  const int mcast_input = 6;
  const int other_output = 7;
  setup_turn(env, kReserveOne, kTurnAgeLimit);
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kReserveOne, queues_of(inputs, kTurnClass)});
  watch.set_open([](int64_t) { return false; });
  uint32_t copies = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(out);
    if (out.issue_valid) copies |= out.mcast[mcast_input].dest;
  };

  // Input 4's cell holds the credit at the stopped output, and input 3 is promoted and owns the turn
  watch.send(4);
  env.run_until([&] { return watch.served(4) == 1; }, 8 * 40, "the issue of input 4's cell");
  watch.send(3);
  env.run_until([&] { return watch.owner().valid && watch.owner().input == 3; }, 8 * 40, "input 3 to own the turn");

  // A multicast cell of the same class for outputs 5 and 7 sends its copy to 7 and keeps 5
  const uint64_t id = env.send_multicast(mcast_input, 1u << kTurnOutput | 1u << other_output, kTurnClass);
  env.run_until([&] { return (copies >> other_output & 1) != 0; }, 8 * 40,
                "the copy to output " + std::to_string(other_output));
  env.run(8 * 4);
  env.check(watch.count([](const TurnWatch::Issue& issue) { return issue.multicast; }) == 0,
            "a copy went to the stopped output without a credit");
  say("multicast cell %llu holds a residue for output %d, whose turn input 3 owns", static_cast<unsigned long long>(id),
      kTurnOutput);

  // Open the output: the multicast step sees the returned credit with the snapshot of the same
  // engine and takes the output first
  watch.set_open([](int64_t) { return true; });
  env.run_until([&] { return watch.served(3) == 1; }, 8 * 200, "input 3's cell to be issued");
  finish(env, 20000);
  env.on_cycle = nullptr;

  int64_t copy = -1;
  int64_t owner = -1;
  for (const auto& issue : watch.issues()) {
    if (issue.multicast && copy < 0) {
      copy = issue.cycle;
      env.check(!issue.room_for_two && issue.turn_held && issue.input == mcast_input,
                "the copy to output 5 did not take the last credit while the turn was held");
    }
    if (!issue.multicast && issue.input == 3) owner = issue.cycle;
  }
  env.check(copy >= 0, "no multicast copy reached output 5");
  env.check(copy < owner, "the owner was served before the multicast copy, so the copy waited for the turn");
  say("the copy to output %d took the last credit in cycle %lld while input 3 owned the turn; input 3 was issued "
      "in cycle %lld",
      kTurnOutput, static_cast<long long>(copy), static_cast<long long>(owner));
}

// Every input sends a lone cell for output 2 at once, in rounds, while the class has credits to
// spare. The inputs are promoted together, so a turn is held while the engines serve them in the
// order of their diagonals, and CT2 lets every input take a credit. Each head is issued within the
// first service bound.
void test_turn_credits_plentiful(Env& env) {
  const int output = 2;
  const int cls = 1;
  const int age_limit = 8;
  std::vector<int> inputs;
  for (int i = 0; i < env.num_ports; ++i) inputs.push_back(i);
  setup_turn(env, 0x08080808, age_limit);
  TurnWatch watch(env, TurnWatch::Config{output, age_limit, 0x08080808, queues_of(inputs, cls)});
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };

  const int64_t bound = first_bound(env, age_limit);
  const int rounds = env.options.slots > 0 ? std::max<int>(1, env.options.slots / static_cast<int>(bound + 1)) : 4;
  for (int round = 0; round < rounds; ++round) {
    for (int input : inputs) watch.send(input);
    env.run(8 * (bound + 1));
    say("round %d: %zu cells issued, worst wait %lld slots", round, watch.issues().size(),
        static_cast<long long>(watch.worst_wait()));
  }
  finish(env, 20000);
  env.on_cycle = nullptr;

  const int held = watch.count([](const TurnWatch::Issue& issue) { return issue.turn_held && !issue.owner; });
  const int last = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two; });
  say("%zu issues, %d to an input other than the owner of a held turn, %d by the last credit; worst wait %lld slots, "
      "bound %lld",
      watch.issues().size(), held, last, static_cast<long long>(watch.worst_wait()), static_cast<long long>(bound));
  env.check(static_cast<int>(watch.issues().size()) == rounds * env.num_ports, "not every cell was issued");
  env.check(last == 0, "a credit was taken where only one was left, so credits were not plentiful");
  env.check(held > 0, "no input other than the owner was served while a turn was held");
  env.check(watch.worst_wait() <= bound, "a head waited " + std::to_string(watch.worst_wait()) +
                                             " slots, beyond age limit + 3 + 4P = " + std::to_string(bound));
}

// Services of the watched inputs 1 and 2 from slot first to end_slot: the slot of every unicast
// issue, the cells served after the warm-up and each input's longest gap
struct PairServices {
  std::array<std::vector<int64_t>, 2> served;
  std::array<int, 2> cells{};
  std::array<int64_t, 2> gap{};
};

PairServices pair_services(const TurnWatch& watch, int64_t first, int64_t end_slot) {
  PairServices result;
  for (const auto& issue : watch.issues()) {
    if (issue.multicast || issue.cycle / 8 >= end_slot) continue;
    const size_t k = issue.input == 1 ? 0 : 1;
    result.served[k].push_back(issue.cycle / 8);
    if (issue.cycle / 8 >= first) ++result.cells[k];
  }
  for (size_t k = 0; k < 2; ++k) result.gap[k] = longest_gap(result.served[k], first, end_slot);
  return result;
}

// Check that the output took a cell in all but two of its open windows and that each named input
// was served with no gap longer than one turn
void check_pair_services(Env& env, const PairServices& services, int64_t measured, int64_t per_turn,
                         const std::array<std::string, 2>& names) {
  const int windows = static_cast<int>(measured / kTreadyPeriodSlots);
  const int total = services.cells[0] + services.cells[1];
  env.check(total >= windows - 2, "output 5 took " + std::to_string(total) + " cells in " + std::to_string(windows) +
                                      " tready windows, so the case was not reached");
  for (size_t k = 0; k < 2; ++k) {
    env.check(services.cells[k] > 0, names[k] + " was not served after the warm-up");
    env.check(services.gap[k] <= per_turn, names[k] + " went " + std::to_string(services.gap[k]) +
                                               " slots without service, beyond one turn of " +
                                               std::to_string(per_turn) + " slots");
  }
}

// Classes 1 and 2 have no reserve and share a pool of two credits per bank, and classes 0 and 3
// keep 31 each. Input 1 keeps one class 1 cell for output 5 queued and input 2 one class 2 cell,
// so both queues are promoted in bank 0, and the output takes one cell in every eight slots with
// classes 1 and 2 under deficit round robin. The turn passes between the two queues whatever their
// class, so each must be served with no gap longer than one turn of the scarce-credit bound and
// get about half of the cells.
void test_turn_classes_share_pool(Env& env) {
  constexpr uint32_t kSharedReserve = 0x1F00001F;
  constexpr uint32_t kSharedAgeLimit = 2;
  constexpr uint32_t kSharedEgressMode = 0x9;
  const std::vector<WatchedQueue> queues = {{1, 1}, {2, 2}};

  // The output holds at most the two pool cells of classes 1 and 2 and sends one per window
  const int64_t f_slots = f_bound(kTreadyPeriodSlots, 1, 2);
  const int64_t per_turn = turn_bound(env, f_slots);
  const int64_t measured = env.options.slots > 0 ? env.options.slots : 2 * per_turn + kTreadyPeriodSlots;
  const int64_t end_slot = kScarceWarmupSlots + measured;
  say("F %lld slots, one turn within F + 4P + 3 = %lld slots, %lld slots measured after %d of warm-up",
      static_cast<long long>(f_slots), static_cast<long long>(per_turn), static_cast<long long>(measured),
      kScarceWarmupSlots);

  env.reset();
  env.check(!env.apb_write(reg::kAgeLimit, kSharedAgeLimit), "AGE_LIMIT write failed");
  env.check(!env.apb_write(reg::kCreditReserve, kSharedReserve), "CREDIT_RESERVE write failed");
  env.check(!env.apb_write(reg::kEgressMode, kSharedEgressMode), "EGRESS_MODE write failed");
  env.commit();
  env.check(env.apb_read(reg::kCreditReserve + reg::kActive) == kSharedReserve &&
                env.apb_read(reg::kAgeLimit + reg::kActive) == kSharedAgeLimit &&
                env.apb_read(reg::kEgressMode + reg::kActive) == kSharedEgressMode,
            "the active settings differ from the committed values");

  // Open output 5 in cycles with n mod 64 below 8 and keep one cell queued at each input
  TurnWatch::Config config{kTurnOutput, static_cast<int>(kSharedAgeLimit), kSharedReserve, queues};
  config.lone_cell_band = true;
  TurnWatch watch(env, config);
  watch.set_open(periodic(kTreadyPeriodSlots, 1, 0));
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(out); };
  keep_queued(env, watch, {1, 2}, end_slot);
  watch.set_open([](int64_t) { return true; });
  finish(env, 20000);
  env.on_cycle = nullptr;

  // Judge the services of each queue after the warm-up
  const int64_t first = kScarceWarmupSlots;
  const PairServices services = pair_services(watch, first, end_slot);
  const auto& cells = services.cells;
  const auto& gap = services.gap;
  const int last_credit = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two; }, 8 * first);
  say("slots %lld to %lld: input 1 (class 1) %d cells, longest gap %lld slots; input 2 (class 2) %d cells, longest "
      "gap %lld slots; %d by the last credit, worst turn %lld slots, worst F %lld",
      static_cast<long long>(first), static_cast<long long>(end_slot - 1), cells[0], static_cast<long long>(gap[0]),
      cells[1], static_cast<long long>(gap[1]), last_credit, static_cast<long long>(watch.worst_turn(8 * first)),
      static_cast<long long>(watch.worst_f(8 * first)));

  std::array<std::string, 2> names;
  for (size_t k = 0; k < 2; ++k) {
    names[k] = "input " + std::to_string(queues[k].input) + " (class " + std::to_string(queues[k].cls) + ")";
  }
  check_pair_services(env, services, measured, per_turn, names);
  env.check(last_credit > 0, "no issue took the last pool credit of its class, so the turn was never needed");
  for (size_t k = 0; k < 2; ++k) {
    env.check(3 * cells[k] >= cells[0] + cells[1], names[k] + " got " + std::to_string(cells[k]) + " of " +
                                                       std::to_string(cells[0] + cells[1]) + " cells, below a third");
  }
  watch.check_bounds(f_slots, scarce_bound(env, static_cast<int>(kSharedAgeLimit), f_slots), "shared pool", 8 * first);
}

// Input 3's class 2 queue for output 5 is promoted while the class is paused there, and from then
// on input 3 sends multicast cells of class 3 to output 6 back to back, so that the multicast step
// takes input 3 in every slot. Class 2 has one credit per bank and no pool. Input 1 then sends 16
// class 2 cells to output 5. Input 3's queue never contends, because it is paused or held by
// multicast, so input 1's queue is the only contender and reads CT alone, and the pair (1, 5) is
// the only unicast request of both its ports. The output sends every cell at once, so the credit
// of each bank is back within F slots of the issue that took it. The first engine that snapshots
// after that issues the next head two slots later, so each issue that moves a cell follows the
// last one, or the notice of its head, within F + 3 slots. All 16 cells therefore leave within
// 16 * (F + 3) slots of the first cell's notice, plus the 33 cycles from an issue to the first beat.
void test_turn_mcast_held_owner(Env& env) {
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  constexpr uint32_t kHeldReserve = 0x15011515;
  constexpr uint32_t kHeldAgeLimit = 2;
  constexpr int kOutput = 5;
  constexpr int kMcastOutput = 6;
  constexpr int kOwner = 3;
  constexpr int kInput = 1;
  constexpr int kCells = 16;
  constexpr int64_t kPauseEnd = 400;
  constexpr int kMcastClass = 3;

  // Two cells of the output in flight, one per bank, sent at once with tready high
  const int64_t f_slots = f_bound(1, 1, 2);
  const int64_t step = f_slots + 3;
  say("F %lld slots, each issue of input 1 within F + 3 = %lld slots of the last", static_cast<long long>(f_slots),
      static_cast<long long>(step));

  // Pause class 2 at output 5 in cycles 0 to 399, and start input 3's traffic in cycle 0
  env.reset();
  env.egress_xoff[kOutput] = 1u << kTurnClass;
  env.send(kOwner, kOutput, kTurnClass);
  for (int k = 0; k < 4; ++k) env.send_multicast(kOwner, 1u << kMcastOutput, kMcastClass);
  env.check(!env.apb_write(reg::kAgeLimit, kHeldAgeLimit), "AGE_LIMIT write failed");
  env.check(!env.apb_write(reg::kCreditReserve, kHeldReserve), "CREDIT_RESERVE write failed");
  env.commit();
  env.check(env.apb_read(reg::kCreditReserve + reg::kActive) == kHeldReserve &&
                env.apb_read(reg::kAgeLimit + reg::kActive) == kHeldAgeLimit,
            "the active settings differ from the committed values");

  // Log input 3's multicast grants by engine slot, and input 1's issues to output 5
  std::vector<bool> granted;
  std::vector<std::pair<int64_t, int>> moves;  // issue cycle and cells moved
  bool owner_issued = false;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    const int64_t y = env.cycle() - 1;
    const size_t engine = static_cast<size_t>(y / 8 - 2);
    if (granted.size() <= engine) granted.resize(engine + 1, false);
    granted[engine] = out.mcast[kOwner].valid;
    const emb::Xfer& mine = out.issue[kInput];
    if (mine.matched && mine.output == kOutput && mine.count > 0) moves.emplace_back(y, mine.count);
    const emb::Xfer& owner = out.issue[kOwner];
    owner_issued = owner_issued || (owner.matched && owner.output == kOutput && owner.count > 0);
  };

  // Feed one multicast cell per slot, lift the pause in cycle 400 and send input 1's cells then
  std::vector<uint64_t> ids;
  std::vector<int64_t> notice(kCells, -1);
  std::vector<int64_t> departed(kCells, -1);
  size_t delivered_seen = 0;
  int64_t deadline = -1;
  int left = kCells;
  while (left > 0 && (deadline < 0 || env.cycle() < deadline)) {
    const int64_t next = env.cycle() + 1;
    if (next % 8 == 0) env.send_multicast(kOwner, 1u << kMcastOutput, kMcastClass);
    if (next == kPauseEnd) {
      env.egress_xoff[kOutput] = 0;
      for (int k = 0; k < kCells; ++k) ids.push_back(env.send(kInput, kOutput, kTurnClass));
      say("cycle %lld: class 2 open at output 5, input 1 sends %d cells", static_cast<long long>(next), kCells);
    }
    env.step();

    // Notice cycle W+1 of each of input 1's cells, and its departure
    for (size_t k = 0; k < ids.size(); ++k) {
      auto it = env.expected.find(ids[k]);
      if (notice[k] >= 0 || it == env.expected.end() || it->second.last_beat_cycle == 0) continue;
      const int64_t t = static_cast<int64_t>(it->second.last_beat_cycle);
      notice[k] = (t % 2 ? t + 1 : t + 2) + 1;
      if (k == 0) {
        deadline = 8 * (notice[0] / 8 + kCells * step + 1) + 33;
        say("first cell noticed in cycle %lld, all %d must leave by cycle %lld", static_cast<long long>(notice[0]),
            kCells, static_cast<long long>(deadline));
      }
    }
    for (; delivered_seen < env.deliveries.size(); ++delivered_seen) {
      const Delivery& delivery = env.deliveries[delivered_seen];
      const auto it = std::find(ids.begin(), ids.end(), delivery.id);
      if (it == ids.end()) continue;
      departed[static_cast<size_t>(it - ids.begin())] = static_cast<int64_t>(delivery.first_beat_cycle);
      --left;
    }
    if (env.cycle() % (8 * 50) == 0) {
      say("slot %lld: %d of input 1's cells left, %zu issues moved them", static_cast<long long>(env.cycle() / 8),
          kCells - left, moves.size());
    }
  }
  const int64_t end = env.cycle();
  env.on_cycle = nullptr;
  say("cycle %lld: %d of %d cells of input 1 left output 5 in %zu issues", static_cast<long long>(end), kCells - left,
      kCells, moves.size());

  // Check the premise: input 3 held by multicast in every slot from the pause's end on
  const int64_t first_engine = kPauseEnd / 8;
  const int64_t last_engine = (end - 17) / 8;
  for (int64_t slot = first_engine; slot <= last_engine; ++slot) {
    env.check(static_cast<size_t>(slot) < granted.size() && granted[static_cast<size_t>(slot)],
              "the multicast step of slot " + std::to_string(slot) + " did not take input 3, so the case was not reached");
  }
  env.check(!owner_issued, "input 3's class 2 cell was issued, so the case was not reached");

  // Every cell left by the deadline, and each issue that moved cells followed the last one, or the
  // notice of its head, within F + 3 slots
  env.check(left == 0, std::to_string(left) + " of input 1's " + std::to_string(kCells) + " cells had not left by cycle " +
                           std::to_string(end) + ", the bound from the first notice");
  size_t head = 0;
  int64_t last = -1;
  for (const auto& [cycle, count] : moves) {
    const int64_t from = std::max(last, notice[head] / 8);
    env.check(cycle / 8 <= from + step, "the issue of cycle " + std::to_string(cycle) + " came " +
                                            std::to_string(cycle / 8 - from) + " slots after the last issue or its " +
                                            "head's notice, beyond F + 3 = " + std::to_string(step));
    head += static_cast<size_t>(count);
    last = cycle / 8;
  }
  int64_t latest = 0;
  for (int k = 0; k < kCells; ++k) latest = std::max(latest, departed[static_cast<size_t>(k)]);
  say("input 1's cells left from cycle %lld to %lld, %lld slots after the first notice", static_cast<long long>(departed[0]),
      static_cast<long long>(latest), static_cast<long long>((latest - notice[0]) / 8));

  // Stop the multicast cells and drain
  finish(env, 20000);
}

// Class 1 has no reserve and the reserves of the other classes fill the bank, so it can never be
// given a credit. Input 0's class 1 cell for output 5 is promoted and waits for good, and its queue
// must never hold the turn. Inputs 1 and 2 each keep one class 2 cell queued for the output, which
// takes one cell in every eight slots, and each must be served with no gap longer than one turn.
// The watch's O is compared with the model's in every cycle. At the end the reserves go back to
// their reset values, so that the class 1 cell can leave and the core drains.
void test_turn_unfunded_class(Env& env) {
  constexpr uint32_t kUnfundedReserve = 0x2001001F;
  constexpr uint32_t kResetReserve = 0x08080808;
  constexpr int kUnfundedInput = 0;
  constexpr int kUnfundedClass = 1;
  const std::vector<WatchedQueue> queues = {{kUnfundedInput, kUnfundedClass}, {1, kTurnClass}, {2, kTurnClass}};

  // Class 2 holds at most its one reserved credit of bank 0, and the output sends one cell per window
  const int64_t f_slots = f_bound(kTreadyPeriodSlots, 1, 1);
  const int64_t per_turn = turn_bound(env, f_slots);
  const int64_t measured =
      env.options.slots > 0 ? env.options.slots : std::max<int64_t>(200, 2 * per_turn + kTreadyPeriodSlots);
  const int64_t end_slot = kScarceWarmupSlots + measured;
  say("reserves 0x%08X: class 1 has no reserve and no pool; F %lld slots, one turn within F + 4P + 3 = %lld "
      "slots, %lld slots measured after %d of warm-up",
      kUnfundedReserve, static_cast<long long>(f_slots), static_cast<long long>(per_turn),
      static_cast<long long>(measured), kScarceWarmupSlots);
  setup_turn(env, kUnfundedReserve, kTurnAgeLimit);

  // Open output 5 in cycles with n mod 64 below 8, and follow the model's turn beside the watch's
  TurnWatch watch(env, TurnWatch::Config{kTurnOutput, kTurnAgeLimit, kUnfundedReserve, queues});
  watch.set_open(periodic(kTreadyPeriodSlots, 1, 0));
  int64_t promoted = -1;
  int64_t owned = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(out);
    const emb::Turn model = env.model().turn(kTurnOutput);
    const emb::Turn expected = watch.next_owner();
    auto name = [](const emb::Turn& turn) {
      return turn.valid ? "(" + std::to_string(turn.input) + ", " + std::to_string(turn.cls) + ")" : std::string("free");
    };
    env.check(!(model.valid && model.input == kUnfundedInput && model.cls == kUnfundedClass),
              "the model gives the turn of output 5 to input 0's class 1 queue, whose class has no credit");
    env.check(model == expected, "the model's turn of output 5 for the next cycle is " + name(model) +
                                     ", the watch gives " + name(expected));
    owned += expected.valid;
    if (promoted < 0 && env.model().queue_state(kUnfundedInput, kTurnOutput, kUnfundedClass).promoted) {
      promoted = env.cycle();
      say("cycle %lld: input 0's class 1 queue is promoted", static_cast<long long>(promoted));
    }
  };
  watch.send(kUnfundedInput);
  keep_queued(env, watch, {1, 2}, end_slot);

  // Let the last class 2 cells go while the class 1 cell still waits
  env.run_until([&] { return !watch.waiting(1) && !watch.waiting(2); }, 8 * 4 * per_turn,
                "the last class 2 cells of inputs 1 and 2");
  const emb::QueueState unfunded = env.model().queue_state(kUnfundedInput, kTurnOutput, kUnfundedClass);
  env.check(promoted >= 0 && unfunded.promoted && unfunded.cocc == 1 && watch.promoted(kUnfundedInput),
            "input 0's class 1 cell is not promoted and waiting, so the case was not reached");
  env.check(watch.served(kUnfundedInput) == 0, "input 0's class 1 cell was issued without a credit");
  env.on_cycle = nullptr;

  // Judge the services of inputs 1 and 2 after the warm-up
  const int64_t first = kScarceWarmupSlots;
  const PairServices services = pair_services(watch, first, end_slot);
  const auto& cells = services.cells;
  const auto& gap = services.gap;
  const int last_credit = watch.count([](const TurnWatch::Issue& issue) { return !issue.room_for_two; }, 8 * first);
  say("slots %lld to %lld: input 1 %d cells, longest gap %lld slots; input 2 %d cells, longest gap %lld slots; "
      "%d by the last credit, %d withheld matches, %zu turns, turn held in %lld cycles, worst turn %lld slots, "
      "worst F %lld",
      static_cast<long long>(first), static_cast<long long>(end_slot - 1), cells[0], static_cast<long long>(gap[0]),
      cells[1], static_cast<long long>(gap[1]), last_credit, watch.withheld(), watch.turns().size(),
      static_cast<long long>(owned), static_cast<long long>(watch.worst_turn(8 * first)),
      static_cast<long long>(watch.worst_f(8 * first)));

  check_pair_services(env, services, measured, per_turn, {"input 1", "input 2"});
  env.check(last_credit > 0, "no issue took the last credit of class 2, so the turn was never needed");
  watch.check_bounds(f_slots, scarce_bound(env, kTurnAgeLimit, f_slots), "unfunded class", 8 * first);

  // Give class 1 its reset reserve again, so that its cell leaves, and drain
  watch.set_open([](int64_t) { return true; });
  env.check(!env.apb_write(reg::kCreditReserve, kResetReserve), "CREDIT_RESERVE write failed");
  env.commit();
  say("cycle %lld: reserves back to 0x%08X, draining", static_cast<long long>(env.cycle()), kResetReserve);
  finish(env, 20000);
}

}  // namespace tb
