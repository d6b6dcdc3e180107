// Top-level tests of the credit turn

#include "tb_tests_turn.h"

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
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

// One spell of a turn under scarce credits, and the service bound built from it. A head waits
// for at most NUM_PORTS turns of its class, each of at most four spells.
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

// Credit turns O[j][c] and pool turns K[j][e] of one output, followed by the test from the cells
// it sends and the issues and departures it sees, without the model. Every unicast cell for the
// output must come from a watched queue. For each watched queue the watch keeps the bank of every
// cell by the bank rule at its header check, and the committed occupancy, head bank, stamp and
// promoted bit, and for each input the class pointer of the pair. The weight is occupancy, the
// thresholds and reserves are those of the configuration for the whole run, and both planes are
// in use. A queue contends while it is promoted, its class is not paused at the output (PM) and
// its class has a reserve or the reserves leave a shared pool. The watch does not follow
// multicast holds, reserve changes, output flushes or a disabled output, and fails a run in which
// a watched input gets a multicast grant or one of the others happens.
//
// At every issue step a watched input matched to the output must move the class and count that
// the issue rule gives from its eligible queues, from the head bank the watch holds, and every
// multicast copy to the output must find CT high. From the issues and the beats accepted at the
// output the watch counts the credits in use per bank and class, and it drives the output's
// tready so that it knows when each credit returns.
class TurnWatch {
 public:
  static constexpr int kBanks = 2;

  struct Config {
    int output = kTurnOutput;
    int age_limit = kTurnAgeLimit;
    uint32_t reserve = kReserveOne;        // CREDIT_RESERVE as active before the first cell arrives
    std::vector<WatchedQueue> queues;
    std::vector<int> thresholds = {2, 4};  // active occupancy thresholds, THRESH_COUNT of them
  };

  // Credit turn of a class and pool turn of a bank
  struct ClassTurn {
    int input = 0;
    bool valid = false;
    bool operator==(const ClassTurn&) const = default;
  };
  struct PoolTurn {
    int cls = 0;
    bool valid = false;
    bool operator==(const PoolTurn&) const = default;
  };

  // One issue of cells or a copy to the output
  struct Issue {
    int64_t cycle = 0;
    int input = 0;
    int cls = 0;
    int count = 1;
    int bank = 0;               // committed head bank
    bool multicast = false;
    bool room_for_two = false;  // CT2 of the class high in that bank
    bool turn_held = false;     // O of the class valid in the cycle before
    bool owner = false;         // and naming this queue
    int64_t head_slot = 0;      // slot in which a unicast head became the committed head
  };

  // One turn of O[j][c]: the first cycle it names its owner, the cycle its owner's head was issued,
  // its input flushed or the last cycle it contended, and the first cycle of the turn with CT of
  // its class high in the bank of the owner's head
  struct TurnRecord {
    int owner = 0;
    int cls = 0;
    int64_t start = 0;
    int64_t end = -1;
    bool flushed = false;
    int64_t credit = -1;
  };

  TurnWatch(Env& env, Config config) : env_(env), config_(std::move(config)) {
    queues_.assign(static_cast<size_t>(kClasses * env.num_ports), Queue{});
    round_robin_.assign(static_cast<size_t>(env.num_ports), 0);
    flush_start_.assign(static_cast<size_t>(env.num_ports), -1);
    for (const WatchedQueue& queue : config_.queues) {
      env.check(queue.input >= 0 && queue.input < env.num_ports && queue.cls >= 0 && queue.cls < kClasses,
                "watched queue outside the build");
      queues_[index(queue.input, queue.cls)].watched = true;
    }
    env.check(!config_.thresholds.empty() && config_.thresholds.size() <= 4, "the watch needs 1 to 4 thresholds");

    // Reserves and shared pool per bank
    int reserved = 0;
    for (int c = 0; c < kClasses; ++c) {
      reserve_[static_cast<size_t>(c)] = static_cast<int>(config_.reserve >> (8 * c) & 0x7F);
      reserved += reserve_[static_cast<size_t>(c)];
    }
    pool_ = std::max(0, kBankCells - reserved);
    for (size_t c = 0; c < kClasses; ++c) funded_[c] = reserve_[c] >= 1 || pool_ >= 1;

    // No cell has reached the output since reset, so both turns are at their reset values, and
    // the watch counts the pause samples before it starts as low
    env.check(env.egress_xoff[config_.output] == 0, "the watched output is paused as the watch starts");
    ring_.fill(CycleState{});
    flushes_seen_ = env.flushes.size();
    output_flushes_seen_ = env.output_flushes.size();
    open_ = [](int64_t) { return true; };
    env.tready_force[config_.output] = 1;
  }

  int output() const { return config_.output; }

  void set_open(std::function<bool(int64_t)> open) {
    open_ = std::move(open);
    env_.tready_force[config_.output] = open_(env_.cycle() + 1) ? 1 : 0;
  }

  uint64_t send(int input) { return send(input, only_class(input)); }
  uint64_t send(int input, int cls) {
    env_.check(input >= 0 && input < env_.num_ports && cls >= 0 && cls < kClasses && queue(input, cls).watched,
               "queue (" + std::to_string(input) + ", " + std::to_string(cls) + ") is not watched");
    Cell cell;
    cell.id = env_.send(input, config_.output, cls);
    queue(input, cls).cells.push_back(cell);
    return cell.id;
  }

  bool waiting(int input) const { return waiting(input, only_class(input)); }
  bool waiting(int input, int cls) const { return !queue(input, cls).cells.empty(); }
  bool promoted(int input) const { return promoted(input, only_class(input)); }
  bool promoted(int input, int cls) const { return queue(input, cls).promoted; }
  int committed(int input, int cls) const { return queue(input, cls).cocc; }
  int head_bank(int input, int cls) const { return queue(input, cls).head_bank; }
  ClassTurn owner(int cls) const { return state(env_.cycle()).owner[static_cast<size_t>(cls)]; }
  ClassTurn next_owner(int cls) const { return state(env_.cycle() + 1).owner[static_cast<size_t>(cls)]; }
  PoolTurn pool_turn(int bank) const { return state(env_.cycle()).pool[static_cast<size_t>(bank)]; }
  PoolTurn next_pool_turn(int bank) const { return state(env_.cycle() + 1).pool[static_cast<size_t>(bank)]; }
  bool credit_free(int cls, int bank = 0) const { return ct(env_.cycle(), bank, cls); }
  int in_use(int cls, int bank) const {
    return state(env_.cycle()).used[static_cast<size_t>(bank)][static_cast<size_t>(cls)];
  }

