// Top-level tests of known faults

#include <algorithm>
#include <array>
#include <cstdint>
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

}  // namespace tb