  void observe(const emb::CycleOut& out) {
    const int64_t n = env_.cycle();
    state(n).pause = env_.egress_xoff[config_.output];
    check_scope();
    note_departure(out, n);
    if (out.issue_valid) check_issue(out, n - 1);
    note_flushes(n);
    advance(n);
    count_credits(n);
    step_turns(n);
    env_.tready_force[config_.output] = open_(n + 1) ? 1 : 0;
  }

  const std::vector<Issue>& issues() const { return issues_; }
  const std::vector<TurnRecord>& turns() const { return turns_; }
  int served(int input) const {
    int total = 0;
    for (int c = 0; c < kClasses; ++c) total += served(input, c);
    return total;
  }
  int served(int input, int cls) const { return queue(input, cls).served; }
  int withheld() const { return withheld_; }

  // Wait of the committed head of a queue in slots so far, counted from cycle from, or -1 when the
  // queue holds no committed cell
  int64_t head_wait(int input, int cls, int64_t from = 0) const {
    const Queue& q = queue(input, cls);
    if (q.cocc == 0) return -1;
    return env_.cycle() / 8 - std::max(q.head_slot, from / 8);
  }

  // Longest wait of a head until its issue, or until now for a head still waiting, turn until it
  // ended, or until now, and wait of a turn for a credit (F), in slots, each counted from its
  // start or from cycle from, whichever is later, over the classes of the mask
  int64_t worst_wait(int64_t from = 0, uint32_t classes = 0xF) const {
    int64_t worst = 0;
    for (const Issue& issue : issues_) {
      if (!issue.multicast && (classes >> issue.cls & 1)) {
        worst = std::max(worst, issue.cycle / 8 - std::max(issue.head_slot, from / 8));
      }
    }
    for (int i = 0; i < env_.num_ports; ++i) {
      for (int c = 0; c < kClasses; ++c) {
        if ((classes >> c & 1) && funded_[static_cast<size_t>(c)]) worst = std::max(worst, head_wait(i, c, from));
      }
    }
    return worst;
  }
  int64_t worst_turn(int64_t from = 0, uint32_t classes = 0xF) const {
    int64_t worst = 0;
    for (const TurnRecord& turn : turns_) {
      if (turn.flushed || !(classes >> turn.cls & 1)) continue;
      const int64_t end = turn.end >= 0 ? turn.end : env_.cycle();
      if (end >= from) worst = std::max(worst, end / 8 - std::max(turn.start, from) / 8);
    }
    return worst;
  }
  int64_t worst_f(int64_t from = 0, uint32_t classes = 0xF) const {
    int64_t worst = 0;
    for (const TurnRecord& turn : turns_) {
      if (!(classes >> turn.cls & 1)) continue;
      int64_t credit = turn.credit;
      if (credit < 0 && turn.end < 0) credit = env_.cycle();
      if (credit >= from) worst = std::max(worst, (credit - std::max(turn.start, from) + 7) / 8);
    }
    return worst;
  }

  // Count the issues of one kind from a cycle on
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

  // Every turn of the classes of the mask ended within spells * (F + 4P + 3) slots of its start
  // and every head was issued within wait_limit slots of becoming head, with F within its bound.
  // A turn is one spell when its class is alone in its bank, and one more for each class that
  // can hold the pool turn there before it.
  void check_bounds(int64_t f_slots, int64_t wait_limit, const std::string& what, int64_t from = 0, int spells = 1,
                    uint32_t classes = 0xF) const {
    const int64_t f = worst_f(from, classes);
    const int64_t turn = worst_turn(from, classes);
    const int64_t wait = worst_wait(from, classes);
    env_.check(f <= f_slots, what + ": a turn waited " + std::to_string(f) +
                                 " slots for a credit, beyond the test's bound on F of " + std::to_string(f_slots));
    const int64_t bound = spells * turn_bound(env_, f_slots);
    env_.check(turn <= bound, what + ": a turn lasted " + std::to_string(turn) + " slots, beyond " +
                                  std::to_string(spells) + " * (F + 4P + 3) = " + std::to_string(bound));
    env_.check(wait <= wait_limit, what + ": a cell waited " + std::to_string(wait) +
                                       " slots as head, beyond the bound of " + std::to_string(wait_limit));
  }

 private:
  static constexpr int kRing = 64;
  using ClassCounts = std::array<int, kClasses>;
  using BankCounts = std::array<ClassCounts, kBanks>;

  struct Cell {
    uint64_t id = 0;
    int bank = -1;        // input bank, given by the header check in cycle t0+1
    int64_t linked = -1;  // cycle W+1, at whose end the enqueue notice is applied
  };

  struct Queue {
    bool watched = false;
    std::deque<Cell> cells;   // sent and not yet issued, oldest first
    int stored = 0;           // allocated and not yet left, for the bank rule
    int last_bank = 1;        // bank of the last cell allocated
    int cocc = 0;
    int head_bank = 0;
    int64_t stamp = 0;        // slot of the committed head's enqueue notice
    bool promoted = false;
    int64_t head_slot = 0;    // slot X0 in which the committed head became head
    int64_t moved_slot = -1;  // slot of the last issue that moved a cell
    int64_t stamp_load = -1;  // cycle at whose end the stamp of a head uncovered by an issue loads
    int served = 0;
  };

  // Turns, credits, owners' head banks and the pause samples of one cycle
  struct CycleState {
    std::array<ClassTurn, kClasses> owner{};
    std::array<PoolTurn, kBanks> pool{};
    BankCounts used{};
    std::array<int, kClasses> owner_bank{};
    uint8_t pause = 0;
  };

  // A cell queued at the egress for one class, in issue order
  struct EgressCell {
    int bank = 0;
    size_t issue = 0;
    bool cancelled = false;
  };

  // Cells left in the input buffer by an issue, at the end of a cycle
  struct Leave {
    int64_t cycle = 0;
    size_t queue = 0;
    int count = 0;
  };

  size_t index(int input, int cls) const { return static_cast<size_t>(kClasses * input + cls); }
  Queue& queue(int input, int cls) { return queues_.at(index(input, cls)); }
  const Queue& queue(int input, int cls) const { return queues_.at(index(input, cls)); }
  static size_t ring(int64_t n) { return static_cast<size_t>((n % kRing + kRing) % kRing); }
  CycleState& state(int64_t n) { return ring_[ring(n)]; }
  const CycleState& state(int64_t n) const { return ring_[ring(n)]; }

  // The one watched class of an input, for tests that watch one class
  int only_class(int input) const {
    int found = -1;
    for (int c = 0; c < kClasses; ++c) {
      if (input >= 0 && input < env_.num_ports && queue(input, c).watched) {
        env_.check(found < 0, "input " + std::to_string(input) + " has several watched classes");
        found = c;
      }
    }
    env_.check(found >= 0, "input " + std::to_string(input) + " is not watched");
    return found;
  }

  bool watched_input(int input) const {
    for (int c = 0; c < kClasses; ++c) {
      if (queue(input, c).watched) return true;
    }
    return false;
  }

  int band_of(int occupancy) const {
    int band = 0;
    for (int threshold : config_.thresholds) band += occupancy >= std::max(threshold, 1);
    return occupancy == 0 ? 0 : band;
  }

  // Credit rule for class cls with the counters of one bank, after one more credit of class taker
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
  bool ct(int64_t n, int bank, int cls) const { return rule(state(n - 1).used[static_cast<size_t>(bank)], cls, -1); }
  bool ct2(int64_t n, int bank, int cls) const {
    return rule(state(n - 1).used[static_cast<size_t>(bank)], cls, cls);
  }
  bool cto(int64_t n, int bank, int cls) const {
    const CycleState& before = state(n - 1);
    return rule(before.used[static_cast<size_t>(bank)], before.pool[static_cast<size_t>(bank)].cls, cls);
  }

  // Unicast form of the credit check for input's queue of class cls in a bank, with both turns
  // and the owners' head banks of the cycle before
  bool can_take(int input, int cls, int bank, int64_t n) const {
    if (!ct(n, bank, cls)) return false;
    const CycleState& before = state(n - 1);
    const ClassTurn& turn = before.owner[static_cast<size_t>(cls)];
    const bool class_lets = !turn.valid || turn.input == input || before.owner_bank[static_cast<size_t>(cls)] != bank ||
                            ct2(n, bank, cls);
    const PoolTurn& pool = before.pool[static_cast<size_t>(bank)];
    const bool pool_lets = !pool.valid || pool.cls == cls || !ct(n, bank, pool.cls) || cto(n, bank, cls);
    return class_lets && pool_lets;
  }

  // Pause mask from the samples at the ends of cycles n-9 to n-2, and the issue pause of an issue
  // step, which is the pause of its engine's snapshot cycle 18 cycles before
  bool pm(int64_t n, int cls) const {
    for (int64_t m = n - 9; m <= n - 2; ++m) {
      if (!(state(m).pause >> cls & 1)) return false;
    }
    return true;
  }
  bool issue_paused(int64_t y, int cls) const { return pm(y - 18, cls); }

  // A class with no reserve and no pool never gets a credit, so its queues never contend
  bool contends(int input, int cls, int64_t n) const {
    const Queue& q = queue(input, cls);
    return q.watched && q.promoted && !pm(n, cls) && funded_[static_cast<size_t>(cls)];
  }

  int band(const Queue& q) const { return q.promoted && q.cocc >= 1 ? 5 : band_of(q.cocc); }

  bool flushing(int input, int64_t n) const {
    const int64_t start = flush_start_[static_cast<size_t>(input)];
    return start >= 0 && n >= start && n <= start + 7;
  }

  void check_scope() {
    for (; output_flushes_seen_ < env_.output_flushes.size(); ++output_flushes_seen_) {
      env_.check(env_.output_flushes[output_flushes_seen_].first != config_.output,
                 "the watched output was flushed, which the watch does not follow");
    }
    env_.check(!(env_.port_disable() >> config_.output & 1), "the watched output was disabled");
    env_.check(env_.active_fence() == 0, "a plane was fenced, which the watch does not follow");
  }

  void note_flushes(int64_t n) {
    for (; flushes_seen_ < env_.flushes.size(); ++flushes_seen_) {
      const auto& [input, start] = env_.flushes[flushes_seen_];
      env_.check(start == n, "a flush was seen late by the watch");
      flush_start_[static_cast<size_t>(input)] = start;

      // Cancel the transfers of the input issued in D-1 and D-2, whose credits return at the end of y+2
      for (size_t k = 0; k < issues_.size(); ++k) {
        const Issue& issue = issues_[k];
        if (issue.input != input || issue.multicast || (issue.cycle != start - 1 && issue.cycle != start - 2)) continue;
        for (int cell = 0; cell < issue.count; ++cell) {
          const int bank = cell == 0 ? issue.bank : 1 - issue.bank;
          returned_[ring(issue.cycle + 3)][static_cast<size_t>(bank)][static_cast<size_t>(issue.cls)] += 1;
        }
        for (EgressCell& cell : egress_[static_cast<size_t>(issue.cls)]) cell.cancelled |= cell.issue == k;
      }
      for (int c = 0; c < kClasses; ++c) {
        const int open = open_turn_[static_cast<size_t>(c)];
        if (open >= 0 && turns_[static_cast<size_t>(open)].owner == input) {
          turns_[static_cast<size_t>(open)].end = start;
          turns_[static_cast<size_t>(open)].flushed = true;
          open_turn_[static_cast<size_t>(c)] = -1;
        }
      }
    }
  }

  // A class's credit returns at the end of the cycle after its beat 7 is accepted. Cells of one
  // class leave in the order they were queued at the egress, the first of a pair first.
  void note_departure(const emb::CycleOut& out, int64_t n) {
    const auto& port = out.port[config_.output];
    if (!port.m_tvalid || !open_(n)) return;
    if (beat_ == 0) departing_ = (port.m_tdata[0] >> 1) & 3;
    if (!port.m_tlast) {
      ++beat_;
      return;
    }
    beat_ = 0;
    auto& queued = egress_[static_cast<size_t>(departing_)];
    while (!queued.empty() && queued.front().cancelled) queued.pop_front();
    env_.check(!queued.empty(), "a cell of class " + std::to_string(departing_) + " left output " +
                                    std::to_string(config_.output) + " that the watch did not see issued");
    returned_[ring(n + 2)][static_cast<size_t>(queued.front().bank)][static_cast<size_t>(departing_)] += 1;
    queued.pop_front();
  }

  void check_issue(const emb::CycleOut& out, int64_t y) {
    const int j = config_.output;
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
      std::array<int, kClasses> eligible{};
      for (int c = 0; c < kClasses; ++c) {
        const Queue& q = queue(i, c);
        if (!q.watched || flushing(i, y)) continue;
        const bool open = band(q) >= 1 && !issue_paused(y, c);
        eligible[static_cast<size_t>(c)] = open && can_take(i, c, q.head_bank, y) ? band(q) : 0;
        if (open && ct(y, q.head_bank, c) && !can_take(i, c, q.head_bank, y)) ++withheld_;
      }
      int chosen = -1;
      for (int k = 0; k < kClasses && chosen < 0; ++k) {
        const int c = (round_robin_[static_cast<size_t>(i)] + k) % kClasses;
        if (eligible[static_cast<size_t>(c)] == 5) chosen = c;
      }
      for (int c = kClasses - 1; c >= 0 && chosen < 0; --c) {
        const int best = *std::max_element(eligible.begin(), eligible.end());
        if (best >= 1 && eligible[static_cast<size_t>(c)] == best) chosen = c;
      }
      int want = 0;
      int bank = 0;
      if (chosen >= 0) {
        const Queue& q = queue(i, chosen);
        bank = q.head_bank;
        want = std::min(2, q.cocc);
        if (want == 2 && !can_take(i, chosen, 1 - bank, y)) want = 1;
      }
      if (xfer.count != want || (want >= 1 && (xfer.cls != chosen || xfer.head_bank != bank))) {
        env_.fail("issue of cycle " + std::to_string(y) + " moved " + std::to_string(xfer.count) + " cells of class " +
                  std::to_string(xfer.cls) + " from bank " + std::to_string(xfer.head_bank) + " of input " +
                  std::to_string(i) + " to output " + std::to_string(j) + ", the turn rule gives " +
                  std::to_string(want) +
                  (want ? " of class " + std::to_string(chosen) + " from bank " + std::to_string(bank) : std::string()) +
                  " (" + describe(i, y) + ")");
      }
      if (chosen < 0) continue;
      if (eligible[static_cast<size_t>(chosen)] == 5) round_robin_[static_cast<size_t>(i)] = (chosen + 1) % kClasses;
      Queue& q = queue(i, chosen);
      record_issue(y, i, chosen, want, bank, false, q.head_slot);
      moves_.push_back({index(i, chosen), want});
      q.served += want;

      // The head is issued, so its promoted bit clears at the end of y and the turn may pass
      const int open = open_turn_[static_cast<size_t>(chosen)];
      if (open >= 0 && turns_[static_cast<size_t>(open)].owner == i) {
        turns_[static_cast<size_t>(open)].end = y;
        open_turn_[static_cast<size_t>(chosen)] = -1;
      }
    }

    // Multicast copies read CT alone
    for (int i = 0; i < env_.num_ports; ++i) {
      const emb::McastXfer& entry = out.mcast[i];
      if (!entry.valid || !(entry.dest >> j & 1)) continue;
      env_.check(ct(y, entry.head_bank, entry.cls),
                 "a multicast copy to output " + std::to_string(j) + " took a credit with CT low");
      record_issue(y, i, entry.cls, 1, entry.head_bank, true, 0);
    }
  }

  // Turns, credits and queues of an input for a failure message
  std::string describe(int input, int64_t y) const {
    const CycleState& before = state(y - 1);
    std::string text;
    for (int c = 0; c < kClasses; ++c) {
      const ClassTurn& turn = before.owner[static_cast<size_t>(c)];
      text += "O[" + std::to_string(c) + "] " +
              (turn.valid ? std::to_string(turn.input) + " in bank " +
                                std::to_string(before.owner_bank[static_cast<size_t>(c)])
                          : std::string("free")) +
              "; ";
    }
    for (int e = 0; e < kBanks; ++e) {
      const PoolTurn& pool = before.pool[static_cast<size_t>(e)];
      text += "K[" + std::to_string(e) + "] " + (pool.valid ? std::to_string(pool.cls) : std::string("free")) + "; ";
    }
    for (int c = 0; c < kClasses; ++c) {
      const Queue& q = queue(input, c);
      if (!q.watched) continue;
      text += "class " + std::to_string(c) + ": cocc " + std::to_string(q.cocc) + ", band " + std::to_string(band(q)) +
              ", head bank " + std::to_string(q.head_bank);
      for (int e = 0; e < kBanks; ++e) {
        text += ", bank " + std::to_string(e) + " CT " + std::to_string(ct(y, e, c)) + " CT2 " +
                std::to_string(ct2(y, e, c)) + " CTO " + std::to_string(cto(y, e, c)) + " in use " +
                std::to_string(before.used[static_cast<size_t>(e)][static_cast<size_t>(c)]);
      }
      text += "; ";
    }
    return text + "rr " + std::to_string(round_robin_[static_cast<size_t>(input)]);
  }

  void record_issue(int64_t y, int input, int cls, int count, int bank, bool multicast, int64_t head_slot) {
    const ClassTurn& turn = state(y - 1).owner[static_cast<size_t>(cls)];
    Issue issue;
    issue.cycle = y;
    issue.input = input;
    issue.cls = cls;
    issue.count = count;
    issue.bank = bank;
    issue.multicast = multicast;
    issue.room_for_two = ct2(y, bank, cls);
    issue.turn_held = turn.valid;
    issue.owner = !multicast && turn.valid && turn.input == input;
    issue.head_slot = head_slot;
    issues_.push_back(issue);
    for (int cell = 0; cell < count; ++cell) {
      const int cell_bank = cell == 0 ? bank : 1 - bank;
      taken_[ring(y + 1)][static_cast<size_t>(cell_bank)][static_cast<size_t>(cls)] += 1;
      egress_[static_cast<size_t>(cls)].push_back(EgressCell{cell_bank, issues_.size() - 1, false});
    }
  }

  // Committed state from cycle n-1 to cycle n: the header checks, issue, enqueue notices, stamp
  // loads, sweep and flushes of cycle n-1, in the order the specification applies them
  void advance(int64_t n) {
    const int64_t m = n - 1;
    const int64_t slot = m / 8;
    const int phase = static_cast<int>(m % 8);
    for (size_t index = 0; index < queues_.size(); ++index) {
      Queue& q = queues_[index];
      if (!q.watched) continue;
      const int cls = static_cast<int>(index % kClasses);

      // Header check in t0+1 gives the bank, and the notice follows in W+1
      for (Cell& cell : q.cells) {
        const auto it = env_.expected.find(cell.id);
        if (it == env_.expected.end()) continue;
        env_.check(cell.bank >= 0 || it->second.first_beat_cycle < 0 || it->second.first_beat_cycle + 1 >= m,
                   "the watch missed the header check of cell " + std::to_string(cell.id));
        if (cell.bank < 0 && it->second.first_beat_cycle >= 0 && it->second.first_beat_cycle + 1 == m) {
          cell.bank = q.stored == 0 ? 0 : 1 - q.last_bank;
          q.last_bank = cell.bank;
          ++q.stored;
        }
        if (cell.linked < 0 && it->second.last_beat_cycle != 0) {
          const int64_t t = static_cast<int64_t>(it->second.last_beat_cycle);
          cell.linked = (t % 2 ? t + 1 : t + 2) + 1;
        }
      }

      // Issue of cycle m, and the sweep of phase p for class p from the state of cycle m, which
      // skips a queue that an issue moved in phase 0 of the slot
      int count = 0;
      for (const auto& [moved, cells] : moves_) count += moved == index ? cells : 0;
      const bool sweep = phase == cls && q.cocc >= 1 &&
                         ((slot - q.stamp) % 1024 + 1024) % 1024 >= std::max(config_.age_limit, 1) &&
                         q.moved_slot != slot && count == 0;
      if (count > 0) {
        for (int k = 0; k < count; ++k) q.cells.pop_front();
        q.cocc -= count;
        if (count % 2) q.head_bank ^= 1;
        q.promoted = false;
        q.moved_slot = slot;
        leaves_.push_back(Leave{m + 1, index, count});
        if (q.cocc >= 1) {
          q.stamp_load = m + 3;
          q.head_slot = std::max(q.cells.front().linked / 8, slot);
        }
      }

      // Enqueue notices of cycle m, which a flush of the input suppresses
      if (!flushing(static_cast<int>(index / kClasses), m)) {
        for (const Cell& cell : q.cells) {
          if (cell.linked != m) continue;
          if (q.cocc == 0) {
            q.head_bank = cell.bank;
            q.stamp = m / 8;
            q.head_slot = std::max(q.stamp, q.moved_slot);
          }
          ++q.cocc;
        }
      }
      if (q.stamp_load == m) {
        q.stamp = q.cells.front().linked / 8;
        q.stamp_load = -1;
      }
      if (sweep) q.promoted = true;
    }
    moves_.clear();

    // Cells that left the input buffer at the end of cycle m
    for (auto it = leaves_.begin(); it != leaves_.end();) {
      if (it->cycle == m) {
        queues_[it->queue].stored -= it->count;
        it = leaves_.erase(it);
      } else {
        ++it;
      }
    }

    // A flush resets the committed state of the input at the end of D and its buffer by D+7
    for (int input = 0; input < env_.num_ports; ++input) {
      if (flush_start_[static_cast<size_t>(input)] != m) continue;
      for (int c = 0; c < kClasses; ++c) {
        Queue& q = queue(input, c);
        const bool watched = q.watched;
        const int served = q.served;
        q = Queue{};
        q.watched = watched;
        q.served = served;
      }
      round_robin_[static_cast<size_t>(input)] = 0;
      leaves_.erase(std::remove_if(leaves_.begin(), leaves_.end(),
                                   [&](const Leave& leave) {
                                     return static_cast<int>(leave.queue / kClasses) == input;
                                   }),
                    leaves_.end());
    }
  }

  // Credits in use in cycle n, and the first cycle of each open turn with a credit it can take
  void count_credits(int64_t n) {
    const size_t slot = ring(n);
    for (size_t e = 0; e < kBanks; ++e) {
      int total = 0;
      for (size_t c = 0; c < kClasses; ++c) {
        const int used = state(n - 1).used[e][c] + taken_[slot][e][c] - returned_[slot][e][c];
        state(n).used[e][c] = used;
        total += used;
        env_.check(used >= 0 && used <= reserve_[c] + pool_,
                   "the watch counts " + std::to_string(used) + " credits of class " + std::to_string(c) +
                       " in use in bank " + std::to_string(e) + " of output " + std::to_string(config_.output));
      }
      env_.check(total <= kBankCells, "the watch counts more credits in use than the bank holds");
    }
    taken_[slot] = {};
    returned_[slot] = {};
    for (int c = 0; c < kClasses; ++c) {
      const ClassTurn& turn = state(n).owner[static_cast<size_t>(c)];
      const int bank = queue(turn.input, c).head_bank;
      state(n).owner_bank[static_cast<size_t>(c)] = bank;
      const int open = open_turn_[static_cast<size_t>(c)];
      if (open >= 0 && turns_[static_cast<size_t>(open)].credit < 0 && ct(n, bank, c)) {
        turns_[static_cast<size_t>(open)].credit = n;
      }
    }
  }

  // O and K at the end of cycle n from the contenders and waiting classes of cycle n
  void step_turns(int64_t n) {
    const CycleState& now = state(n);
    std::array<ClassTurn, kClasses> owners{};
    for (int c = 0; c < kClasses; ++c) {
      const ClassTurn held = now.owner[static_cast<size_t>(c)];
      const bool owner_contends = held.valid && contends(held.input, c, n);
      ClassTurn next = held;
      if (!owner_contends) {
        next.valid = false;
        for (int step = 1; step <= env_.num_ports && !next.valid; ++step) {
          const int input = (held.input + step) % env_.num_ports;
          if (contends(input, c, n)) next = ClassTurn{input, true};
        }
      }
      owners[static_cast<size_t>(c)] = next;

      // A turn ends in the last cycle its owner contends, unless its issue or a flush ended it
      int& open = open_turn_[static_cast<size_t>(c)];
      if (held.valid && !owner_contends && open >= 0) {
        turns_[static_cast<size_t>(open)].end = n;
        open = -1;
      }
      if (next.valid && !owner_contends) {
        turns_.push_back(TurnRecord{next.input, c, n + 1});
        open = static_cast<int>(turns_.size() - 1);
      }
    }

    std::array<PoolTurn, kBanks> pools{};
    for (int e = 0; e < kBanks; ++e) {
      auto waits = [&](int cls) {
        const ClassTurn& turn = now.owner[static_cast<size_t>(cls)];
        return turn.valid && contends(turn.input, cls, n) && queue(turn.input, cls).head_bank == e;
      };
      const PoolTurn held = now.pool[static_cast<size_t>(e)];
      PoolTurn next = held;
      if (!(held.valid && waits(held.cls))) {
        next.valid = false;
        for (int step = 1; step <= kClasses && !next.valid; ++step) {
          const int cls = (held.cls + step) % kClasses;
          if (waits(cls)) next = PoolTurn{cls, true};
        }
      }
      pools[static_cast<size_t>(e)] = next;
    }
    state(n + 1).owner = owners;
    state(n + 1).pool = pools;
  }

  Env& env_;
  Config config_;
  std::array<int, kClasses> reserve_{};
  int pool_ = 0;
  std::array<bool, kClasses> funded_{};
  std::vector<Queue> queues_;
  std::vector<int> round_robin_;
  std::vector<int64_t> flush_start_;
  std::array<CycleState, kRing> ring_{};
  std::array<BankCounts, kRing> taken_{};
  std::array<BankCounts, kRing> returned_{};
  std::array<std::deque<EgressCell>, kClasses> egress_{};
  std::vector<std::pair<size_t, int>> moves_;
  std::vector<Leave> leaves_;
  std::array<int, kClasses> open_turn_{-1, -1, -1, -1};
  std::function<bool(int64_t)> open_;
  size_t flushes_seen_ = 0;
  size_t output_flushes_seen_ = 0;
  int beat_ = 0;
  int departing_ = 0;
  std::vector<Issue> issues_;
  std::vector<TurnRecord> turns_;
  int withheld_ = 0;
};

// Both turns of an output in the model, as its next cycle starts with them
struct ModelTurns {
  std::array<TurnWatch::ClassTurn, kClasses> owner{};
  std::array<TurnWatch::PoolTurn, TurnWatch::kBanks> pool{};
};

ModelTurns model_turns(const Env& env, int output) {
  ModelTurns turns;
  for (int c = 0; c < kClasses; ++c) {
    const emb::Turn turn = env.model().turn(output, c);
    env.check(turn.cls == c, "the model's credit turn of class " + std::to_string(c) + " names class " +
                                 std::to_string(turn.cls));
    turns.owner[static_cast<size_t>(c)] = {turn.input, turn.valid};
  }
  for (int e = 0; e < TurnWatch::kBanks; ++e) {
    const emb::PoolTurn pool = env.model().pool_turn(output, e);
    turns.pool[static_cast<size_t>(e)] = {pool.cls, pool.valid};
  }
  return turns;
}

// Check that the model's turns for the next cycle are the watch's
void compare_turns(Env& env, const TurnWatch& watch, const ModelTurns& model) {
  for (int c = 0; c < kClasses; ++c) {
    const TurnWatch::ClassTurn want = watch.next_owner(c);
    const TurnWatch::ClassTurn seen = model.owner[static_cast<size_t>(c)];
    if (seen == want) continue;
    auto name = [](const TurnWatch::ClassTurn& turn) {
      return turn.valid ? "input " + std::to_string(turn.input) : std::string("free");
    };
    env.fail("the model's credit turn of class " + std::to_string(c) + " for the next cycle is " + name(seen) +
             ", the watch gives " + name(want));
  }
  for (int e = 0; e < TurnWatch::kBanks; ++e) {
    const TurnWatch::PoolTurn want = watch.next_pool_turn(e);
    const TurnWatch::PoolTurn seen = model.pool[static_cast<size_t>(e)];
    if (seen == want) continue;
    auto name = [](const TurnWatch::PoolTurn& turn) {
      return turn.valid ? "class " + std::to_string(turn.cls) : std::string("free");
    };
    env.fail("the model's pool turn of bank " + std::to_string(e) + " for the next cycle is " + name(seen) +
             ", the watch gives " + name(want));
  }
}

// Run the watch in every cycle and compare the model's turns of the watched output with it
void follow(Env& env, TurnWatch& watch) {
  env.on_cycle = [&env, &watch](const emb::CycleOut& out) {
    watch.observe(out);
    compare_turns(env, watch, model_turns(env, watch.output()));
  };
}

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
    follow(env, watch);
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
  follow(env, watch);
  watch.send(waiting);
  env.run_until([&] { return watch.served(waiting) == 1; }, 8 * 40, "the issue of the cell that holds the credit");
  watch.send(owner);
  env.run_until([&] { return watch.owner(kTurnClass).valid && watch.owner(kTurnClass).input == owner; }, 8 * 40,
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
  follow(env, watch);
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
  follow(env, watch);
  keep_queued(env, watch, inputs, env.cycle() / 8 + 100);

  // Stop the output while the cell just issued holds the credit, and wait for the turn to pass
  const int64_t issued = stop_on_issue(env, watch, kTurnOutput);
  const int served = watch.issues().back().input;
  env.run(16);
  const TurnWatch::ClassTurn owner = watch.owner(kTurnClass);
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
  const TurnWatch::ClassTurn next = watch.owner(kTurnClass);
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
  follow(env, watch);

  // Input 4's cell takes the credit and stays at the stopped output
  watch.send(4);
  env.run_until([&] { return watch.served(4) == 1; }, 8 * 40, "the issue of input 4's cell");
  env.run(8 * 4);

  // Input 3 is promoted alone and takes the turn, then inputs 1 and 2 are promoted
  watch.send(3);
  env.run_until([&] { return watch.owner(kTurnClass).valid && watch.owner(kTurnClass).input == 3; }, 8 * 40, "input 3 to own the turn");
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
  env.run_until([&] { return watch.owner(kTurnClass).valid && watch.owner(kTurnClass).input == 3; }, 8 * 40, "input 3 to own the turn");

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
  follow(env, watch);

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
  config.thresholds = {1, 2};
  TurnWatch watch(env, config);
  watch.set_open(periodic(kTreadyPeriodSlots, 1, 0));
  follow(env, watch);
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
  watch.check_bounds(f_slots, scarce_bound(env, static_cast<int>(kSharedAgeLimit), f_slots), "shared pool", 8 * first, 2);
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
    const ModelTurns model = model_turns(env, kTurnOutput);
    env.check(!model.owner[kUnfundedClass].valid,
              "the model gives the turn of class 1 at output 5 to input " +
                  std::to_string(model.owner[kUnfundedClass].input) + ", though the class has no credit");
    compare_turns(env, watch, model);
    const TurnWatch::ClassTurn expected = watch.next_owner(kTurnClass);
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

namespace {

// Output 5 with a promoted owner whose class can take no credit, beside two inputs that keep one
// cell of another class queued for the output. Cycles are counted from the end of reset.
struct HeldOwnerCase {
  std::string what;
  uint32_t reserve = 0;
  int cls = 0;                 // class of the cells of inputs 1 and 2
  int64_t start = 0;           // first cycle in which inputs 1 and 2 keep a cell queued
  int64_t onset = 0;           // cycle from which the owner without a credit and inputs 1 and 2 all wait
  int open_slots = 1;          // slots of every eight in which output 5 takes beats
  int held = 1;                // cells that can leave ahead of the last credit the class waits for
  bool alternate = false;      // one credit at a time, so that inputs 1 and 2 take turns exactly
  std::vector<WatchedQueue> queues;
  std::function<bool(int64_t)> open;
  std::function<void(Env&, TurnWatch&, int64_t)> stimulus;  // called before each cycle
};

constexpr int kHeldAgeLimit = 2;
constexpr std::array<int, 2> kHeldInputs = {1, 2};

// Run a held-owner case and judge the service of inputs 1 and 2 by the bound under scarce
// credits. With two contending inputs of the class, a head waits at most for the turn of the
// other input and then its own, and each turn of O[5][c] ends within four spells of F + 4P + 3
// slots, so each head is issued within age limit + 1 + 2 * 4 * (F + 4P + 3) slots. The run goes
// one tready period past that bound from the onset, so that an input left unserved fails it.
void run_held_owner(Env& env, const HeldOwnerCase& test) {
  const int64_t f_slots = f_bound(kTreadyPeriodSlots, test.open_slots, test.held);
  const int64_t per_turn = 4 * turn_bound(env, f_slots);
  const int64_t wait_limit = kHeldAgeLimit + 1 + 2 * per_turn;
  const int64_t end_slot = test.onset / 8 + wait_limit + kTreadyPeriodSlots;
  const uint32_t judged = 1u << test.cls;
  say("%s: F at most %lld slots, a turn within 4 * (F + 4P + 3) = %lld slots, each head of inputs 1 and 2 within "
      "%lld slots, run to slot %lld",
      test.what.c_str(), static_cast<long long>(f_slots), static_cast<long long>(per_turn),
      static_cast<long long>(wait_limit), static_cast<long long>(end_slot));

  // Write the age limit and reserves and commit them in cycles 0 to 5, so that they are active
  // from cycle 8
  env.reset();
  env.post_write(reg::kAgeLimit, kHeldAgeLimit);
  env.post_write(reg::kCreditReserve, test.reserve);
  env.post_write(reg::kCtrl, 1);
  TurnWatch::Config config{kTurnOutput, kHeldAgeLimit, test.reserve, test.queues};
  config.thresholds = {1, 2};
  TurnWatch watch(env, config);
  watch.set_open(test.open);
  follow(env, watch);

  // Drive the case, keep inputs 1 and 2 queued and fail as soon as a head outwaits the bound
  while (env.cycle() < 8 * end_slot) {
    const int64_t next = env.cycle() + 1;
    if (next == 8) {
      env.check(!env.writes_posted() && env.last_setup() == 4,
                "the commit write was not set up in cycle 4, so the settings are not active from cycle 8");
    }
    test.stimulus(env, watch, next);
    if (next >= test.start) {
      for (int input : kHeldInputs) {
        if (!watch.waiting(input, test.cls)) watch.send(input, test.cls);
      }
    }
    env.step();
    if (env.cycle() % 8 != 0) continue;
    for (int input : kHeldInputs) {
      const int64_t wait = watch.head_wait(input, test.cls);
      env.check(wait <= wait_limit, test.what + ": the head of input " + std::to_string(input) + " has waited " +
                                        std::to_string(wait) + " slots, beyond the bound of " +
                                        std::to_string(wait_limit));
    }
    if (env.cycle() > 0 && env.cycle() % (8 * 200) == 0) {
      say("slot %lld: inputs 1 and 2 issued %d and %d cells of class %d, worst head wait %lld slots",
          static_cast<long long>(env.cycle() / 8), watch.served(1, test.cls), watch.served(2, test.cls), test.cls,
          static_cast<long long>(watch.worst_wait(0, judged)));
    }
  }

  // Judge the issues of inputs 1 and 2 from the onset
  std::array<int, 2> cells{};
  std::vector<int> order;
  for (const TurnWatch::Issue& issue : watch.issues()) {
    if (issue.multicast || issue.cls != test.cls || issue.cycle < test.onset) continue;
    const size_t k = issue.input == kHeldInputs[0] ? 0 : 1;
    cells[k] += issue.count;
    order.push_back(issue.input);
  }
  const int last_credit = watch.count(
      [&](const TurnWatch::Issue& issue) { return issue.cls == test.cls && !issue.room_for_two; }, test.onset);
  int open_slots = 0;
  for (int64_t slot = test.onset / 8; slot < end_slot; ++slot) open_slots += test.open(8 * slot);
  say("from cycle %lld: input 1 %d cells, input 2 %d cells, %d by the last credit, %d open slots, %d withheld "
      "matches, worst turn %lld slots, worst F %lld, worst head wait %lld",
      static_cast<long long>(test.onset), cells[0], cells[1], last_credit, open_slots, watch.withheld(),
      static_cast<long long>(watch.worst_turn(0, judged)), static_cast<long long>(watch.worst_f(0, judged)),
      static_cast<long long>(watch.worst_wait(0, judged)));
  for (size_t k = 0; k < 2; ++k) {
    env.check(cells[k] > 0, test.what + ": input " + std::to_string(kHeldInputs[k]) + " was not served after cycle " +
                                std::to_string(test.onset));
    env.check(3 * cells[k] >= cells[0] + cells[1], test.what + ": input " + std::to_string(kHeldInputs[k]) + " got " +
                                                       std::to_string(cells[k]) + " of " +
                                                       std::to_string(cells[0] + cells[1]) + " cells, below a third");
  }
  env.check(cells[0] + cells[1] >= open_slots - 4, test.what + ": output 5 took " +
                                                       std::to_string(cells[0] + cells[1]) + " cells of inputs 1 and 2 in " +
                                                       std::to_string(open_slots) +
                                                       " open slots, so credits were not scarce");
  env.check(last_credit > 0, test.what + ": no issue took the last credit of class " + std::to_string(test.cls) +
                                 ", so the turn was never needed");
  if (test.alternate) {
    for (size_t k = 2; k < order.size(); ++k) {
      env.check(order[k] != order[k - 1], test.what + ": issue " + std::to_string(k) + " of class " +
                                              std::to_string(test.cls) + " from cycle " + std::to_string(test.onset) +
                                              " went to input " + std::to_string(order[k]) + " again, the turn passes "
                                              "to the other input");
    }
  }
  watch.check_bounds(f_slots, wait_limit, test.what, 0, 4, judged);

  // The settings were the active ones throughout
  const uint32_t reserve = env.apb_read(reg::kCreditReserve + reg::kActive);
  const uint32_t age_limit = env.apb_read(reg::kAgeLimit + reg::kActive);
  env.check(reserve == test.reserve && age_limit == kHeldAgeLimit,
            "the active CREDIT_RESERVE and AGE_LIMIT read " + std::to_string(reserve) + " and " + std::to_string(age_limit) +
                ", not the committed values " + std::to_string(test.reserve) + " and 2");

  // Lift the pauses and drain, with the watch still checking every issue
  env.egress_xoff[kTurnOutput] = 0;
  watch.set_open([](int64_t) { return true; });
  finish(env, 40000);
  env.on_cycle = nullptr;
}

}  // namespace

// Class 0 keeps 60 credits, class 2 one, classes 1 and 3 none, and the pool is three per bank.
// Output 5 stops taking beats in cycle 8, when input 4 sends two class 0 cells that fill its
// transmit buffer. From cycle 208 input 4's six class 3 cells take the pool of both banks, and
// class 3 is paused at the egress from cycle 808. Input 0's two class 1 cells of cycle 848 can
// then take no credit, and their promoted queue holds O[5][1] and the pool turn of bank 0 for
// good. From cycle 1048 the output takes one cell in every eight slots, and inputs 1 and 2 each
// keep a class 2 cell queued, whose heads are all in bank 0. Class 2's one credit must go to
// inputs 1 and 2 in turn. F is at most 29 slots (the class 2 cell and the two class 0 cells ahead
// of it), so a head waits at most 515 slots at 8 ports and 1,283 at 32.
void test_turn_owner_pool_paused(Env& env) {
  HeldOwnerCase test;
  test.what = "owner pool paused";
  test.reserve = 0x0001003C;
  test.cls = 2;
  test.start = 1048;
  test.onset = 1048;
  test.open_slots = 1;
  test.held = 3;
  test.alternate = true;
  test.queues = {{4, 0}, {4, 3}, {0, 1}, {1, 2}, {2, 2}};
  test.open = [](int64_t n) { return n < 8 || (n >= 1048 && (n + 48) % 64 < 8); };
  test.stimulus = [](Env& env, TurnWatch& watch, int64_t n) {
    if (n == 8) {
      for (int k = 0; k < 2; ++k) watch.send(4, 0);
    }
    if (n == 208) {
      for (int k = 0; k < 6; ++k) watch.send(4, 3);
    }
    if (n == 808) env.egress_xoff[kTurnOutput] = 1u << 3;
    if (n == 848) {
      for (int k = 0; k < 2; ++k) watch.send(0, 1);
    }
    if (n == 1048) {
      env.check(watch.promoted(0, 1) && watch.committed(0, 1) == 2 && watch.owner(1).valid && watch.owner(1).input == 0,
                "input 0's class 1 queue does not own the turn of its class with two cells, so the case was not "
                "reached");
      env.check(watch.in_use(3, 0) == 3 && watch.in_use(3, 1) == 3 && !watch.credit_free(1, 0),
                "class 3 does not hold the pool of both banks, so the case was not reached");
    }
  };
  run_held_owner(env, test);
}

// Class 0 keeps one credit, class 1 29, class 2 30 and class 3 four, with no pool, and every class
// is strict with class 3 highest. From cycle 8 output 5 takes beats in two slots of every eight
// at 8 ports and one at 32, and inputs 1 and 2 each keep a class 3 cell queued, whose heads are
// all in bank 0. In cycle 808 input 0 sends three class 0 cells. The first two take class 0's
// credit of each bank and wait at the egress behind class 3, and the third is promoted and holds
// O[5][0] without a credit. Class 3's freed credits must go to inputs 1 and 2 in turn. F is at
// most 29 slots at 8 ports and 53 at 32 (four class 3 cells and two class 0 cells that can sit in
// the transmit buffer), so a head waits at most 515 slots at 8 ports and 1,475 at 32.
void run_strict_wait(Env& env, bool one_window) {
  const bool wide = one_window || env.num_ports >= 32;
  HeldOwnerCase test;
  test.what = one_window ? "owner strict wait, one window" : "owner strict wait";
  test.reserve = 0x041E1D01;
  test.cls = 3;
  test.start = 8;
  test.onset = 808;
  test.open_slots = wide ? 1 : 2;
  test.held = 6;
  test.queues = {{0, 0}, {1, 3}, {2, 3}};
  if (wide) {
    test.open = [](int64_t n) { return n < 8 || (n + 32) % 64 < 8; };
  } else {
    test.open = [](int64_t n) { return n < 8 || (n + 24) % 64 < 8 || (n + 16) % 64 < 8; };
  }
  int64_t stuck = -1;
  test.stimulus = [&stuck](Env& env, TurnWatch& watch, int64_t n) {
    if (n == 808) {
      for (int k = 0; k < 3; ++k) watch.send(0, 0);
    }
    if (stuck < 0 && n > 808 && watch.served(0, 0) == 2 && watch.promoted(0, 0) && watch.owner(0).valid &&
        watch.owner(0).input == 0 && !watch.credit_free(0, watch.head_bank(0, 0))) {
      stuck = n;
      say("cycle %lld: input 0's third class 0 cell is promoted and owns the turn of its class without a credit",
          static_cast<long long>(n));
    }
    if (n == 808 + 8 * 100) {
      env.check(stuck >= 0, "input 0's third class 0 cell never owned the turn of its class without a credit, so the "
                            "case was not reached");
    }
  };
  run_held_owner(env, test);
}

void test_turn_owner_strict_wait(Env& env) { run_strict_wait(env, false); }

// As turn_owner_strict_wait with output 5 open in one slot of every eight on every build. At 8
// ports the two open slots of turn_owner_strict_wait free two credits 16 cycles apart, which
// the two inputs can share without any turn, and one open slot makes them compete for every
// credit.
void test_turn_owner_strict_one_window(Env& env) { run_strict_wait(env, true); }

}  // namespace tb
