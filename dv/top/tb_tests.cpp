// Top-level tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <numeric>
#include <unordered_map>

#include "emb_cioq_regs.h"
#include "tb_env.h"
#include "tb_tests_cov.h"
#include "tb_tests_turn.h"

namespace tb {

namespace {

constexpr int kZeroLoadRequirement = 56;
constexpr double kThroughputRequirement = 0.99;
constexpr double kLatencyRatioRequirement = 1.5;

// Print a target figure, keep it for the summary file and fail the run on a miss. A figure taken
// for information is printed against the same requirement and never fails the run.
void report_target(Env& env, const std::string& name, const std::string& value, const std::string& requirement,
                   bool met, bool enforce = true) {
  std::string line = std::string(enforce ? "TARGET " : "INFO ") + name + ": " + value + " (requirement " +
                     requirement + ") " + (met ? "MET" : "MISSED");
  std::printf("  %s\n", line.c_str());
  std::fflush(stdout);
  if (!env.options.targets_out.empty()) {
    std::ofstream file(env.options.targets_out, std::ios::app);
    file << line << "\n";
  }
  if (enforce) env.check(met, "target missed: " + name + " is " + value + ", requirement " + requirement);
}

int pick(Env& env, int low, int high) {
  static std::mt19937_64 rng;
  static bool seeded = false;
  if (!seeded) {
    rng.seed(mix64(env.options.seed));
    seeded = true;
  }
  return low + static_cast<int>(rng() % static_cast<uint64_t>(high - low + 1));
}

// Check that a run without planted errors flushed nothing. The harness passes every flush that
// the core starts on to the model, so lockstep alone would not catch one.
void check_no_flush(Env& env) {
  env.check(env.flushes.empty() && env.output_flushes.empty() && env.lost_cells == 0,
            "a flush started or a cell was lost in a run without planted errors");
  say("no flush, no cell lost");
}

// Assert reset for the given cycles, then read one register while watching the first cycle
// after reset. Every port must accept a beat in that cycle and the read must be served from it.
// The watcher replaces on_cycle and is removed before returning.
uint32_t read_after_reset(Env& env, int cycles, uint16_t addr) {
  bool all_ready = false;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (env.cycle() != 0) return;
    all_ready = true;
    for (int p = 0; p < env.num_ports; ++p) all_ready = all_ready && out.port[p].s_tready;
  };
  env.reset(cycles);
  bool error = true;
  const uint32_t value = env.apb_read(addr, &error);
  env.on_cycle = nullptr;
  env.check(!error && env.cycle() == 1, "the first read after reset not served in cycles 0 and 1");
  env.check(all_ready, "a port did not accept a beat in the first cycle after reset");
  return value;
}

TrafficConfig traffic(Pattern pattern, double load, bool all_classes) {
  TrafficConfig config;
  config.pattern = pattern;
  config.load = load;
  if (all_classes) config.class_weight = {1, 1, 1, 1};
  return config;
}

int slots_or(const Env& env, int value) { return env.options.slots > 0 ? env.options.slots : value; }

uint32_t port_mask(int num_ports) { return num_ports >= 32 ? 0xFFFFFFFFu : (1u << num_ports) - 1; }

// Band weight

constexpr uint32_t kOccupancy = 0;
constexpr uint32_t kWait = 1;
constexpr std::array<uint32_t, 4> kResetWaitThresholds = {0, 4, 16, 48};

// Write the band weight and the four wait thresholds into the shadow set
void write_weight(Env& env, uint32_t weight, const std::array<uint32_t, 4>& wait_thresholds) {
  env.check(!env.apb_write(reg::kWeight, weight), "WEIGHT write failed");
  for (int k = 0; k < 4; ++k) {
    env.check(!env.apb_write(static_cast<uint16_t>(reg::kWaitThresh0 + 4 * k), wait_thresholds[k]),
              "WAIT_THRESH" + std::to_string(k) + " write failed");
  }
}

// Commit a weight and its wait thresholds, and check the active copies
void set_weight(Env& env, uint32_t weight, const std::array<uint32_t, 4>& wait_thresholds = kResetWaitThresholds) {
  write_weight(env, weight, wait_thresholds);
  env.commit();
  env.check(env.apb_read(reg::kWeight + reg::kActive) == weight, "active WEIGHT differs from the committed value");
  for (int k = 0; k < 4; ++k) {
    env.check(env.apb_read(static_cast<uint16_t>(reg::kWaitThresh0 + 4 * k + reg::kActive)) == wait_thresholds[k],
              "active WAIT_THRESH" + std::to_string(k) + " differs from the committed value");
  }
  say("%s weight active, wait thresholds %u, %u, %u and %u slots", weight == kWait ? "wait" : "occupancy",
      wait_thresholds[0], wait_thresholds[1], wait_thresholds[2], wait_thresholds[3]);
}

// Directed tests

void test_single_cell(Env& env) {
  env.reset();
  env.send(3, 7 % env.num_ports, 1);
  env.drain(2000);
  env.check(env.deliveries.size() == 1, "expected one delivered cell");
  const Delivery& delivery = env.deliveries[0];
  say("cell delivered, latency %llu cycles",
      static_cast<unsigned long long>(delivery.first_beat_cycle - delivery.last_beat_cycle));
  env.check_drop_counters();
}

void test_zero_load_latency(Env& env) {
  env.reset();
  uint64_t worst = 0;
  int ports[4][2] = {{0, 1}, {5, 5}, {env.num_ports - 1, 0}, {12 % env.num_ports, 30 % env.num_ports}};
  for (auto& pair : ports) {
    for (int phase = 0; phase < 8; ++phase) {
      // Start beat 0 one cycle after the wanted last-beat phase
      env.run(40);
      env.run_to_phase((phase + 1) % 8);
      size_t before = env.deliveries.size();
      env.send(pair[0], pair[1], phase % 4);
      env.run_until([&] { return env.deliveries.size() > before; }, 400, "the zero-load cell");
      const Delivery& delivery = env.deliveries.back();
      uint64_t latency = delivery.first_beat_cycle - delivery.last_beat_cycle;
      uint64_t expected = emb::zero_load_latency(delivery.last_beat_cycle);
      say("input %d output %d last beat phase %llu: latency %llu, model %llu", pair[0], pair[1],
          static_cast<unsigned long long>(delivery.last_beat_cycle % 8), static_cast<unsigned long long>(latency),
          static_cast<unsigned long long>(expected));
      env.check(delivery.last_beat_cycle % 8 == static_cast<uint64_t>(phase), "cell did not end on the planned phase");
      env.check(latency == expected, "latency differs from the model's zero-load latency");
      env.check(latency >= 46 && latency <= 53, "latency outside the specified 46 to 53 cycles");
      worst = std::max(worst, latency);
    }
  }
  report_target(env, "zero-load latency, worst phase", std::to_string(worst) + " cycles",
                "at most " + std::to_string(kZeroLoadRequirement), worst <= kZeroLoadRequirement);
  finish(env);
}

void test_pair_in_order(Env& env) {
  env.reset();
  int input = 5;
  int output = 9 % env.num_ports;
  bool pair_seen = false;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (out.issue_valid && out.issue[input].count == 2) pair_seen = true;
  };
  for (int n = 0; n < 6; ++n) env.send(input, output, 2);
  finish(env);
  env.check(pair_seen, "no two-cell transfer was issued for the queue");
  say("two-cell transfer seen, six cells in order");
}

void test_burst_empty_queue(Env& env) {
  env.reset();
  for (int n = 0; n < 32; ++n) env.send(2, 4, 0);
  finish(env);
  env.check(env.deliveries.size() == 32, "burst not fully delivered");
}

void test_burst_framing_error(Env& env) {
  env.reset();
  for (int n = 0; n < 32; ++n) {
    if (n == 5) env.send(2, 4, 0, CellKind::kShort, 3);
    if (n == 11) env.send(2, 4, 0, CellKind::kLong, 2);
    if (n == 17) env.send(2, 4, 0, CellKind::kShort, 1);
    if (n == 23) env.send(2, 4, 0, CellKind::kShort, 7);
    env.send(2, 4, 0);
  }
  finish(env);
  env.check(env.deliveries.size() == 32, "burst not fully delivered");
}

void test_header_errors(Env& env) {
  env.reset();
  const CellKind kinds[] = {CellKind::kCrc, CellKind::kDest, CellKind::kMulticast, CellKind::kShort, CellKind::kLong};
  for (int round = 0; round < 4; ++round) {
    for (int p = 0; p < env.num_ports; p += 3) {
      CellKind kind = kinds[(p + round) % 5];
      env.send(p, (p + round) % env.num_ports, round % 4, kind, kind == CellKind::kShort ? 1 + (p % 7) : 0);
      env.send(p, (p + 1) % env.num_ports, round % 4);
    }
  }
  finish(env);
}

void test_ingress_gaps(Env& env) {
  env.reset();
  env.gap_probability = 0.3;
  env.gap_max = 40;
  env.start_traffic(traffic(Pattern::kUniform, 0.5, true), env.options.seed);
  env.run(8 * slots_or(env, 300));
  finish(env);
}

void test_egress_stalls(Env& env) {
  env.reset();
  env.backpressure = 0.2;
  env.stall_max = 12;
  env.start_traffic(traffic(Pattern::kUniform, 0.6, true), env.options.seed);
  env.run(8 * slots_or(env, 300));
  finish(env);
}

void test_single_cell_two_engines(Env& env) {
  env.reset();
  int zero = 0;
  int moved = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid || !out.issue[1].matched || out.issue[1].output != 2) return;
    if (out.issue[1].count == 0) ++zero;
    moved += out.issue[1].count;
  };
  env.send(1, 2, 0);
  finish(env, 2000);
  say("matches of the queue: %d moved one cell, %d moved nothing (equal to the model's)", moved, zero);
  env.check(moved == 1, "the single-cell queue moved " + std::to_string(moved) + " cells");
}

void test_one_credit_left(Env& env) {
  env.reset();
  int output = 6;

  // Leave class 1 one credit per egress bank and no shared pool
  env.check(!env.apb_write(reg::kCreditReserve, 0x0000013F), "CREDIT_RESERVE write failed");
  env.commit();
  env.check(env.apb_read(reg::kCreditReserve + reg::kActive) == 0x0000013F, "reserve not applied");

  // Hold a pair at a stopped egress, then let only its first cell go
  env.tready_force[output] = 0;
  env.send(1, output, 1);
  env.send(1, output, 1);
  env.run_until([&] { return env.issue_count[1][output] == 2; }, 400, "the first pair to issue");
  env.run(60);
  env.tready_force[output] = 1;
  env.run_until([&] { return env.deliveries.size() == 1; }, 200, "the first cell to leave");
  env.tready_force[output] = 0;

  // A two-cell queue now has a credit in its head bank only
  std::vector<emb::Xfer> issues;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (out.issue_valid && out.issue[2].count > 0) issues.push_back(out.issue[2]);
  };
  env.send(2, output, 1);
  env.send(2, output, 1);
  env.run(300);
  env.check(!issues.empty(), "the two-cell queue moved nothing while its head bank had a credit");
  env.check(issues[0].count == 1 && issues[0].head_bank == 0, "first transfer was not the head cell alone");
  say("head moved alone from bank %d", issues[0].head_bank);
  env.tready_force[output] = -1;
  finish(env);
  env.check(issues.size() == 2 && issues[1].count == 1 && issues[1].head_bank == 1,
            "second cell did not follow from bank 1");
}

void test_two_cell_no_arrivals(Env& env) {
  env.reset();
  int zero = 0;
  int moved = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid || !out.issue[0].matched || out.issue[0].output != 3) return;
    if (out.issue[0].count == 0) ++zero;
    moved += out.issue[0].count;
  };
  env.send(0, 3, 3);
  env.send(0, 3, 3);
  finish(env, 2000);
  say("two-cell queue: %d cells moved, %d zero-count matches (equal to the model's)", moved, zero);
  env.check(moved == 2, "queue did not move exactly two cells");
}

void test_isolated_cells(Env& env) {
  env.reset();
  int output = 5;
  int cells = slots_or(env, 2000);
  for (int n = 0; n < cells; ++n) {
    env.send(pick(env, 0, env.num_ports - 1), output, pick(env, 0, 3));
    env.run(pick(env, 16, 48));
    if (n % 500 == 499) say("%d isolated cells sent", n + 1);
  }
  env.drain(4000);
  env.run(2000);

  // Fill every bank again, so that a leaked credit would show as a stuck cell
  for (int n = 0; n < 160; ++n) env.send(n % env.num_ports, output, 0);
  finish(env);
}

void test_pause_high_class(Env& env) {
  env.reset();
  int output = 8 % env.num_ports;
  env.watchdog_cycles = 0;
  env.egress_xoff[output] = 1 << 2;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid || !env.egress_xoff[output]) return;
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.count > 0 && xfer.output == output && xfer.cls == 2) env.fail("paused class 2 was issued");
    }
  };
  for (int n = 0; n < 20; ++n) {
    env.send(1, output, 2);
    env.send(1, output, 2);
    env.send(1, output, 0);
  }
  env.run(1200);
  int low = 0;
  for (const auto& delivery : env.deliveries) low += delivery.output == output;
  env.check(low == 20, "class 0 delivered " + std::to_string(low) + " of 20 cells beside a paused class 2");
  say("class 0 delivered in full while class 2 was paused");
  env.egress_xoff[output] = 0;
  finish(env);
}

// Inputs that send the held class 0 cells, and the first input after them that the tests use
struct PoolPorts {
  int holders;
  int first_sender;
};

PoolPorts pool_ports(const Env& env) {
  env.check(env.num_ports >= 4, "the pool tests need at least 4 ports");
  const int first_sender = env.num_ports >= 12 ? 9 : env.num_ports - 3;
  return {std::min(8, first_sender), first_sender};
}

// Fill an output's egress with 96 class 0 cells, more than class 0 may hold there, then pause
// class 0 at that output
void hold_class0(Env& env, int output) {
  env.watchdog_cycles = 0;
  env.tready_force[output] = 0;
  const int holders = pool_ports(env).holders;
  const int cells = (96 + holders - 1) / holders;
  for (int i = 0; i < holders; ++i) {
    for (int n = 0; n < cells; ++n) env.send(i, output, 0);
  }
  env.run(1500);
  uint64_t issued = 0;
  for (int i = 0; i < env.num_ports; ++i) issued += env.issue_count[i][output];
  say("class 0 holds %llu egress credits at output %d", static_cast<unsigned long long>(issued), output);
  env.egress_xoff[output] = 1;
  env.run(4);
  env.tready_force[output] = -1;
}

void test_paused_class_pool(Env& env) {
  env.reset();
  int output = 10 % env.num_ports;
  const PoolPorts ports = pool_ports(env);
  const int sender = ports.first_sender;
  hold_class0(env, output);
  size_t before = env.deliveries.size();
  for (int n = 0; n < 20; ++n) env.send(sender, output, 1);
  env.run_until(
      [&] {
        int flowing = 0;
        for (size_t k = before; k < env.deliveries.size(); ++k) flowing += env.deliveries[k].input == sender;
        return flowing == 20;
      },
      3000, "class 1 to flow beside the paused class 0");
  int class0 = 0;
  for (const auto& delivery : env.deliveries) class0 += delivery.input < ports.holders;
  env.check(class0 <= 2, "paused class 0 delivered " + std::to_string(class0) + " cells");
  say("class 1 delivered 20 cells, paused class 0 sent %d already started", class0);
  env.egress_xoff[output] = 0;
  finish(env);
}

void test_reserve_raise(Env& env) {
  env.reset();
  int output = 10 % env.num_ports;
  const int sender = pool_ports(env).first_sender;
  hold_class0(env, output);
  env.check(!env.apb_write(reg::kCreditReserve, 0x10101010), "CREDIT_RESERVE write failed");
  env.commit();
  for (int n = 0; n < 24; ++n) env.send(sender + n % 3, output, 1 + n % 3);
  env.run(1500);
  env.egress_xoff[output] = 0;
  finish(env);
}

// Return credits in every phase of the slot, with a queue waiting on them, and rewrite the
// reserves at random commits under egress backpressure. The credit check is registered, so a
// return in phase 7 or one cycle past a snapshot's horizon is seen a slot later; the model
// predicts every issue and departure of both parts.
void test_credit_check_horizon(Env& env) {
  env.reset();
  const int output = 5 % env.num_ports;
  const int holder = 1 % env.num_ports;
  const int waiter = 3 % env.num_ports;
  const int cls = 2;

  // Give class 2 one credit per egress bank and no shared pool
  env.check(!env.apb_write(reg::kCreditReserve, 0x15011515), "CREDIT_RESERVE write failed");
  env.commit();

  // Watch the returns of the held pair, one release phase per round
  std::array<bool, 8> return_phase{};
  uint64_t watched = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (env.tready_force[output] == 1 && out.port[output].m_tvalid && out.port[output].m_tlast) {
      return_phase[(env.cycle() + 1) % 8] = true;
      ++watched;
    }
  };
  for (int round = 0; round < 8; ++round) {
    const size_t delivered = env.deliveries.size();

    // Take both class 2 credits with a pair held at the stopped output
    env.tready_force[output] = 0;
    const uint64_t issued = env.issue_count[holder][output];
    env.send(holder, output, cls);
    env.send(holder, output, cls);
    env.run_until([&] { return env.issue_count[holder][output] == issued + 2; }, 600, "the held pair to issue");

    // Queue a pair that waits for those credits, then release the output in phase round
    env.send(waiter, output, cls);
    env.send(waiter, output, cls);
    env.run(80);
    env.run_to_phase(round);
    env.tready_force[output] = 1;
    env.run_until([&] { return env.deliveries.size() == delivered + 4; }, 600, "the waiting pair to leave");
  }
  env.on_cycle = nullptr;
  env.tready_force[output] = -1;
  int phases = 0;
  for (bool hit : return_phase) phases += hit;
  say("%llu credit returns of held cells, in %d of the 8 phases", static_cast<unsigned long long>(watched), phases);
  env.check(phases == 8, "held-cell credit returns reached only " + std::to_string(phases) + " phases");

  // Rewrite the reserves at random phases while credits bind, with and without a shared pool
  const uint32_t reserve_sets[] = {0x15011515, 0x01151515, 0x10101010, 0x3D010101, 0x08080808, 0x01010101};
  env.backpressure = 0.5;
  env.start_traffic(traffic(Pattern::kUniform, 0.9, true), env.options.seed);
  env.run(400);
  for (int round = 0; round < 16; ++round) {
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kCreditReserve, reserve_sets[pick(env, 0, 5)]), "CREDIT_RESERVE write failed");
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
    env.run(pick(env, 20, 90));
  }
  env.stop_traffic();
  env.backpressure = 0;
  finish(env);
  say("16 reserve commits under load applied as the model predicts");
}

// Write thresholds and caps, and the age limit when asked, at random phases under 70% uniform
// load, and commit each set at another random phase
void rewrite_under_load(Env& env, int rounds, bool age_limit, int longest_gap, bool fence = false) {
  env.reset();
  env.start_traffic(traffic(Pattern::kUniform, 0.7, true), env.options.seed);
  env.run(400);
  for (int round = 0; round < rounds; ++round) {
    int count = pick(env, 1, 4);
    int base = pick(env, 1, 3);
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kThreshCount, count), "THRESH_COUNT write failed");
    for (int k = 0; k < 4; ++k) {
      env.check(!env.apb_write(reg::kThresh0 + 4 * k, base + k * pick(env, 1, 3)), "THRESH write failed");
    }
    env.check(!env.apb_write(reg::kCaps, pick(env, 1, 4) | (pick(env, 2, 8) << 8)), "CAPS write failed");
    if (age_limit) env.check(!env.apb_write(reg::kAgeLimit, pick(env, 0, 12)), "AGE_LIMIT write failed");
    if (fence) env.check(!env.apb_write(reg::kPlaneFence, pick(env, 0, 2)), "PLANE_FENCE write failed");
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
    env.run(pick(env, 20, longest_gap));
  }
}

void test_threshold_rewrite(Env& env) {
  rewrite_under_load(env, 12, false, 120);
  say("12 commits of thresholds and caps applied under load");
  finish(env);
}

struct RegisterReset {
  uint16_t addr;
  uint32_t value;
};

// Reset values of the shadow set, from the register map
const RegisterReset kShadowResets[] = {{reg::kThreshCount, 2},
                                       {reg::kThresh0, 1},
                                       {reg::kThresh0 + 4, 2},
                                       {reg::kThresh0 + 8, 4},
                                       {reg::kThresh0 + 12, 8},
                                       {reg::kCaps, 0x0804},
                                       {reg::kAdmitShift, 0x3333},
                                       {reg::kCreditReserve, 0x08080808},
                                       {reg::kXoffLevel, 512},
                                       {reg::kXonLevel, 384},
                                       {reg::kAgeLimit, 64},
                                       {reg::kEgressMode, 0xF},
                                       {reg::kQuantum, 0x01010101},
                                       {reg::kPlaneFence, 0},
                                       {reg::kWeight, 0},
                                       {reg::kWaitThresh0, 0},
                                       {reg::kWaitThresh0 + 4, 4},
                                       {reg::kWaitThresh0 + 8, 16},
                                       {reg::kWaitThresh0 + 12, 48}};

// The register header that software includes agrees with the testbench's register map
static_assert(EMB_CIOQ_ID_OFFSET == reg::kId && EMB_CIOQ_BUILD_OFFSET == reg::kBuild &&
              EMB_CIOQ_CTRL_OFFSET == reg::kCtrl && EMB_CIOQ_SLOT_OFFSET == reg::kSlot &&
              EMB_CIOQ_STATS_PORT_OFFSET == reg::kStatPort && EMB_CIOQ_IRQ_STATUS_OFFSET == reg::kIrqStatus &&
              EMB_CIOQ_IRQ_ENABLE_OFFSET == reg::kIrqEnable && EMB_CIOQ_FLUSH_PORTS_OFFSET == reg::kFlushPorts &&
              EMB_CIOQ_ERR_LOG_OFFSET == reg::kErrLog && EMB_CIOQ_ERR_ADDR_OFFSET == reg::kErrAddr &&
              EMB_CIOQ_ERR_SYNDROME_OFFSET == reg::kErrSyndrome &&
              EMB_CIOQ_FLUSH_OUTPUTS_OFFSET == reg::kFlushOutputs &&
              EMB_CIOQ_PLANE_STATUS_OFFSET == reg::kPlaneStatus && EMB_CIOQ_PLANE_FENCE_OFFSET == reg::kPlaneFence &&
              EMB_CIOQ_FENCED_BEATS_BASE == reg::kFencedBeats &&
              EMB_CIOQ_FENCED_BEATS_STRIDE == reg::kFencedBeatsStride);
static_assert(EMB_CIOQ_PLANE_FENCE_NONE == 0 && EMB_CIOQ_PLANE_FENCE_PLANE0 == 1 && EMB_CIOQ_PLANE_FENCE_PLANE1 == 2 &&
              EMB_CIOQ_PLANE_FENCE_MASK == 3 && EMB_CIOQ_PLANE_STATUS_FENCE_MASK == 3 &&
              EMB_CIOQ_PLANE_STATUS_DRAINED_MASK == 1u << 8 && EMB_CIOQ_PLANE_STATUS_RESET == 0x100);
static_assert(EMB_CIOQ_THRESH_COUNT_OFFSET == reg::kThreshCount && EMB_CIOQ_THRESH0_OFFSET == reg::kThresh0 &&
              EMB_CIOQ_CAPS_OFFSET == reg::kCaps && EMB_CIOQ_ADMIT_SHIFT_OFFSET == reg::kAdmitShift &&
              EMB_CIOQ_CREDIT_RESERVE_OFFSET == reg::kCreditReserve && EMB_CIOQ_XOFF_LEVEL_OFFSET == reg::kXoffLevel &&
              EMB_CIOQ_XON_LEVEL_OFFSET == reg::kXonLevel && EMB_CIOQ_AGE_LIMIT_OFFSET == reg::kAgeLimit &&
              EMB_CIOQ_EGRESS_MODE_OFFSET == reg::kEgressMode && EMB_CIOQ_QUANTUM_OFFSET == reg::kQuantum &&
              EMB_CIOQ_ACTIVE_DELTA == reg::kActive);
static_assert(EMB_CIOQ_WEIGHT_OFFSET == reg::kWeight && EMB_CIOQ_WAIT_THRESH0_OFFSET == reg::kWaitThresh0 &&
              EMB_CIOQ_WAIT_THRESH_OFFSET(3) == reg::kWaitThresh0 + 12 && EMB_CIOQ_WEIGHT_MASK == 1 &&
              EMB_CIOQ_WEIGHT_OCCUPANCY == 0 && EMB_CIOQ_WEIGHT_WAIT == 1 && EMB_CIOQ_WAIT_THRESH_MASK == 0x3FF);
static_assert(EMB_CIOQ_DROP_BASE == reg::kDrop && EMB_CIOQ_DROP_STRIDE == reg::kDropStride &&
              EMB_CIOQ_DROP_FLUSH == reg::kDropFlush);
static_assert(EMB_CIOQ_ID_IDENTIFIER == emb::kIdIdentifier && EMB_CIOQ_ID_MAJOR == emb::kIdMajor &&
              EMB_CIOQ_ID_MINOR == emb::kIdMinor && EMB_CIOQ_ID_VALUE == emb::kIdValue);
static_assert(EMB_CIOQ_STATS_BASE == reg::kStatWindow && EMB_CIOQ_STATS_COUNTERS == emb::kStatFirstWindow &&
              EMB_CIOQ_STATS_UPPER_BASE == emb::kRegStatUpperWindow &&
              EMB_CIOQ_STATS_UPPER_FIRST == emb::kStatFirstWindow &&
              EMB_CIOQ_STATS_COUNTERS + EMB_CIOQ_STATS_UPPER_COUNTERS == emb::kStatCounters &&
              EMB_CIOQ_STATS_KIND_DISABLED_COPY == emb::kStatDisabledCopy &&
              EMB_CIOQ_PORT_DISABLE_OFFSET == reg::kPortDisable && EMB_CIOQ_PORT_DISABLE_RESET == 0 &&
              EMB_CIOQ_DISABLED_DROP_BASE == reg::kDisabledDrop &&
              EMB_CIOQ_DISABLED_DROP_STRIDE == reg::kDisabledDropStride &&
              EMB_CIOQ_STATS_WAIT_STATES == emb::kStatWaitStates &&
              EMB_CIOQ_STATS_KIND_ENQUEUED == emb::kStatEnqueued &&
              EMB_CIOQ_STATS_KIND_ADMIT == emb::kStatAdmissionDrop &&
              EMB_CIOQ_STATS_KIND_DEST == emb::kStatDestinationDrop &&
              EMB_CIOQ_STATS_KIND_TRANSMIT == emb::kStatTransmitted &&
              EMB_CIOQ_STATS_KIND_FLUSH == emb::kStatFlushDrop &&
              EMB_CIOQ_STATS_KIND_OUTPUT_DROP == emb::kStatOutputDrop);
static_assert(EMB_CIOQ_STATS_INDEX_CRC == emb::kStatCrcDrop && EMB_CIOQ_STATS_INDEX_FRAMING == emb::kStatFramingDrop &&
              EMB_CIOQ_STATS_INDEX_IN_CORRECTED == emb::kStatInputCorrected &&
              EMB_CIOQ_STATS_INDEX_IN_CELL_ERROR == emb::kStatInputPoisoned &&
              EMB_CIOQ_STATS_INDEX_IN_QUEUE_ERROR == emb::kStatInputQueueError &&
              EMB_CIOQ_STATS_INDEX_OUT_CORRECTED == emb::kStatOutputCorrected &&
              EMB_CIOQ_STATS_INDEX_OUT_CELL_ERROR == emb::kStatOutputUncorrectable &&
              EMB_CIOQ_STATS_INDEX_OUT_QUEUE_ERROR == emb::kStatOutputQueueError);

// The header's reset values are those of the reset table in test_apb_registers
static_assert(EMB_CIOQ_CTRL_RESET == 0 && EMB_CIOQ_SLOT_RESET == 0 && EMB_CIOQ_STATS_PORT_RESET == 0 &&
              EMB_CIOQ_IRQ_STATUS_RESET == 0 && EMB_CIOQ_IRQ_ENABLE_RESET == 0x30 &&
              EMB_CIOQ_FLUSH_PORTS_RESET == 0 && EMB_CIOQ_FLUSH_OUTPUTS_RESET == 0 && EMB_CIOQ_ERR_LOG_RESET == 0);
static_assert(EMB_CIOQ_THRESH_COUNT_RESET == 2 && EMB_CIOQ_THRESH0_RESET == 1 && EMB_CIOQ_THRESH1_RESET == 2 &&
              EMB_CIOQ_THRESH2_RESET == 4 && EMB_CIOQ_THRESH3_RESET == 8 && EMB_CIOQ_CAPS_RESET == 0x0804 &&
              EMB_CIOQ_ADMIT_SHIFT_RESET == 0x3333 && EMB_CIOQ_CREDIT_RESERVE_RESET == 0x08080808 &&
              EMB_CIOQ_XOFF_LEVEL_RESET == 512 && EMB_CIOQ_XON_LEVEL_RESET == 384 &&
              EMB_CIOQ_AGE_LIMIT_RESET == 64 && EMB_CIOQ_EGRESS_MODE_RESET == 0xF &&
              EMB_CIOQ_QUANTUM_RESET == 0x01010101 && EMB_CIOQ_DROP_RESET == 0);
static_assert(EMB_CIOQ_WEIGHT_RESET == 0 && EMB_CIOQ_WAIT_THRESH0_RESET == 0 && EMB_CIOQ_WAIT_THRESH1_RESET == 4 &&
              EMB_CIOQ_WAIT_THRESH2_RESET == 16 && EMB_CIOQ_WAIT_THRESH3_RESET == 48);

void test_apb_registers(Env& env) {
  env.reset();

  // Access in the first cycle after reset, each ID field as specified
  env.check(env.cycle() == -1, "reset did not end where expected");
  const uint32_t id = env.apb_read(reg::kId);
  env.check(id >> 16 == emb::kIdIdentifier, "ID identifier reads " + std::to_string(id >> 16));
  env.check((id >> 8 & 0xFF) == emb::kIdMajor, "ID major version reads " + std::to_string(id >> 8 & 0xFF));
  env.check((id & 0xFF) == emb::kIdMinor, "ID minor version reads " + std::to_string(id & 0xFF));
  env.check((id & EMB_CIOQ_ID_IDENTIFIER_MASK) >> EMB_CIOQ_ID_IDENTIFIER_SHIFT == emb::kIdIdentifier &&
                (id & EMB_CIOQ_ID_MAJOR_MASK) >> EMB_CIOQ_ID_MAJOR_SHIFT == emb::kIdMajor &&
                (id & EMB_CIOQ_ID_MINOR_MASK) >> EMB_CIOQ_ID_MINOR_SHIFT == emb::kIdMinor,
            "ID fields taken with the register header's masks differ from the model");
  say("ID reads identifier %04X, version %u.%u", id >> 16, id >> 8 & 0xFF, id & 0xFF);

  // Reset values, shadow and active
  uint32_t build = static_cast<uint32_t>(env.num_ports) | (static_cast<uint32_t>(env.options.mcast_en) << 8) |
                   (static_cast<uint32_t>(env.options.stats_en) << 9) | (static_cast<uint32_t>(env.options.ecc_en) << 10) |
                   (256u << 16);
  const RegisterReset resets[] = {{reg::kId, emb::kIdValue},
                                  {reg::kBuild, build},
                                  {reg::kCtrl, 0},
                                  {reg::kPlaneStatus, 0x100},
                                  {reg::kPortDisable, 0},
                                  {reg::kPortDiscard, 0},
                                  {reg::kPortInDrained, 0},
                                  {reg::kPortOutDrained, 0},
                                  {reg::kIrqStatus, 0},
                                  {reg::kIrqEnable, 0x30},
                                  {reg::kFlushPorts, 0},
                                  {reg::kErrLog, 0},
                                  {reg::kErrAddr, 0},
                                  {reg::kErrSyndrome, 0},
                                  {reg::kFlushOutputs, 0}};
  std::vector<RegisterReset> all_resets(std::begin(resets), std::end(resets));
  all_resets.insert(all_resets.end(), std::begin(kShadowResets), std::end(kShadowResets));
  for (const auto& entry : all_resets) {
    bool error = true;
    uint32_t value = env.apb_read(entry.addr, &error);
    env.check(!error, "read error at a mapped register");
    env.check(value == entry.value, "register " + std::to_string(entry.addr) + " reset value " + std::to_string(value));
    if (entry.addr >= 0x100) {
      value = env.apb_read(entry.addr + reg::kActive);
      env.check(value == entry.value, "active copy of " + std::to_string(entry.addr) + " reads " + std::to_string(value));
    }
  }
  say("reset values correct");

  // SLOT holds the slot of the setup cycle
  for (int n = 0; n < 5; ++n) {
    env.run(pick(env, 1, 30));
    uint32_t slot = static_cast<uint32_t>(((env.cycle() + 1) / 8) & 0xFFFF);
    env.check(env.apb_read(reg::kSlot) == slot, "SLOT does not hold the setup cycle's slot");
  }

  // Fields beyond the listed bits read 0
  const RegisterReset masks[] = {{reg::kThreshCount, 0x7},
                                 {reg::kThresh0, 0x7FF},
                                 {reg::kCaps, 0x0F0F},
                                 {reg::kAdmitShift, 0xFFFF},
                                 {reg::kCreditReserve, 0x7F7F7F7F},
                                 {reg::kXoffLevel, 0x7FF},
                                 {reg::kAgeLimit, 0x3FF},
                                 {reg::kEgressMode, 0xF},
                                 {reg::kQuantum, 0xFFFFFFFF},
                                 {reg::kWeight, 0x1},
                                 {reg::kWaitThresh0, 0x3FF},
                                 {reg::kWaitThresh0 + 4, 0x3FF},
                                 {reg::kWaitThresh0 + 8, 0x3FF},
                                 {reg::kWaitThresh0 + 12, 0x3FF}};
  for (const auto& entry : masks) {
    env.check(!env.apb_write(entry.addr, 0xFFFFFFFF), "write error at a read-write register");
    env.check(env.apb_read(entry.addr) == entry.value, "field mask of " + std::to_string(entry.addr));
  }

  // PLANE_FENCE keeps two bits, and all ones would fence both planes
  env.check(!env.apb_write(reg::kPlaneFence, 0xFFFFFFFE), "write error at PLANE_FENCE");
  env.check(env.apb_read(reg::kPlaneFence) == 2, "field mask of PLANE_FENCE");
  env.check(env.apb_write(reg::kPlaneFence, 0xFFFFFFFF), "no pslverr on a write of 3 to PLANE_FENCE");
  env.check(env.apb_read(reg::kPlaneFence) == 2, "a refused PLANE_FENCE write changed the field");

  // PORT_DISABLE keeps one bit per port of the build, written by byte, and is cleared again
  const uint32_t ports = port_mask(env.num_ports);
  env.check(!env.apb_write(reg::kPortDisable, 0xFFFFFFFF), "write error at PORT_DISABLE");
  env.check(env.apb_read(reg::kPortDisable) == ports, "bits of PORT_DISABLE at and above NUM_PORTS do not read 0");
  env.check(!env.apb_write(reg::kPortDisable, 0, 0xE), "write error at PORT_DISABLE with strobes");
  env.check(env.apb_read(reg::kPortDisable) == (ports & 0xFF), "strobe 0xE on PORT_DISABLE did not clear bits 31:8 only");
  env.check(!env.apb_write(reg::kPortDisable, 0x5A, 0x1), "write error at PORT_DISABLE byte 0");
  env.check(env.apb_read(reg::kPortDisable) == (ports & 0x5A), "strobe 0x1 on PORT_DISABLE");
  env.set_port_disable(0);
  env.check(env.apb_read(reg::kPortDisable) == 0, "PORT_DISABLE not clear after a write of 0");
  say("PORT_DISABLE holds 0x%08x at most, written by byte", ports);

  // PORT_DISCARD likewise, and acts on no enabled port
  env.check(!env.apb_write(reg::kPortDiscard, 0xFFFFFFFF), "write error at PORT_DISCARD");
  env.check(env.apb_read(reg::kPortDiscard) == ports, "bits of PORT_DISCARD at and above NUM_PORTS do not read 0");
  env.check(!env.apb_write(reg::kPortDiscard, 0, 0xE), "write error at PORT_DISCARD with strobes");
  env.check(env.apb_read(reg::kPortDiscard) == (ports & 0xFF), "strobe 0xE on PORT_DISCARD did not clear bits 31:8 only");
  env.check(env.apb_read(reg::kPortInDrained) == 0 && env.apb_read(reg::kPortOutDrained) == 0,
            "a drained bit reads 1 on an enabled port");
  env.set_port_discard(0);
  env.check(env.apb_read(reg::kPortDiscard) == 0, "PORT_DISCARD not clear after a write of 0");
  say("PORT_DISCARD holds 0x%08x at most, written by byte", ports);

  // Write strobes select bytes
  env.apb_write(reg::kXoffLevel, 0x000, 0x2);
  env.check(env.apb_read(reg::kXoffLevel) == 0x0FF, "strobe 0x2 did not clear byte 1 only");
  env.apb_write(reg::kCreditReserve, 0x01020304, 0x5);
  env.check(env.apb_read(reg::kCreditReserve) == 0x7F027F04, "strobe 0x5 wrote other bytes");
  env.apb_write(reg::kWaitThresh0 + 8, 0x00000000, 0x1);
  env.check(env.apb_read(reg::kWaitThresh0 + 8) == 0x300, "strobe 0x1 on WAIT_THRESH2 did not clear bits 7:0 only");
  env.apb_write(reg::kWeight, 0x00000000, 0xE);
  env.check(env.apb_read(reg::kWeight) == 1, "a write to WEIGHT without byte 0 changed the field");

  // Put sane values back in the shadow set
  for (const auto& entry : resets) {
    if (entry.addr >= 0x100) env.apb_write(entry.addr, entry.value);
  }
  env.check(env.apb_read(0x204) == 1, "active THRESH0 changed before any commit");
  env.check(env.apb_read(reg::kWeight + reg::kActive) == 0 && env.apb_read(reg::kWaitThresh0 + reg::kActive) == 0,
            "active WEIGHT or WAIT_THRESH0 changed before any commit");

  // Commit at phases 3 and 7 and watch the active copies change at the slot boundary, the
  // weight and a wait threshold with THRESH0
  const int values[3] = {5, 6, 7};
  const int phases[3] = {3, 7, 0};
  const uint16_t wait_thresh3 = reg::kWaitThresh0 + 12;
  for (int k = 0; k < 3; ++k) {
    uint32_t old_value = env.apb_read(0x204);
    const uint32_t old_weight = env.apb_read(reg::kWeight + reg::kActive);
    const uint32_t old_wait = env.apb_read(wait_thresh3 + reg::kActive);
    const uint32_t weight = static_cast<uint32_t>((k + 1) % 2);
    const uint32_t wait = static_cast<uint32_t>(1000 + k);
    env.apb_write(reg::kThresh0, values[k]);
    env.apb_write(reg::kWeight, weight);
    env.apb_write(wait_thresh3, wait);
    env.check(env.apb_read(reg::kThresh0) == static_cast<uint32_t>(values[k]), "shadow THRESH0 readback");
    env.check(env.apb_read(reg::kWeight) == weight && env.apb_read(wait_thresh3) == wait,
              "shadow WEIGHT or WAIT_THRESH3 readback");
    env.check(env.apb_read(0x204) == old_value, "active THRESH0 changed on a shadow write");
    env.check(env.apb_read(reg::kWeight + reg::kActive) == old_weight &&
                  env.apb_read(wait_thresh3 + reg::kActive) == old_wait,
              "active WEIGHT or WAIT_THRESH3 changed on a shadow write");
    env.run_to_phase((phases[k] + 7) % 8);
    env.apb_write(reg::kCtrl, 1);
    int64_t access = env.cycle();
    int64_t copy = access + 1;
    while (copy % 8 != 7) ++copy;
    env.check(env.apb_read(reg::kCtrl) == 1, "COMMIT does not read 1 while pending");
    while (env.cycle() + 1 < copy) env.step();
    env.check(env.apb_read(0x204) == old_value, "active THRESH0 changed before its slot boundary");
    int64_t after = copy + 1 + (k % 2 ? 0 : 1);
    while (env.cycle() + 1 < after) env.step();
    env.check(env.apb_read(0x204) == static_cast<uint32_t>(values[k]), "active THRESH0 not changed after the boundary");
    env.check(env.apb_read(reg::kWeight + reg::kActive) == weight, "active WEIGHT not changed after the boundary");
    env.check(env.apb_read(wait_thresh3 + reg::kActive) == wait, "active WAIT_THRESH3 not changed after the boundary");
    env.check(env.apb_read(reg::kCtrl) == 0, "COMMIT still pending after the copy");
    say("commit completing at phase %d applied at the end of cycle %lld, WEIGHT now %u", phases[k],
        static_cast<long long>(copy), weight);
  }

  // Errors: unmapped addresses and read-only registers
  std::vector<uint16_t> unmapped = {0x034, 0x03C, 0x050, 0x0FC, 0x14C, 0x1FC, 0x24C, 0x382, 0x402, 0x902, 0xFFC};
  if (env.num_ports < 32) {
    unmapped.push_back(static_cast<uint16_t>(reg::kDisabledDrop + reg::kDisabledDropStride * env.num_ports));
    unmapped.push_back(static_cast<uint16_t>(reg::kDrop + reg::kDropStride * env.num_ports));
    unmapped.push_back(static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * env.num_ports));
    unmapped.push_back(static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * env.num_ports + 4));
  }
  unmapped.push_back(static_cast<uint16_t>(emb::stat_low_address(emb::kStatCounters)));
  unmapped.push_back(0xAFC);
  if (!env.options.stats_en) {
    unmapped.push_back(emb::kRegStatPort);
    unmapped.push_back(emb::stat_low_address(0));
    unmapped.push_back(emb::stat_low_address(emb::kStatCounters - 1));
  }
  for (uint16_t addr : unmapped) {
    bool error = false;
    env.apb_read(addr, &error);
    env.check(error, "no pslverr on read of unmapped " + std::to_string(addr));
    env.check(env.apb_write(addr, 0x1234), "no pslverr on write of unmapped " + std::to_string(addr));
  }
  const uint16_t last_fenced = static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * (env.num_ports - 1) + 4);
  const uint16_t last_disabled = static_cast<uint16_t>(reg::kDisabledDrop + reg::kDisabledDropStride * (env.num_ports - 1));
  const uint16_t read_only[] = {reg::kId,   reg::kBuild, reg::kSlot,    0x200,           0x204,
                                0x21C,      0x234,       0x238,         0x248,           0x400,
                                0x40C,      0x41C,       reg::kErrAddr, reg::kErrSyndrome, reg::kPlaneStatus,
                                reg::kFencedBeats, last_fenced, reg::kDisabledDrop, last_disabled,
                                reg::kPortInDrained, reg::kPortOutDrained};
  for (uint16_t addr : read_only) {
    bool error = false;
    uint32_t before = env.apb_read(addr);
    env.check(env.apb_write(addr, ~before), "no pslverr on write of read-only " + std::to_string(addr));
    uint32_t after = env.apb_read(addr, &error);
    env.check(!error, "read error at a read-only register");
    if (addr != reg::kSlot) env.check(after == before, "write changed read-only " + std::to_string(addr));
  }
  say("pslverr on unmapped and read-only registers");

  // Restore the lowest threshold and the weight, so that a lone cell is requested again
  env.apb_write(reg::kThresh0, 1);
  env.apb_write(reg::kWeight, 0);
  env.apb_write(wait_thresh3, 48);
  env.commit();
  env.check(env.apb_read(reg::kWeight + reg::kActive) == 0, "active WEIGHT not back at occupancy");
  env.send(0, 1, 0);
  finish(env);
}

void test_reset_under_load(Env& env) {
  env.reset();
  env.start_traffic(traffic(Pattern::kUniform, 1.0, true), env.options.seed);
  env.run(8 * 200 + pick(env, 0, 7));
  say("asserting reset with %zu cells outstanding", env.outstanding());
  for (int p = 0; p < env.num_ports; ++p) env.send(p, (p + 3) % env.num_ports, p % 4);
  env.check(read_after_reset(env, 3, reg::kId) == emb::kIdValue, "ID read in the first cycle after reset");
  say("every port ready and APB served in the first cycle after reset");
  env.run(8 * 200);
  finish(env);
}

void test_power_up_reset(Env& env) {
  env.check(read_after_reset(env, 4, reg::kId) == emb::kIdValue, "ID read in the first cycle after reset");
  say("every port ready and APB served in the first cycle after power-up reset");
  for (int p = 0; p < env.num_ports; ++p) env.send(p, (p + 1) % env.num_ports, p % 4);
  finish(env);
}


// Slots from becoming the committed head to issue that the service bound allows. The diagonal
// period is the port count, but 4 at 2 ports, and an age limit of 0 acts as 1.
uint64_t age_bound(const Env& env, int age_limit) {
  uint64_t period = env.num_ports >= 3 ? static_cast<uint64_t>(env.num_ports) : 4;
  return static_cast<uint64_t>(std::max(age_limit, 1)) + 3 + 4 * period;
}

// Slot whose arrival stamp a cell gets from the cycle of its last beat
int64_t stamp_slot(uint64_t last_beat_cycle) {
  uint64_t write = last_beat_cycle + (last_beat_cycle % 2 ? 1 : 2);
  return static_cast<int64_t>((write + 1) / 8);
}

// Wait of every unicast cell that a test sends through it, counted from the slot in which it
// became the committed head (the later of its stamp and the previous head's issue)
class IssueLog {
 public:
  explicit IssueLog(Env& env) : env_(env) {}

  uint64_t send(int input, int output, int cls) {
    uint64_t id = env_.send(input, output, cls);
    waiting_[key(input, output, cls)].push_back(id);
    return id;
  }

  void observe(const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    int64_t slot = (env_.cycle() - 1) / 8;
    for (int i = 0; i < env_.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (!xfer.matched) continue;
      auto it = waiting_.find(key(i, xfer.output, xfer.cls));
      if (xfer.count == 0) {
        ++zero_matches_[xfer.output];
        continue;
      }
      if (it == waiting_.end()) continue;
      for (int n = 0; n < xfer.count && !it->second.empty(); ++n) {
        uint64_t id = it->second.front();
        it->second.pop_front();
        auto record = env_.expected.find(id);
        if (record == env_.expected.end()) env_.fail("issued cell " + std::to_string(id) + " is unknown");
        int64_t head_slot = stamp_slot(record->second.last_beat_cycle);
        auto previous = head_issue_.find(it->first);
        if (previous != head_issue_.end()) head_slot = std::max(head_slot, previous->second);
        head_issue_[it->first] = slot;
        int64_t wait = slot - head_slot;
        waits_[id] = wait;
        head_slots_[id] = head_slot;
        order_.push_back(id);
        worst_ = std::max(worst_, wait);
      }
    }
  }

  bool issued(uint64_t id) const { return waits_.count(id) != 0; }
  size_t waiting(int input, int output, int cls) const {
    auto it = waiting_.find(key(input, output, cls));
    return it == waiting_.end() ? 0 : it->second.size();
  }
  int64_t wait(uint64_t id) const { return waits_.at(id); }
  int64_t head_slot(uint64_t id) const { return head_slots_.at(id); }
  int64_t worst() const { return worst_; }
  const std::vector<uint64_t>& order() const { return order_; }
  uint64_t zero_matches(int output) const {
    auto it = zero_matches_.find(output);
    return it == zero_matches_.end() ? 0 : it->second;
  }

 private:
  static int key(int input, int output, int cls) { return (input * 64 + output) * 4 + cls; }

  Env& env_;
  std::unordered_map<int, std::deque<uint64_t>> waiting_;
  std::unordered_map<int, int64_t> head_issue_;
  std::unordered_map<uint64_t, int64_t> waits_;
  std::unordered_map<uint64_t, int64_t> head_slots_;
  std::unordered_map<int, uint64_t> zero_matches_;
  std::vector<uint64_t> order_;
  int64_t worst_ = 0;
};

// Multicast tests

// Count the copies of each cell delivered to each output
std::map<uint64_t, uint32_t> copies_by_cell(const Env& env) {
  std::map<uint64_t, uint32_t> copies;
  for (const auto& delivery : env.deliveries) copies[delivery.id] |= 1u << delivery.output;
  return copies;
}

void test_mcast_broadcast(Env& env) {
  env.reset();
  uint32_t all = port_mask(env.num_ports);
  uint64_t id = env.send_multicast(3, all, 2);
  finish(env, 4000);
  int copies = 0;
  for (const auto& delivery : env.deliveries) copies += delivery.id == id;
  say("one cell to all %d outputs: %d copies delivered", env.num_ports, copies);
  env.check(copies == env.num_ports, "broadcast cell delivered " + std::to_string(copies) + " copies");
  env.check(copies_by_cell(env)[id] == all, "a broadcast copy went to the wrong output");
}

void test_mcast_paused_output(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  int paused = 4;
  env.egress_xoff[paused] = 1 << 1;
  uint64_t first = env.send_multicast(0, (1u << 2) | (1u << paused) | (1u << 6), 1);
  uint64_t second = env.send_multicast(0, (1u << 2) | (1u << 6), 1);
  env.run(8 * 100);

  // Check that the residue holds the head and the next cell waits behind it
  auto copies = copies_by_cell(env);
  say("while output %d is paused: first cell copies 0x%x, second cell copies 0x%x", paused, copies[first],
      copies[second]);
  env.check(copies[first] == ((1u << 2) | (1u << 6)), "first cell did not reach exactly the unpaused outputs");
  env.check(copies[second] == 0, "second cell overtook the residue of the first");

  env.egress_xoff[paused] = 0;
  finish(env, 4000);
  copies = copies_by_cell(env);
  env.check(copies[first] == ((1u << 2) | (1u << paused) | (1u << 6)), "residue copy not delivered after the pause");
  env.check(copies[second] == ((1u << 2) | (1u << 6)), "second cell not delivered after the residue");
  say("residue copy and the next cell delivered after the pause ended");
}

void test_mcast_no_credit(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  int full = 5;

  // Leave class 0 one credit per egress bank and no shared pool, and use both at output 5
  env.check(!env.apb_write(reg::kCreditReserve, 0x00003F01), "CREDIT_RESERVE write failed");
  env.commit();
  env.tready_force[full] = 0;
  env.send(7, full, 0);
  env.send(7, full, 0);
  env.run_until([&] { return env.issue_count[7][full] == 2; }, 800, "the unicast pair to take both credits");

  const uint32_t served = (1u << (9 % env.num_ports)) | (1u << (12 % env.num_ports));
  const uint32_t bitmap = (1u << full) | served;
  uint64_t id = env.send_multicast(0, bitmap, 0);
  env.run(8 * 60);
  auto copies = copies_by_cell(env);
  say("with no class 0 credit at output %d the cell reached 0x%x", full, copies[id]);
  env.check(copies[id] == served, "copies did not go exactly to the outputs with a credit");

  env.tready_force[full] = -1;
  finish(env, 4000);
  env.check(copies_by_cell(env)[id] == bitmap, "copy to the output without a credit never followed");
  say("the residue copy followed once credits returned");
}

void test_mcast_alternating(Env& env) {
  env.reset();
  int input = 0;
  uint32_t sets[2] = {(1u << 1) | (1u << 2), (1u << 3) | (1u << 4)};
  int slots = slots_or(env, 2000);
  int sent = 0;
  for (int slot = 0; slot < slots; slot += 2) {
    env.run_to_phase(0);
    env.send_multicast(input, sets[(slot / 2) % 2], 3);
    ++sent;
    env.run(16);
  }
  finish(env, 4000);

  // Check that every copy left within three slots of its zero-load departure
  uint64_t worst = 0;
  int copies = 0;
  for (const auto& delivery : env.deliveries) {
    uint64_t extra = delivery.first_beat_cycle - delivery.last_beat_cycle - emb::zero_load_latency(delivery.last_beat_cycle);
    worst = std::max(worst, extra);
    ++copies;
  }
  uint64_t drops = std::accumulate(env.admission_drops[input].begin(), env.admission_drops[input].end(), 0ull);
  say("%d cells, %d copies, no more than %llu cycles over zero-load latency, %llu admission drops", sent, copies,
      static_cast<unsigned long long>(worst), static_cast<unsigned long long>(drops));
  env.check(drops == 0, "alternating multicast at 50% load was dropped");
  env.check(copies == 2 * sent, "copies delivered differ from two per cell");
  env.check(worst <= 24, "a copy waited more than three slots beyond zero-load latency");
  env.check(env.mcast_grants_empty == 0, "a multicast grant held ports and sent nothing");
}

void test_mcast_vs_unicast(Env& env) {
  env.reset();
  std::mt19937_64 rng(mix64(env.options.seed + 11));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int input = 2;
  const int first = 8 % env.num_ports;
  uint32_t group = 0xFu << first;
  std::unordered_map<uint64_t, bool> is_mcast;
  int slots = slots_or(env, 1200);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    if (slot % 2 == 0) {
      is_mcast[env.send_multicast(input, group, 1)] = true;
    } else {
      is_mcast[env.send(input, first + (slot / 2) % 4, 1)] = false;
    }
    for (int other = 3; other <= 6; ++other) {
      if (unit(rng) < 0.3) env.send(other, first + static_cast<int>(rng() % 4), 1);
    }
    env.run(8);
  }

  // Check that both kinds of the shared input kept up under load
  int mcast_copies = 0;
  int unicast = 0;
  for (const auto& delivery : env.deliveries) {
    auto it = is_mcast.find(delivery.id);
    if (it == is_mcast.end()) continue;
    (it->second ? mcast_copies : unicast) += 1;
  }
  say("during traffic input %d delivered %d multicast copies of %d and %d unicast cells of %d", input, mcast_copies,
      4 * ((slots + 1) / 2), unicast, slots / 2);
  env.check(mcast_copies >= 4 * slots / 2 * 8 / 10, "the multicast queue fell behind the unicast queues");
  env.check(unicast >= slots / 2 * 8 / 10, "the unicast queues fell behind the multicast queue");
  finish(env, 20000);
}

// Offer one slot of arrivals from a generator, multicast cells included
uint64_t offer_slot(Env& env, Generator& generator, const std::function<void(uint64_t)>& sent = nullptr) {
  uint64_t multicast = 0;
  env.run_to_phase(0);
  for (int i = 0; i < env.num_ports; ++i) {
    int output = 0;
    int cls = 0;
    uint32_t bitmap = 0;
    if (!generator.next(i, output, cls, bitmap)) continue;
    uint64_t id = bitmap ? env.send_multicast(i, bitmap, cls) : env.send(i, output, cls);
    multicast += bitmap != 0;
    if (sent) sent(id);
  }
  env.run(8);
  return multicast;
}

TrafficConfig mixed_traffic(Pattern pattern, double load, double multicast) {
  TrafficConfig config = traffic(pattern, load, true);
  config.multicast = multicast;
  config.fanout_min = 2;
  config.fanout_max = 6;
  return config;
}

void random_mcast(Env& env, Pattern pattern, double load) {
  env.reset();
  env.backpressure = env.options.backpressure >= 0 ? env.options.backpressure : 0.05;
  env.gap_probability = env.options.gap >= 0 ? env.options.gap : 0.02;
  Generator generator(mixed_traffic(pattern, env.options.load > 0 ? env.options.load : load, 0.2), env.num_ports,
                      env.options.seed);
  uint64_t multicast = 0;
  int slots = slots_or(env, 600);
  for (int slot = 1; slot <= slots; ++slot) {
    multicast += offer_slot(env, generator);
    if (slot % 100 == 0 || slot == slots) {
      say("slot %d: %llu multicast cells sent, %zu copies and cells delivered, %zu outstanding", slot,
          static_cast<unsigned long long>(multicast), env.deliveries.size(), env.outstanding());
    }
  }
  env.check(multicast > 0, "the generator sent no multicast cell");
  finish(env, 200000);
  check_no_flush(env);
  say("%llu multicast copies issued, %llu multicast grants sent nothing",
      static_cast<unsigned long long>(env.mcast_copies_issued), static_cast<unsigned long long>(env.mcast_grants_empty));
}

void test_mcast_reset_residue(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  int paused = 4;

  // Choose unicast inputs beside multicast input 0, sending away from outputs 1 and 4
  const int senders = std::min(8, env.num_ports - 1);
  const int first_sender = env.num_ports >= 16 ? 8 : 1;
  std::vector<int> outputs;
  for (int j = 16; static_cast<int>(outputs.size()) < senders; ++j) {
    const int output = j % env.num_ports;
    if (output != 1 && output != paused) outputs.push_back(output);
  }

  env.egress_xoff[paused] = 1;
  for (int n = 0; n < 3; ++n) env.send_multicast(0, (1u << 1) | (1u << paused), 0);
  for (int k = 0; k < senders; ++k) env.send(first_sender + k, outputs[k], (first_sender + k) % 4);
  env.run_until(
      [&] {
        for (const auto& delivery : env.deliveries) {
          if (delivery.output == 1) return true;
        }
        return false;
      },
      800, "the first copy to leave");
  env.run(pick(env, 0, 15));
  say("asserting reset with a residue held at paused output %d", paused);
  env.reset(3);
  env.egress_xoff[paused] = 0;
  env.watchdog_cycles = 20000;

  // Send traffic again through the same multicast queue and the output that was paused
  size_t before = env.deliveries.size();
  for (int n = 0; n < 4; ++n) env.send_multicast(0, (1u << 1) | (1u << paused) | (1u << 7), 0);
  for (int k = 0; k < senders; ++k) env.send(first_sender + k, paused, (first_sender + k) % 4);
  finish(env, 4000);
  say("%zu copies and cells delivered after the reset", env.deliveries.size() - before);
  env.check(env.deliveries.size() - before == static_cast<size_t>(12 + senders),
            "traffic after the reset not delivered in full");
}

void test_mcast_build_off(Env& env) {
  env.reset();
  bool enabled = (env.apb_read(reg::kBuild) >> 8) & 1;
  env.check(enabled == env.options.mcast_en, "BUILD.MCAST_EN differs from the build under test");
  int multicast = 0;
  for (int n = 0; n < 24; ++n) {
    int input = n % env.num_ports;
    env.send_multicast(input, (1u << ((n + 1) % env.num_ports)) | (1u << ((n + 5) % env.num_ports)), n % 4);
    env.send(input, (n + 2) % env.num_ports, n % 4);
    ++multicast;
  }
  finish(env, 4000);
  uint64_t destination = 0;
  for (int p = 0; p < env.num_ports; ++p) {
    destination += env.apb_read(static_cast<uint16_t>(reg::kDrop + reg::kDropStride * p + 4));
  }
  say("MCAST_EN %d: %zu cells and copies delivered, %llu destination drops", enabled, env.deliveries.size(),
      static_cast<unsigned long long>(destination));
  if (enabled) {
    env.check(destination == 0 && env.deliveries.size() == 24u + 2u * multicast, "multicast cells not delivered");
  } else {
    env.check(destination == static_cast<uint64_t>(multicast), "multicast cells not counted as destination drops");
    env.check(env.deliveries.size() == 24, "unicast cells beside the dropped multicast cells not delivered");
  }
}

// Age promotion tests

void set_thresholds(Env& env, uint32_t low, uint32_t high, uint32_t age_limit) {
  env.check(!env.apb_write(reg::kThreshCount, 2), "THRESH_COUNT write failed");
  env.check(!env.apb_write(reg::kThresh0, low), "THRESH0 write failed");
  env.check(!env.apb_write(reg::kThresh0 + 4, high), "THRESH1 write failed");
  env.check(!env.apb_write(reg::kAgeLimit, age_limit), "AGE_LIMIT write failed");
  env.commit();
}

void test_promo_pointer(Env& env) {
  env.reset();
  int output = 4;
  set_thresholds(env, 2, 4, 2);

  // Give class 1 two credits per bank and no pool. With one credit only the owner of the credit
  // turn would request, and no match could find its credit gone at the issue.
  env.check(!env.apb_write(reg::kCreditReserve, 0x0000023E), "CREDIT_RESERVE write failed");
  env.commit();

  // Send three lone class 1 cells with one stamp, so that all three are promoted together
  IssueLog log(env);
  std::map<int64_t, std::vector<std::pair<int, int>>> matches;
  env.on_cycle = [&](const emb::CycleOut& out) {
    log.observe(out);
    if (!out.issue_valid) return;
    for (int i = 1; i <= 3; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.matched && xfer.output == output) matches[(env.cycle() - 1) / 8].push_back({i, xfer.count});
    }
  };
  env.run_to_phase(0);
  uint64_t ids[3];
  for (int i = 1; i <= 3; ++i) ids[i - 1] = log.send(i, output, 1);
  finish(env, 8000);

  // Check each match issued in slot s against the diagonal rule. The run of slot s - 2 searches
  // output 4 from input 4 - (s - 2) mod NUM_PORTS. Its contenders are the inputs whose cell no
  // issue before slot s - 2 moved, less the pairs of the issues in slots s - 2 and s - 1, which
  // the run sees at their second band of 0. The three cells share a class and a bank. Every run
  // that matches output 4 here either sees both credits free, so that every contender requests,
  // or has the owner of the turn as its only contender.
  std::array<bool, 4> moved{};
  for (const auto& [slot, list] : matches) {
    std::string line = "slot " + std::to_string(slot) + ":";
    for (const auto& [input, count] : list) line += " input " + std::to_string(input) + " count " + std::to_string(count);
    say("%s", line.c_str());
    env.check(list.size() == 1, "two inputs matched to one output in slot " + std::to_string(slot));
    std::array<bool, 4> contender{};
    for (int i = 1; i <= 3; ++i) contender[i] = !moved[i];
    for (int64_t held = slot - 2; held < slot; ++held) {
      auto it = matches.find(held);
      if (it != matches.end()) contender[it->second.front().first] = false;
    }
    int64_t start = ((output - (slot - 2)) % env.num_ports + env.num_ports) % env.num_ports;
    int want = -1;
    for (int step = 0; step < env.num_ports && want < 0; ++step) {
      int candidate = static_cast<int>((start + step) % env.num_ports);
      if (candidate >= 1 && candidate <= 3 && contender[candidate]) want = candidate;
    }
    if (list.front().first != want) {
      env.fail("slot " + std::to_string(slot) + " matched input " + std::to_string(list.front().first) +
               " to output 4, the diagonal rule gives input " + std::to_string(want));
    }
    if (list.front().second >= 1) moved[list.front().first] = true;
  }

  std::vector<int> served;
  for (uint64_t id : log.order()) {
    for (int k = 0; k < 3; ++k) {
      if (ids[k] == id) served.push_back(k + 1);
    }
  }
  env.check(served.size() == 3, "not every promoted cell was issued");
  say("served in input order %d, %d, %d after %llu matches that moved nothing", served[0], served[1], served[2],
      static_cast<unsigned long long>(log.zero_matches(output)));
  env.check(log.zero_matches(output) >= 1, "no match at the output moved nothing, the case was not reached");
  for (uint64_t id : ids) env.check(static_cast<uint64_t>(log.wait(id)) <= age_bound(env, 2), "age bound exceeded");
}

void test_promo_many_inputs(Env& env) {
  env.reset();
  int output = 0;
  int age_limit = 8;
  set_thresholds(env, 2, 4, age_limit);
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };

  // Keep a lone cell of every input waiting for output 0, so every queue there is promoted
  int rounds = slots_or(env, 40);
  for (int round = 0; round < rounds; ++round) {
    for (int i = 0; i < env.num_ports; ++i) {
      log.send(i, output, 2);
      env.run(8);
    }
  }
  finish(env, 20000);
  uint64_t bound = age_bound(env, age_limit);
  say("%d lone cells at output %d: worst wait %lld slots, bound %llu", rounds * env.num_ports, output,
      static_cast<long long>(log.worst()), static_cast<unsigned long long>(bound));
  env.check(log.order().size() == static_cast<size_t>(rounds * env.num_ports), "not every lone cell was issued");
  env.check(static_cast<uint64_t>(log.worst()) <= bound, "a promoted queue waited beyond the age bound");
}

void test_promo_beside_heavy(Env& env) {
  env.reset();
  int output = 3;
  int lone_input = 5;
  int age_limit = 16;
  set_thresholds(env, 2, 4, age_limit);
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };
  std::mt19937_64 rng(mix64(env.options.seed + 23));
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  // Offer 90% uniform load in classes 1 to 3 on the other inputs and a lone class 0 cell every 100 slots
  std::vector<uint64_t> lone;
  int slots = slots_or(env, 2000);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    if (slot % 100 == 50) lone.push_back(log.send(lone_input, output, 0));
    for (int i = 0; i < env.num_ports; ++i) {
      if (i == lone_input || unit(rng) >= 0.9) continue;
      env.send(i, static_cast<int>(rng() % env.num_ports), 1 + static_cast<int>(rng() % 3));
    }
    env.run(8);
    if (slot % 500 == 499) say("slot %d: %zu delivered, %zu outstanding", slot + 1, env.deliveries.size(), env.outstanding());
  }
  finish(env, 200000);
  int64_t worst = 0;
  for (uint64_t id : lone) {
    env.check(log.issued(id), "a lone cell was never issued");
    worst = std::max(worst, log.wait(id));
    env.check(log.wait(id) >= age_limit, "a lone cell below the lowest threshold was issued before promotion");
  }
  say("%zu lone cells beside heavy traffic: worst wait %lld slots, bound %llu", lone.size(), static_cast<long long>(worst),
      static_cast<unsigned long long>(age_bound(env, age_limit)));
  env.check(static_cast<uint64_t>(worst) <= age_bound(env, age_limit), "a lone cell waited beyond the age bound");
}

void test_promo_lone_cell(Env& env) {
  env.reset();
  set_thresholds(env, 2, 4, 64);
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };
  const int output = 11 % env.num_ports;
  uint64_t id = log.send(6, output, 2);
  finish(env, 8000);
  env.check(log.issued(id), "the lone cell was never issued");
  say("lone cell under thresholds (2, 4) issued after %lld slots, age limit 64", static_cast<long long>(log.wait(id)));
  env.check(log.wait(id) >= 64, "the lone cell was issued before it was promoted");
  env.check(static_cast<uint64_t>(log.wait(id)) <= age_bound(env, 64), "the lone cell waited beyond the age bound");

  // Hold a head past the stamp range, releasing it where its stamp alone would not promote it
  env.watchdog_cycles = 0;
  env.egress_xoff[output] = 1 << 2;
  uint64_t held = log.send(6, output, 2);
  env.run_until([&] { return env.expected.at(held).last_beat_cycle != 0; }, 200, "the held cell to arrive");
  int64_t release = stamp_slot(env.expected.at(held).last_beat_cycle) + 1024 + 8;
  while (env.cycle() / 8 < release) env.step();
  env.check(!log.issued(held), "a cell of a paused class was issued");
  env.egress_xoff[output] = 0;
  env.run(8 * 8);
  env.check(log.issued(held), "a head held past the stamp range was not issued within 8 slots of the pause ending");
  say("head held for 1032 slots issued at once after the pause");
  finish(env, 8000);
}

void test_promo_threshold_rewrite(Env& env) {
  rewrite_under_load(env, 16, true, 160);
  say("16 commits of thresholds, caps and age limit applied under load");
  finish(env, 200000);
}

// Top-band diagonal tests

// Issues of one pair, counted by whether the run that matched it was on the pair's diagonal
class DiagonalIssues {
 public:
  DiagonalIssues(const Env& env, int input, int output)
      : input_(input), output_(output), diagonal_((output - input + env.num_ports) % env.num_ports) {}

  void observe(const Env& env, const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    const emb::Xfer& xfer = out.issue[input_];
    if (!xfer.matched || xfer.output != output_ || xfer.count == 0) return;
    int64_t run_slot = (env.cycle() - 1) / 8 - 2;
    if (run_slot % env.num_ports == diagonal_) {
      ++on_diagonal;
    } else {
      ++off_diagonal;
    }
  }

  uint64_t on_diagonal = 0;
  uint64_t off_diagonal = 0;

 private:
  int input_;
  int output_;
  int64_t diagonal_;
};

// Put every class in the egress round robin. Under strict priority a busy higher class holds a
// lower class's cells at the egress until its credits run out, which the service bound excludes.
void share_egress(Env& env) {
  env.check(!env.apb_write(reg::kEgressMode, 0), "EGRESS_MODE write failed");
}

// Send a cell on a flow when it has fewer than limit cells waiting, with a probability
bool offer(IssueLog& log, std::mt19937_64& rng, int input, int output, int cls, size_t limit, double probability,
           std::vector<uint64_t>* ids = nullptr) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (log.waiting(input, output, cls) >= limit || unit(rng) >= probability) return false;
  uint64_t id = log.send(input, output, cls);
  if (ids) ids->push_back(id);
  return true;
}

// Check every listed cell against the service bound and return the worst wait
int64_t check_waits(Env& env, const IssueLog& log, const std::vector<uint64_t>& ids, int age_limit,
                    const std::string& what) {
  int64_t worst = 0;
  for (uint64_t id : ids) {
    env.check(log.issued(id), what + " cell " + std::to_string(id) + " was never issued");
    worst = std::max(worst, log.wait(id));
    if (static_cast<uint64_t>(log.wait(id)) > age_bound(env, age_limit)) {
      env.fail(what + " cell " + std::to_string(id) + " waited " + std::to_string(log.wait(id)) +
               " slots as head, beyond the bound of " + std::to_string(age_bound(env, age_limit)));
    }
  }
  return worst;
}

void test_promo_diag_pattern(Env& env) {
  env.reset();
  const int input = 5;
  const int output = 2;
  const int busy_output = 7;
  const int age_limit = 2;
  share_egress(env);
  set_thresholds(env, 4, 8, age_limit);

  // Every other input is a rival towards the target output, and each has a second output
  std::vector<int> rivals;
  std::vector<int> rival_outputs;
  for (int k = 0; k < env.num_ports; ++k) {
    if (k == input) continue;
    int second = (k + 3) % env.num_ports;
    while (second == output || second == busy_output) second = (second + 1) % env.num_ports;
    rivals.push_back(k);
    rival_outputs.push_back(second);
  }
  IssueLog log(env);
  DiagonalIssues pair(env, input, output);
  env.on_cycle = [&](const emb::CycleOut& out) {
    log.observe(out);
    pair.observe(env, out);
  };
  std::mt19937_64 rng(mix64(env.options.seed + 41));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto rival_class = [](size_t k) { return 1 + static_cast<int>(k % 3); };

  // Keep the target input busy towards its own output, the rivals queued towards the target
  // output and their second outputs, and pause rival classes at the target output so that one
  // of them is ahead of the target at the output's first candidate in each run
  std::vector<uint64_t> targets;
  std::array<int, emb::kClasses> open_until{};
  uint64_t paused_slots = 0;
  int slots = slots_or(env, 3000);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    offer(log, rng, input, output, 0, 1, 0.25, &targets);
    offer(log, rng, input, busy_output, 2, 2, 1.0);
    for (size_t k = 0; k < rivals.size(); ++k) {
      if (!offer(log, rng, rivals[k], output, rival_class(k), 1, 0.5)) {
        offer(log, rng, rivals[k], rival_outputs[k], 0, 1, 0.5);
      }
    }

    // Pick the pauses that the next engine's snapshot sees. The class of the rival placed ahead
    // of the target stays open until that engine's matching is issued, two slots on.
    env.run_to_phase(4);
    int next_slot = static_cast<int>((env.cycle() + 1) / 8 + 1);
    int first = (output - next_slot % env.num_ports + env.num_ports) % env.num_ports;
    uint8_t pause = 0;
    for (int c = 1; c < emb::kClasses; ++c) {
      if (open_until[c] < next_slot && unit(rng) < 0.4) pause |= static_cast<uint8_t>(1u << c);
    }
    for (int step = 0; step < env.num_ports; ++step) {
      int candidate = (first + step) % env.num_ports;
      if (candidate == input) break;
      auto it = std::find(rivals.begin(), rivals.end(), candidate);
      if (it == rivals.end()) continue;
      size_t k = static_cast<size_t>(it - rivals.begin());
      if (log.waiting(candidate, output, rival_class(k)) == 0) continue;
      pause &= static_cast<uint8_t>(~(1u << rival_class(k)));
      open_until[rival_class(k)] = next_slot + 2;
      break;
    }
    env.egress_xoff[output] = pause;
    paused_slots += pause != 0;
    if (slot % 500 == 499) {
      say("slot %d: %zu target cells sent, %llu issued on the diagonal and %llu off it", slot + 1, targets.size(),
          static_cast<unsigned long long>(pair.on_diagonal), static_cast<unsigned long long>(pair.off_diagonal));
    }
  }
  env.run_to_phase(0);
  env.egress_xoff[output] = 0;
  finish(env, 40000);

  int64_t worst = check_waits(env, log, targets, age_limit, "target");
  say("%zu target cells of pair (%d,%d), worst wait %lld slots, bound %llu, rival pauses in %llu slots", targets.size(),
      input, output, static_cast<long long>(worst), static_cast<unsigned long long>(age_bound(env, age_limit)),
      static_cast<unsigned long long>(paused_slots));
  say("target issues on the pair's diagonal %llu, off it %llu", static_cast<unsigned long long>(pair.on_diagonal),
      static_cast<unsigned long long>(pair.off_diagonal));
  env.check(!targets.empty(), "no target cell was sent");
  env.check(pair.on_diagonal > 0, "no target cell was issued by a run on the pair's diagonal");
}

// Keep a lone class 1 cell of every input waiting for the hot output, beside 40% uniform load
// in the other classes to the other outputs, then drain, and return the ids of the lone cells
std::vector<uint64_t> run_hot_spot(Env& env, IssueLog& log, std::mt19937_64& rng, int hot) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<uint64_t> heads;
  const int slots = slots_or(env, 3000);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    for (int i = 0; i < env.num_ports; ++i) {
      if (offer(log, rng, i, hot, 1, 1, 0.5, &heads)) continue;
      if (unit(rng) >= 0.4) continue;
      int other = static_cast<int>(rng() % (env.num_ports - 1));
      if (other >= hot) ++other;
      const int classes[] = {0, 2, 3};
      env.send(i, other, classes[rng() % 3]);
    }
    env.run(8);
    if (slot % 500 == 499) {
      say("slot %d: %zu hot-spot cells sent, worst wait so far %lld slots, %zu outstanding", slot + 1, heads.size(),
          static_cast<long long>(log.worst()), env.outstanding());
    }
  }
  finish(env, 200000);
  return heads;
}

void test_promo_hot_spot(Env& env) {
  env.reset();
  const int hot = 2;
  const int age_limit = 3;
  set_thresholds(env, 4, 8, age_limit);
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };
  std::mt19937_64 rng(mix64(env.options.seed + 43));
  std::vector<uint64_t> heads = run_hot_spot(env, log, rng, hot);
  int64_t worst = check_waits(env, log, heads, age_limit, "hot-spot");
  say("%zu hot-spot cells to output %d from %d inputs, worst wait %lld slots, bound %llu", heads.size(), hot,
      env.num_ports, static_cast<long long>(worst), static_cast<unsigned long long>(age_bound(env, age_limit)));
}

void test_promo_classes_one_pair(Env& env) {
  env.reset();
  const int input = 6;
  const int output = 1;
  const int busy_output = 3;
  const int age_limit = 2;
  share_egress(env);
  set_thresholds(env, 4, 8, age_limit);
  IssueLog log(env);
  DiagonalIssues pair(env, input, output);
  env.on_cycle = [&](const emb::CycleOut& out) {
    log.observe(out);
    pair.observe(env, out);
  };
  std::mt19937_64 rng(mix64(env.options.seed + 47));

  // Keep a lone cell of every class of the pair waiting, the pair's input busy towards another
  // output, and every other input queued towards the pair's output
  std::array<std::vector<uint64_t>, emb::kClasses> cells;
  int slots = slots_or(env, 3000);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    int cls = static_cast<int>(rng() % emb::kClasses);
    for (int c = 0; c < emb::kClasses; ++c) {
      if (offer(log, rng, input, output, cls, 1, 1.0, &cells[cls])) break;
      cls = (cls + 1) % emb::kClasses;
    }
    offer(log, rng, input, busy_output, 0, 3, 1.0);
    for (int k = 0; k < env.num_ports; ++k) {
      if (k != input) offer(log, rng, k, output, k % emb::kClasses, 1, 1.0);
    }
    env.run(8);
    if (slot % 500 == 499) {
      say("slot %d: cells per class %zu, %zu, %zu, %zu, pair issues on the diagonal %llu, off it %llu", slot + 1,
          cells[0].size(), cells[1].size(), cells[2].size(), cells[3].size(),
          static_cast<unsigned long long>(pair.on_diagonal), static_cast<unsigned long long>(pair.off_diagonal));
    }
  }
  finish(env, 40000);

  for (int c = 0; c < emb::kClasses; ++c) {
    env.check(cells[c].size() >= 4, "class " + std::to_string(c) + " of the pair sent fewer than four cells");
    int64_t worst = check_waits(env, log, cells[c], age_limit, "class " + std::to_string(c));
    say("class %d of pair (%d,%d): %zu cells, worst wait %lld slots, bound %llu", c, input, output, cells[c].size(),
        static_cast<long long>(worst), static_cast<unsigned long long>(age_bound(env, age_limit)));
  }
  say("pair issues on its diagonal %llu, off it %llu", static_cast<unsigned long long>(pair.on_diagonal),
      static_cast<unsigned long long>(pair.off_diagonal));
  env.check(pair.on_diagonal > 0, "no issue of the pair came from a run on its diagonal");
}

// Egress deficit round robin tests

// Count cells started at an output per class among those delivered in a cycle window
std::array<uint64_t, emb::kClasses> class_starts(const Env& env, const std::unordered_map<uint64_t, int>& cls_of,
                                                 int output, uint64_t from, uint64_t to) {
  std::array<uint64_t, emb::kClasses> starts{};
  for (const auto& delivery : env.deliveries) {
    if (delivery.output != output || delivery.first_beat_cycle < from || delivery.first_beat_cycle >= to) continue;
    auto it = cls_of.find(delivery.id);
    if (it != cls_of.end()) ++starts[it->second];
  }
  return starts;
}

// Keep one output congested in the listed classes, honouring ingress pause
class Congestion {
 public:
  Congestion(Env& env, int output, std::array<double, emb::kClasses> rate)
      : env_(env),
        output_(output),
        stride_(std::min(8, env.num_ports / 2)),
        rate_(rate),
        rng_(mix64(env.options.seed + 31)),
        xoff_(env.num_ports, 0) {
    env.check(stride_ >= emb::kClasses, "congestion needs two inputs per class");
  }

  void observe(const emb::CycleOut& out) {
    for (int p = 0; p < env_.num_ports; ++p) xoff_[p] = out.port[p].ingress_xoff;
  }

  // Offer slots of arrivals, class c from inputs c and c + 8 (c + 4 below 16 ports)
  void run_slots(int slots) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int slot = 0; slot < slots; ++slot) {
      env_.run_to_phase(0);
      for (int c = 0; c < emb::kClasses; ++c) {
        for (int copy = 0; copy < 2; ++copy) {
          int input = stride_ * copy + c;
          if ((xoff_[input] >> c) & 1) continue;
          if (unit(rng_) < rate_[c] / 2) cls_of[env_.send(input, output_, c)] = c;
        }
      }
      env_.run(8);
    }
  }

  // Offer slots to settle, then the measured slots, and count the starts of each class in those
  std::array<uint64_t, emb::kClasses> measure(int settle, int slots) {
    run_slots(settle);
    const uint64_t from = static_cast<uint64_t>(env_.cycle());
    run_slots(slots);
    const uint64_t to = static_cast<uint64_t>(env_.cycle());
    return class_starts(env_, cls_of, output_, from, to);
  }

  std::unordered_map<uint64_t, int> cls_of;

 private:
  Env& env_;
  int output_;
  int stride_;
  std::array<double, emb::kClasses> rate_;
  std::mt19937_64 rng_;
  std::vector<uint8_t> xoff_;
};

void drr_setup(Env& env, uint32_t mode, uint32_t quantum) {
  env.watchdog_cycles = 200000;
  env.check(!env.apb_write(reg::kXoffLevel, 48), "XOFF_LEVEL write failed");
  env.check(!env.apb_write(reg::kXonLevel, 32), "XON_LEVEL write failed");
  env.check(!env.apb_write(reg::kEgressMode, mode), "EGRESS_MODE write failed");
  env.check(!env.apb_write(reg::kQuantum, quantum), "QUANTUM write failed");
  env.commit();
}

// Check the group's shares of the starts against their quanta
void check_shares(Env& env, const std::array<uint64_t, emb::kClasses>& starts, uint32_t mode, uint32_t quantum,
                  const std::string& what) {
  uint64_t group_total = 0;
  uint32_t quantum_total = 0;
  for (int c = 0; c < emb::kClasses; ++c) {
    if ((mode >> c) & 1) continue;
    group_total += starts[c];
    quantum_total += std::max(1u, (quantum >> (8 * c)) & 0xFF);
  }
  env.check(group_total >= 400, what + ": too few group starts to judge shares");
  for (int c = 0; c < emb::kClasses; ++c) {
    if ((mode >> c) & 1) continue;
    double share = static_cast<double>(starts[c]) / group_total;
    double want = static_cast<double>(std::max(1u, (quantum >> (8 * c)) & 0xFF)) / quantum_total;
    say("%s: class %d started %llu cells, share %.3f, quantum share %.3f", what.c_str(), c,
        static_cast<unsigned long long>(starts[c]), share, want);
    env.check(std::abs(share - want) <= 0.02, what + ": class " + std::to_string(c) + " share off its quantum");
  }
}

void test_drr_shares(Env& env) {
  env.reset();
  int output = 0;
  uint32_t quantum = 0x04030201;
  drr_setup(env, 0x0, quantum);
  Congestion load(env, output, {1.0, 1.0, 1.0, 1.0});
  env.on_cycle = [&](const emb::CycleOut& out) { load.observe(out); };
  check_shares(env, load.measure(300, slots_or(env, 4000)), 0x0, quantum, "quanta 1, 2, 3, 4");
  finish(env, 200000);
}

void test_drr_strict(Env& env) {
  env.reset();
  int output = 1;
  uint32_t mode = 0x8;
  uint32_t quantum = 0x01020101;
  drr_setup(env, mode, quantum);
  Congestion load(env, output, {1.0, 1.0, 1.0, 0.3});
  env.on_cycle = [&](const emb::CycleOut& out) { load.observe(out); };
  const int slots = slots_or(env, 4000);
  auto starts = load.measure(300, slots);

  // Check that the strict class got its load and the group shared the rest by quanta
  double strict_rate = static_cast<double>(starts[3]) / slots;
  say("strict class 3 started %llu cells in %d slots (offered 0.30 per slot)", static_cast<unsigned long long>(starts[3]),
      slots);
  env.check(strict_rate > 0.25 && strict_rate < 0.35, "strict class 3 did not get its offered load");
  check_shares(env, starts, mode, quantum, "class 3 strict");
  for (int c = 0; c < 3; ++c) env.check(starts[c] > 0, "group class " + std::to_string(c) + " starved");
  finish(env, 200000);
}

void test_drr_xoff(Env& env) {
  env.reset();
  int output = 2;
  uint32_t quantum = 0x01010101;
  drr_setup(env, 0x0, quantum);
  Congestion load(env, output, {1.0, 1.0, 1.0, 1.0});
  env.on_cycle = [&](const emb::CycleOut& out) { load.observe(out); };
  load.run_slots(300);

  // Pause class 1 of the group, whose starts the other three then share
  env.egress_xoff[output] = 1 << 1;
  auto paused = load.measure(20, slots_or(env, 2000));
  say("class 1 paused: %llu class 1 starts", static_cast<unsigned long long>(paused[1]));
  env.check(paused[1] == 0, "a paused group class was started");
  check_shares(env, paused, 0x2, quantum, "class 1 paused");

  // Resume and share four ways again
  env.egress_xoff[output] = 0;
  check_shares(env, load.measure(300, slots_or(env, 2000)), 0x0, quantum, "class 1 resumed");
  finish(env, 200000);
}

void test_drr_weight_rewrite(Env& env) {
  env.reset();
  int output = 3;
  drr_setup(env, 0x0, 0x01010101);
  Congestion load(env, output, {1.0, 1.0, 1.0, 1.0});
  env.on_cycle = [&](const emb::CycleOut& out) { load.observe(out); };
  check_shares(env, load.measure(300, slots_or(env, 2000)), 0x0, 0x01010101, "equal quanta");

  // Rewrite the quanta in mid-traffic
  env.run_to_phase(pick(env, 0, 7));
  env.check(!env.apb_write(reg::kQuantum, 0x05010101), "QUANTUM write failed");
  env.commit();
  check_shares(env, load.measure(300, slots_or(env, 2000)), 0x0, 0x05010101, "class 3 quantum 5");
  finish(env, 200000);
}

// Reads that drive strobes and data must change nothing, window reads with wait states included
void test_apb_read_strobes(Env& env) {
  env.reset();
  const uint16_t shadow[] = {0x100, 0x104, 0x108, 0x10C, 0x110, reg::kCaps, reg::kAdmitShift,
                             reg::kCreditReserve, reg::kXoffLevel, reg::kXonLevel, reg::kAgeLimit, reg::kEgressMode,
                             reg::kQuantum, reg::kPortDisable};
  std::vector<uint32_t> before;
  for (uint16_t addr : shadow) before.push_back(env.apb_read(addr));
  say("shadow registers read");

  // Read every register and window word with every strobe set and all-ones data
  for (uint16_t addr = 0; addr < 0x140; addr += 4) env.apb_read_strobed(addr, 0xF, 0xFFFFFFFF);
  if (env.options.stats_en) {
    for (int k = 0; k < 2 * emb::kStatCounters; ++k) {
      bool error = true;
      const uint16_t addr = static_cast<uint16_t>(emb::stat_low_address(k / 2) + 4 * (k % 2));
      env.apb_read_strobed(addr, 0xF, 0xFFFFFFFF, &error);
      env.check(!error, "window read with strobes gave an error");
    }
  }
  say("reads with strobes done");

  for (size_t n = 0; n < before.size(); ++n) {
    uint32_t value = env.apb_read(shadow[n]);
    env.check(value == before[n], "register " + std::to_string(shadow[n]) + " changed by a read with strobes, now " +
                                      std::to_string(value));
  }
  env.check(env.apb_read(reg::kCtrl) == 0, "a read with strobes started a commit");
  say("no register changed");
  finish(env);
}

// Statistics tests

constexpr int kStatsUsed = emb::kStatFramingDrop + 1;

// Read one counter without the harness, so that a test can place the access
uint64_t read_stat_raw(Env& env, int index, bool* error) {
  bool low_error = false;
  bool high_error = false;
  uint64_t low = env.apb_read(emb::stat_low_address(index), &low_error);
  uint64_t high = env.apb_read(static_cast<uint16_t>(emb::stat_low_address(index) + 4), &high_error);
  *error = low_error || high_error;
  return low | (high << 32);
}

// Counts the statistics must reach, kept from what the testbench sent and saw
class StatExpect {
 public:
  explicit StatExpect(Env& env) : env_(env), count_(env.num_ports, std::vector<uint64_t>(kStatsUsed, 0)) {}

  // Note a well-formed cell the test has sent
  void note(uint64_t id) {
    const Expected& record = env_.expected.at(id);
    cls_of_[id] = record.desc.cls;
    if (record.dest_map != 0 && !env_.options.mcast_en) {
      ++count_[record.desc.input][emb::stat_index(emb::kStatDestinationDrop, record.desc.cls)];
    } else {
      ++count_[record.desc.input][emb::stat_index(emb::kStatEnqueued, record.desc.cls)];
    }
  }

  // Send a cell with an injected error and note the counter it must reach
  void inject(int input, CellKind kind, int cls) {
    int output = static_cast<int>(mix64(injected_ + input) % env_.num_ports);
    ++injected_;
    env_.send(input, output, cls, kind);
    if (kind == CellKind::kCrc) ++count_[input][emb::kStatCrcDrop];
    if (kind == CellKind::kDest || kind == CellKind::kMulticast) {
      ++count_[input][emb::stat_index(emb::kStatDestinationDrop, cls)];
    }
    if (kind == CellKind::kShort || kind == CellKind::kLong) ++count_[input][emb::kStatFramingDrop];
  }

  // Totals once the core has drained
  std::vector<std::vector<uint64_t>> totals() const {
    auto totals = count_;
    for (int p = 0; p < env_.num_ports; ++p) {
      for (int c = 0; c < emb::kClasses; ++c) {
        uint64_t dropped = env_.admission_drops[p][c];
        totals[p][emb::stat_index(emb::kStatAdmissionDrop, c)] = dropped;
        totals[p][emb::stat_index(emb::kStatEnqueued, c)] -= dropped;
      }
    }
    for (const auto& delivery : env_.deliveries) {
      auto it = cls_of_.find(delivery.id);
      if (it != cls_of_.end()) ++totals[delivery.output][emb::stat_index(emb::kStatTransmitted, it->second)];
    }
    return totals;
  }

 private:
  Env& env_;
  std::vector<std::vector<uint64_t>> count_;
  std::unordered_map<uint64_t, int> cls_of_;
  uint64_t injected_ = 0;
};

const char* stat_name(int index) {
  static const char* kinds[] = {"enqueued", "admission drop", "destination drop", "transmitted", "flush drop",
                                "output drop"};
  if (index == emb::kStatCrcDrop) return "CRC drop";
  if (index == emb::kStatFramingDrop) return "framing drop";
  return index < 24 ? kinds[index / 4] : "unused";
}

const CellKind kErrorKinds[] = {CellKind::kCrc, CellKind::kDest, CellKind::kMulticast, CellKind::kShort,
                                CellKind::kLong};

// Offer random traffic with multicast and drops of every kind
void stat_traffic(Env& env, StatExpect& expect, int slots, double load, const std::function<void()>& each_slot = nullptr) {
  Generator generator(mixed_traffic(Pattern::kUniform, load, 0.1), env.num_ports, env.options.seed);
  for (int slot = 0; slot < slots; ++slot) {
    if (pick(env, 0, 99) < 8) {
      expect.inject(pick(env, 0, env.num_ports - 1), kErrorKinds[pick(env, 0, 4)], pick(env, 0, 3));
    }
    offer_slot(env, generator, [&](uint64_t id) { expect.note(id); });
    if (each_slot) each_slot();
  }
}

// Admit class 2 only while the input holds almost none of it, to cause admission drops
void force_admission_drops(Env& env) {
  env.check(!env.apb_write(reg::kAdmitShift, 0x3C33), "ADMIT_SHIFT write failed");
  env.commit();
}

// Compare every counter's sum of reads with the model's total and the testbench's count
void compare_stats(Env& env, const StatExpect& expect) {
  env.check_stat_counters();
  auto want = expect.totals();
  std::array<uint64_t, kStatsUsed> sums{};
  for (int p = 0; p < env.num_ports; ++p) {
    for (int index = 0; index < kStatsUsed; ++index) {
      uint64_t read = env.stat_sum(p, index);
      if (read != want[p][index]) {
        env.fail("port " + std::to_string(p) + " " + stat_name(index) + " counter " + std::to_string(index) +
                 " reads a total of " + std::to_string(read) + ", the testbench counted " +
                 std::to_string(want[p][index]));
      }
      sums[index] += read;
    }
  }
  for (int index = 0; index < kStatsUsed; ++index) {
    if (sums[index]) {
      say("%-16s counter %2d: %llu over all ports", stat_name(index), index, static_cast<unsigned long long>(sums[index]));
    }
  }
  say("every counter agrees with the model and the testbench");
}

void test_stats_counters(Env& env) {
  env.reset();
  force_admission_drops(env);
  StatExpect expect(env);
  stat_traffic(env, expect, slots_or(env, 600), 0.5);
  finish(env, 200000);
  compare_stats(env, expect);

  // Check that a counter just read reads zero
  for (int p = 0; p < env.num_ports; ++p) {
    env.select_stat_port(p);
    for (int index = 0; index < emb::kStatCounters; ++index) {
      env.check(env.read_selected_stat(p, index) == 0, "a counter did not clear on read");
    }
  }
  say("every counter reads zero after its read");
}

void test_stats_same_cycle(Env& env) {
  env.reset();
  env.model_apb_wait_max = 0;
  int port = 2;
  StatExpect expect(env);
  uint64_t total = 0;
  int sent = 0;

  // Place the low word's access phase from eight cycles before to eight after the drop is counted,
  // which covers every cycle in which a read and the event meet
  env.check(!env.apb_write(reg::kStatPort, static_cast<uint32_t>(port)), "statistics port select failed");
  for (int round = 0; round < 3; ++round) {
    for (int offset = -8; offset <= 8; ++offset) {
      env.run(16);
      env.run_to_phase(0);
      expect.inject(port, CellKind::kCrc, 0);
      ++sent;
      int64_t increment = env.cycle() + 1 + 8;
      while (env.cycle() < increment + offset - 2) env.step();
      bool error = false;
      total += read_stat_raw(env, emb::kStatCrcDrop, &error);
      env.check(!error, "statistics read failed");
    }
  }
  env.run(32);
  bool error = false;
  total += read_stat_raw(env, emb::kStatCrcDrop, &error);
  env.check(!error, "final statistics read failed");
  say("%d CRC drops, reads around each increment sum to %llu", sent, static_cast<unsigned long long>(total));
  env.check(total == static_cast<uint64_t>(sent), "a read in the cycle of an increment lost or doubled a count");
  env.check(total == env.model().stat_count(port, emb::kStatCrcDrop), "the sum of reads differs from the model's total");
  finish(env, 4000);
}

void test_stats_reads_in_traffic(Env& env) {
  env.reset();
  force_admission_drops(env);
  StatExpect expect(env);
  int reads = 0;
  stat_traffic(env, expect, slots_or(env, 800), 0.6, [&] {
    if (pick(env, 0, 3) != 0) return;
    env.read_stat(pick(env, 0, env.num_ports - 1), pick(env, 0, emb::kStatCounters - 1));
    ++reads;
  });
  say("%d counter reads during traffic", reads);
  finish(env, 200000);
  compare_stats(env, expect);
}

void test_stats_reset(Env& env) {
  env.reset();
  force_admission_drops(env);
  StatExpect expect(env);
  stat_traffic(env, expect, 300, 1.0);

  // Let the drivers put their last cells on the wire, so that nothing arrives after the reset
  env.run_until([&] { return env.ingress_idle(); }, 400, "the ingress drivers to empty");
  env.run(pick(env, 0, 7));
  say("asserting reset under full load with %zu cells outstanding", env.outstanding());
  env.reset(3);
  for (int p = 0; p < env.num_ports; ++p) {
    env.select_stat_port(p);
    for (int index = 0; index < emb::kStatCounters; ++index) {
      uint64_t value = env.read_selected_stat(p, index);
      env.check(value == 0, "port " + std::to_string(p) + " " + stat_name(index) + " counter reads " +
                                std::to_string(value) + " after reset");
    }
  }
  say("every counter of every port reads zero after reset");
  finish(env, 20000);
}

void test_stats_build_off(Env& env) {
  env.check(env.num_ports >= 8, "this test sends from inputs 0 to 7 and needs at least 8 ports");
  env.reset();
  bool enabled = (env.apb_read(reg::kBuild) >> 9) & 1;
  env.check(enabled == env.options.stats_en, "BUILD.STATS_EN differs from the build under test");
  for (int n = 0; n < 8; ++n) env.send(n, (n + 3) % env.num_ports, n % 4);
  finish(env, 4000);
  bool select_error = env.apb_write(reg::kStatPort, 4);
  bool error = false;
  uint64_t value = read_stat_raw(env, emb::stat_index(emb::kStatEnqueued, 0), &error);
  say("STATS_EN %d: port select pslverr %d, enqueued counter of port 4 reads %llu, pslverr %d", enabled, select_error,
      static_cast<unsigned long long>(value), error);
  if (enabled) {
    env.check(!select_error && !error && value == 1, "the one class 0 cell of port 4 was not counted once");
  } else {
    env.check(select_error && error, "a statistics address answered in a build without statistics");
  }
}

// Memory protection tests

// Memory numbers of the error log
enum MemoryNumber {
  kMemCell = 0,
  kMemLink = 1,
  kMemFree = 2,
  kMemFanout = 3,
  kMemEgressCell = 4,
  kMemEgressLink = 5,
  kMemEgressFree = 6,
  kMemFencedPlane = 7
};

enum IrqBit {
  kIrqCorrected = 0,
  kIrqPoisoned = 1,
  kIrqEgressUncorrectable = 2,
  kIrqIngressDrop = 3,
  kIrqFlush = 4,
  kIrqOutputFlush = 5,
  kIrqPlaneDrained = 6,
  kIrqFencedBeat = 7,
  kIrqPortDrained = 8
};

// The register header's interrupt bits and memory numbers agree with these
static_assert(EMB_CIOQ_IRQ_CORRECTED == 1u << kIrqCorrected && EMB_CIOQ_IRQ_POISONED == 1u << kIrqPoisoned &&
              EMB_CIOQ_IRQ_EGRESS_UNCORRECTABLE == 1u << kIrqEgressUncorrectable &&
              EMB_CIOQ_IRQ_INGRESS_DROP == 1u << kIrqIngressDrop && EMB_CIOQ_IRQ_FLUSH == 1u << kIrqFlush &&
              EMB_CIOQ_IRQ_OUTPUT_FLUSH == 1u << kIrqOutputFlush &&
              EMB_CIOQ_IRQ_PORT_DRAINED == 1u << kIrqPortDrained &&
              EMB_CIOQ_IRQ_PLANE_DRAINED == 1u << kIrqPlaneDrained &&
              EMB_CIOQ_IRQ_FENCED_BEAT == 1u << kIrqFencedBeat && EMB_CIOQ_IRQ_MASK == 0x1FFu &&
              EMB_CIOQ_IRQ_FATAL_MASK == (1u << kIrqFlush | 1u << kIrqOutputFlush));
static_assert(EMB_CIOQ_MEM_INPUT_CELL == kMemCell && EMB_CIOQ_MEM_INPUT_LINK == kMemLink &&
              EMB_CIOQ_MEM_INPUT_FREE == kMemFree && EMB_CIOQ_MEM_FANOUT == kMemFanout &&
              EMB_CIOQ_MEM_EGRESS_CELL == kMemEgressCell && EMB_CIOQ_MEM_EGRESS_LINK == kMemEgressLink &&
              EMB_CIOQ_MEM_EGRESS_FREE == kMemEgressFree && EMB_CIOQ_MEM_FENCED_PLANE == kMemFencedPlane);

constexpr int kRowBits = 512;
constexpr int kFreeBits = 9;
constexpr int kEgressFreeBits = 6;      // a cell of one egress bank
constexpr int kEgressLinkBits = 1 + 6;  // next copy of a class queue, {bank, cell}

// Hamming bits r of an n-bit word, the smallest with 2^r >= n + r + 1
int hamming_bits(int data_bits) {
  int r = 0;
  while ((1 << r) < data_bits + r + 1) ++r;
  return r;
}

// Column of data bit k: the (k+1)-th integer from 3 up that is not a power of two
uint32_t data_column(int bit) {
  uint32_t value = 2;
  for (int seen = -1; seen < bit;) {
    ++value;
    if (value & (value - 1)) ++seen;
  }
  return value;
}

// Syndrome {e, s} of a stored word {P, C, D} read back with the listed bits inverted
uint32_t expected_syndrome(int data_bits, const std::vector<int>& flips) {
  const int r = hamming_bits(data_bits);
  uint32_t s = 0;
  for (int bit : flips) {
    if (bit < data_bits) {
      s ^= data_column(bit);
    } else if (bit < data_bits + r) {
      s ^= 1u << (bit - data_bits);
    }
  }
  return static_cast<uint32_t>(flips.size() % 2) << r | s;
}

// Two distinct data bits in [low, high]
std::vector<int> two_bits(Env& env, int low, int high) {
  int first = pick(env, low, high);
  int second = pick(env, low, high - 1);
  if (second >= first) ++second;
  return {first, second};
}

void require_ecc(Env& env) {
  env.check(env.options.ecc_en, "this test needs a build with ECC_EN set");
  env.check(env.options.stats_en, "this test reads the statistics counters");
  bool built = (env.apb_read(reg::kBuild) >> 10) & 1;
  env.check(built, "BUILD.ECC_EN reads 0 in a build with ECC_EN set");
}

void set_pause(Env& env, int output, int cls, bool on) {
  if (on) {
    env.egress_xoff[output] = static_cast<uint8_t>(env.egress_xoff[output] | (1 << cls));
  } else {
    env.egress_xoff[output] = static_cast<uint8_t>(env.egress_xoff[output] & ~(1 << cls));
  }
}

bool all_gone(const Env& env, const std::vector<uint64_t>& ids) {
  for (uint64_t id : ids) {
    if (env.expected.count(id)) return false;
  }
  return true;
}

// Wait until every listed cell has been received, written and linked
void wait_stored(Env& env, const std::vector<uint64_t>& ids) {
  env.run_until(
      [&] {
        for (uint64_t id : ids) {
          auto it = env.expected.find(id);
          if (it == env.expected.end() || it->second.last_beat_cycle == 0) return false;
          if (static_cast<uint64_t>(env.cycle()) < it->second.last_beat_cycle + 8) return false;
        }
        return true;
      },
      4000, "the held cells to be stored");
}

void wait_gone(Env& env, const std::vector<uint64_t>& ids, uint64_t bound = 4000) {
  env.run_until([&] { return all_gone(env, ids); }, bound, "the cells to leave or be dropped");
}

// Send cells of one queue and return their ids
std::vector<uint64_t> send_queue(Env& env, int input, int output, int cls, int count) {
  std::vector<uint64_t> ids;
  for (int n = 0; n < count; ++n) ids.push_back(env.send(input, output, cls));
  return ids;
}

// Stop an output and send a queue to it, then wait until its copies sit in the egress buffer
std::vector<uint64_t> hold_at_egress(Env& env, int input, int output, int cls, int count) {
  env.tready_force[output] = 0;
  auto ids = send_queue(env, input, output, cls, count);
  env.run_until([&] { return env.issue_count[input][output] >= static_cast<uint64_t>(count); }, 4000,
                "the " + std::to_string(count) + " cells to be issued");
  env.run(40);
  return ids;
}

int cell_number(Env& env, uint64_t id, int want_bank) {
  int bank = -1;
  int cell = -1;
  env.check(env.find_cell(id, &bank, &cell), "cell " + std::to_string(id) + " not found in its input buffer");
  env.check(bank == want_bank, "cell " + std::to_string(id) + " sits in bank " + std::to_string(bank) +
                                   ", alternation from an empty queue puts it in bank " + std::to_string(want_bank));
  env.check(cell >= 0 && cell < kInputBankCells, "cell number out of range");
  return cell;
}

struct LogEntry {
  bool uncorrectable = false;
  int memory = 0;
  int port = 0;
  int bank = 0;
  int64_t address = -1;  // -1 when the test cannot know it
  uint32_t syndrome = 0;
  bool overflow = false;
};

// Read the error log and compare every field with what the test planted
void check_log(Env& env, const LogEntry& want) {
  uint32_t log = env.apb_read(reg::kErrLog);
  uint32_t address = env.apb_read(reg::kErrAddr);
  uint32_t syndrome = env.apb_read(reg::kErrSyndrome);
  say("ERR_LOG 0x%05x (memory %u, port %u, bank %u, overflow %u), ERR_ADDR 0x%03x, ERR_SYNDROME 0x%03x", log,
      (log >> 4) & 7, (log >> 8) & 0x1F, (log >> 16) & 1, (log >> 1) & 1, address, syndrome);
  env.check(log & 1, "ERR_LOG.VALID is clear after an error");
  env.check(((log >> 2) & 1) == want.uncorrectable, "ERR_LOG.UNCORRECTABLE is " + std::to_string((log >> 2) & 1));
  env.check(((log >> 4) & 7) == static_cast<uint32_t>(want.memory),
            "ERR_LOG memory " + std::to_string((log >> 4) & 7) + ", planted in memory " + std::to_string(want.memory));
  env.check(((log >> 8) & 0x1F) == static_cast<uint32_t>(want.port),
            "ERR_LOG port " + std::to_string((log >> 8) & 0x1F) + ", planted at port " + std::to_string(want.port));
  env.check(((log >> 16) & 1) == static_cast<uint32_t>(want.bank), "ERR_LOG bank differs from the planted word's");
  env.check(((log >> 1) & 1) == want.overflow, std::string("ERR_LOG.OVERFLOW is ") + ((log >> 1) & 1 ? "set" : "clear"));
  env.check((log & ~0x11F77u) == 0, "ERR_LOG has bits set outside its fields");
  if (want.address >= 0) {
    env.check(address == static_cast<uint32_t>(want.address),
              "ERR_ADDR " + std::to_string(address) + ", planted at " + std::to_string(want.address));
  }
  env.check(syndrome == want.syndrome,
            "ERR_SYNDROME " + std::to_string(syndrome) + ", the code gives " + std::to_string(want.syndrome));
}

void clear_log(Env& env) {
  env.check(!env.apb_write(reg::kErrLog, 1), "ERR_LOG write failed");
  env.check(env.apb_read(reg::kErrLog) == 0, "ERR_LOG not clear after writing 1 to VALID");
  env.check(env.apb_read(reg::kErrAddr) == 0 && env.apb_read(reg::kErrSyndrome) == 0,
            "ERR_ADDR or ERR_SYNDROME not clear after the log was cleared");
}

void check_irq_bit(Env& env, int bit, bool set) {
  uint32_t status = env.apb_read(reg::kIrqStatus);
  env.check(((status >> bit) & 1) == set, "IRQ_STATUS " + std::to_string(status) + ": bit " + std::to_string(bit) +
                                               (set ? " is clear" : " is set"));
}

// Clear the log and the CORRECTED status, and check that the status bit falls
void clear_corrected(Env& env) {
  clear_log(env);
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqCorrected), "IRQ_STATUS write failed");
  check_irq_bit(env, kIrqCorrected, false);
}

// Read one counter with the core settled and compare its running sum with the model and the test
void expect_stat(Env& env, int port, int index, uint64_t want) {
  env.run(32);
  env.read_stat(port, index);
  uint64_t sum = env.stat_sum(port, index);
  uint64_t model = env.model().stat_count(port, index);
  say("port %d counter %d: %llu read, model %llu, test %llu", port, index, static_cast<unsigned long long>(sum),
      static_cast<unsigned long long>(model), static_cast<unsigned long long>(want));
  env.check(sum == model, "counter " + std::to_string(index) + " of port " + std::to_string(port) + " differs from the model");
  env.check(sum == want, "counter " + std::to_string(index) + " of port " + std::to_string(port) +
                             " differs from the errors the test planted");
}

TrafficConfig background(double load, std::array<double, emb::kClasses> weights) {
  TrafficConfig config = traffic(Pattern::kUniform, load, false);
  config.class_weight = weights;
  return config;
}

// Plant a bitmap error in a multicast cell whose beat 0 is accepted in cycle start, in the cycle of
// its last beat, which is after its bitmap is written and before it is linked
void plant_fanout(Env& env, uint64_t id, int64_t start, const std::vector<int>& flips) {
  while (env.cycle() < start + 7) env.step();
  const uint64_t last = env.expected.at(id).last_beat_cycle;
  env.check(last == static_cast<uint64_t>(start + 7),
            "multicast cell " + std::to_string(id) + " did not end in the cycle planned (" +
                std::to_string(start + 7) + "), last beat " + (last ? "in cycle " + std::to_string(last) : "not yet"));
  env.check(env.inject_fanout_error(id, flips), "cannot flip the bitmap of multicast cell " + std::to_string(id) +
                                                    " between its allocation and its linking");
}

// Issue of the unicast queue (input, output, class): the cycle y of its first issue step with a count
struct IssueWatch {
  int input = 0;
  int output = 0;
  int cls = 0;
  int64_t issue = -1;
  int count = 0;
  void observe(const Env& env, const emb::CycleOut& out) {
    if (issue >= 0 || !out.issue_valid) return;
    const emb::Xfer& xfer = out.issue[input];
    if (xfer.matched && xfer.output == output && xfer.cls == cls && xfer.count > 0) {
      issue = env.cycle() - 1;
      count = xfer.count;
    }
  }
};

// Flush of an input seen at the observation point since a given index of the harness's list, -1 if none
int64_t flush_seen(const Env& env, int input, size_t from) {
  for (size_t k = from; k < env.flushes.size(); ++k) {
    if (env.flushes[k].first == input) return env.flushes[k].second;
  }
  return -1;
}

// Wait for the flush of an input, reported by the core at its observation point or predicted by
// the model from a planted link entry. Without the core, a flush that the model does not predict
// is started by the test in the cycle D that the specification gives for the planted word.
int64_t await_flush(Env& env, int input, bool model_predicts, const std::function<int64_t()>& predicted,
                    uint64_t bound) {
  const size_t before = env.flushes.size();
  env.run_until(
      [&] {
        if (flush_seen(env, input, before) >= 0) return true;
        int64_t due = predicted();
        if (env.options.model_only && !model_predicts && due >= 0 && env.cycle() + 1 == due) env.start_flush(input);
        return false;
      },
      bound, "the flush of input " + std::to_string(input));
  const int64_t flush = flush_seen(env, input, before);
  say("input %d flushed from cycle %lld (slot %lld phase %lld), predicted %lld", input, static_cast<long long>(flush),
      static_cast<long long>(flush / 8), static_cast<long long>(flush % 8), static_cast<long long>(predicted()));
  for (const auto& entry : env.flushes) {
    env.check(entry.first == input, "input " + std::to_string(entry.first) + " was flushed as well");
  }
  return flush;
}

// Cells sent and their fate per input, kept by the test beside the harness's scoreboard
class Conservation {
 public:
  explicit Conservation(Env& env) : env_(env), sent_(env.num_ports) {}

  void note(uint64_t id) {
    const Expected& record = env_.expected.at(id);
    sent_[record.desc.input][record.desc.cls].push_back(id);
    dest_[id] = record.dest_map ? record.dest_map : 1u << record.desc.output;
  }

  // Cells of an input that were neither delivered in full nor admission drops, per class
  std::array<uint64_t, emb::kClasses> missing(int input) const {
    std::map<uint64_t, uint32_t> delivered;
    for (const auto& delivery : env_.deliveries) {
      if (delivery.input == input) delivered[delivery.id] |= 1u << delivery.output;
    }
    std::array<uint64_t, emb::kClasses> count{};
    for (int c = 0; c < emb::kClasses; ++c) {
      for (uint64_t id : sent_[input][c]) {
        if (env_.disabled_drop_ids.count(id)) continue;
        auto removed = env_.removed_copies.find(id);
        const uint32_t dest = dest_.at(id) & ~(removed == env_.removed_copies.end() ? 0u : removed->second);
        auto it = delivered.find(id);
        if (it == delivered.end() || it->second != dest) ++count[c];
      }
      count[c] -= env_.admission_drops[input][c];
    }
    return count;
  }

  // Check that only the flushed input misses cells, and that its flush counters hold exactly those
  void check(int flushed) {
    for (int p = 0; p < env_.num_ports; ++p) {
      auto lost = missing(p);
      uint64_t total = std::accumulate(lost.begin(), lost.end(), 0ull);
      if (p != flushed) {
        env_.check(total == 0, "input " + std::to_string(p) + " lost " + std::to_string(total) + " cells");
        continue;
      }
      uint32_t drop = env_.apb_read(static_cast<uint16_t>(reg::kDrop + reg::kDropStride * p + reg::kDropFlush));
      uint64_t counted = 0;
      for (int c = 0; c < emb::kClasses; ++c) {
        int index = emb::stat_index(emb::kStatFlushDrop, c);
        env_.read_stat(p, index);
        counted += env_.stat_sum(p, index);
        say("input %d class %d: %llu cells neither delivered nor dropped at admission, flush counter %llu", p, c,
            static_cast<unsigned long long>(lost[c]), static_cast<unsigned long long>(env_.stat_sum(p, index)));
        env_.check(env_.stat_sum(p, index) == lost[c], "flush drop counter of class " + std::to_string(c) +
                                                            " differs from the cells the input lost");
        env_.check(env_.stat_sum(p, index) == env_.model().stat_count(p, index),
                   "flush drop counter of class " + std::to_string(c) + " differs from the model");
      }
      say("input %d: DROP flush register %u, %llu cells lost in all", p, drop, static_cast<unsigned long long>(total));
      env_.check(drop == total && counted == total, "DROP flush register differs from the cells the input lost");
    }
  }

 private:
  Env& env_;
  std::vector<std::array<std::vector<uint64_t>, emb::kClasses>> sent_;
  std::unordered_map<uint64_t, uint32_t> dest_;
};

// Registers after a flush: the fatal interrupt, its status, FLUSH_PORTS and the uncorrectable count
void check_flush_registers(Env& env, int input, bool fatal_seen) {
  env.check(fatal_seen, "irq_fatal_o never rose after the flush, with FLUSH enabled at reset");
  uint32_t ports = env.apb_read(reg::kFlushPorts);
  say("FLUSH_PORTS 0x%08x, IRQ_STATUS 0x%02x", ports, env.apb_read(reg::kIrqStatus));
  env.check(ports == 1u << input, "FLUSH_PORTS does not name exactly the flushed input");
  check_irq_bit(env, kIrqFlush, true);
  expect_stat(env, input, emb::kStatInputQueueError, 1);

  // Clear the status and the port bit, and watch irq_fatal_o fall
  env.check(!env.apb_write(reg::kFlushPorts, 1u << input), "FLUSH_PORTS write failed");
  env.check(env.apb_read(reg::kFlushPorts) == 0, "FLUSH_PORTS bit not cleared by writing 1");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqFlush), "IRQ_STATUS write failed");
  check_irq_bit(env, kIrqFlush, false);
}

void test_ecc_single_input(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 3;
  const int output = 9 % env.num_ports;
  const int cls = 3;
  env.check(!env.apb_write(reg::kIrqEnable, 0x31), "IRQ_ENABLE write failed");
  env.start_traffic(background(0.4, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 40);

  // Correct a row of a held cell's input bank copy
  set_pause(env, output, cls, true);
  auto ids = send_queue(env, input, output, cls, 3);
  wait_stored(env, ids);
  int cell = cell_number(env, ids[0], 0);
  int row = pick(env, 0, 3);
  std::vector<int> flips = {pick(env, 0, kRowBits - 1)};
  env.check(env.inject_cell_error(ids[0], row, flips), "cannot flip a row of a stored cell");
  say("flipped bit %d of row %d of cell %d in bank 0 of input %d", flips[0], row, cell, input);
  set_pause(env, output, cls, false);
  wait_gone(env, ids);
  say("three cells delivered intact");
  check_log(env, {false, kMemCell, input, 0, 4 * cell + row, expected_syndrome(kRowBits, flips), false});
  check_irq_bit(env, kIrqCorrected, true);
  expect_stat(env, input, emb::kStatInputCorrected, 1);
  clear_corrected(env);

  // Correct the link entry of the first cell, which names the third and is read when the first leaves
  set_pause(env, output, cls, true);
  ids = send_queue(env, input, output, cls, 3);
  wait_stored(env, ids);
  int head = cell_number(env, ids[0], 0);
  cell_number(env, ids[2], 0);
  const std::vector<int> link_flips = {kLinkBits + pick(env, 0, hamming_bits(kLinkBits) - 1)};
  env.check(env.inject_link_error(ids[0], link_flips), "cannot flip the link entry of a stored cell");
  say("flipped Hamming bit %d of the link entry of cell %d in bank 0", link_flips[0], head);
  set_pause(env, output, cls, false);
  wait_gone(env, ids);
  const LogEntry link_log{false, kMemLink, input, 0, head, expected_syndrome(kLinkBits, link_flips), false};
  check_log(env, link_log);
  expect_stat(env, input, emb::kStatInputCorrected, 2);

  // Correct a multicast bitmap, read at linking, while the log still holds the link error
  if (env.options.mcast_en) {
    uint32_t bitmap = (1u << output) | (1u << ((output + 5) % env.num_ports));
    env.stop_traffic();
    env.run_until([&] { return env.ingress_idle(); }, 4000, "the ingress drivers to empty");
    const int64_t start = env.cycle() + 1;
    uint64_t id = env.send_multicast(input, bitmap, 2);
    flips.assign(1, pick(env, 0, env.num_ports - 1));
    plant_fanout(env, id, start, flips);
    env.start_traffic(background(0.4, {1, 1, 1, 0}), env.options.seed + 1);
    int bank = -1;
    int number = -1;
    env.check(env.find_cell(id, &bank, &number), "the multicast cell is not in its input buffer");
    say("flipped bit %d of the bitmap of multicast cell %llu in bank %d", flips[0], static_cast<unsigned long long>(id), bank);
    wait_gone(env, {id});
    auto copies = copies_by_cell(env);
    env.check(copies[id] == bitmap, "the multicast cell did not reach exactly its bitmap");
    LogEntry overflowed = link_log;
    overflowed.overflow = true;
    check_log(env, overflowed);
    expect_stat(env, input, emb::kStatInputCorrected, 3);
  }
  clear_log(env);

  env.stop_traffic();
  finish(env);
  env.check_stat_counters();
  say("every counter agrees with the model");
}

// Correct a multicast bitmap with a fresh log, once in a data bit and once in a check bit, so that
// the logged syndrome depends on the bitmap's width
void test_ecc_single_fanout(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int input = 5;
  const int width = env.num_ports;
  const uint32_t bitmap = (1u << 3) | (1u << (14 % width));
  env.check(!env.apb_write(reg::kIrqEnable, 0x31), "IRQ_ENABLE write failed");

  for (int round = 0; round < 2; ++round) {
    // Plant the flip while the cell is between its allocation and its linking
    env.run_until([&] { return env.ingress_idle(); }, 4000, "the ingress drivers to empty");
    const int64_t start = env.cycle() + 1;
    uint64_t id = env.send_multicast(input, bitmap, 1 + round);
    const std::vector<int> flips = {round == 0 ? pick(env, 0, width - 1) : width + pick(env, 0, hamming_bits(width))};
    plant_fanout(env, id, start, flips);
    int bank = -1;
    int number = -1;
    env.check(env.find_cell(id, &bank, &number), "the multicast cell is not in its input buffer");
    say("flipped bit %d of the %d-bit bitmap word of multicast cell %d in bank %d", flips[0], width, number, bank);

    // Deliver it beside other traffic, to exactly its bitmap
    env.start_traffic(background(0.3, {1, 1, 1, 1}), env.options.seed + round);
    wait_gone(env, {id});
    env.stop_traffic();
    env.check(copies_by_cell(env)[id] == bitmap, "the multicast cell did not reach exactly its bitmap");
    check_log(env, {false, kMemFanout, input, bank, number, expected_syndrome(width, flips), false});
    check_irq_bit(env, kIrqCorrected, true);
    expect_stat(env, input, emb::kStatInputCorrected, static_cast<uint64_t>(round + 1));
    clear_corrected(env);
  }
  finish(env);
  env.check_stat_counters();
  say("every counter agrees with the model");
}

// Read a corrected-word counter that unplaced free-list reads have left open to the model, and
// check that it counted at least one word
uint64_t read_unplaced_count(Env& env, int port, int index) {
  env.run(32);
  const uint64_t count = env.read_stat(port, index);
  say("port %d counter %d: %llu corrected words read", port, index, static_cast<unsigned long long>(count));
  env.check(count >= 1, "counter " + std::to_string(index) + " of port " + std::to_string(port) +
                            " counted no corrected word after an allocation read a planted one");
  return count;
}

// Check the log of a corrected free-list word planted in every position of one list. Every word
// read after the first sets OVERFLOW, so the counter gives it.
void check_free_log(Env& env, int memory, int port, int bank, int data_bits, const std::vector<int>& flips,
                    uint64_t count, int positions) {
  check_log(env, {false, memory, port, bank, -1, expected_syndrome(data_bits, flips), count > 1});
  const uint32_t address = env.apb_read(reg::kErrAddr);
  env.check(address < static_cast<uint32_t>(positions), "ERR_ADDR " + std::to_string(address) +
                                                            " is not a position of the free list");
  check_irq_bit(env, kIrqCorrected, true);
  clear_corrected(env);
}

// Plant a corrected error in every word of a free list, because the specification leaves the list
// order free, and allocate one cell from it
void test_ecc_single_free_list(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 4;
  const int bank = 0;

  // Use every cell of both banks once, so that later allocations read the list's storage
  for (int n = 0; n < 2 * kInputBankCells + 64; ++n) env.send(input, n % env.num_ports, 0);
  env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 40000, "the fill traffic to drain");
  say("%zu cells passed through input %d", env.deliveries.size(), input);

  // Flip one bit in every position, then allocate one cell from bank 0
  const std::vector<int> flips = {pick(env, 0, kFreeBits + hamming_bits(kFreeBits))};
  for (int position = 0; position < kInputBankCells; ++position) {
    env.check(env.inject_free_error(input, bank, position, flips), "cannot flip a free-list word");
  }
  say("flipped bit %d of every word of the bank 0 free list of input %d", flips[0], input);
  uint64_t id = env.send(input, 1, 1);
  wait_gone(env, {id});
  env.settle_unplaced_errors();
  say("probe cell delivered intact");
  const uint64_t count = read_unplaced_count(env, input, emb::kStatInputCorrected);
  check_free_log(env, kMemFree, input, bank, kFreeBits, flips, count, kInputBankCells);
  finish(env);
  env.check_stat_counters();
}

void test_ecc_single_egress(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 4;
  const int output = 12 % env.num_ports;
  const int cls = 1;
  env.check(!env.apb_write(reg::kIrqEnable, 0x31), "IRQ_ENABLE write failed");
  env.start_traffic(background(0.3, {1, 0, 1, 1}), env.options.seed);

  // Stop the egress, so that two cells fill the transmit buffer and the third stays in its bank
  auto ids = hold_at_egress(env, input, output, cls, 3);
  int row = pick(env, 0, 3);
  std::vector<int> flips = {pick(env, 0, kRowBits - 1)};
  env.check(env.inject_egress_error(ids[2], output, row, flips), "cannot flip a row of a queued egress copy");
  say("flipped bit %d of row %d of the third cell in its egress bank at output %d", flips[0], row, output);
  env.tready_force[output] = -1;
  wait_gone(env, ids);
  say("three cells delivered intact");

  // Expect bank 0, because the third cell of a queue that started empty sits in input bank 0
  uint32_t address = env.apb_read(reg::kErrAddr);
  env.check(address % 4 == static_cast<uint32_t>(row), "ERR_ADDR does not name the planted row");
  check_log(env, {false, kMemEgressCell, output, 0, address, expected_syndrome(kRowBits, flips), false});
  check_irq_bit(env, kIrqCorrected, true);
  expect_stat(env, output, emb::kStatOutputCorrected, 1);
  expect_stat(env, input, emb::kStatInputCorrected, 0);
  env.stop_traffic();
  finish(env);
  env.check_stat_counters();
}

// Correct an egress link entry and an egress free-list word
void test_ecc_single_egress_queue(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 8 % env.num_ports;
  const int output = 22 % env.num_ports;
  const int cls = 2;
  env.check(!env.apb_write(reg::kIrqEnable, 0x31), "IRQ_ENABLE write failed");

  // Stop the egress: two copies start and fill the transmit buffer, three stay queued
  auto ids = hold_at_egress(env, input, output, cls, 5);

  // Flip one bit of the link entry of the fourth copy, which names the fifth and is read when the
  // fourth starts
  int bank = 0;
  int cell = 0;
  int next_bank = 0;
  int next_cell = 0;
  env.check(env.egress_location(ids[3], output, &bank, &cell), "the fourth cell is not in an egress bank");
  env.check(env.egress_location(ids[4], output, &next_bank, &next_cell), "the fifth cell is not in an egress bank");
  const int entry = env.egress_link_entry(output, bank, cell);
  if (entry >= 0) {
    say("link entry of egress cell %d in bank %d holds 0x%02x, the fifth cell is cell %d in bank %d", cell, bank,
        entry, next_cell, next_bank);
    env.check(entry == kEgressBankCells * next_bank + next_cell, "the link entry of the fourth copy does not name the fifth");
  }
  const std::vector<int> link_flips = {pick(env, 0, kEgressLinkBits + hamming_bits(kEgressLinkBits))};
  env.check(env.inject_egress_link_error(ids[3], output, link_flips), "cannot flip the egress link entry of a queued copy");
  say("flipped bit %d of the egress link entry of cell %d in bank %d at output %d", link_flips[0], cell, bank, output);
  env.tready_force[output] = -1;
  wait_gone(env, ids);
  say("five cells delivered intact and in order");
  check_log(env, {false, kMemEgressLink, output, bank, cell, expected_syndrome(kEgressLinkBits, link_flips), false});
  check_irq_bit(env, kIrqCorrected, true);
  expect_stat(env, output, emb::kStatOutputCorrected, 1);
  expect_stat(env, input, emb::kStatInputCorrected, 0);
  clear_corrected(env);

  // Pass enough cells through the output that every word of both free lists is written
  const int fill = 3 * kEgressBankCells;
  for (int n = 0; n < fill; ++n) env.send((input + 1 + n % 12) % env.num_ports, output, n % 4);
  env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 20000, "the fill traffic to drain");
  say("%d cells passed through output %d", fill, output);

  // Flip one bit in every position of the bank 0 list, then send a cell that lands in egress bank 0
  const std::vector<int> free_flips = {pick(env, 0, kEgressFreeBits + hamming_bits(kEgressFreeBits))};
  for (int position = 0; position < kEgressBankCells; ++position) {
    env.check(env.inject_egress_free_error(output, 0, position, free_flips), "cannot flip an egress free-list word");
  }
  say("flipped bit %d of every word of the bank 0 free list of output %d", free_flips[0], output);
  uint64_t probe = env.send(input, output, cls);
  wait_gone(env, {probe});
  env.settle_unplaced_errors();
  say("probe cell delivered intact");
  const uint64_t count = read_unplaced_count(env, output, emb::kStatOutputCorrected);
  check_free_log(env, kMemEgressFree, output, 0, kEgressFreeBits, free_flips, count, kEgressBankCells);
  finish(env);
  env.check_stat_counters();
}

// Poison a held cell at its input bank and check its drop, its credit and its counters
void poison_run(Env& env, bool header_class) {
  env.reset();
  require_ecc(env);
  const int input = 6;
  const int output = 14 % env.num_ports;
  const int cls = 1;
  const int reserve = 4;

  // Leave class 1 a reserve of 4 per egress bank and no shared pool, class 0 the rest
  env.check(!env.apb_write(reg::kCreditReserve, static_cast<uint32_t>(reserve << 8 | (64 - reserve))),
            "CREDIT_RESERVE write failed");
  env.commit();
  env.check(!env.apb_write(reg::kIrqEnable, 0x32), "IRQ_ENABLE write failed");
  env.start_traffic(background(0.3, {1, 0, 0, 0}), env.options.seed);
  env.run(8 * 20);

  // Hold the cell in its input bank and plant two flipped bits
  set_pause(env, output, cls, true);
  uint64_t poisoned = env.send(input, output, cls);
  wait_stored(env, {poisoned});
  int cell = cell_number(env, poisoned, 0);
  int row = 0;
  std::vector<int> flips;
  if (header_class) {
    // Flip the class, bits 2:1 of header byte 0, which row 0 holds in data bits 2:1
    flips.assign({1, 2});
    const uint32_t syndrome = expected_syndrome(kRowBits, flips);
    env.check((syndrome >> hamming_bits(kRowBits)) == 0 && syndrome != 0,
              "the two flips would not be detected as a double error");
  } else {
    row = pick(env, 1, 3);
    flips = two_bits(env, 0, kRowBits - 1);
  }
  env.check(env.inject_cell_error(poisoned, row, flips), "cannot flip a row of a stored cell");
  say("flipped %zu bits (%d, %d, ...) of row %d of cell %d%s", flips.size(), flips[0], flips[1], row, cell,
      header_class ? ", the class bits of the header" : "");

  // Count class 1 issues at the output while its egress is stopped
  IssueWatch watch{input, output, cls};
  int issued = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    if (!out.issue_valid) return;
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.count > 0 && xfer.output == output && xfer.cls == cls) issued += xfer.count;
    }
  };
  env.tready_force[output] = 0;
  set_pause(env, output, cls, false);
  env.run_until([&] { return watch.issue >= 0; }, 2000, "the poisoned cell to be issued");
  env.run(40);
  env.check(!env.expected.count(poisoned), "the poisoned cell is still expected after its drop");
  // Send two cells from each of six inputs, so that both egress banks are asked for
  std::vector<uint64_t> after;
  for (int n = 0; n < 12; ++n) after.push_back(env.send((input + 1 + n / 2) % env.num_ports, output, cls));
  env.run(8 * 80);
  say("with the egress stopped, %d class %d cells issued to output %d, the poisoned one included", issued, cls, output);
  env.check(issued == 2 * reserve + 1, "class " + std::to_string(cls) + " took " + std::to_string(issued - 1) +
                                           " credits after the poison drop, its reserve is " + std::to_string(2 * reserve));

  // Release the egress and drain
  env.tready_force[output] = -1;
  env.stop_traffic();
  wait_gone(env, after, 8000);
  for (const auto& delivery : env.deliveries) env.check(delivery.id != poisoned, "the poisoned cell was delivered");
  say("poisoned cell dropped, %zu later cells of the class delivered", after.size());
  check_log(env, {true, kMemCell, input, 0, 4 * cell + row, expected_syndrome(kRowBits, flips), false});
  check_irq_bit(env, kIrqPoisoned, true);
  expect_stat(env, output, emb::stat_index(emb::kStatOutputDrop, cls), 1);
  for (int c = 0; c < emb::kClasses; ++c) {
    if (c != cls) expect_stat(env, output, emb::stat_index(emb::kStatOutputDrop, c), 0);
  }
  expect_stat(env, input, emb::kStatInputPoisoned, 1);
  env.on_cycle = nullptr;
  finish(env);
  env.check_stat_counters();
}

void test_egress_tuser(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 2;
  const int output = 20 % env.num_ports;
  const int cls = 2;
  env.check(!env.apb_write(reg::kIrqEnable, 0x34), "IRQ_ENABLE write failed");

  // Hold the third cell in its egress bank behind a stopped egress
  auto ids = hold_at_egress(env, input, output, cls, 3);
  int row = pick(env, 0, 3);
  std::vector<int> flips = two_bits(env, 0, kRowBits - 1);
  env.check(env.inject_egress_error(ids[2], output, row, flips), "cannot flip a row of a queued egress copy");
  say("flipped bits %d and %d of row %d of the third cell at output %d", flips[0], flips[1], row, output);

  // Record tuser on every beat, with the egress always ready from here on
  int beat = 0;
  std::vector<int> tuser_beats;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.port[output].m_tvalid) return;
    if (out.port[output].m_tuser) tuser_beats.push_back(beat);
    ++beat;
  };
  env.tready_force[output] = 1;
  env.run_until([&] { return beat >= 24; }, 2000, "the three cells to leave");
  env.on_cycle = nullptr;
  env.tready_force[output] = -1;
  say("tuser seen on %zu beats, first on beat %d of the output", tuser_beats.size(),
      tuser_beats.empty() ? -1 : tuser_beats[0]);
  env.check(tuser_beats.size() == 1 && tuser_beats[0] == 23, "tuser not exactly on beat 7 of the third cell");
  env.check(env.tuser_cells == 1, "the harness saw " + std::to_string(env.tuser_cells) + " cells with tuser");

  uint32_t address = env.apb_read(reg::kErrAddr);
  env.check(address % 4 == static_cast<uint32_t>(row), "ERR_ADDR does not name the planted row");
  check_log(env, {true, kMemEgressCell, output, 0, address, expected_syndrome(kRowBits, flips), false});
  check_irq_bit(env, kIrqEgressUncorrectable, true);
  expect_stat(env, output, emb::kStatOutputUncorrectable, 1);
  finish(env);
  env.check_stat_counters();
}

// Watch the issues of one input and irq_fatal_o
struct FlushWatch {
  explicit FlushWatch(const IssueWatch& watch) : queue(watch) {}
  IssueWatch queue;
  std::map<int64_t, emb::Xfer> issued;  // issue cycle y of each transfer of the input with a count
  bool fatal_seen = false;
  void observe(const Env& env, const emb::CycleOut& out) {
    queue.observe(env, out);
    if (out.irq_fatal) fatal_seen = true;
    if (out.issue_valid && out.issue[queue.input].count > 0) issued[env.cycle() - 1] = out.issue[queue.input];
  }
  // Transfer of the input cancelled by a flush starting in cycle flush, if any
  bool cancelled(int64_t flush) const { return issued.count(flush - 1) || issued.count(flush - 2); }
};

// Hold three cells of one queue, plant a double error in the link entry of the first, which names
// the third, and release them: the pop of the first reads it in cycle y+1, so the flush starts at y+3
int64_t flush_by_link(Env& env, FlushWatch& watch, Conservation& conservation, LogEntry& log) {
  const int input = watch.queue.input;
  const int output = watch.queue.output;
  const int cls = watch.queue.cls;
  set_pause(env, output, cls, true);
  auto ids = send_queue(env, input, output, cls, 3);
  for (uint64_t id : ids) conservation.note(id);
  wait_stored(env, ids);
  int head = cell_number(env, ids[0], 0);
  cell_number(env, ids[2], 0);
  std::vector<int> flips = two_bits(env, 0, kLinkBits - 1);
  env.check(env.inject_link_error(ids[0], flips), "cannot flip the link entry of a stored cell");
  say("flipped bits %d and %d of the link entry of cell %d in bank 0 of input %d", flips[0], flips[1], head, input);
  log = LogEntry{true, kMemLink, input, 0, head, expected_syndrome(kLinkBits, flips), false};
  env.run(pick(env, 0, 7));
  set_pause(env, output, cls, false);
  int64_t flush =
      await_flush(env, input, true, [&] { return watch.queue.issue >= 0 ? watch.queue.issue + 3 : -1; }, 4000);
  env.check(flush == watch.queue.issue + 3, "the flush did not start in cycle y+3 of the pop that read the entry");
  return flush;
}

// Count the cells an input delivered whose last beat came after a cycle
size_t delivered_after(const Env& env, int input, int64_t cycle) {
  size_t count = 0;
  for (const auto& delivery : env.deliveries) {
    count += delivery.input == input && static_cast<int64_t>(delivery.last_beat_cycle) > cycle;
  }
  return count;
}

void test_flush_full_load(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 5;
  Conservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  FlushWatch watch{IssueWatch{input, 17 % env.num_ports, 3}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  env.start_traffic(background(1.0, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 100);
  say("full load running, %zu cells outstanding", env.outstanding());

  LogEntry log;
  int64_t flush = flush_by_link(env, watch, conservation, log);
  say("a transfer of the input was issued at y = %lld and completes", static_cast<long long>(watch.queue.issue));

  // Keep full load on every input, the flushed one included
  env.run(8 * 200);
  size_t fresh = delivered_after(env, input, flush + 9);
  say("input %d delivered %zu cells received after the flush", input, fresh);
  env.check(fresh > 0, "the flushed input delivered nothing it received after the flush");
  env.stop_traffic();
  finish(env, 200000);
  conservation.check(input);
  check_log(env, log);
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

void test_flush_mcast_residue(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int input = 7;
  const int first_out = 2;
  const int second_out = 9 % env.num_ports;
  const int held = 21 % env.num_ports;
  const int mcast_cls = 2;
  Conservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  FlushWatch watch{IssueWatch{input, 11 % env.num_ports, 3}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  env.start_traffic(background(0.5, {1, 1, 0, 0}), env.options.seed);

  // Leave a residue at a paused output, with a second cell behind it
  set_pause(env, held, mcast_cls, true);
  const uint32_t sent_to = (1u << first_out) | (1u << second_out);
  uint64_t first = env.send_multicast(input, sent_to | (1u << held), mcast_cls);
  uint64_t second = env.send_multicast(input, sent_to, mcast_cls);
  conservation.note(first);
  conservation.note(second);
  env.run_until([&] { return copies_by_cell(env)[first] == sent_to; }, 4000, "the copies to the unpaused outputs");
  say("multicast cell %llu holds a residue at paused output %d", static_cast<unsigned long long>(first), held);

  LogEntry log;
  int64_t flush = flush_by_link(env, watch, conservation, log);
  env.run(8 * 20);
  set_pause(env, held, mcast_cls, false);
  env.run(8 * 40);
  auto copies = copies_by_cell(env);
  say("after the flush: first cell copies 0x%x, second cell copies 0x%x", copies[first], copies[second]);
  env.check(copies[first] == sent_to, "the flushed residue sent a copy");
  env.check(copies[second] == 0, "the cell behind the flushed residue sent a copy");

  // Send through the multicast queue again from its reset state
  uint64_t third = env.send_multicast(input, sent_to | (1u << held), mcast_cls);
  conservation.note(third);
  env.stop_traffic();
  finish(env, 200000);
  env.check(copies_by_cell(env)[third] == (sent_to | (1u << held)), "a multicast cell after the flush was not delivered");
  env.check(delivered_after(env, input, flush + 9) > 0, "the flushed input delivered nothing after the flush");
  conservation.check(input);
  check_log(env, log);
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

void test_flush_fanout(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");

  // Keep the input off the first six inputs, whose cells would otherwise go on its wire ahead of
  // the planned ones. Keep the busy output clear of their class 0 cells, which its pause would hold.
  const int input = env.num_ports >= 16 ? 9 : env.num_ports - 1;
  const int busy = env.num_ports >= 16 ? 13 : 0;
  Conservation conservation(env);
  FlushWatch watch{IssueWatch{input, busy, 0}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  for (int p = 0; p < 6; ++p) {
    for (int n = 0; n < 4; ++n) conservation.note(env.send(p, (p + n + 1) % env.num_ports, n));
  }

  // Hold twelve cells of the input and release them so that they are issued a pair per slot
  // around the flush. The multicast cell ends at phase 6, so its last row is written in phase 0,
  // its bitmap is read then for linking in the next cycle, and the flush starts in phase 2.
  set_pause(env, busy, 0, true);
  env.run_to_phase(7);
  const int64_t start = env.cycle() + 1 + 8 * 12;
  for (int n = 0; n < 12; ++n) conservation.note(env.send(input, busy, 0));
  const uint32_t bitmap = (1u << 3) | (1u << (15 % env.num_ports));
  uint64_t cell = env.send_multicast(input, bitmap, 1);
  conservation.note(cell);
  while (env.cycle() < start - 32) env.step();
  set_pause(env, busy, 0, false);
  std::vector<int> flips = two_bits(env, 0, env.num_ports - 1);
  plant_fanout(env, cell, start, flips);
  int bank = -1;
  int number = -1;
  env.check(env.find_cell(cell, &bank, &number), "the multicast cell is not in its input buffer");
  say("flipped bits %d and %d of the bitmap of multicast cell %llu in bank %d (cell %d)", flips[0], flips[1],
      static_cast<unsigned long long>(cell), bank, number);

  // Expect D = W+2 from a read in cycle W. The specification bounds it by W+3, a read in the
  // cycle of the link.
  auto predicted = [&]() -> int64_t {
    uint64_t last = env.expected.count(cell) ? env.expected.at(cell).last_beat_cycle : 0;
    if (last == 0) return -1;
    return static_cast<int64_t>(last + (last % 2 ? 1 : 2) + 2);
  };
  int64_t flush = await_flush(env, input, false, predicted, 400);
  env.check(flush <= predicted() + 1, "the flush started after the bitmap's read for linking could have reported");
  bool cancelled = watch.cancelled(flush);
  say("transfer of the input cancelled by the flush: %s", cancelled ? "yes" : "no");
  if ((flush - 1) % 8 == 0 || (flush - 2) % 8 == 0) {
    env.check(cancelled, "no transfer of the busy input was issued just before the flush");
  }

  // Send new traffic through the flushed input
  env.run(8 * 20);
  for (int n = 0; n < 8; ++n) conservation.note(env.send(input, (n + 2) % env.num_ports, n % 4));
  conservation.note(env.send_multicast(input, bitmap, 1));
  finish(env, 20000);
  env.check(copies_by_cell(env)[cell] == 0, "the multicast cell with the bad bitmap sent a copy");
  env.check(delivered_after(env, input, flush + 9) >= 10, "the flushed input did not deliver its new cells");
  conservation.check(input);
  check_log(env, {true, kMemFanout, input, bank, number, expected_syndrome(env.num_ports, flips), false});
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

void test_flush_free_list(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 10 % env.num_ports;
  const int bank = 0;
  Conservation conservation(env);
  FlushWatch watch{IssueWatch{input, 0, 0}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };

  // Use every cell of both banks once, so that allocations read the list's storage
  for (int n = 0; n < 2 * kInputBankCells + 64; ++n) conservation.note(env.send(input, n % env.num_ports, n % 4));
  env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 40000, "the fill traffic to drain");
  say("%zu cells passed through input %d", env.deliveries.size(), input);

  // Plant the same double error in every position of bank 0, then allocate from it
  const std::vector<int> flips = two_bits(env, 0, kFreeBits - 1);
  for (int position = 0; position < kInputBankCells; ++position) {
    env.check(env.inject_free_error(input, bank, position, flips), "cannot flip a free-list word");
  }
  say("flipped bits %d and %d of every word of the bank 0 free list", flips[0], flips[1]);
  int64_t flush = -1;
  for (int probe = 0; probe < 4 && flush < 0; ++probe) {
    size_t from = env.flushes.size();
    const int64_t start = env.cycle() + 1;
    say("probe cell %d starts in cycle %lld", probe, static_cast<long long>(start));
    conservation.note(env.send(input, probe, 1));
    if (env.options.model_only) {
      flush = await_flush(env, input, false, [&] { return start + 3; }, 64);
    } else {
      env.run(24);
      flush = flush_seen(env, input, from);
    }
    say("probe cell %d: %s", probe, flush >= 0 ? "flush" : "no flush");
  }
  env.check(flush >= 0, "no allocation read a planted free-list word");

  env.run(8 * 20);
  for (int n = 0; n < 8; ++n) conservation.note(env.send(input, (n + 3) % env.num_ports, n % 4));
  finish(env, 20000);
  env.check(delivered_after(env, input, flush + 9) >= 8, "the flushed input did not deliver its new cells");
  conservation.check(input);
  check_flush_registers(env, input, watch.fatal_seen);
  check_log(env, {true, kMemFree, input, bank, -1, expected_syndrome(kFreeBits, flips), false});
  env.check(env.apb_read(reg::kErrAddr) < static_cast<uint32_t>(kInputBankCells), "ERR_ADDR is not a free-list position");
  env.check_stat_counters();
}

void test_irq_registers(Env& env) {
  env.check(env.num_ports >= 8, "this test uses ports up to 7 and needs at least 8 ports");
  env.reset();
  bool ecc = (env.apb_read(reg::kBuild) >> 10) & 1;
  env.check(ecc == env.options.ecc_en, "BUILD.ECC_EN differs from the build under test");
  bool irq = false;
  bool irq_fatal = false;
  env.on_cycle = [&](const emb::CycleOut& out) {
    irq = out.irq;
    irq_fatal = out.irq_fatal;
  };

  // Check reset values and field masks
  env.check(env.apb_read(reg::kIrqStatus) == 0, "IRQ_STATUS not 0 after reset");
  env.check(env.apb_read(reg::kIrqEnable) == 0x30, "IRQ_ENABLE does not enable exactly the fatal bits at reset");
  env.check(env.apb_read(reg::kFlushPorts) == 0, "FLUSH_PORTS not 0 after reset");
  env.check(env.apb_read(reg::kFlushOutputs) == 0, "FLUSH_OUTPUTS not 0 after reset");
  env.check(!env.apb_write(reg::kIrqEnable, 0xFFFFFFFF), "IRQ_ENABLE write failed");
  env.check(env.apb_read(reg::kIrqEnable) == EMB_CIOQ_IRQ_MASK, "IRQ_ENABLE field mask");
  env.check(!env.apb_write(reg::kIrqEnable, 0), "IRQ_ENABLE write failed");
  env.check(!env.apb_write(reg::kIrqStatus, 0xFFFFFFFF), "IRQ_STATUS write failed");
  env.check(!env.apb_write(reg::kFlushPorts, 0xFFFFFFFF), "FLUSH_PORTS write failed");
  env.check(!env.apb_write(reg::kFlushOutputs, 0xFFFFFFFF), "FLUSH_OUTPUTS write failed");
  env.check(env.apb_read(reg::kIrqStatus) == 0 && env.apb_read(reg::kFlushPorts) == 0 &&
                env.apb_read(reg::kFlushOutputs) == 0,
            "writing 1 to clear bits that were clear set something");
  say("reset values and masks correct");

  // Check that an ingress drop sets INGRESS_DROP whatever the enables hold
  env.send(2, 5, 0, CellKind::kCrc);
  env.run(24);
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqIngressDrop, "a CRC drop did not set exactly INGRESS_DROP");
  env.run(4);
  env.check(!irq, "irq_o high with every enable clear");
  env.check(!env.apb_write(reg::kIrqEnable, 1u << kIrqIngressDrop), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(irq, "irq_o low with INGRESS_DROP set and enabled");
  env.check(!irq_fatal, "irq_fatal_o high for a non-fatal bit");

  // Check that writes of 0 and of other bits leave the bit set and writing 1 clears it
  env.check(!env.apb_write(reg::kIrqStatus, 0), "IRQ_STATUS write failed");
  env.check(!env.apb_write(reg::kIrqStatus, 0xF7), "IRQ_STATUS write failed");
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqIngressDrop, "INGRESS_DROP cleared by a write of 0 to it");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqIngressDrop, 0x1), "IRQ_STATUS write failed");
  env.check(env.apb_read(reg::kIrqStatus) == 0, "INGRESS_DROP not cleared by writing 1");
  env.run(4);
  env.check(!irq, "irq_o still high after its status bit was cleared");

  // Check that a masked bit stays set and raises irq_o once enabled
  env.check(!env.apb_write(reg::kIrqEnable, 0x30), "IRQ_ENABLE write failed");
  env.send(3, 1, 2, CellKind::kShort, 3);
  env.run(24);
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqIngressDrop, "a framing drop did not set INGRESS_DROP");
  env.check(!irq, "irq_o high for a masked bit");
  env.check(!env.apb_write(reg::kIrqEnable, 0x38), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(irq, "irq_o low after the set bit was enabled");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqIngressDrop), "IRQ_STATUS write failed");
  say("INGRESS_DROP set, masked, enabled and cleared as specified");

  // Check that a fence change sets PLANE_DRAINED once its drain ends, and its removal at once
  env.check(!env.apb_write(reg::kPlaneFence, EMB_CIOQ_PLANE_FENCE_PLANE0), "PLANE_FENCE write failed");
  env.commit();
  env.run(16);
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqPlaneDrained, "a fence change did not set exactly PLANE_DRAINED");
  env.check(!irq, "irq_o high for PLANE_DRAINED, which is not enabled");
  env.check(!env.apb_write(reg::kIrqEnable, 0x30 | 1u << kIrqPlaneDrained), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(irq, "irq_o low with PLANE_DRAINED set and enabled");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPlaneDrained), "IRQ_STATUS write failed");
  env.run(4);
  env.check(!irq, "irq_o still high after PLANE_DRAINED was cleared");
  env.check(!env.apb_write(reg::kPlaneFence, EMB_CIOQ_PLANE_FENCE_NONE), "PLANE_FENCE write failed");
  env.commit();
  env.run(2);
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqPlaneDrained, "removing the fence did not set PLANE_DRAINED");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPlaneDrained), "IRQ_STATUS write failed");
  env.check(!env.apb_write(reg::kIrqEnable, 0x30), "IRQ_ENABLE write failed");
  say("PLANE_DRAINED set by a fence change and by its removal, masked and enabled as specified");

  // Check that an idle port's drain sets PORT_DRAINED at the end of a+5, masked until enabled
  env.set_port_disable(1u << 4);
  const int64_t a = env.cycle();
  while (env.cycle() < a + 4) env.step();
  env.check(env.apb_read(reg::kIrqStatus) == 0, "PORT_DRAINED set before the end of cycle a+5");
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqPortDrained, "an idle port's drain did not set exactly PORT_DRAINED");
  env.check(!irq, "irq_o high for PORT_DRAINED, which is not enabled");
  env.check(!env.apb_write(reg::kIrqEnable, 0x30 | 1u << kIrqPortDrained), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(irq, "irq_o low with PORT_DRAINED set and enabled");
  env.set_port_disable(0);
  env.run(4);
  env.check(env.apb_read(reg::kIrqStatus) == 1u << kIrqPortDrained && irq,
            "enabling the port cleared PORT_DRAINED, which stays until written with 1");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPortDrained), "IRQ_STATUS write failed");
  env.run(4);
  env.check(!irq && env.apb_read(reg::kIrqStatus) == 0, "PORT_DRAINED not cleared by writing 1");
  env.check(!env.apb_write(reg::kIrqEnable, 0x30), "IRQ_ENABLE write failed");
  say("PORT_DRAINED set by an idle port's drain, masked, enabled and cleared as specified");

  if (!ecc) {
    // Check that the error registers read 0 and ignore writes
    for (uint16_t addr : {reg::kErrLog, reg::kErrAddr, reg::kErrSyndrome, reg::kFlushPorts, reg::kFlushOutputs}) {
      bool error = false;
      env.apb_write(addr, 0xFFFFFFFF);
      env.check(env.apb_read(addr, &error) == 0 && !error, "error register " + std::to_string(addr) + " not 0");
    }
    say("error registers read 0 in the build without ECC_EN");
    finish(env);
    return;
  }

  // Correct two rows, so that the first is logged and the second sets OVERFLOW
  env.check(env.options.stats_en, "the ECC part of this test reads the statistics counters");
  const int input = 1;
  const int output = 6;
  set_pause(env, output, 3, true);
  auto ids = send_queue(env, input, output, 3, 2);
  wait_stored(env, ids);
  int first = cell_number(env, ids[0], 0);
  cell_number(env, ids[1], 1);
  std::vector<int> first_flip = {pick(env, 0, kRowBits - 1)};
  std::vector<int> second_flip = {kRowBits + pick(env, 0, hamming_bits(kRowBits))};
  env.check(env.inject_cell_error(ids[0], 0, first_flip), "cannot flip a row of a stored cell");
  env.check(env.inject_cell_error(ids[1], 3, second_flip), "cannot flip a row of a stored cell");
  set_pause(env, output, 3, false);
  wait_gone(env, ids);
  check_log(env, {false, kMemCell, input, 0, 4 * first, expected_syndrome(kRowBits, first_flip), true});
  env.check(!env.apb_write(reg::kErrLog, 0), "ERR_LOG write failed");
  env.check(env.apb_read(reg::kErrLog) & 1, "ERR_LOG cleared by a write of 0");
  clear_log(env);
  expect_stat(env, input, emb::kStatInputCorrected, 2);
  check_irq_bit(env, kIrqCorrected, true);
  env.run(4);
  env.check(!irq, "irq_o high for CORRECTED, which is not enabled");

  // Flush an input and check that irq_fatal_o follows its enable
  Conservation conservation(env);
  FlushWatch watch{IssueWatch{4, 7, 2}};
  env.on_cycle = [&](const emb::CycleOut& out) {
    irq = out.irq;
    irq_fatal = out.irq_fatal;
    watch.observe(env, out);
  };
  LogEntry log;
  flush_by_link(env, watch, conservation, log);
  env.run(12);
  env.check(irq_fatal, "irq_fatal_o low after a flush, with FLUSH enabled");
  env.check(!env.apb_write(reg::kIrqEnable, 0x20), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(!irq_fatal, "irq_fatal_o high with FLUSH masked");
  check_irq_bit(env, kIrqFlush, true);
  env.check(!env.apb_write(reg::kIrqEnable, 0x30), "IRQ_ENABLE write failed");
  env.run(4);
  env.check(irq_fatal, "irq_fatal_o low after FLUSH was enabled again");
  check_log(env, log);
  check_flush_registers(env, 4, watch.fatal_seen);
  env.run(4);
  env.check(!irq_fatal, "irq_fatal_o high after FLUSH was cleared");
  say("irq_fatal_o follows FLUSH and its enable");
  finish(env);
}

// Assert reset so that it is seen in the given cycle of a flush, then check that the flush
// register, IRQ_STATUS and ERR_LOG read 0 from the first cycle after reset
void reset_in_flush(Env& env, int64_t reset_cycle, int64_t flush, uint16_t flush_register, const std::string& name) {
  while (env.cycle() + 1 < reset_cycle) env.step();
  say("asserting reset in cycle %lld, flush cycle %lld", static_cast<long long>(reset_cycle),
      static_cast<long long>(reset_cycle - flush));
  const uint32_t flushed = read_after_reset(env, 3, flush_register);
  env.check(flushed == 0, name + " not 0 in the first cycle after reset");
  env.check(env.apb_read(reg::kIrqStatus) == 0, "IRQ_STATUS not 0 after reset");
  env.check(env.apb_read(reg::kErrLog) == 0, "ERR_LOG not 0 after reset");
  say("every port ready and the registers clear from the first cycle after reset");
}

void test_flush_reset(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 11 % env.num_ports;
  Conservation conservation(env);
  FlushWatch watch{IssueWatch{input, 19 % env.num_ports, 3}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  env.start_traffic(background(0.6, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 50);
  LogEntry log;
  int64_t flush = flush_by_link(env, watch, conservation, log);

  // Assert reset in the middle of the flush
  reset_in_flush(env, flush + pick(env, 1, 6) + 1, flush, reg::kFlushPorts, "FLUSH_PORTS");
  const size_t before = env.deliveries.size();

  // Send traffic through every input, the one that was flushing included
  env.run(8 * 200);
  env.stop_traffic();
  finish(env, 200000);
  size_t fresh = 0;
  for (size_t k = before; k < env.deliveries.size(); ++k) fresh += env.deliveries[k].input == input;
  say("input %d delivered %zu cells after the reset", input, fresh);
  env.check(fresh > 0, "the input that was flushing delivered nothing after the reset");
  env.check_stat_counters();
}

// Output flush tests

// Cells issued into each egress bank of one output, from issue_xfer and issue_mcast
struct BankIssues {
  int output = 0;
  std::array<uint64_t, 2> issued{};
  void observe(const Env& env, const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.matched && xfer.output == output && xfer.count > 0) {
        ++issued[xfer.head_bank];
        if (xfer.count == 2) ++issued[1 - xfer.head_bank];
      }
      if (out.mcast[i].dest >> output & 1) ++issued[out.mcast[i].head_bank];
    }
  }
};

// Add an observer beside the test's own
void also_on_cycle(Env& env, const std::function<void(const emb::CycleOut&)>& extra) {
  auto previous = env.on_cycle;
  env.on_cycle = [previous, extra](const emb::CycleOut& out) {
    if (previous) previous(out);
    extra(out);
  };
}

// Wait until a stopped output has taken a number of cells into each egress bank, and check that
// no more follow
void await_banks(Env& env, const BankIssues& banks, uint64_t want, const std::string& what) {
  env.run_until([&] { return banks.issued[0] >= want && banks.issued[1] >= want; }, 8000, what);
  env.run(8 * 30);
  say("%s: %llu cells in bank 0 and %llu in bank 1", what.c_str(), static_cast<unsigned long long>(banks.issued[0]),
      static_cast<unsigned long long>(banks.issued[1]));
  env.check(banks.issued[0] == want && banks.issued[1] == want,
            what + ": expected exactly " + std::to_string(want) + " cells in each egress bank");
}

// Fill both egress banks of an idle output behind a stopped egress, then release it. Every queue
// alternates banks from bank 0, so the banks fill evenly. With the reset reserves (8 cells per
// class and bank, a pool of 32), class 0 alone takes 40 cells per bank, and then classes 1 to 3
// take their reserves, 64 per bank in all. That holds only when the output has every credit and
// every free cell, and each of the 128 cells must leave intact.
void check_output_refill(Env& env, int output) {
  env.check(env.outstanding() == 0 && env.ingress_idle(), "the refill of an output needs an idle core");
  auto saved = env.on_cycle;
  BankIssues banks{output};
  also_on_cycle(env, [&](const emb::CycleOut& out) { banks.observe(env, out); });
  env.tready_force[output] = 0;
  std::vector<uint64_t> ids;
  for (int n = 0; n < 96; ++n) ids.push_back(env.send((output + 1 + n % 4) % env.num_ports, output, 0));
  await_banks(env, banks, 40, "class 0 at stopped output " + std::to_string(output));
  for (int cls = 1; cls < emb::kClasses; ++cls) {
    for (int n = 0; n < 20; ++n) ids.push_back(env.send((output + cls) % env.num_ports, output, cls));
  }
  await_banks(env, banks, kEgressBankCells, "every class at stopped output " + std::to_string(output));
  env.tready_force[output] = -1;
  wait_gone(env, ids, 20000);
  env.on_cycle = saved;
  say("output %d took its full credits again and delivered all %zu cells of the refill", output, ids.size());
}

// Cells sent and their copies per output, kept by the test beside the harness's scoreboard
class OutputConservation {
 public:
  explicit OutputConservation(Env& env) : env_(env) {}

  void note(uint64_t id) {
    const Expected& record = env_.expected.at(id);
    cells_[id] = Sent{record.desc.input, record.desc.cls, record.dest_map ? record.dest_map : 1u << record.desc.output};
  }

  // Copies to an output, per class, neither delivered nor dropped at admission. With skip_inputs
  // set, cells lost to their input's flush are left out.
  std::array<uint64_t, emb::kClasses> missing(int output, bool skip_inputs) const {
    std::array<uint64_t, emb::kClasses> count{};
    for (const auto& [id, sent] : cells_) {
      if (!(sent.dest >> output & 1) || delivered(id, output) || admission_drop(id) || disabled(id, output)) continue;
      if (skip_inputs && env_.input_flush_lost.count(id)) continue;
      ++count[sent.cls];
    }
    return count;
  }

  // Cells, per class, from a flushed input or to a flushed output that never fully left and were
  // not admission drops
  std::array<uint64_t, emb::kClasses> missing_union(int input, int output) const {
    std::array<uint64_t, emb::kClasses> count{};
    for (const auto& [id, sent] : cells_) {
      if (sent.input != input && !(sent.dest >> output & 1)) continue;
      if (admission_drop(id)) continue;
      bool all = true;
      for (int j = 0; j < env_.num_ports; ++j) {
        all = all && (!(sent.dest >> j & 1) || delivered(id, j) || disabled(id, j));
      }
      if (!all) ++count[sent.cls];
    }
    return count;
  }

  // Outputs not flushed lose nothing, and each flushed output's drop counters hold exactly the
  // copies it lost
  void check(const std::vector<int>& flushed) {
    for (int j = 0; j < env_.num_ports; ++j) {
      auto lost = missing(j, true);
      const uint64_t total = std::accumulate(lost.begin(), lost.end(), 0ull);
      if (std::find(flushed.begin(), flushed.end(), j) == flushed.end()) {
        env_.check(total == 0, "output " + std::to_string(j) + " lost " + std::to_string(total) + " cells");
        continue;
      }
      for (int c = 0; c < emb::kClasses; ++c) {
        const int index = emb::stat_index(emb::kStatOutputDrop, c);
        env_.read_stat(j, index);
        say("output %d class %d: %llu copies neither delivered nor dropped at admission, output drop counter %llu", j,
            c, static_cast<unsigned long long>(lost[c]), static_cast<unsigned long long>(env_.stat_sum(j, index)));
        env_.check(env_.stat_sum(j, index) == lost[c],
                   "output drop counter of class " + std::to_string(c) + " differs from the copies the output lost");
        env_.check(env_.stat_sum(j, index) == env_.model().stat_count(j, index),
                   "output drop counter of class " + std::to_string(c) + " differs from the model");
      }
      say("output %d lost %llu copies in all", j, static_cast<unsigned long long>(total));
    }
  }

 private:
  struct Sent {
    int input;
    int cls;
    uint32_t dest;
  };
  bool delivered(uint64_t id, int output) const {
    auto it = delivered_.find(id);
    if (it == delivered_.end() || !(it->second >> output & 1)) refresh();
    it = delivered_.find(id);
    return it != delivered_.end() && (it->second >> output & 1);
  }
  bool admission_drop(uint64_t id) const {
    auto it = env_.expected.find(id);
    return it != env_.expected.end() && it->second.dropped;
  }
  // The copy was never admitted, because the output was disabled at the cell's header check
  bool disabled(uint64_t id, int output) const {
    auto it = env_.removed_copies.find(id);
    return env_.disabled_drop_ids.count(id) || (it != env_.removed_copies.end() && (it->second >> output & 1));
  }
  void refresh() const {
    for (; seen_ < env_.deliveries.size(); ++seen_) {
      delivered_[env_.deliveries[seen_].id] |= 1u << env_.deliveries[seen_].output;
    }
  }

  Env& env_;
  std::map<uint64_t, Sent> cells_;
  mutable std::unordered_map<uint64_t, uint32_t> delivered_;
  mutable size_t seen_ = 0;
};

// Output flush seen at the observation point since a given index of the harness's list, -1 if none
int64_t output_flush_seen(const Env& env, int output, size_t from) {
  for (size_t k = from; k < env.output_flushes.size(); ++k) {
    if (env.output_flushes[k].first == output) return env.output_flushes[k].second;
  }
  return -1;
}

// Cycle in which a copy of a cell first appeared at an output, -1 if it has not
int64_t first_beat_at(const Env& env, uint64_t id, int output) {
  for (const auto& delivery : env.deliveries) {
    if (delivery.id == id && delivery.output == output) return static_cast<int64_t>(delivery.first_beat_cycle);
  }
  return -1;
}

// A stopped output with five cells of one queue in its egress buffer, two of them started, and
// two flipped bits in the link entry of the fourth, which names the fifth
struct HeldOutput {
  int input = 0;
  int output = 0;
  int cls = 3;
  std::vector<uint64_t> ids;
  LogEntry log;
};

HeldOutput hold_bad_link(Env& env, int input, int output, int cls) {
  HeldOutput held{input, output, cls, {}, {}};
  env.tready_force[output] = 0;
  uint64_t issued = 0;
  auto saved = env.on_cycle;
  also_on_cycle(env, [&](const emb::CycleOut& out) {
    const emb::Xfer& xfer = out.issue[input];
    if (out.issue_valid && xfer.matched && xfer.output == output && xfer.cls == cls) issued += xfer.count;
  });
  held.ids = send_queue(env, input, output, cls, 5);
  env.run_until([&] { return issued >= 5; }, 8000, "the five held cells to be issued");
  env.on_cycle = saved;
  env.run(40);
  int bank = 0;
  int cell = 0;
  int next_bank = 0;
  int next_cell = 0;
  env.check(env.egress_location(held.ids[3], output, &bank, &cell), "the fourth cell is not in an egress bank");
  env.check(env.egress_location(held.ids[4], output, &next_bank, &next_cell), "the fifth cell is not in an egress bank");
  const int entry = env.egress_link_entry(output, bank, cell);
  if (entry >= 0) {
    env.check(entry == kEgressBankCells * next_bank + next_cell, "the link entry of the fourth copy does not name the fifth");
  }
  const std::vector<int> flips = two_bits(env, 0, kEgressLinkBits - 1);
  env.check(env.inject_egress_link_error(held.ids[3], output, flips), "cannot flip the egress link entry of a queued copy");
  say("flipped bits %d and %d of the egress link entry of cell %d in bank %d at output %d", flips[0], flips[1], cell,
      bank, output);
  held.log = LogEntry{true, kMemEgressLink, output, bank, cell, expected_syndrome(kEgressLinkBits, flips), false};
  return held;
}

// Release a held output and wait for its flush. The fourth copy starts two copies after the
// release, and its link entry must be checked by two cycles after that start.
int64_t release_held(Env& env, const HeldOutput& held) {
  const size_t before = env.output_flushes.size();
  env.tready_force[held.output] = -1;
  env.run_until([&] { return output_flush_seen(env, held.output, before) >= 0; }, 400,
                "the flush of output " + std::to_string(held.output));
  const int64_t flush = output_flush_seen(env, held.output, before);
  say("output %d flushed from cycle %lld (slot %lld phase %lld)", held.output, static_cast<long long>(flush),
      static_cast<long long>(flush / 8), static_cast<long long>(flush % 8));
  return flush;
}

// Registers after output flushes: the fatal interrupt, OUTPUT_FLUSH, FLUSH_OUTPUTS and counter 31
void check_output_registers(Env& env, const std::vector<int>& outputs, bool fatal_seen) {
  env.check(fatal_seen, "irq_fatal_o never rose after the output flush, with OUTPUT_FLUSH enabled at reset");
  uint32_t want = 0;
  for (int output : outputs) want |= 1u << output;
  const uint32_t flushed = env.apb_read(reg::kFlushOutputs);
  say("FLUSH_OUTPUTS 0x%08x, IRQ_STATUS 0x%02x", flushed, env.apb_read(reg::kIrqStatus));
  env.check(flushed == want, "FLUSH_OUTPUTS does not name exactly the flushed outputs");
  check_irq_bit(env, kIrqOutputFlush, true);
  for (int output : outputs) expect_stat(env, output, emb::kStatOutputQueueError, 1);

  // Clear the status and the output bits, and watch irq_fatal_o fall
  env.check(!env.apb_write(reg::kFlushOutputs, 0), "FLUSH_OUTPUTS write failed");
  env.check(env.apb_read(reg::kFlushOutputs) == want, "FLUSH_OUTPUTS bits cleared by a write of 0");
  env.check(!env.apb_write(reg::kFlushOutputs, want), "FLUSH_OUTPUTS write failed");
  env.check(env.apb_read(reg::kFlushOutputs) == 0, "FLUSH_OUTPUTS bits not cleared by writing 1");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqOutputFlush), "IRQ_STATUS write failed");
  check_irq_bit(env, kIrqOutputFlush, false);
}

// Count the copies an output delivered whose first beat left after a cycle
size_t sent_after(const Env& env, int output, int64_t cycle) {
  size_t count = 0;
  for (const auto& delivery : env.deliveries) {
    count += delivery.output == output && static_cast<int64_t>(delivery.first_beat_cycle) > cycle;
  }
  return count;
}

// Watch irq_fatal_o and the cells issued to every output
struct OutputWatch {
  bool fatal_seen = false;
  std::vector<std::pair<int64_t, std::array<uint8_t, emb::kMaxPorts>>> issues;  // per issue step y
  void observe(const Env& env, const emb::CycleOut& out) {
    if (out.irq_fatal) fatal_seen = true;
    if (!out.issue_valid) return;
    std::array<uint8_t, emb::kMaxPorts> cells{};
    for (int i = 0; i < env.num_ports; ++i) {
      if (out.issue[i].matched) cells[out.issue[i].output] += static_cast<uint8_t>(out.issue[i].count);
      for (int j = 0; j < env.num_ports; ++j) cells[j] += out.mcast[i].dest >> j & 1;
    }
    issues.emplace_back(env.cycle() - 1, cells);
  }
  // Cells issued to an output in issue steps y from first to last
  uint64_t issued_to(int output, int64_t first, int64_t last) const {
    uint64_t count = 0;
    for (const auto& [y, cells] : issues) {
      if (y >= first && y <= last) count += cells[output];
    }
    return count;
  }
};

// The held queue at a flushed output: the copies started before the fourth's entry could be read
// leave in full, and the copy that the bad entry names is dropped. The fourth leaves when it was
// started before the flush, which depends on when the core reads the entry.
void check_held_fates(Env& env, const HeldOutput& held, int64_t flush) {
  for (int k = 0; k < 3; ++k) {
    env.check(first_beat_at(env, held.ids[k], held.output) >= 0,
              "copy " + std::to_string(k) + " of the held queue, started before the flush, was not sent");
  }
  const bool fourth = first_beat_at(env, held.ids[3], held.output) >= 0;
  env.check(fourth != (env.output_flush_lost.count(held.ids[3]) != 0), "the fourth copy was both sent and dropped");
  env.check(first_beat_at(env, held.ids[4], held.output) < 0 && env.output_flush_lost.count(held.ids[4]),
            "the copy behind the bad link entry was sent instead of being dropped by the flush");
  say("flush in cycle %lld: the first three copies sent in full, the fourth %s, the fifth dropped",
      static_cast<long long>(flush), fourth ? "sent" : "dropped");
}

// With drr set, every class is in the deficit round robin group with quanta 1 to 4, whose state
// the flush keeps
void output_flush_link(Env& env, bool drr) {
  env.reset();
  require_ecc(env);
  const int input = 6;
  const int output = 13 % env.num_ports;
  if (drr) {
    env.check(!env.apb_write(reg::kEgressMode, 0) && !env.apb_write(reg::kQuantum, 0x04030201), "egress mode write failed");
    env.commit();
    say("every class in the deficit round robin group, quanta 1 to 4");
  }
  OutputConservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  OutputWatch watch;
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  env.start_traffic(background(1.0, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 100);
  say("full load running, %zu cells outstanding", env.outstanding());

  HeldOutput held = hold_bad_link(env, input, output, 3);
  for (uint64_t id : held.ids) conservation.note(id);

  // Give the fourth copy an uncorrectable row too. Sent across the flush, it carries tuser.
  const int row = pick(env, 0, 3);
  const std::vector<int> row_flips = two_bits(env, 0, kRowBits - 1);
  env.check(env.inject_egress_error(held.ids[3], output, row, row_flips), "cannot flip a row of the fourth copy");
  say("flipped bits %d and %d of row %d of the fourth copy", row_flips[0], row_flips[1], row);
  const int64_t flush = release_held(env, held);

  // Stop the output past the end of the flush, so that the copies started before E leave after
  // E+19, when a credit returned for them would be one too many
  env.tready_force[output] = 0;
  while (env.cycle() < flush + 32) env.step();
  env.tready_force[output] = -1;
  env.run(40);
  env.check(watch.issued_to(output, flush, flush + 19) == 0, "a cell was issued to the output during its flush");

  // Keep full load on every port, the flushed output included
  env.run(8 * 200);
  const size_t fresh = sent_after(env, output, flush + 20);
  say("output %d sent %zu cells after the flush", output, fresh);
  env.check(fresh > 0, "the flushed output sent nothing after the flush");
  env.stop_traffic();
  finish(env, 200000);
  check_held_fates(env, held, flush);
  conservation.check({output});

  // A fourth copy sent across the flush read its bad row after the link word was logged
  const bool fourth_sent = first_beat_at(env, held.ids[3], output) >= 0;
  say("tuser seen on %llu cells", static_cast<unsigned long long>(env.tuser_cells));
  env.check(env.tuser_cells == (fourth_sent ? 1u : 0u), "tuser not on exactly the copy with the bad row");
  held.log.overflow = fourth_sent;
  check_log(env, held.log);
  check_irq_bit(env, kIrqEgressUncorrectable, fourth_sent);
  expect_stat(env, output, emb::kStatOutputUncorrectable, fourth_sent ? 1 : 0);
  check_output_registers(env, {output}, watch.fatal_seen);
  check_output_refill(env, output);
  env.check_stat_counters();
}

void test_output_flush_free_list(Env& env) {
  env.reset();
  require_ecc(env);
  const int output = 22 % env.num_ports;
  OutputConservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  OutputWatch watch;
  BankIssues banks{output};
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    banks.observe(env, out);
  };

  // Pass enough cells through the output that every word of both free lists is written
  const int fill = 3 * kEgressBankCells;
  for (int n = 0; n < fill; ++n) conservation.note(env.send((output + 1 + n % 12) % env.num_ports, output, n % 4));
  env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 20000, "the fill traffic to drain");
  say("%d cells passed through output %d", fill, output);

  // Plant the same double error in every word of the bank 0 list under full load
  env.start_traffic(background(1.0, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 50);
  const std::vector<int> flips = two_bits(env, 0, kEgressFreeBits - 1);
  for (int position = 0; position < kEgressBankCells; ++position) {
    env.check(env.inject_egress_free_error(output, 0, position, flips), "cannot flip an egress free-list word");
  }
  const int64_t planted = env.cycle();
  const uint64_t bank0_before = banks.issued[0];
  say("flipped bits %d and %d of every word of the bank 0 free list of output %d in cycle %lld", flips[0], flips[1],
      output, static_cast<long long>(planted));

  // Without the core, flush two cycles after the first cell for bank 0 arrives
  const size_t before = env.output_flushes.size();
  int64_t arrival = -1;
  env.run_until(
      [&] {
        if (output_flush_seen(env, output, before) >= 0) return true;
        if (arrival < 0 && banks.issued[0] > bank0_before) arrival = env.cycle() - 1 + 9;
        if (env.options.model_only && arrival >= 0 && env.cycle() + 1 == arrival + 2) env.start_output_flush(output);
        return false;
      },
      4000, "the flush of output " + std::to_string(output));
  const int64_t flush = output_flush_seen(env, output, before);
  say("output %d flushed from cycle %lld; the first cell for bank 0 issued after the flips arrives in cycle %lld",
      output, static_cast<long long>(flush), static_cast<long long>(arrival));
  env.check(flush > planted, "the output flushed before the error was planted");

  // Hold the cells on the wire until after the flush, as in output_flush_link
  env.tready_force[output] = 0;
  while (env.cycle() < flush + 32) env.step();
  env.tready_force[output] = -1;
  env.run(40);
  env.check(watch.issued_to(output, flush, flush + 19) == 0, "a cell was issued to the output during its flush");

  env.run(8 * 200);
  const size_t fresh = sent_after(env, output, flush + 20);
  say("output %d sent %zu cells after the flush", output, fresh);
  env.check(fresh > 0, "the flushed output sent nothing after the flush");
  env.stop_traffic();
  finish(env, 200000);
  conservation.check({output});
  check_log(env, {true, kMemEgressFree, output, 0, -1, expected_syndrome(kEgressFreeBits, flips), false});
  env.check(env.apb_read(reg::kErrAddr) < static_cast<uint32_t>(kEgressBankCells), "ERR_ADDR is not a free-list position");
  for (const auto& entry : env.output_flushes) {
    env.check(entry.first == output, "output " + std::to_string(entry.first) + " was flushed as well");
  }
  say("output %d was flushed %zu times", output, env.output_flushes.size());
  env.check(env.output_flushes.size() == 1, "a free list returned to its reset state read a planted word again");
  check_output_registers(env, {output}, watch.fatal_seen);
  check_output_refill(env, output);
  env.check_stat_counters();
}

void test_output_flush_mcast_residue(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int sender = 7;
  const int output = 12 % env.num_ports;
  const int other = 2;
  const int third = 14 % env.num_ports;
  const int mcast_cls = 1;
  OutputConservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  OutputWatch watch;
  int64_t residue_issue = -1;  // issue step that sends the held copy
  std::vector<int64_t> copy_issues;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    if (out.issue_valid && out.mcast[sender].valid && (out.mcast[sender].dest >> output & 1)) {
      copy_issues.push_back(env.cycle() - 1);
    }
  };
  env.start_traffic(background(0.4, {1, 0, 1, 0}), env.options.seed);

  // Hold the copy to the output in the residue with a pause, and a second cell behind it
  set_pause(env, output, mcast_cls, true);
  const uint32_t served = (1u << other) | (1u << third);
  const uint64_t first = env.send_multicast(sender, served | (1u << output), mcast_cls);
  const uint64_t second = env.send_multicast(sender, (1u << other) | (1u << output), mcast_cls);
  conservation.note(first);
  conservation.note(second);
  env.run_until([&] { return copies_by_cell(env)[first] == served; }, 4000, "the copies to the outputs not paused");
  say("multicast cell %llu holds a residue at paused output %d", static_cast<unsigned long long>(first), output);

  // Flush the output, with multicast copies to it queued and in flight, and end the pause in its
  // second cycle, while the fence still holds
  HeldOutput held = hold_bad_link(env, 3, output, 3);
  for (uint64_t id : held.ids) conservation.note(id);
  std::vector<uint64_t> flying;
  for (int n = 0; n < 4; ++n) flying.push_back(env.send_multicast(5, (1u << output) | (1u << other), 3));
  for (uint64_t id : flying) conservation.note(id);
  env.run(8 * 4);
  const int64_t flush = release_held(env, held);
  set_pause(env, output, mcast_cls, false);
  env.run(8 * 20);
  env.check(!copy_issues.empty(), "the residue copy was not issued after the flush");
  residue_issue = copy_issues.front();
  say("the residue copy to output %d was issued in cycle %lld, flush cycles %lld to %lld", output,
      static_cast<long long>(residue_issue), static_cast<long long>(flush), static_cast<long long>(flush + 19));
  env.check(residue_issue > flush + 19, "the residue copy was issued before the flush ended");
  env.check(copy_issues.size() >= 1 && watch.issued_to(output, flush, flush + 19) == 0,
            "a cell was issued to the output during its flush");

  env.stop_traffic();
  finish(env, 200000);
  auto copies = copies_by_cell(env);
  env.check(copies[first] == (served | (1u << output)), "the residue copy to the flushed output was not delivered");
  env.check(copies[second] == ((1u << other) | (1u << output)), "the cell behind the residue was not delivered in full");
  env.check(first_beat_at(env, first, output) < first_beat_at(env, second, output),
            "the cell behind the residue overtook it at the flushed output");
  int dropped = 0;
  for (uint64_t id : flying) {
    env.check(first_beat_at(env, id, other) >= 0, "a multicast copy to the output not flushed was lost");
    dropped += env.output_flush_lost.count(id) && (env.output_flush_lost.at(id) >> output & 1);
  }
  say("%d of %zu multicast cells lost their copy to the flushed output", dropped, flying.size());
  env.check(dropped > 0, "no multicast copy was queued or in flight at the flushed output");
  say("the residue copy and the cell behind it reached output %d after the flush", output);
  check_held_fates(env, held, flush);
  conservation.check({output});
  check_log(env, held.log);
  check_output_registers(env, {output}, watch.fatal_seen);
  check_output_refill(env, output);
  env.check_stat_counters();
}

// An output flush in the same cycle as the flush of an input that sends to it. The output's flush
// comes from the link entry of the fourth held copy, which starts 16 cycles after the release of
// the output (two started copies of eight beats leave first), so E = r + 18 for a release in
// cycle r. The input's flush comes from the bitmap of a multicast cell whose last beat is in
// cycle r + 14, read for linking when its last row is written in r + 16, so D = r + 18.
void test_output_input_flush(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int holder = 4;
  const int input = 10 % env.num_ports;
  const int output = 21 % env.num_ports;
  const int cells = 13;
  OutputConservation conservation(env);
  OutputWatch watch;
  std::map<int64_t, int> input_issues;  // issue cycle y of each transfer of the input to the output
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    const emb::Xfer& xfer = out.issue[input];
    if (out.issue_valid && xfer.matched && xfer.output == output && xfer.count > 0) {
      input_issues[env.cycle() - 1] = xfer.count;
    }
  };

  HeldOutput held = hold_bad_link(env, holder, output, 3);
  for (uint64_t id : held.ids) conservation.note(id);

  // Release the output in a cycle r at phase 0, and start the input's cells so that its cells to
  // the output come first and the multicast cell ends in r + 14. With 13 cells the engines issue
  // the input's pairs to the output in phase 0 of r + 16 = D - 2, so that transfer is cancelled.
  int64_t release = env.cycle() + 8 * cells + 16;
  release += (8 - release % 8) % 8;
  const int64_t begin = release + 7 - 8 * cells;
  while (env.cycle() + 1 < begin) env.step();
  for (int n = 0; n < cells; ++n) conservation.note(env.send(input, output, 1));
  const uint32_t bitmap = (1u << 3) | (1u << (15 % env.num_ports));
  const uint64_t cell = env.send_multicast(input, bitmap, 2);
  conservation.note(cell);
  while (env.cycle() + 1 < release) env.step();
  const size_t inputs_before = env.flushes.size();
  const size_t outputs_before = env.output_flushes.size();
  env.tready_force[output] = -1;
  say("output %d released in cycle %lld", output, static_cast<long long>(release));
  const std::vector<int> flips = two_bits(env, 0, env.num_ports - 1);
  plant_fanout(env, cell, begin + 8 * cells, flips);
  int bank = -1;
  int number = -1;
  env.check(env.find_cell(cell, &bank, &number), "the multicast cell is not in its input buffer");
  say("flipped bits %d and %d of the bitmap of multicast cell %llu in bank %d (cell %d)", flips[0], flips[1],
      static_cast<unsigned long long>(cell), bank, number);

  // Without the core, the input flush is started in the cycle the read for linking gives
  const int64_t planned = release + 18;
  env.run_until(
      [&] {
        if (flush_seen(env, input, inputs_before) >= 0 && output_flush_seen(env, output, outputs_before) >= 0) return true;
        if (env.options.model_only && env.cycle() + 1 == planned && flush_seen(env, input, inputs_before) < 0) {
          env.start_flush(input);
        }
        return false;
      },
      200, "the flushes of input " + std::to_string(input) + " and output " + std::to_string(output));
  const int64_t input_flush = flush_seen(env, input, inputs_before);
  const int64_t output_flush = output_flush_seen(env, output, outputs_before);
  say("input %d flushed from cycle %lld, output %d from cycle %lld, planned for %lld", input,
      static_cast<long long>(input_flush), output, static_cast<long long>(output_flush), static_cast<long long>(planned));
  env.check(input_flush == output_flush, "the input and output flushes did not start in one cycle");

  // Check that the flushes met on transfers of the input to the output
  for (const auto& [y, count] : input_issues) {
    say("input %d issued %d cells to output %d in cycle %lld", input, count, output, static_cast<long long>(y));
  }
  const bool cancelled = input_issues.count(input_flush - 1) || input_issues.count(input_flush - 2);
  bool arriving = false;
  for (const auto& [y, count] : input_issues) arriving = arriving || (y + 19 >= output_flush && y < input_flush - 2);
  say("transfer of the input to the output cancelled: %s, another arriving in the output flush: %s",
      cancelled ? "yes" : "no", arriving ? "yes" : "no");
  env.check(cancelled, "no transfer of the input to the output was issued one or two cycles before the flushes");
  env.check(arriving, "no transfer of the input to the output reached the output in its flush");

  // Send new traffic through both
  env.run(8 * 20);
  for (int n = 0; n < 8; ++n) conservation.note(env.send(input, output, n % 4));
  for (int n = 0; n < 8; ++n) conservation.note(env.send((input + 1) % env.num_ports, output, n % 4));
  finish(env, 20000);
  env.check(copies_by_cell(env)[cell] == 0, "the multicast cell with the bad bitmap sent a copy");
  env.check(delivered_after(env, input, input_flush + 9) >= 8, "the flushed input did not deliver its new cells");
  env.check(sent_after(env, output, output_flush + 20) >= 16, "the flushed output did not send the new cells");

  // Each lost cell is counted once, at the input or at the output
  const auto lost = conservation.missing_union(input, output);
  for (int c = 0; c < emb::kClasses; ++c) {
    const int in_index = emb::stat_index(emb::kStatFlushDrop, c);
    const int out_index = emb::stat_index(emb::kStatOutputDrop, c);
    env.read_stat(input, in_index);
    env.read_stat(output, out_index);
    const uint64_t counted = env.stat_sum(input, in_index) + env.stat_sum(output, out_index);
    say("class %d: %llu cells of the input or to the output lost, %llu counted at the input and %llu at the output", c,
        static_cast<unsigned long long>(lost[c]), static_cast<unsigned long long>(env.stat_sum(input, in_index)),
        static_cast<unsigned long long>(env.stat_sum(output, out_index)));
    env.check(counted == lost[c], "class " + std::to_string(c) + " lost cells not counted exactly once");
    env.check(env.stat_sum(input, in_index) == env.model().stat_count(input, in_index) &&
                  env.stat_sum(output, out_index) == env.model().stat_count(output, out_index),
              "class " + std::to_string(c) + " flush counters differ from the model");
  }
  for (int j = 0; j < env.num_ports; ++j) {
    if (j == output) continue;
    const auto other = conservation.missing(j, true);
    env.check(std::accumulate(other.begin(), other.end(), 0ull) == 0, "output " + std::to_string(j) + " lost cells");
  }

  // Both errors were found in one cycle, so the fanout word (memory 3) is logged with OVERFLOW
  check_log(env, {true, kMemFanout, input, bank, number, expected_syndrome(env.num_ports, flips), true});
  check_flush_registers(env, input, watch.fatal_seen);
  check_output_registers(env, {output}, watch.fatal_seen);
  check_output_refill(env, output);
  env.check_stat_counters();
}

void test_output_flush_two(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const int sender = 6;
  const int first = 10 % env.num_ports;
  const int second = 27 % env.num_ports;
  const int served = 16 % env.num_ports;
  const int mcast_cls = 1;
  OutputConservation conservation(env);
  OutputWatch watch;
  std::vector<std::pair<int64_t, uint32_t>> copy_issues;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    if (out.issue_valid && out.mcast[sender].dest != 0) copy_issues.emplace_back(env.cycle() - 1, out.mcast[sender].dest);
  };

  // Hold a multicast residue that names both outputs
  set_pause(env, first, mcast_cls, true);
  set_pause(env, second, mcast_cls, true);
  const uint32_t bitmap = (1u << first) | (1u << second) | (1u << served);
  const uint64_t cell = env.send_multicast(sender, bitmap, mcast_cls);
  conservation.note(cell);
  env.run_until([&] { return copies_by_cell(env)[cell] == 1u << served; }, 4000, "the copy to the output not paused");

  // Flush both outputs from the same cycle
  HeldOutput one = hold_bad_link(env, 1, first, 3);
  HeldOutput two = hold_bad_link(env, 4, second, 3);
  for (uint64_t id : one.ids) conservation.note(id);
  for (uint64_t id : two.ids) conservation.note(id);
  const size_t before = env.output_flushes.size();
  env.tready_force[second] = -1;
  const int64_t flush = release_held(env, one);
  env.run(2);
  set_pause(env, first, mcast_cls, false);
  set_pause(env, second, mcast_cls, false);
  const int64_t other_flush = output_flush_seen(env, second, before);
  say("outputs %d and %d flushed from cycles %lld and %lld", first, second, static_cast<long long>(flush),
      static_cast<long long>(other_flush));
  env.check(other_flush == flush, "the two outputs released together did not flush in the same cycle");
  env.run(8 * 20);

  // Each held copy of the residue went after its own output's flush
  for (int output : {first, second}) {
    int64_t issued = -1;
    for (const auto& [y, dest] : copy_issues) {
      if ((dest >> output & 1) && issued < 0) issued = y;
    }
    say("the residue copy to output %d was issued in cycle %lld", output, static_cast<long long>(issued));
    env.check(issued > flush + 19, "the residue copy to output " + std::to_string(output) + " was not issued after its flush");
  }
  finish(env, 20000);
  env.check(copies_by_cell(env)[cell] == bitmap, "the residue did not reach both flushed outputs");
  check_held_fates(env, one, flush);
  check_held_fates(env, two, flush);
  conservation.check({first, second});

  // Two egress link words in one cycle: the lower port is logged, with OVERFLOW
  LogEntry log = first < second ? one.log : two.log;
  log.overflow = true;
  check_log(env, log);
  check_output_registers(env, {first, second}, watch.fatal_seen);
  check_output_refill(env, first);
  check_output_refill(env, second);
  env.check_stat_counters();
}

void test_output_flush_reset(Env& env) {
  env.reset();
  require_ecc(env);
  const int input = 12 % env.num_ports;
  const int output = 19 % env.num_ports;
  OutputWatch watch;
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  env.start_traffic(background(0.6, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 50);
  HeldOutput held = hold_bad_link(env, input, output, 3);
  const int64_t flush = release_held(env, held);

  // Assert reset in the middle of the flush
  reset_in_flush(env, flush + pick(env, 1, 18), flush, reg::kFlushOutputs, "FLUSH_OUTPUTS");
  const size_t before = env.deliveries.size();

  // Send traffic through every output, the one that was flushing included
  env.run(8 * 200);
  env.stop_traffic();
  finish(env, 200000);
  size_t fresh = 0;
  for (size_t k = before; k < env.deliveries.size(); ++k) fresh += env.deliveries[k].output == output;
  say("output %d sent %zu cells after the reset", output, fresh);
  env.check(fresh > 0, "the output that was flushing sent nothing after the reset");
  for (int c = 0; c < emb::kClasses; ++c) expect_stat(env, output, emb::stat_index(emb::kStatOutputDrop, c), 0);
  expect_stat(env, output, emb::kStatOutputQueueError, 0);
  check_output_refill(env, output);
  env.check_stat_counters();
}

// Pause and fence phases

// Issue steps as one output sees them: the input matched to it (-1 for none) and the cells it gets
struct OutputIssues {
  int output = 0;
  std::map<int64_t, std::pair<int, int>> by_cycle;  // by issue cycle y
  void observe(const Env& env, const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    int input = -1;
    int cells = 0;
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.matched && xfer.output == output) {
        input = i;
        cells += xfer.count;
      }
      if (out.mcast[i].grant >> output & 1) input = i;
      cells += static_cast<int>(out.mcast[i].dest >> output & 1);
    }
    by_cycle[env.cycle() - 1] = {input, cells};
  }

  // Compare one issue step with what the specification gives, naming the round in a failure. An
  // input of kAnyInput checks the cells alone.
  static constexpr int kAnyInput = -2;
  void expect(Env& env, int64_t y, int input, int cells, const std::string& round, const std::string& why) const {
    auto it = by_cycle.find(y);
    env.check(it != by_cycle.end(), round + ": no issue step seen in cycle " + std::to_string(y));
    const auto [seen_input, seen_cells] = it->second;
    if ((input == kAnyInput || seen_input == input) && seen_cells == cells) return;
    env.fail(round + ": issue step in cycle " + std::to_string(y) + " (" + why + ") matched input " +
             std::to_string(seen_input) + " to output " + std::to_string(output) + " with " +
             std::to_string(seen_cells) + " cells, the specification gives input " + std::to_string(input) + " with " +
             std::to_string(cells));
  }
};

// First snapshot cycle (phase 6) at or after a cycle
int64_t snapshot_from(int64_t cycle) { return cycle + (6 - cycle % 8 + 8) % 8; }

// Sixteen cells wait behind a pause of their class, which is released in the given phase and raised
// again in the same phase one slot after the first issue. The release leaves PD low from two cycles
// after it, so the first request comes from the snapshot (cycle 8S-2) at least two cycles after
// it. The raise reaches PD nine cycles after it, and each issue step reads the PD of its own
// snapshot, so every matching whose snapshot came before that sends its cells.
void pause_round(Env& env, OutputIssues& issues, int input, int cls, int phase) {
  const int output = issues.output;
  const std::string round = "pause released and raised in phase " + std::to_string(phase);
  set_pause(env, output, cls, true);
  const auto ids = send_queue(env, input, output, cls, 16);
  wait_stored(env, ids);
  env.run(16);

  // Release in the phase, then raise in the same phase of the slot after the first issue
  env.run_to_phase(phase);
  set_pause(env, output, cls, false);
  const int64_t release = env.cycle() + 1;
  const int64_t first = snapshot_from(release + 2) + 18;
  const int64_t raise = first + 8 + phase;
  while (env.cycle() + 1 < raise) env.step();
  set_pause(env, output, cls, true);
  env.run(8 * 7);
  say("%s: released in cycle %lld, first issue in %lld, raised in %lld", round.c_str(), static_cast<long long>(release),
      static_cast<long long>(first), static_cast<long long>(raise));

  // Check every issue step against the snapshot that made its matching, 18 cycles before it
  for (int64_t y = first - 16; y < first; y += 8) issues.expect(env, y, -1, 0, round, "snapshot before the release");
  issues.expect(env, first, input, 2, round, "first snapshot two cycles after the release");
  for (int64_t y = first + 8; y <= first + 48; y += 8) {
    const bool open = y - 18 < raise + 9;
    const char* why = y - 18 < raise ? "snapshot before the raise"
                      : open         ? "snapshot after the raise, before PD rises nine cycles after it"
                                     : "raise held at the snapshot";
    issues.expect(env, y, open ? input : -1, open ? 2 : 0, round, why);
  }

  // Let the rest go
  set_pause(env, output, cls, false);
  wait_gone(env, ids);
  env.run(40);
}

// Cells wait behind a pause, released 34 cycles before the output flush's first cycle E so that
// the pair is matched and has cells on both sides of the fence. With the core, E comes from an
// uncorrectable egress link entry read at the start of a held copy, and copies start only in even
// cycles, so the odd phases run only in the model-only build, which starts the flush itself.
// Returns the phase E fell in, or -1 when the round cannot run.
int flush_round(Env& env, OutputIssues& issues, int input, int holder, int cls, int phase) {
  const int output = issues.output;
  std::string round = "output flush aimed at phase " + std::to_string(phase);
  const bool by_link = phase % 2 == 0;
  if (!by_link && !env.options.model_only) {
    say("%s: skipped, a held copy starts only in an even cycle", round.c_str());
    return -1;
  }
  set_pause(env, output, cls, true);
  const auto ids = send_queue(env, input, output, cls, 12);
  wait_stored(env, ids);

  // Hold the output with a bad link entry, or plan the flush directly
  HeldOutput held;
  if (by_link) held = hold_bad_link(env, holder, output, 3);
  int64_t planned = env.cycle() + 64;
  planned += (phase - planned % 8 + 8) % 8;
  const size_t before = env.output_flushes.size();
  while (env.cycle() + 1 < planned - 34) env.step();
  set_pause(env, output, cls, false);

  // Release the output in R, so that its fourth held copy starts in R+16 and its entry flushes in R+18
  if (by_link) {
    while (env.cycle() + 1 < planned - 18) env.step();
    env.tready_force[output] = -1;
  }
  env.run_until(
      [&] {
        if (output_flush_seen(env, output, before) >= 0) return true;
        if (!by_link && env.cycle() + 1 == planned) env.start_output_flush(output);
        return false;
      },
      200, "the flush of output " + std::to_string(output));
  const int64_t flush = output_flush_seen(env, output, before);
  round = "output flush in cycle " + std::to_string(flush) + " (phase " + std::to_string(flush % 8) + ")";
  env.run_until([&] { return env.cycle() > flush + 64; }, 200, "the cycles after the flush");

  // Check that the last issue before E sends and none from E to E+19 reaches the output
  const int64_t last_before = (flush - 1) / 8 * 8;
  issues.expect(env, last_before, input, 2, round, "last issue step before E");
  for (int64_t y = last_before + 8; y <= flush + 19; y += 8) {
    issues.expect(env, y, OutputIssues::kAnyInput, 0, round, "issue step in E to E+19");
  }

  // Check that no snapshot in E to E+19 requests the output and the first one after them does
  const int64_t resumed = snapshot_from(flush + 20) + 18;
  for (int64_t y = last_before + 8; y < resumed; y += 8) {
    const bool fenced = y - 18 >= flush && y - 18 <= flush + 19;
    if (fenced) issues.expect(env, y, -1, 0, round, "snapshot in E to E+19");
  }
  issues.expect(env, resumed, input, 2, round, "first snapshot after E+19");
  say("%s: the issue in %lld sent 2 cells, none reached the output from E to E+19, the first snapshot after "
      "E+19 was issued in %lld",
      round.c_str(), static_cast<long long>(last_before), static_cast<long long>(resumed));
  if (by_link) check_held_fates(env, held, flush);
  wait_gone(env, ids);
  env.run(40);
  return static_cast<int>(flush % 8);
}

void test_pause_flush_phases(Env& env) {
  env.reset();
  require_ecc(env);
  env.watchdog_cycles = 0;
  const int output = 5 % env.num_ports;
  const int input = 2;
  const int holder = 1;
  OutputIssues issues{output, {}};
  env.on_cycle = [&](const emb::CycleOut& out) { issues.observe(env, out); };

  // Walk the release and the raise of a pause through the slot
  for (int phase = 0; phase < 8; ++phase) pause_round(env, issues, input, 1, phase);
  say("pause released and raised in all 8 phases, every issue as the pause of its snapshot gives");

  // Walk the first cycle of an output flush through the slot
  std::array<bool, 8> hit{};
  for (int phase = 0; phase < 8; ++phase) {
    const int seen = flush_round(env, issues, input, holder, 0, phase);
    if (seen >= 0) hit[seen] = true;
  }
  std::string phases;
  for (int phase = 0; phase < 8; ++phase) {
    if (hit[phase]) phases += " " + std::to_string(phase);
  }
  say("output flushes started in phases%s", phases.c_str());
  for (int phase = 0; phase < 8; phase += env.options.model_only ? 1 : 2) {
    env.check(hit[phase], "no output flush started in phase " + std::to_string(phase));
  }
  finish(env);
}

// Downstream pause patterns

// A periodic egress_xoff_i, high in cycle n when (n + offset) mod period < high
struct PausePattern {
  int period;
  int high;
  int offset;
  bool at(int64_t n) const { return ((n + offset) % period + period) % period < high; }
  std::string name() const {
    return "pause high when (n + " + std::to_string(offset) + ") mod " + std::to_string(period) + " < " +
           std::to_string(high);
  }
};

// Shares that a pattern leaves open by the rules of Eligibility and Class queues and
// transmission, computed from the pattern alone: the snapshots (phase 6) whose PD is low, and the
// even cycles in which the egress does not find P high both then and in the cycle before. P in
// cycle m is the sample of egress_xoff_i at the end of cycle m-1.
struct OpenShare {
  double scheduler;
  double egress;
  double least() const { return std::min(scheduler, egress); }
};

OpenShare open_share(const PausePattern& pattern) {
  auto registered = [&](int64_t m) { return pattern.at(m - 1); };
  const int64_t span = 8 * pattern.period;
  int snapshots = 0;
  int snapshots_open = 0;
  int starts = 0;
  int starts_open = 0;
  for (int64_t n = span; n < 2 * span; ++n) {
    if (n % 8 == 6) {
      bool held = true;
      for (int64_t m = n - 8; m < n; ++m) held = held && registered(m);
      ++snapshots;
      snapshots_open += held ? 0 : 1;
    }
    if (n % 2 == 0) {
      ++starts;
      starts_open += registered(n - 1) && registered(n) ? 0 : 1;
    }
  }
  return {static_cast<double>(snapshots_open) / snapshots, static_cast<double>(starts_open) / starts};
}

// Drive a pattern on one class of one output from the next cycle on, or stop it
void drive_pattern(Env& env, int output, int cls, const PausePattern* pattern) {
  if (pattern == nullptr) {
    env.on_cycle = nullptr;
    set_pause(env, output, cls, false);
    return;
  }
  const PausePattern copy = *pattern;
  env.on_cycle = [&env, output, cls, copy](const emb::CycleOut&) {
    set_pause(env, output, cls, copy.at(env.cycle() + 1));
  };
  set_pause(env, output, cls, copy.at(env.cycle() + 1));
}

// Run until every copy of the cells has left, and fail when one is still in the core after twice
// the slots that the open share needs, plus two periods of the pattern and 160 cycles for the
// path through the core. Returns the cycle of the last first beat.
int64_t expect_open_rate(Env& env, const std::vector<uint64_t>& ids, int copies, const PausePattern& pattern,
                         const std::string& what) {
  const OpenShare share = open_share(pattern);
  env.check(share.least() > 0, what + ": the pattern never opens the class");
  const int64_t sent = env.cycle() + 1;
  const int64_t bound =
      sent + 8 * static_cast<int64_t>(std::ceil(2.0 * copies / share.least())) + 2 * pattern.period + 160;
  const std::unordered_map<uint64_t, bool> wanted = [&] {
    std::unordered_map<uint64_t, bool> map;
    for (uint64_t id : ids) map[id] = true;
    return map;
  }();
  size_t scanned = env.deliveries.size();
  int seen = 0;
  int64_t last = -1;
  while (seen < copies && env.cycle() < bound) {
    env.step();
    for (; scanned < env.deliveries.size(); ++scanned) {
      const Delivery& delivery = env.deliveries[scanned];
      if (!wanted.count(delivery.id)) continue;
      ++seen;
      last = static_cast<int64_t>(delivery.first_beat_cycle);
    }
  }
  if (seen < copies) {
    char text[320];
    std::snprintf(text, sizeof text,
                  "%s: %d of %d copies left by cycle %lld, with the class open to the scheduler in %.0f%% of the "
                  "snapshots and to the egress in %.0f%% of the even cycles",
                  what.c_str(), seen, copies, static_cast<long long>(bound), 100 * share.scheduler,
                  100 * share.egress);
    env.fail(text);
  }
  say("%s: %d copies left in %lld cycles, open to the scheduler %.0f%% and to the egress %.0f%%, bound %lld cycles",
      what.c_str(), copies, static_cast<long long>(last - sent), 100 * share.scheduler, 100 * share.egress,
      static_cast<long long>(bound - sent));
  return last;
}

// Inputs that send the unicast cells of the pattern tests: every input of the first eight but the
// given one
std::vector<int> pattern_inputs(const Env& env, int skip) {
  std::vector<int> inputs;
  for (int i = 0; i < std::min(8, env.num_ports); ++i) {
    if (i != skip) inputs.push_back(i);
  }
  return inputs;
}

// Send unicast cells for one queue class of an output, spread over the inputs in turn
std::vector<uint64_t> send_spread(Env& env, const std::vector<int>& inputs, int output, int cls, int count) {
  std::vector<uint64_t> ids;
  for (int n = 0; n < count; ++n) ids.push_back(env.send(inputs[n % inputs.size()], output, cls));
  return ids;
}

// Run one pattern on class 1 of output 2 with 16 unicast cells sent at once, then clear it
void pattern_round(Env& env, const PausePattern& pattern) {
  drive_pattern(env, 2, 1, &pattern);
  const auto ids = send_spread(env, pattern_inputs(env, 3), 2, 1, 16);
  expect_open_rate(env, ids, 16, pattern, pattern.name());
  drive_pattern(env, 2, 1, nullptr);
  env.run(16);
}

// A pause of class 1 at output 2 sampled high at the end of every phase-6 cycle, which is P in
// the phase-7 cycle and never lasts a slot. Sixteen unicast cells for output 2, and with multicast
// a cell of input 3 for outputs 2 and 5 with eight cells for output 6 behind it.
void test_pause_issue_phase(Env& env) {
  env.watchdog_cycles = 0;
  const PausePattern pattern{8, 1, 2};
  env.reset();
  drive_pattern(env, 2, 1, &pattern);
  const auto unicast = send_spread(env, pattern_inputs(env, 3), 2, 1, 16);
  std::vector<uint64_t> multicast;
  if (env.options.mcast_en) {
    multicast.push_back(env.send_multicast(3, 1u << 2 | 1u << 5, 1));
    for (int n = 0; n < 8; ++n) multicast.push_back(env.send_multicast(3, 1u << 6, 1));
  }
  std::vector<uint64_t> all = unicast;
  all.insert(all.end(), multicast.begin(), multicast.end());
  const int copies = 16 + (multicast.empty() ? 0 : 10);
  expect_open_rate(env, all, copies, pattern, pattern.name() + (multicast.empty() ? "" : ", with multicast"));
  drive_pattern(env, 2, 1, nullptr);
  finish(env);
}

// Pauses of class 1 at output 2 that last several slots: 20 cycles in every 40, 16 in every 32 and
// 48 in every 64, the last two at four offsets each
void test_pause_square_waves(Env& env) {
  env.watchdog_cycles = 0;
  env.reset();
  pattern_round(env, PausePattern{40, 20, 4});
  for (int offset : {0, 2, 4, 6}) pattern_round(env, PausePattern{32, 16, offset});
  for (int offset : {1, 3, 5, 7}) pattern_round(env, PausePattern{64, 48, offset});
  finish(env);
}

// Pauses that the scheduler never holds and the egress never sees twice in a row: one cycle in
// every slot at each phase, and every odd or every even cycle
void test_pause_pattern_sweep(Env& env) {
  env.watchdog_cycles = 0;
  env.reset();
  for (int offset = 0; offset < 8; ++offset) pattern_round(env, PausePattern{8, 1, offset});
  pattern_round(env, PausePattern{2, 1, 1});
  pattern_round(env, PausePattern{2, 1, 0});
  finish(env);
}

// A pause of class 2 at output 1 high in every odd cycle, so that P is high in every even cycle,
// where the egress starts cells
void test_pause_odd_cycles(Env& env) {
  env.watchdog_cycles = 0;
  const PausePattern pattern{2, 1, 1};
  env.reset();
  drive_pattern(env, 1, 2, &pattern);
  const auto ids = send_spread(env, pattern_inputs(env, 1), 1, 2, 16);
  expect_open_rate(env, ids, 16, pattern, pattern.name());
  drive_pattern(env, 1, 2, nullptr);
  finish(env);
}

// Statistics window reads whose pwdata_i and pstrb_i change in every cycle of the access, on the
// first and the last port of the build
void test_apb_read_wait_data(Env& env) {
  env.reset();
  env.check(env.options.stats_en, "this test reads the statistics window");
  const int ports[] = {1, env.num_ports - 1};
  for (int port : ports) {
    for (int n = 0; n < 3 + port % 4; ++n) env.send(port, 0, 0, CellKind::kCrc);
  }
  env.run(200);
  const uint32_t thresh0 = env.apb_read(reg::kThresh0);

  env.apb_read_churn = true;
  const uint64_t churned = env.read_churned_cycles;
  for (int port : ports) {
    const uint64_t count = env.read_stat(port, emb::kStatCrcDrop);
    const uint64_t want = 3 + port % 4;
    env.check(count == want, "port " + std::to_string(port) + " CRC drop counter read " + std::to_string(count) +
                                 " with changing write data, the test sent " + std::to_string(want));
    const uint32_t selected = env.apb_read(reg::kStatPort);
    env.check(selected == static_cast<uint32_t>(port), "STATS_PORT changed by a read with changing write data");
  }
  env.check(env.apb_read(reg::kThresh0) == thresh0, "THRESH0 changed by a read with changing write data");
  const uint64_t cycles = env.read_churned_cycles - churned;
  env.apb_read_churn = false;
  say("window reads of ports %d and %d with pwdata_i and pstrb_i new in each of %llu cycles", ports[0], ports[1],
      static_cast<unsigned long long>(cycles));
  env.check(cycles >= 2 * 2 * (emb::kStatWaitStates + 2), "the reads changed their write data in too few cycles");

  // Check that the reads cleared the counters they returned
  for (int port : ports) {
    env.check(env.read_stat(port, emb::kStatCrcDrop) == 0, "a read with changing write data did not clear its counter");
  }
  finish(env);
}

// Single-plane operation

// Write the fence at a random phase, commit it at another and wait for the copy. Returns the copy
// cycle of the change, or -1 when the fence was already the one written.
int64_t commit_fence(Env& env, int fence) {
  env.run_to_phase(pick(env, 0, 7));
  env.check(!env.apb_write(reg::kPlaneFence, static_cast<uint32_t>(fence)), "PLANE_FENCE write failed");
  env.run_to_phase(pick(env, 0, 7));
  const size_t changes = env.fence_changes.size();
  env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
  env.run_until([&] { return !env.fence_commit_pending(); }, 32, "the fence commit to apply");
  env.check(env.active_fence() == fence, "the harness's fence record holds " + std::to_string(env.active_fence()) +
                                             " after a commit of " + std::to_string(fence));
  if (env.fence_changes.size() == changes) return -1;
  const int64_t copy = env.fence_changes.back().copy_cycle;
  say("fence %d copied at the end of cycle %lld", fence, static_cast<long long>(copy));
  return copy;
}

// Read PLANE_STATUS until a cycle, and check each read against the drain of a change copied at
// the end of cycle copy: DRAINED is clear in the reads set up from copy+1 to copy+11 and set from
// copy+12 on, or set from copy+1 on when the change removed the fence
void watch_drain(Env& env, int64_t copy, int fence, int64_t until) {
  int reads = 0;
  while (env.cycle() < until) {
    const int64_t setup = env.cycle() + 1;
    const uint32_t status = env.apb_read(reg::kPlaneStatus);
    if (setup <= copy) continue;
    const bool drained = fence == 0 || setup >= copy + 12;
    env.check((status & 3) == static_cast<uint32_t>(fence),
              "PLANE_STATUS shows fence " + std::to_string(status & 3) + " in cycle " + std::to_string(setup));
    env.check(((status >> 8) & 1) == drained, std::string("PLANE_STATUS.DRAINED is ") + (drained ? "clear" : "set") +
                                                  " in cycle " + std::to_string(setup) + ", " +
                                                  std::to_string(setup - copy) + " cycles after the copy");
    env.check((status & ~0x103u) == 0, "PLANE_STATUS has bits set outside its fields");
    ++reads;
  }
  env.check(reads > 0, "no PLANE_STATUS read after the copy");
}

// Plane that carries every cell while a fence names the other
int plane_in_use(int fence) { return fence == 0 ? -1 : 2 - fence; }

void test_plane_fence_full_load(Env& env) {
  env.reset();
  env.start_traffic(traffic(Pattern::kUniform, 1.0, true), env.options.seed);
  env.run(8 * 60);
  for (int fenced = 0; fenced < 2; ++fenced) {
    const auto before = env.plane_beats;
    const int64_t copy = commit_fence(env, fenced + 1);
    watch_drain(env, copy, fenced + 1, copy + 24);
    env.run(8 * 80);
    if (!env.options.model_only) {
      env.check(env.plane_beats[1 - fenced] > before[1 - fenced], "the plane in use carried no beat");
    }
    say("plane %d fenced for 80 slots at full load, %zu delivered, %zu outstanding", fenced, env.deliveries.size(),
        env.outstanding());
    const int64_t removed = commit_fence(env, 0);
    watch_drain(env, removed, 0, removed + 8);
    env.run(8 * 40);
  }
  env.stop_traffic();
  finish(env, 200000);
  check_no_flush(env);
  say("%llu issue steps with a plane fenced, beats per plane %llu and %llu",
      static_cast<unsigned long long>(env.fenced_issues), static_cast<unsigned long long>(env.plane_beats[0]),
      static_cast<unsigned long long>(env.plane_beats[1]));
}

// Move the fence from plane 0 to plane 1 in one commit under full load, then remove it
void test_plane_fence_move(Env& env) {
  env.reset();
  env.check(!env.apb_write(reg::kIrqEnable, 0x30 | 1u << kIrqPlaneDrained), "IRQ_ENABLE write failed");
  std::vector<int64_t> irq_rises;
  bool irq = false;
  std::array<int64_t, 2> last_beat{-1, -1};
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (out.irq && !irq) irq_rises.push_back(env.cycle());
    irq = out.irq;
    for (int i = 0; i < env.num_ports; ++i) {
      for (int p = 0; p < 2; ++p) {
        if (env.plane_valid_now >> (2 * i + p) & 1) last_beat[p] = env.cycle();
      }
    }
  };
  env.start_traffic(traffic(Pattern::kUniform, 1.0, true), env.options.seed);
  env.run(8 * 40);
  commit_fence(env, 1);
  env.run(8 * 30);
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPlaneDrained), "IRQ_STATUS write failed");
  env.run(4);
  irq_rises.clear();

  // Move the fence to plane 1 and follow its drain
  const int64_t copy = commit_fence(env, 2);
  env.check(copy >= 0, "moving the fence made no change");
  watch_drain(env, copy, 2, copy + 24);
  env.check(!irq_rises.empty() && irq_rises.front() == copy + 13,
            "irq_o rose in cycle " + std::to_string(irq_rises.empty() ? -1 : irq_rises.front()) + ", not in cycle " +
                std::to_string(copy + 13) + " after DRAINED was set at the end of cycle " + std::to_string(copy + 11));
  say("DRAINED set at the end of cycle %lld and irq_o high from cycle %lld", static_cast<long long>(copy + 11),
      static_cast<long long>(irq_rises.front()));
  env.run(8 * 30);
  if (!env.options.model_only) {
    say("last beat on plane 1 in cycle %lld", static_cast<long long>(last_beat[1]));
    env.check(last_beat[1] > copy, "plane 1 carried no beat after the change, so its drain was empty");
    env.check(last_beat[1] < copy + 12, "plane 1 carried a beat after its drain ended");
  }

  // Remove the fence, which sets DRAINED at the copy
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPlaneDrained), "IRQ_STATUS write failed");
  env.run(4);
  irq_rises.clear();
  const int64_t removed = commit_fence(env, 0);
  watch_drain(env, removed, 0, removed + 8);
  env.check(!irq_rises.empty() && irq_rises.front() == removed + 2,
            "irq_o did not rise two cycles after the copy that removed the fence");
  env.stop_traffic();
  finish(env, 200000);
  check_no_flush(env);
}

// A multicast residue held at a paused output while the fence is set, then sent on the plane in use
void test_plane_fence_mcast_residue(Env& env) {
  env.reset();
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  env.watchdog_cycles = 0;
  const int paused = 4;
  const int fence = 1 + pick(env, 0, 1);
  std::vector<int> residue_planes;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (out.issue_valid && out.mcast[0].dest >> paused & 1) residue_planes.push_back(out.mcast[0].plane);
  };
  set_pause(env, paused, 1, true);
  const uint32_t first_map = 1u << 2 | 1u << paused | 1u << 6;
  const uint64_t first = env.send_multicast(0, first_map, 1);
  const uint64_t second = env.send_multicast(0, 1u << 2 | 1u << 6, 1);
  env.run_until([&] { return copies_by_cell(env)[first] == (1u << 2 | 1u << 6); }, 2000, "the copies beside the pause");
  env.run(8 * 4);
  env.check(copies_by_cell(env)[second] == 0, "the next cell overtook the held residue");
  commit_fence(env, fence);
  env.run(8 * 6);
  set_pause(env, paused, 1, false);
  finish(env, 4000);
  env.check(copies_by_cell(env)[first] == first_map, "the residue copy was not delivered");
  env.check(residue_planes.size() == 1 && residue_planes[0] == plane_in_use(fence),
            "the residue copy did not cross the plane in use");
  say("residue copy sent on plane %d with plane %d fenced", residue_planes[0], fence - 1);
}

// Change the fence at every slot while an existing flush test runs, and check that a change was
// copied inside the flush
void fence_during_flush(Env& env, bool output) {
  env.fence_churn_period = 1;
  if (output) {
    output_flush_link(env, false);
  } else {
    test_flush_full_load(env);
  }
  const auto& flushes = output ? env.output_flushes : env.flushes;
  env.check(!flushes.empty(), "no flush started");
  const int64_t start = flushes.back().second;
  const int64_t end = start + (output ? 19 : 7);
  int inside = 0;
  for (const auto& change : env.fence_changes) inside += change.copy_cycle >= start && change.copy_cycle <= end;
  say("%zu fence changes in the run, %d copied during the flush (cycles %lld to %lld)", env.fence_changes.size(),
      inside, static_cast<long long>(start), static_cast<long long>(end));
  env.check(inside > 0, "no fence change was copied during the flush");
}

void test_plane_fence_threshold_rewrite(Env& env) {
  rewrite_under_load(env, 12, false, 120, true);
  say("12 commits of thresholds, caps and fence applied under load, %zu fence changes",
      env.fence_changes.size());
  env.check(!env.fence_changes.empty(), "no commit changed the fence");
  finish(env, 200000);
}

// Reset under load with plane_fence_i naming each plane in turn
void test_plane_fence_reset_load(Env& env) {
  for (int fence : {1, 2, 3, 0}) {
    env.plane_fence_input = static_cast<uint8_t>(fence);
    if (fence == 1) {
      env.reset();
    } else {
      say("asserting reset with plane_fence_i %d and %zu cells outstanding", fence, env.outstanding());
      env.check(read_after_reset(env, 3, reg::kId) == emb::kIdValue, "ID read in the first cycle after reset");
    }
    const int loaded = fence == 3 ? 0 : fence;
    env.run(4);
    const uint32_t status = env.apb_read(reg::kPlaneStatus);
    env.check(status == (0x100u | static_cast<uint32_t>(loaded)),
              "PLANE_STATUS reads " + std::to_string(status) + " after a reset with plane_fence_i " + std::to_string(fence));
    env.check(env.apb_read(reg::kPlaneFence) == static_cast<uint32_t>(loaded) &&
                  env.apb_read(reg::kPlaneFence + reg::kActive) == static_cast<uint32_t>(loaded),
              "PLANE_FENCE or its active copy does not hold the fence loaded at reset");
    env.check((env.apb_read(reg::kIrqStatus) >> kIrqPlaneDrained & 1) == 0, "the fence loaded at reset set PLANE_DRAINED");
    const auto before = env.plane_beats;
    const uint64_t fenced_before = env.fenced_issues;
    env.start_traffic(traffic(Pattern::kUniform, 1.0, true), env.options.seed + static_cast<uint64_t>(fence));
    env.run(8 * 120 + pick(env, 0, 7));
    if (!env.options.model_only) {
      for (int p = 0; p < 2; ++p) {
        const uint64_t beats = env.plane_beats[p] - before[p];
        say("plane %d: %llu beats since the reset", p, static_cast<unsigned long long>(beats));
        if (loaded == p + 1) env.check(beats == 0, "the plane named by plane_fence_i carried a beat");
        if (loaded != p + 1) env.check(beats > 0, "a plane in use carried no beat");
      }
    }
    env.check((env.fenced_issues > fenced_before) == (loaded != 0), "issue steps did not follow the fence loaded at reset");
  }
  env.stop_traffic();
  finish(env, 200000);
}

// PLANE_FENCE writes, the refused write of both planes, and PLANE_STATUS after each commit
void test_plane_fence_register(Env& env) {
  env.plane_fence_input = 3;
  env.reset();
  env.check(env.apb_read(reg::kPlaneFence) == 0 && env.apb_read(reg::kPlaneStatus) == 0x100,
            "plane_fence_i of 3 did not load as no fence");
  bool error = false;
  env.check(!env.apb_write(reg::kPlaneFence, 1), "PLANE_FENCE write of plane 0 failed");
  env.check(env.apb_read(reg::kPlaneFence) == 1, "PLANE_FENCE does not read back 1");
  env.check(env.apb_read(reg::kPlaneFence + reg::kActive) == 0, "the active fence changed before a commit");

  // Refused writes leave the shadow value as it was
  const uint32_t refused[] = {3, 7, 0xFFFFFFFF};
  for (uint32_t value : refused) {
    env.check(env.apb_write(reg::kPlaneFence, value), "no pslverr on a PLANE_FENCE write of " + std::to_string(value));
    env.check(env.apb_read(reg::kPlaneFence, &error) == 1 && !error, "a refused PLANE_FENCE write changed the field");
  }
  env.check(!env.apb_write(reg::kPlaneFence, 0xFFFFFF03, 0xE), "a write that leaves the field alone was refused");
  env.check(env.apb_read(reg::kPlaneFence) == 1, "a write without byte 0 changed the field");
  env.check(!env.apb_write(reg::kPlaneFence, 0x6), "PLANE_FENCE write of plane 1 failed");
  env.check(env.apb_read(reg::kPlaneFence) == 2, "bits beyond the field reached PLANE_FENCE");
  say("writes of 3 refused with pslverr, shadow kept");

  // Commit plane 1 and follow DRAINED, then commit the same fence again
  env.send(1, 2, 0);
  int64_t copy = commit_fence(env, 2);
  watch_drain(env, copy, 2, copy + 20);
  env.check(env.apb_read(reg::kIrqStatus) >> kIrqPlaneDrained & 1, "PLANE_DRAINED not set by the drain");
  env.check(!env.apb_write(reg::kIrqStatus, 1u << kIrqPlaneDrained), "IRQ_STATUS write failed");
  env.check(env.apb_write(reg::kPlaneFence, 3), "no pslverr on a write of 3 with plane 1 fenced");
  const size_t changes = env.fence_changes.size();
  env.commit();
  env.check(env.fence_changes.size() == changes, "the harness saw a fence change in a commit that kept the fence");
  env.run(24);
  env.check((env.apb_read(reg::kIrqStatus) >> kIrqPlaneDrained & 1) == 0, "a commit that kept the fence set PLANE_DRAINED");
  env.check(env.apb_read(reg::kPlaneStatus) == 0x102, "a commit that kept the fence changed PLANE_STATUS");

  // Remove the fence in the commit after a change, while its drain is pending
  env.run_to_phase(0);
  env.post_write(reg::kPlaneFence, 1);
  env.post_write(reg::kCtrl, 1);
  env.run_until([&] { return env.active_fence() == 1; }, 24, "the change to plane 0");
  const int64_t moved = env.fence_changes.back().copy_cycle;
  env.post_write(reg::kPlaneFence, 0);
  env.post_write(reg::kCtrl, 1);
  env.run_until([&] { return env.active_fence() == 0; }, 24, "the removal");
  const int64_t removed = env.fence_changes.back().copy_cycle;
  env.check(removed == moved + 8, "the removal was not copied in the slot after the change");
  watch_drain(env, removed, 0, removed + 16);
  say("fence removed at the end of cycle %lld, 8 cycles into the drain of plane 0", static_cast<long long>(removed));

  // FENCED_BEATS read 0 and refuse writes
  for (int j : {0, env.num_ports - 1}) {
    for (int p = 0; p < 2; ++p) {
      const uint16_t addr = static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * j + 4 * p);
      env.check(env.apb_read(addr, &error) == 0 && !error, "FENCED_BEATS does not read 0 without forced beats");
      env.check(env.apb_write(addr, 5), "no pslverr on a write of FENCED_BEATS");
    }
  }
  env.check(env.apb_write(reg::kPlaneStatus, 0), "no pslverr on a write of PLANE_STATUS");
  finish(env);
}

// A cell that no input sent, whose beats a faulty plane could carry
Cell phantom_cell(const Env& env, int output, int cls, uint64_t number) {
  CellDesc desc;
  desc.id = 0xF00D0000ull + number;
  desc.input = 0;
  desc.output = output;
  desc.cls = cls;
  return make_cell(desc, env.num_ports);
}

// Force the beats of a phantom cell onto a plane out of use at an output, one per cycle from beat
// first_beat on. Returns the number forced.
int force_phantom(Env& env, int output, int plane, int bank, int cls, int first_beat, uint64_t number) {
  const Cell cell = phantom_cell(env, output, cls, number);
  int forced = 0;
  for (int beat = first_beat; beat < 8; ++beat) {
    BeatForce force;
    force.output = output;
    force.plane = plane;
    force.sop = beat == 0;
    force.first = number % 2 == 1;
    force.poison = number % 3 == 2;
    force.bank = bank;
    force.cls = cls;
    std::copy_n(cell.begin() + beat * emb::kBeatBytes, emb::kBeatBytes, force.data.begin());
    env.check(env.force_beat(force), "the model says plane " + std::to_string(plane) + " is in use at output " +
                                         std::to_string(output) + " in cycle " + std::to_string(env.cycle() + 1));
    ++forced;
    env.step();
  }
  return forced;
}

// Valid beats forced onto a fenced plane are discarded, counted and logged, and take no credit
void test_plane_fenced_beat(Env& env) {
  env.reset();
  const int output = 5 % env.num_ports;
  const int early_output = 3 % env.num_ports;
  const int cls = 1;
  const int sender = 1;
  std::map<std::pair<int, int>, uint64_t> forced;

  // Before the first issue no plane is in use. Beats on both planes of one output in one cycle are
  // two errors found at once: the log keeps plane 0 and sets OVERFLOW.
  while (env.cycle() < 4) env.step();
  for (int plane = 0; plane < 2; ++plane) {
    BeatForce force;
    force.output = early_output;
    force.plane = plane;
    force.sop = true;
    force.bank = plane;
    force.cls = 2;
    env.check(env.force_beat(force), "the model says plane " + std::to_string(plane) + " is in use before the first issue");
    ++forced[{early_output, plane}];
  }
  env.step();
  say("a beat forced on each plane at output %d in cycle 5, before the first issue", early_output);
  env.run(4);
  if (env.options.ecc_en) {
    check_log(env, LogEntry{false, kMemFencedPlane, early_output, 0, 0, 0, true});
    clear_log(env);
  }

  // Fence plane 1 and force phantom cells onto it while a real cell per slot reaches the output
  const int fence = 2;
  commit_fence(env, fence);
  env.run(8 * 4);
  const uint64_t issued_before = env.issue_count[sender][output];
  for (int round = 0; round < 12; ++round) {
    env.send(sender, output, 0);
    env.send(sender, output, 0);
    env.run(pick(env, 0, 15));
    const int beat = round < 4 ? 0 : pick(env, 0, 7);
    forced[{output, 1}] += force_phantom(env, output, 1, pick(env, 0, 1), pick(env, 0, 3), beat, 1 + round);
  }
  say("%llu beats forced on plane 1 at output %d beside real cells on plane 0",
      static_cast<unsigned long long>(forced[{output, 1}]), output);
  env.run(64);
  env.check(env.issue_count[sender][output] > issued_before, "no real cell reached the output while beats were forced");

  // Counters, status and log
  for (const auto& [where, count] : forced) {
    const uint16_t addr =
        static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * where.first + 4 * where.second);
    const uint32_t value = env.apb_read(addr);
    say("FENCED_BEATS of output %d plane %d reads %u, %llu forced", where.first, where.second, value,
        static_cast<unsigned long long>(count));
    env.check(value == count, "FENCED_BEATS differs from the beats forced");
  }
  const uint16_t other = static_cast<uint16_t>(reg::kFencedBeats + reg::kFencedBeatsStride * output);
  env.check(env.apb_read(other) == 0, "FENCED_BEATS counts beats on the plane in use");
  check_irq_bit(env, kIrqFencedBeat, true);
  if (env.options.ecc_en) {
    check_log(env, LogEntry{false, kMemFencedPlane, output, 1, 0, 0, true});
  } else {
    env.check(env.apb_read(reg::kErrLog) == 0, "a discarded beat was logged in a build without SECDED");
  }

  // Every credit is back: with the output stopped, class 1 takes exactly its reserve and the
  // shared pool in each egress bank
  env.drain(40000);
  env.watchdog_cycles = 0;
  env.tready_force[output] = 0;
  std::array<int, 2> per_bank{};
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (xfer.matched && xfer.output == output && xfer.count > 0 && xfer.cls == cls) per_bank[xfer.head_bank] += xfer.count;
    }
  };
  const int reserve = 8;
  const int pool = kEgressBankCells - emb::kClasses * reserve;
  for (int n = 0; n < 2 * (reserve + pool) + 16; ++n) env.send(1 + n % 2, output, cls);
  env.run(8 * 200);
  say("class %d issued %d cells into egress bank 0 and %d into bank 1 of the stopped output", cls, per_bank[0],
      per_bank[1]);
  env.check(per_bank[0] == reserve + pool && per_bank[1] == reserve + pool,
            "the credits of the output are not back at their start value of " + std::to_string(reserve + pool) +
                " per bank");
  env.on_cycle = nullptr;
  env.tready_force[output] = -1;
  finish(env);
}

// Single-plane operation at every output, with cells read from both input banks
void test_plane_single_every_output(Env& env) {
  std::vector<std::array<int, 2>> banks(env.num_ports);
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid || env.active_fence() == 0) return;
    for (int i = 0; i < env.num_ports; ++i) {
      if (out.issue[i].count > 0) ++banks[out.issue[i].output][out.issue[i].head_bank];
    }
  };
  env.reset();
  for (int fence = 1; fence <= 2; ++fence) {
    commit_fence(env, fence);
    for (auto& entry : banks) entry = {0, 0};
    for (int j = 0; j < env.num_ports; ++j) {
      for (int n = 0; n < 4; ++n) env.send((j + 1) % env.num_ports, j, j % 4);
      for (int n = 0; n < 3; ++n) env.send((j + 3) % env.num_ports, j, (j + 1) % 4);
    }
    env.drain(20000);
    for (int j = 0; j < env.num_ports; ++j) {
      env.check(banks[j][0] > 0 && banks[j][1] > 0,
                "output " + std::to_string(j) + " did not receive cells from both input banks with plane " +
                    std::to_string(fence - 1) + " fenced");
    }
    say("plane %d fenced: every output received cells of both banks on plane %d", fence - 1, plane_in_use(fence));
  }
  commit_fence(env, 0);
  finish(env);
}

// Run an existing test with the fence loaded at reset and check that it ran fenced
void with_fence(Env& env, int fence, void (*test)(Env&)) {
  env.plane_fence_input = static_cast<uint8_t>(fence);
  test(env);
  say("%llu issue steps with plane %d fenced", static_cast<unsigned long long>(env.fenced_issues), fence - 1);
  env.check(env.fenced_issues > 0, "no issue step ran with the plane fenced");
}

void random_plane_fence(Env& env) {
  if (env.options.slots < 0) env.options.slots = 300;
  env.fence_churn_period = 16;
  env.fence_churn_random = true;
  random_mcast(env, Pattern::kUniform, 0.6);
  say("%zu fence changes, %llu issue steps with a plane fenced", env.fence_changes.size(),
      static_cast<unsigned long long>(env.fenced_issues));
  env.check(!env.fence_changes.empty() && env.fenced_issues > 0, "the run never fenced a plane");
}

// Random tests

void random_run(Env& env, Pattern pattern, double load, double gap, double backpressure) {
  env.reset();
  env.gap_probability = env.options.gap >= 0 ? env.options.gap : gap;
  env.backpressure = env.options.backpressure >= 0 ? env.options.backpressure : backpressure;
  double offered = env.options.load > 0 ? env.options.load : load;
  env.start_traffic(traffic(pattern, offered, true), env.options.seed);
  int slots = slots_or(env, 500);
  for (int done = 0; done < slots; done += 100) {
    env.run(8 * std::min(100, slots - done));
    say("slot %d: %zu delivered, %zu outstanding", done + std::min(100, slots - done), env.deliveries.size(),
        env.outstanding());
  }
  finish(env, 200000);
  check_no_flush(env);
  say("%llu matched pairs moved nothing", static_cast<unsigned long long>(env.zero_count_matches));
}

// Target measurements

struct Window {
  uint64_t start_cycle;
  uint64_t end_cycle;
};

// Run a target measurement. Under the wait weight the figures are for information, printed
// against the same requirements, and a miss does not fail the run.
Window measure(Env& env, Pattern pattern, double load, bool wait_weight = false) {
  int warmup = env.options.warmup >= 0 ? env.options.warmup : 2000;
  int slots = slots_or(env, 20000);
  env.reset();
  env.watchdog_cycles = 200000;
  env.progress = false;
  if (wait_weight) set_weight(env, kWait);
  env.start_traffic(traffic(pattern, load, true), env.options.seed);
  env.run(8ull * warmup);
  say("warm-up of %d slots done, measuring %d slots", warmup, slots);

  uint64_t generated0 = env.generated;
  size_t delivered0 = env.deliveries.size();
  uint64_t pulses0 = env.issue_pulses;
  Window window{static_cast<uint64_t>(env.cycle()) + 1, 0};
  for (int done = 0; done < slots; done += 2000) {
    env.run(8ull * std::min(2000, slots - done));
    say("slot %d of %d: %zu delivered, %zu outstanding", done + std::min(2000, slots - done), slots,
        env.deliveries.size(), env.outstanding());
  }
  window.end_cycle = static_cast<uint64_t>(env.cycle()) + 1;
  uint64_t offered = env.generated - generated0;
  uint64_t delivered = env.deliveries.size() - delivered0;
  uint64_t pulses = env.issue_pulses - pulses0;
  uint64_t drops = 0;
  for (const auto& counts : env.admission_drops) drops += std::accumulate(counts.begin(), counts.end(), 0ull);

  std::string tag = std::string(wait_weight ? "wait weight, " : "") + pattern_name(pattern) + " " +
                    std::to_string(static_cast<int>(load * 100 + 0.5)) + "%";
  double ratio = offered ? static_cast<double>(delivered) / offered : 0.0;
  char text[128];
  std::snprintf(text, sizeof text, "%.4f (%llu of %llu), %llu admission drops", ratio,
                static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(offered),
                static_cast<unsigned long long>(drops));
  if (load > 0.9) {
    report_target(env, "delivered/offered, " + tag, text, "at least 0.99, no admission drops",
                  ratio >= kThroughputRequirement && drops == 0, !wait_weight);
  } else {
    say("delivered/offered, %s: %s", tag.c_str(), text);
  }
  std::snprintf(text, sizeof text, "%llu matchings in %d slots", static_cast<unsigned long long>(pulses), slots);
  report_target(env, "matching every slot, " + tag, text, "one per slot", pulses == static_cast<uint64_t>(slots),
                !wait_weight);
  return window;
}

void target_throughput(Env& env, Pattern pattern) {
  measure(env, pattern, env.options.load > 0 ? env.options.load : 0.95);
  finish(env, 400000);
}

void target_latency(Env& env, bool wait_weight = false) {
  double load = env.options.load > 0 ? env.options.load : 0.80;
  Window window = measure(env, Pattern::kUniform, load, wait_weight);
  finish(env, 400000);

  // Pair each core departure with the ideal switch's departure of the same arrival
  std::vector<size_t> order(env.arrivals.size());
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(),
                   [&](size_t a, size_t b) { return env.arrivals[a].last_beat_cycle < env.arrivals[b].last_beat_cycle; });
  std::vector<emb::Arrival> sorted;
  std::unordered_map<uint64_t, size_t> position;
  for (size_t k : order) {
    position[env.arrival_ids[k]] = sorted.size();
    sorted.push_back(env.arrivals[k]);
  }
  std::vector<uint64_t> ideal = emb::ideal_oq_departures(sorted, env.num_ports);
  env.check(ideal.size() == sorted.size(), "ideal switch returned a different number of departures");

  double core_sum = 0, ideal_sum = 0, core_queue = 0, ideal_queue = 0;
  uint64_t cells = 0;
  for (const auto& delivery : env.deliveries) {
    if (delivery.last_beat_cycle < window.start_cycle || delivery.last_beat_cycle >= window.end_cycle) continue;
    auto it = position.find(delivery.id);
    env.check(it != position.end(), "delivered cell missing from the arrivals");
    const emb::Arrival& arrival = sorted[it->second];
    double zero = static_cast<double>(arrival.zero_load_latency);
    double core = static_cast<double>(delivery.first_beat_cycle - delivery.last_beat_cycle);
    double best = static_cast<double>(ideal[it->second] - arrival.last_beat_cycle);
    core_sum += core;
    ideal_sum += best;
    core_queue += core - zero;
    ideal_queue += best - zero;
    ++cells;
  }
  env.check(cells > 0, "no cells in the latency window");
  double core_mean = core_sum / cells;
  double ideal_mean = ideal_sum / cells;
  double ratio = core_mean / ideal_mean;
  char text[160];
  std::snprintf(text, sizeof text, "%.3f (core %.2f cycles, ideal output-queued %.2f, %llu cells)", ratio, core_mean,
                ideal_mean, static_cast<unsigned long long>(cells));
  const std::string tag = std::string(wait_weight ? "wait weight, " : "") + "uniform " +
                          std::to_string(static_cast<int>(load * 100 + 0.5)) + "%";
  report_target(env, "mean latency ratio, " + tag, text, "at most 1.5", ratio <= kLatencyRatioRequirement,
                !wait_weight);
  double queue_ratio = ideal_queue > 0 ? core_queue / ideal_queue : 0.0;
  say("queueing delay ratio (for information): %.3f (core %.2f, ideal %.2f cycles)", queue_ratio, core_queue / cells,
      ideal_queue / cells);
  if (!env.options.targets_out.empty()) {
    std::ofstream file(env.options.targets_out, std::ios::app);
    char line[160];
    std::snprintf(line, sizeof line, "INFO queueing delay ratio, %s: %.3f (core %.2f, ideal %.2f cycles)\n",
                  tag.c_str(), queue_ratio, core_queue / cells, ideal_queue / cells);
    file << line;
  }
}

// Delivered fraction with plane 0 fenced from reset, for information only, because the targets
// of the requirements are those of two-plane operation
void info_plane_fenced(Env& env, double load) {
  const int warmup = env.options.warmup >= 0 ? env.options.warmup : 2000;
  const int slots = slots_or(env, 20000);
  env.plane_fence_input = 1;
  env.reset();
  env.watchdog_cycles = 0;
  env.progress = false;
  env.start_traffic(traffic(Pattern::kUniform, load, true), env.options.seed);
  env.run(8ull * warmup);
  say("warm-up of %d slots done with plane 0 fenced, measuring %d slots", warmup, slots);
  const uint64_t generated0 = env.generated;
  const size_t delivered0 = env.deliveries.size();
  for (int done = 0; done < slots; done += 2000) {
    env.run(8ull * std::min(2000, slots - done));
    say("slot %d of %d: %zu delivered, %zu outstanding", done + std::min(2000, slots - done), slots,
        env.deliveries.size(), env.outstanding());
  }
  const uint64_t offered = env.generated - generated0;
  const uint64_t delivered = env.deliveries.size() - delivered0;
  uint64_t drops = 0;
  for (const auto& counts : env.admission_drops) drops += std::accumulate(counts.begin(), counts.end(), 0ull);
  char line[192];
  std::snprintf(line, sizeof line, "INFO delivered/offered with plane 0 fenced, uniform %d%%: %.4f (%llu of %llu), %llu admission drops",
                static_cast<int>(load * 100 + 0.5), offered ? static_cast<double>(delivered) / offered : 0.0,
                static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(offered),
                static_cast<unsigned long long>(drops));
  std::printf("  %s\n", line);
  if (!env.options.targets_out.empty()) {
    std::ofstream file(env.options.targets_out, std::ios::app);
    file << line << "\n";
  }
  env.check(env.fenced_issues > 0, "no issue step ran with plane 0 fenced");
  finish(env, 400000);
}

// Wait weight

uint64_t admission_drop_total(const Env& env) {
  uint64_t drops = 0;
  for (const auto& counts : env.admission_drops) drops += std::accumulate(counts.begin(), counts.end(), 0ull);
  return drops;
}

// Offer a traffic model under the wait weight with the reset wait thresholds, every matching and
// departure compared with the model
void wait_load(Env& env, Pattern pattern, double load) {
  env.reset();
  set_weight(env, kWait);
  const uint64_t generated0 = env.generated;
  env.start_traffic(traffic(pattern, load, true), env.options.seed);
  const int slots = slots_or(env, 3000);
  for (int done = 0; done < slots; done += 500) {
    env.run(8ull * std::min(500, slots - done));
    say("slot %d of %d: %zu delivered, %zu outstanding", done + std::min(500, slots - done), slots,
        env.deliveries.size(), env.outstanding());
  }
  env.stop_traffic();
  const uint64_t offered = env.generated - generated0;
  finish(env, 200000);
  check_no_flush(env);
  const uint64_t drops = admission_drop_total(env);
  say("%s %d%% under the wait weight: %llu cells offered, %llu admission drops, %llu matched pairs moved nothing",
      pattern_name(pattern), static_cast<int>(load * 100 + 0.5), static_cast<unsigned long long>(offered),
      static_cast<unsigned long long>(drops), static_cast<unsigned long long>(env.zero_count_matches));
  if (load < 0.9) env.check(drops == 0, std::to_string(drops) + " admission drops at " + pattern_name(pattern) + " 80%");
}

// One pair offered 95% of line rate with WT[0] above 0. A pair held by an earlier matching keeps
// its head's wait band as its second band, so it is matched again at once and keeps up.
void test_wait_hot_pair(Env& env) {
  env.reset();
  const int input = 3;
  const int output = 5;
  set_weight(env, kWait, {2, 8, 16, 48});
  std::mt19937_64 rng(mix64(env.options.seed + 53));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int slots = slots_or(env, 4000);
  uint64_t offered = 0;
  size_t backlog = 0;
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    if (unit(rng) < 0.95) {
      env.send(input, output, 0);
      ++offered;
    }
    env.run(8);
    backlog = std::max(backlog, env.outstanding());
    if (slot % 500 == 499) {
      say("slot %d: %llu offered, %zu delivered, %zu outstanding", slot + 1, static_cast<unsigned long long>(offered),
          env.deliveries.size(), env.outstanding());
    }
  }
  const size_t delivered = env.deliveries.size();
  finish(env);
  const uint64_t drops = admission_drop_total(env);
  say("pair (%d,%d): %llu cells offered, %zu delivered while offering, largest backlog %zu cells, %llu admission drops",
      input, output, static_cast<unsigned long long>(offered), delivered, backlog,
      static_cast<unsigned long long>(drops));
  env.check(drops == 0, std::to_string(drops) + " admission drops of the hot pair");
}

// Send one or two cells to an idle queue and check that the issue which empties it is the
// pair's last match: the matchings issued in the next two slots were made before it and may
// match the pair with nothing to move, and the next snapshot finds the queue at band 0
void test_wait_issue_empties(Env& env) {
  env.reset();
  const int input = 1;
  const int output = 6;
  std::map<int64_t, emb::Xfer> matches;  // by issue slot
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    const emb::Xfer& xfer = out.issue[input];
    if (xfer.matched && xfer.output == output) matches[(env.cycle() - 1) / 8] = xfer;
  };
  auto emptied_in = [&](int cells) -> int64_t {
    int moved = 0;
    for (const auto& [slot, xfer] : matches) {
      moved += xfer.count;
      if (moved >= cells) return slot;
    }
    return -1;
  };
  for (uint32_t weight : {kOccupancy, kWait}) {
    set_weight(env, weight);
    for (int cls : {0, 3}) {
      for (int cells = 1; cells <= 2; ++cells) {
        matches.clear();
        env.run_to_phase(pick(env, 0, 7));
        for (int n = 0; n < cells; ++n) env.send(input, output, cls);
        env.run_until([&] { return emptied_in(cells) >= 0; }, 2000, "the queue to be emptied");
        const int64_t emptied = emptied_in(cells);
        env.run_until([&] { return env.cycle() >= 8 * (emptied + 8) + 2; }, 200, "eight more issues");
        int late = 0;
        for (const auto& [slot, xfer] : matches) {
          if (slot <= emptied) continue;
          env.check(xfer.count == 0, "pair moved a cell after its queue was emptied");
          if (slot >= emptied + 3) {
            env.fail("pair matched in the issue of slot " + std::to_string(slot) + ", by an engine whose snapshot " +
                     "followed the issue of slot " + std::to_string(emptied) + " that emptied its queue");
          }
          ++late;
        }
        say("%s weight, class %d, %d cell%s: emptied by the issue of slot %lld, then %d empty match%s from earlier "
            "snapshots and none from later ones",
            weight == kWait ? "wait" : "occupancy", cls, cells, cells == 1 ? "" : "s", static_cast<long long>(emptied),
            late, late == 1 ? "" : "es");
      }
    }
  }
  env.on_cycle = nullptr;
  finish(env);
}

// Committed occupancy of each unicast queue, followed from the cells sent and the issues seen:
// a cell counts from cycle W+2, after its enqueue notice, until the issue that moves it
class CommittedCount {
 public:
  explicit CommittedCount(Env& env) : env_(env) {}

  void sent(uint64_t id) {
    const CellDesc& desc = env_.expected.at(id).desc;
    queues_[key(desc.input, desc.output, desc.cls)].push_back(id);
  }

  // Committed occupancy at the start of a cycle
  int count(int input, int output, int cls, int64_t cycle) const {
    auto queue = queues_.find(key(input, output, cls));
    if (queue == queues_.end()) return 0;
    int linked = 0;
    for (uint64_t id : queue->second) {
      const Expected& record = env_.expected.at(id);
      if (record.dropped) continue;
      const uint64_t last = record.last_beat_cycle;
      if (last == 0) break;
      const int64_t write = static_cast<int64_t>(last + (last % 2 ? 1 : 2));
      if (write + 2 > cycle) break;
      ++linked;
    }
    return linked;
  }

  // Take the cells of one issue off their queues
  void issued(const emb::CycleOut& out) {
    for (int i = 0; i < env_.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (!xfer.matched || xfer.count == 0) continue;
      std::deque<uint64_t>& queue = queues_[key(i, xfer.output, xfer.cls)];
      int left = xfer.count;
      while (left > 0 && !queue.empty()) {
        const bool dropped = env_.expected.at(queue.front()).dropped;
        queue.pop_front();
        if (!dropped) --left;
      }
      if (left > 0) env_.fail("an issue moved more cells than its queue holds");
    }
  }

 private:
  static int key(int input, int output, int cls) { return (input * 64 + output) * 4 + cls; }

  Env& env_;
  std::unordered_map<int, std::deque<uint64_t>> queues_;
};

// A matched pair of one issue and the largest committed occupancy among its classes
struct PairIssue {
  int input;
  int count;
  int largest;
};

// Write the commit at a random phase and return the slot S whose boundary copies it, at the end
// of cycle 8S-1. The engine of slot S-1 is then halfway through its run and the matching of the
// engine of slot S-2 waits for the issue of cycle 8S.
int64_t commit_at_boundary(Env& env) {
  env.run_to_phase(pick(env, 0, 7));
  env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
  int64_t copy = env.cycle() + 1;
  while (copy % 8 != 7) ++copy;
  return (copy + 1) / 8;
}

void write_thresholds(Env& env, uint32_t low, uint32_t high) {
  env.check(!env.apb_write(reg::kThresh0, low), "THRESH0 write failed");
  env.check(!env.apb_write(reg::kThresh0 + 4, high), "THRESH1 write failed");
}

void test_wait_switch_mid_matching(Env& env) {
  env.reset();
  CommittedCount counts(env);
  std::map<int64_t, std::vector<PairIssue>> issues;  // by issue slot
  env.on_generate = [&](uint64_t id) { counts.sent(id); };
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    const int64_t issue_cycle = env.cycle() - 1;
    std::vector<PairIssue>& list = issues[issue_cycle / 8];
    for (int i = 0; i < env.num_ports; ++i) {
      const emb::Xfer& xfer = out.issue[i];
      if (!xfer.matched) continue;
      int largest = 0;
      for (int c = 0; c < emb::kClasses; ++c) largest = std::max(largest, counts.count(i, xfer.output, c, issue_cycle));
      list.push_back(PairIssue{i, xfer.count, largest});
    }
    counts.issued(out);
  };

  // Keep every part far below the age limit, so that no head is promoted
  env.check(!env.apb_write(reg::kAgeLimit, 300), "AGE_LIMIT write failed");
  env.commit();
  int part = 0;
  auto start = [&](int slots) {
    issues.clear();
    const int64_t first = (env.cycle() + 8) / 8;
    env.start_traffic(traffic(Pattern::kUniform, 0.5, true), env.options.seed + static_cast<uint64_t>(++part));
    env.run(8ull * slots);
    return first;
  };
  auto run_through = [&](int64_t slot) {
    env.run_until([&] { return env.cycle() >= 8 * slot + 2; }, 8 * 64, "the issues after the commit");
    env.stop_traffic();
  };
  auto moved = [&](int64_t slot) {
    int pairs = 0;
    for (const PairIssue& pair : issues[slot]) pairs += pair.count > 0;
    env.check(pairs > 0, "the issue of slot " + std::to_string(slot) + " moved no cell");
    return pairs;
  };
  // Check that the matched pairs of an issue whose queues hold fewer cells than below move
  // nothing, and count those that hold any
  auto still = [&](int64_t slot, int below) {
    int held = 0;
    for (const PairIssue& pair : issues[slot]) {
      if (pair.largest >= below) continue;
      if (pair.count != 0) {
        env.fail("the issue of slot " + std::to_string(slot) + " moved " + std::to_string(pair.count) +
                 " cells for input " + std::to_string(pair.input) + ", whose queues hold at most " +
                 std::to_string(pair.largest) + ", below the lowest threshold of the new settings");
      }
      held += pair.largest >= 1;
    }
    return held;
  };
  const int kAnyCount = 1 << 30;
  auto unmatched = [&](int64_t slot) {
    env.check(issues[slot].empty(), "the issue of slot " + std::to_string(slot) +
                                        " matched a pair, which no snapshot under the new settings requests");
  };

  // Occupancy to wait, with wait thresholds that no cell reaches in this part. The issue at the
  // boundary reads the occupancy bands stored before the commit and moves cells. The next two
  // read the wait bands of the new settings, which are 0, and no later snapshot requests a pair.
  int64_t first = start(40);
  write_weight(env, kWait, {100, 200, 300, 400});
  int64_t boundary = commit_at_boundary(env);
  run_through(boundary + 10);
  env.check(boundary + 10 < first + 100, "the part ran into the wait thresholds");
  int pairs = moved(boundary);
  int held = still(boundary + 1, kAnyCount) + still(boundary + 2, kAnyCount);
  for (int64_t slot = boundary + 3; slot <= boundary + 10; ++slot) unmatched(slot);
  env.check(held > 0, "no pair with cells was matched in the two issues after the switch to wait");
  say("occupancy to wait copied into slot %lld: %d pairs moved at the boundary, %d pairs with cells matched and "
      "held in the next two issues, none matched after",
      static_cast<long long>(boundary), pairs, held);
  set_weight(env, kOccupancy);
  finish(env, 200000);

  // Wait to occupancy with thresholds (8, 16). From the boundary on the issue computes bands from
  // the committed occupancy, so a pair matched under wait whose queues hold fewer than 8 cells
  // moves nothing.
  set_weight(env, kWait);
  start(40);
  write_weight(env, kOccupancy, kResetWaitThresholds);
  write_thresholds(env, 8, 16);
  boundary = commit_at_boundary(env);
  run_through(boundary + 6);
  held = still(boundary, 8);
  env.check(held > 0, "no pair with cells was matched at the boundary of the switch to occupancy");
  for (int64_t slot = boundary + 1; slot <= boundary + 6; ++slot) held += still(slot, 8);
  say("wait to occupancy with thresholds (8, 16) copied into slot %lld: %d matched pairs with fewer than 8 cells "
      "moved nothing",
      static_cast<long long>(boundary), held);
  write_thresholds(env, 1, 2);
  env.commit();
  finish(env, 200000);

  // Wait thresholds from (0, 4) to (30, 60) under wait. The boundary issue reads the bands stored
  // under the old thresholds. Every cell has waited less than 30 slots until the part ends, so the
  // later issues move nothing and no snapshot under the new thresholds requests a pair.
  set_weight(env, kWait);
  first = start(16);
  write_weight(env, kWait, {30, 60, 90, 120});
  boundary = commit_at_boundary(env);
  const int64_t last = std::min(boundary + 8, first + 29);
  env.check(last >= boundary + 3, "the commit came too late in the part");
  run_through(last);
  pairs = moved(boundary);
  held = still(boundary + 1, kAnyCount) + still(boundary + 2, kAnyCount);
  for (int64_t slot = boundary + 3; slot <= last; ++slot) unmatched(slot);
  env.check(held > 0, "no pair with cells was matched in the two issues after the wait threshold rewrite");
  say("wait thresholds (30, 60) copied into slot %lld: %d pairs moved at the boundary, %d pairs with cells held "
      "in the next two issues, none matched up to slot %lld",
      static_cast<long long>(boundary), pairs, held, static_cast<long long>(last));
  set_weight(env, kWait);
  finish(env, 200000);

  // Occupancy thresholds from (1, 2) to (8, 16) under occupancy, the same rule as the switch
  set_weight(env, kOccupancy);
  start(40);
  write_thresholds(env, 8, 16);
  boundary = commit_at_boundary(env);
  run_through(boundary + 6);
  held = still(boundary, 8);
  env.check(held > 0, "no pair with cells was matched at the boundary of the threshold rewrite");
  for (int64_t slot = boundary + 1; slot <= boundary + 6; ++slot) held += still(slot, 8);
  say("occupancy thresholds (8, 16) copied into slot %lld: %d matched pairs with fewer than 8 cells moved nothing",
      static_cast<long long>(boundary), held);
  write_thresholds(env, 1, 2);
  env.commit();
  env.on_generate = nullptr;
  env.on_cycle = nullptr;
  finish(env, 200000);
  check_no_flush(env);
}

// Hold an output's class for more than 1,024 slots with cells queued for it at five inputs. Heads
// older than the stamp range read a wrapped wait, and promotion still serves every cell within
// the bound, counted from the later of its becoming head and the first slot in which its class
// is eligible again.
void test_wait_long_pause(Env& env) {
  env.reset();
  set_weight(env, kWait);
  const int output = 4;
  const int cls = 1;
  const int age_limit = 64;
  const int inputs[] = {0, 1, 2, 5, 6};
  env.watchdog_cycles = 0;
  env.egress_xoff[output] = 1 << cls;
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };

  // Queue ten cells at each input, one every six slots, so that their stamps spread over 60 slots
  std::vector<uint64_t> ids;
  for (int round = 0; round < 10; ++round) {
    env.run_to_phase(0);
    for (int input : inputs) ids.push_back(log.send(input, output, cls));
    env.run(8 * 6);
  }
  env.run_until([&] { return env.expected.at(ids.front()).last_beat_cycle != 0; }, 200, "the first cell to arrive");
  const int64_t first_stamp = stamp_slot(env.expected.at(ids.front()).last_beat_cycle);
  const int64_t release = first_stamp + 1100;
  while (env.cycle() / 8 < release - 1) {
    env.step();
    if (env.cycle() % (8 * 250) == 0) {
      say("slot %lld: class %d still paused at output %d", static_cast<long long>(env.cycle() / 8), cls, output);
    }
  }
  env.run_to_phase(0);
  env.check(log.order().empty(), "a cell of the paused class was issued");

  // The pause register sees the release in cycle 8 * release + 2, so the class is eligible in
  // every cycle from the next slot on
  env.egress_xoff[output] = 0;
  const int64_t eligible = release + 1;
  finish(env, 40000);
  int64_t worst = 0;
  for (uint64_t id : ids) {
    env.check(log.issued(id), "cell " + std::to_string(id) + " was never issued");
    const int64_t issue = log.head_slot(id) + log.wait(id);
    const int64_t waited = issue - std::max(log.head_slot(id), eligible);
    worst = std::max(worst, waited);
    if (static_cast<uint64_t>(waited) > age_bound(env, age_limit)) {
      env.fail("cell " + std::to_string(id) + " waited " + std::to_string(waited) +
               " slots after becoming head and eligible, beyond the bound of " +
               std::to_string(age_bound(env, age_limit)));
    }
  }
  say("%zu cells held for %lld slots past the first stamp, all delivered, worst wait once eligible %lld slots, "
      "bound %llu",
      ids.size(), static_cast<long long>(release - first_stamp), static_cast<long long>(worst),
      static_cast<unsigned long long>(age_bound(env, age_limit)));
}

// A lone cell whose head stays below WT[0] for longer than the bound is served only through
// promotion, beside 60% load in the other classes that is served the same way
void test_wait_promotion(Env& env) {
  env.reset();
  const int output = 3;
  const int lone_input = 5;
  const int age_limit = 20;
  env.check(!env.apb_write(reg::kAgeLimit, age_limit), "AGE_LIMIT write failed");
  set_weight(env, kWait, {200, 300, 400, 500});
  env.check(age_bound(env, age_limit) < 200, "the bound reaches WT[0], so a lone cell could leave through its band");
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };
  std::mt19937_64 rng(mix64(env.options.seed + 59));
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  std::vector<uint64_t> lone;
  const int slots = slots_or(env, 2000);
  for (int slot = 0; slot < slots; ++slot) {
    env.run_to_phase(0);
    if (slot % 50 == 25) lone.push_back(log.send(lone_input, output, 0));
    for (int i = 0; i < env.num_ports; ++i) {
      if (i == lone_input || unit(rng) >= 0.6) continue;
      env.send(i, static_cast<int>(rng() % env.num_ports), 1 + static_cast<int>(rng() % 3));
    }
    env.run(8);
    if (slot % 500 == 499) {
      say("slot %d: %zu lone cells sent, %zu delivered, %zu outstanding", slot + 1, lone.size(), env.deliveries.size(),
          env.outstanding());
    }
  }
  finish(env, 200000);
  int64_t worst = 0;
  for (uint64_t id : lone) {
    env.check(log.issued(id), "lone cell " + std::to_string(id) + " was never issued");
    env.check(log.wait(id) >= age_limit, "lone cell " + std::to_string(id) + " below WT[0] was issued after " +
                                             std::to_string(log.wait(id)) + " slots, before its promotion");
    worst = std::max(worst, log.wait(id));
  }
  env.check(static_cast<uint64_t>(worst) <= age_bound(env, age_limit), "a lone cell waited beyond the service bound");
  say("%zu lone cells below WT[0] of 200 slots: every one issued after promotion, worst wait %lld slots, bound %llu",
      lone.size(), static_cast<long long>(worst), static_cast<unsigned long long>(age_bound(env, age_limit)));
}

// Every input keeps a lone class 1 cell for one output under the wait weight, beside 40% load
// in the other classes to the other outputs, so the hot-spot heads compete in wait bands 1 and 2
// and in the promoted band
void test_wait_service_bound(Env& env) {
  env.reset();
  const int hot = 2;
  const int age_limit = 4;
  env.check(!env.apb_write(reg::kAgeLimit, age_limit), "AGE_LIMIT write failed");
  set_weight(env, kWait, {2, 8, 16, 48});
  IssueLog log(env);
  env.on_cycle = [&](const emb::CycleOut& out) { log.observe(out); };
  std::mt19937_64 rng(mix64(env.options.seed + 61));
  const std::vector<uint64_t> heads = run_hot_spot(env, log, rng, hot);
  const int64_t worst = check_waits(env, log, heads, age_limit, "hot-spot");
  say("%zu hot-spot cells to output %d from %d inputs under the wait weight, worst wait %lld slots, bound %llu",
      heads.size(), hot, env.num_ports, static_cast<long long>(worst),
      static_cast<unsigned long long>(age_bound(env, age_limit)));
}

// Rewrite the weight, both sets of thresholds, the threshold count, the caps and the age limit at
// random commits under 70% uniform load. The weight flips at least every fifth commit.
void random_weight_switch(Env& env) {
  env.reset();
  env.gap_probability = env.options.gap >= 0 ? env.options.gap : 0.05;
  env.backpressure = env.options.backpressure >= 0 ? env.options.backpressure : 0.05;
  env.start_traffic(traffic(Pattern::kUniform, env.options.load > 0 ? env.options.load : 0.7, true), env.options.seed);
  env.run(400);
  const int rounds = 24;
  uint32_t weight = kOccupancy;
  std::array<int, 2> switches{};
  for (int round = 0; round < rounds; ++round) {
    uint32_t next = static_cast<uint32_t>(pick(env, 0, 1));
    if (round % 5 == 4 && next == weight) next = 1 - weight;
    std::array<uint32_t, 4> wait_thresholds{};
    const int wait_base = pick(env, 0, 6);
    for (int k = 0; k < 4; ++k) wait_thresholds[k] = static_cast<uint32_t>(wait_base + k * pick(env, 0, 12));
    const int base = pick(env, 1, 3);
    env.run_to_phase(pick(env, 0, 7));
    write_weight(env, next, wait_thresholds);
    env.check(!env.apb_write(reg::kThreshCount, pick(env, 1, 4)), "THRESH_COUNT write failed");
    for (int k = 0; k < 4; ++k) {
      env.check(!env.apb_write(static_cast<uint16_t>(reg::kThresh0 + 4 * k), base + k * pick(env, 1, 3)),
                "THRESH write failed");
    }
    env.check(!env.apb_write(reg::kCaps, pick(env, 1, 4) | (pick(env, 2, 8) << 8)), "CAPS write failed");
    env.check(!env.apb_write(reg::kAgeLimit, pick(env, 4, 64)), "AGE_LIMIT write failed");
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
    if (next != weight) ++switches[next];
    weight = next;
    env.run(pick(env, 20, 200));
  }
  env.stop_traffic();
  say("%d commits, %d switches to wait and %d back to occupancy, %zu delivered, %zu outstanding", rounds, switches[1],
      switches[0], env.deliveries.size(), env.outstanding());
  env.check(switches[0] > 0 && switches[1] > 0, "the weight did not switch both ways");
  finish(env, 200000);
  check_no_flush(env);
  say("%llu matched pairs moved nothing", static_cast<unsigned long long>(env.zero_count_matches));
}

// Wait weight with plane 0 fenced from reset, the fence moved to plane 1, removed in the same
// commit as a wait threshold rewrite, and set again, under 60% nonuniform load, whose heavy pairs
// are often held by an earlier matching with more than one cell
void test_wait_plane_fenced(Env& env) {
  env.plane_fence_input = 1;
  env.reset();
  set_weight(env, kWait, {1, 4, 16, 48});
  env.start_traffic(traffic(Pattern::kNonuniform, 0.6, true), env.options.seed);
  env.run(8 * 150);
  say("plane 0 fenced for 150 slots: %zu delivered, %zu outstanding", env.deliveries.size(), env.outstanding());
  commit_fence(env, 2);
  env.run(8 * 150);
  say("plane 1 fenced for 150 slots: %zu delivered, %zu outstanding", env.deliveries.size(), env.outstanding());

  // Remove the fence and rewrite the wait thresholds in one commit
  env.run_to_phase(pick(env, 0, 7));
  env.check(!env.apb_write(reg::kPlaneFence, 0), "PLANE_FENCE write failed");
  write_weight(env, kWait, {0, 6, 16, 48});
  env.commit();
  env.check(env.active_fence() == 0, "the fence was not removed by the commit");
  env.run(8 * 100);
  commit_fence(env, 1);
  env.run(8 * 100);
  env.stop_traffic();
  finish(env, 200000);
  check_no_flush(env);
  say("%zu fence changes, %llu issue steps with a plane fenced, %llu matched pairs moved nothing",
      env.fence_changes.size(), static_cast<unsigned long long>(env.fenced_issues),
      static_cast<unsigned long long>(env.zero_count_matches));
  env.check(env.fence_changes.size() >= 3 && env.fenced_issues > 0, "the run did not change the fence three times");
}

// Target figures under the wait weight at 95% and 80%, for information
void info_wait_throughput(Env& env, Pattern pattern) {
  measure(env, pattern, env.options.load > 0 ? env.options.load : 0.95, true);
  finish(env, 400000);
}

struct TestEntry {
  const char* name;
  void (*run)(Env&);
};

// Port disable tests

// s_axis_tready_o and ingress_xoff_o of one input in every cycle
struct ReadyLog {
  int port = 0;
  std::map<int64_t, std::pair<bool, uint8_t>> seen;
  void observe(const Env& env, const emb::CycleOut& out) {
    if (env.cycle() >= 0) seen[env.cycle()] = {out.port[port].s_tready, out.port[port].ingress_xoff};
  }
  // Every cycle of [first, last] has the given ready, and the paused classes that go with it
  bool holds(int64_t first, int64_t last, bool ready) const {
    for (int64_t cycle = first; cycle <= last; ++cycle) {
      auto it = seen.find(cycle);
      if (it == seen.end() || it->second.first != ready || (!ready && it->second.second != 0xF)) return false;
    }
    return true;
  }
};

// Write PORT_DISABLE with its access phase in a given cycle
void write_disable_at(Env& env, int64_t access, uint32_t value) {
  env.check(env.cycle() <= access - 2, "the PORT_DISABLE write was planned for a cycle already past");
  while (env.cycle() < access - 2) env.step();
  env.set_port_disable(value);
  env.check(env.cycle() == access, "the PORT_DISABLE write did not complete in its planned cycle");
}

int64_t beat0_of(const Env& env, uint64_t id) {
  auto it = env.expected.find(id);
  return it == env.expected.end() ? -2 : it->second.first_beat_cycle;
}

void test_disable_idle_port(Env& env) {
  env.reset();
  const int port = 5;
  ReadyLog log{port, {}};
  also_on_cycle(env, [&](const emb::CycleOut& out) { log.observe(env, out); });
  env.send(1, 2, 0);
  env.run(16);

  // Disable the idle port: its input stops two cycles later, and no input admits a cell to it
  env.set_port_disable(1u << port);
  const int64_t a = env.cycle();

  // Offer a cell from cycle a+2, because one offered in a+1 would still be taken
  env.step();
  const uint64_t waiting = env.send(port, 2, 1);
  const uint64_t dropped = env.send(1, port, 2);
  env.send(2, 3, 0);
  env.run(8 * 20);
  env.check(log.holds(a - 4, a + 1, true) && log.holds(a + 2, env.cycle(), false),
            "input " + std::to_string(port) + " not stopped with every class paused exactly from a+2");
  env.check(beat0_of(env, waiting) == -1, "the stopped input accepted a beat");
  env.check(env.disabled_drop_ids.count(dropped) != 0, "the cell for the disabled output was not dropped");
  env.check(env.apb_read(reg::kPortDisable) == 1u << port, "PORT_DISABLE does not read back");
  say("input %d stopped from cycle %lld, the cell for output %d a destination drop", port,
      static_cast<long long>(a + 2), port);

  // With pause levels of 1, ingress_xoff_o shows whether a CRC-failed cell for the disabled output
  // is allocated for a cycle, which lockstep compares with the model
  env.check(!env.apb_write(reg::kXoffLevel, 1) && !env.apb_write(reg::kXonLevel, 1), "pause level write failed");
  env.commit();
  env.send(1, port, 3, CellKind::kCrc);
  env.run(8 * 4);
  env.check(!env.apb_write(reg::kXoffLevel, 512) && !env.apb_write(reg::kXonLevel, 384), "pause level write failed");
  env.commit();

  // Enable it again: the waiting cell goes at b+2 and the output takes cells again
  env.set_port_disable(0);
  const int64_t b = env.cycle();
  env.run_until([&] { return beat0_of(env, waiting) != -1; }, 40, "the waiting cell to start");
  env.check(beat0_of(env, waiting) == b + 2, "the waiting cell did not start in cycle b+2");
  env.check(log.holds(b + 1, b + 1, false) && log.holds(b + 2, b + 2, true), "input not ready again exactly from b+2");
  const uint64_t after = env.send(1, port, 2);
  finish(env);
  env.check(copies_by_cell(env)[after] == 1u << port && env.disabled_dest_drops[1] == 1,
            "the output did not take cells again after the enable");
  say("input %d ready again from cycle %lld", port, static_cast<long long>(b + 2));
}

// Cells of one input accepted so far
int accepted_from(const Env& env, const std::vector<uint64_t>& ids) {
  int count = 0;
  for (uint64_t id : ids) {
    auto it = env.expected.find(id);
    count += it == env.expected.end() || it->second.first_beat_cycle >= 0;
  }
  return count;
}

void test_disable_loaded_input(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  const int input = 2;
  const int outputs[2] = {4, 6};
  env.tready_force[outputs[0]] = 0;
  env.tready_force[outputs[1]] = 0;
  std::vector<uint64_t> ids;
  for (int n = 0; n < 24; ++n) {
    ids.push_back(env.send(input, outputs[n % 2], n % 4));
    if (env.options.mcast_en && n % 4 == 3) ids.push_back(env.send_multicast(input, 0x52, n % 4));
  }
  env.run_until([&] { return accepted_from(env, ids) >= 12; }, 400, "half the cells to be accepted");
  env.run(pick(env, 0, 7));

  // Stop the input with a backlog in front of stopped outputs and at its own driver
  env.set_port_disable(1u << input);
  env.run(24);
  const int accepted = accepted_from(env, ids);
  env.run(8 * 40);
  env.check(accepted_from(env, ids) == accepted, "the disabled input admitted a cell after its cell boundary");
  say("input %d stopped with %d of %zu cells accepted", input, accepted, ids.size());

  // Release the outputs: every accepted cell of the disabled input leaves, in order
  env.tready_force[outputs[0]] = -1;
  env.tready_force[outputs[1]] = -1;
  env.run_until(
      [&] {
        for (uint64_t id : ids) {
          auto it = env.expected.find(id);
          if (it != env.expected.end() && it->second.first_beat_cycle >= 0) return false;
        }
        return true;
      },
      8000, "the accepted cells of the disabled input to leave");
  env.check(accepted_from(env, ids) == accepted, "the disabled input admitted a cell while its queues drained");
  say("every accepted cell of the disabled input delivered, %d waiting", static_cast<int>(ids.size()) - accepted);
  env.set_port_disable(0);
  finish(env, 20000);
}

void test_disable_loaded_output(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  const int output = 5;
  const int other = 2;
  env.tready_force[output] = 0;
  std::vector<uint64_t> held;
  for (int n = 0; n < 10; ++n) {
    for (int input : {0, 1, 3}) held.push_back(env.send(input, output, (input + n) % 4));
  }
  if (env.options.mcast_en) {
    for (int n = 0; n < 4; ++n) held.push_back(env.send_multicast(4, 1u << output | 1u << other, n % 4));
  }
  env.run_until([&] { return accepted_from(env, held) == static_cast<int>(held.size()); }, 4000,
                "the held cells to be accepted");

  // Disable the loaded output and offer it more cells
  env.set_port_disable(1u << output);
  std::vector<uint64_t> unicast;
  std::vector<uint64_t> masked;
  for (int n = 0; n < 6; ++n) unicast.push_back(env.send(n % 2, output, n % 4));
  uint64_t whole = 0;
  if (env.options.mcast_en) {
    for (int n = 0; n < 3; ++n) masked.push_back(env.send_multicast(4, 1u << output | 1u << other, 1));
    whole = env.send_multicast(3, 1u << output, 2);
  }
  env.run(8 * 30);
  env.tready_force[output] = -1;
  wait_gone(env, held, 8000);
  say("output %d delivered its %zu held cells and copies while disabled", output, held.size());
  for (uint64_t id : unicast) env.check(env.disabled_drop_ids.count(id) != 0, "a new cell for the disabled output was admitted");
  for (uint64_t id : masked) {
    env.check(env.removed_copies[id] == 1u << output, "a new multicast cell kept the disabled output");
  }
  if (whole) env.check(env.disabled_drop_ids.count(whole) != 0, "a multicast cell for the disabled output alone was admitted");
  env.set_port_disable(0);
  const uint64_t after = env.send(1, output, 3);
  finish(env, 20000);
  auto copies = copies_by_cell(env);
  for (uint64_t id : masked) env.check(copies[id] == 1u << other, "a masked multicast cell reached the disabled output");
  env.check(copies[after] == 1u << output, "the output took no cell after the enable");
  env.check(env.copy_drops[4][1] == masked.size(), "input 4 class 1 copy drops differ from the cells masked");
  say("%zu unicast destination drops, %zu copies removed, one multicast cell dropped whole", unicast.size(),
      masked.size());
}

// Acceptance cycles of one cell, kept while it is in the core
struct CellSpan {
  uint64_t id = 0;
  int64_t beat0 = -1;
  int64_t end = -1;
  void observe(const Env& env) {
    auto it = env.expected.find(id);
    if (it == env.expected.end()) return;
    beat0 = it->second.first_beat_cycle;
    if (it->second.last_beat_cycle != 0) end = static_cast<int64_t>(it->second.last_beat_cycle);
  }
  bool inside(int64_t cycle) const { return beat0 >= 0 && cycle >= beat0 && (end < 0 || cycle < end); }
};

void test_disable_cell_states(Env& env) {
  env.reset();
  const int input = 3;
  const int output = 6;
  ReadyLog log{input, {}};
  std::map<int64_t, bool> bit;  // PORT_DISABLE[input] by cycle, from the harness's record
  std::array<CellSpan, 2> spans{};
  also_on_cycle(env, [&](const emb::CycleOut& out) {
    log.observe(env, out);
    bit[env.cycle() + 1] = env.port_disable() >> input & 1;
    for (auto& span : spans) span.observe(env);
  });
  int rounds = 0;
  int stopped_rounds = 0;
  for (int gaps = 0; gaps < 2; ++gaps) {
    env.gap_probability = gaps ? 0.3 : 0.0;
    for (int part = 0; part < 2; ++part) {
      for (int offset = part == 0 ? -2 : 1; offset <= 9; ++offset) {
        env.run(24);
        env.run_to_phase(0);
        const int64_t base = env.cycle() + 8;

        // Part 0 sets the bit from each beat on and clears it 40 cycles later. Part 1 sets it
        // from beat 0 and clears it after each beat.
        const int64_t first = part == 0 ? base + offset : base;
        const int64_t last = part == 0 ? base + 40 : base + offset - 1;
        while (env.cycle() < base + 48) {
          if (env.cycle() == first - 3) env.post_write(reg::kPortDisable, 1u << input);
          if (env.cycle() == last - 2) env.post_write(reg::kPortDisable, 0);
          if (env.cycle() == base - 1) {
            spans[0] = CellSpan{env.send(input, output, offset & 3)};
            spans[1] = CellSpan{env.send(input, output, offset & 3)};
          }
          env.step();
        }
        env.run_until([&] { return !env.expected.count(spans[1].id) && !env.writes_posted(); }, 400,
                      "the two cells of the round to leave");

        // Follow the stop flag by its rule from the bit and the cells' acceptance cycles
        bool flag = false;
        bool stopped_here = false;
        for (int64_t cycle = base - 4; cycle <= base + 60; ++cycle) {
          const auto& [ready, xoff] = log.seen.at(cycle);
          if (ready == flag || (flag && xoff != 0xF)) {
            env.fail("round " + std::to_string(rounds) + " (part " + std::to_string(part) + ", offset " +
                     std::to_string(offset) + "): ready " + std::to_string(ready) + ", ingress_xoff " +
                     std::to_string(xoff) + " in cycle " + std::to_string(cycle) + ", cells from " +
                     std::to_string(spans[0].beat0) + " to " + std::to_string(spans[0].end) + " and from " +
                     std::to_string(spans[1].beat0) + " to " + std::to_string(spans[1].end));
          }
          stopped_here = stopped_here || flag;
          const bool between = !spans[0].inside(cycle) && !spans[1].inside(cycle);
          if (!bit.at(cycle)) {
            flag = false;
          } else if (between) {
            flag = true;
          }
        }
        stopped_rounds += stopped_here;
        ++rounds;
      }
    }
    say("%s: the input stopped at its cell boundary in every round", gaps ? "with tvalid gaps" : "back to back");
  }
  say("%d rounds, %d of them stopped the input", rounds, stopped_rounds);
  env.check(stopped_rounds > 0 && stopped_rounds < rounds, "the rounds did not both stop and spare the input");
  finish(env);
}

// A port disabled in both directions by one write, with its own cells to itself: the cell whose
// beat 0 is in the write's access cycle keeps the old value, the next one is checked with the new
void test_disable_own_traffic(Env& env) {
  env.reset();
  const int port = 6;
  const int other = 1;
  for (int round = 0; round < 2; ++round) {
    const bool multicast = round == 1;
    if (multicast && !env.options.mcast_en) continue;
    env.run(16);
    env.run_to_phase(0);
    const int64_t start = env.cycle() + 1;
    const uint64_t first = env.send(port, port, 2);
    const uint64_t second = multicast ? env.send_multicast(port, 1u << port | 1u << other, 2) : env.send(port, port, 2);
    const uint64_t third = env.send(port, other, 2);
    write_disable_at(env, start + 7, 1u << port);
    env.run(8 * 8);
    env.check(beat0_of(env, first) == start || !env.expected.count(first), "the first cell did not start as planned");
    env.check(beat0_of(env, third) == -1, "the input took a cell after the one that started in a+1");
    env.set_port_disable(0);
    wait_gone(env, {first, second, third});
    auto copies = copies_by_cell(env);
    env.check(copies[first] == 1u << port, "the cell started in the write's access cycle did not reach its own port");
    if (multicast) {
      env.check(copies[second] == 1u << other && env.removed_copies[second] == 1u << port,
                "the multicast cell started in a+1 kept its own disabled port");
    } else {
      env.check(env.disabled_drop_ids.count(second) != 0, "the unicast cell started in a+1 reached its disabled port");
    }
    env.check(copies[third] == 1u << other, "the waiting cell was not delivered after the enable");
    say("%s round: the cell of cycle a went to port %d, the cell of cycle a+1 %s", multicast ? "multicast" : "unicast",
        port, multicast ? "lost that copy" : "was a destination drop");
  }
  finish(env);
  env.check(env.copy_drops[port][2] == (env.options.mcast_en ? 1u : 0u) && env.disabled_dest_drops[port] == 1,
            "copy and destination drops of the port differ from one each");
}

// Disable ports in the first cycle of a flush and enable them again 80 cycles later, around an
// existing flush test
void disable_during_flush(Env& env, bool output) {
  int64_t flush = -1;
  int64_t applied = -1;
  uint32_t mask = 0;
  env.on_cycle_extra = [&](const emb::CycleOut& out) {
    const uint32_t started = output ? out.output_flush_start : out.flush_start;
    if (flush < 0 && started != 0) {
      flush = env.cycle();
      const int port = std::countr_zero(started);
      mask = 1u << port | 1u << (output ? 2 : 3);
      env.post_write(reg::kPortDisable, mask);
    }
    if (applied < 0 && mask != 0 && env.port_disable() == mask) applied = env.cycle() + 1;
    if (flush >= 0 && env.cycle() == flush + 80) env.post_write(reg::kPortDisable, 0);
  };
  if (output) {
    output_flush_link(env, false);
  } else {
    test_flush_full_load(env);
  }
  env.on_cycle_extra = nullptr;
  const int64_t last = flush + (output ? 19 : 7);
  say("PORT_DISABLE 0x%08x from cycle %lld, in the flush of cycles %lld to %lld", mask,
      static_cast<long long>(applied), static_cast<long long>(flush), static_cast<long long>(last));
  env.check(flush >= 0 && applied > flush && applied <= last, "the ports were not disabled during the flush");
  uint64_t drops = 0;
  for (int p = 0; p < env.num_ports; ++p) drops += env.disabled_dest_drops[p];
  env.check(drops > 0, "no cell met the disabled output during the run");
}

// Every port but two disabled under load, then every port enabled again
void test_disable_all_but_two(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  const int kept[2] = {1, env.num_ports - 2};
  const uint32_t keep = 1u << kept[0] | 1u << kept[1];
  const uint32_t all = port_mask(env.num_ports);
  Generator generator(mixed_traffic(Pattern::kUniform, 0.5, env.options.mcast_en ? 0.2 : 0.0), env.num_ports,
                      env.options.seed);
  for (int slot = 0; slot < 60; ++slot) offer_slot(env, generator);
  env.set_port_disable(all & ~keep);
  const int64_t a = env.cycle();
  std::vector<uint64_t> window;
  for (int slot = 0; slot < 120; ++slot) offer_slot(env, generator, [&](uint64_t id) { window.push_back(id); });
  env.set_port_disable(0);
  const int64_t b = env.cycle();

  // Cells started while the ports were disabled came from the two kept inputs and reached only them
  int started = 0;
  for (uint64_t id : window) {
    auto it = env.expected.find(id);
    if (it == env.expected.end() || it->second.first_beat_cycle < a + 2 || it->second.first_beat_cycle > b) continue;
    ++started;
    env.check((keep >> it->second.desc.input & 1) != 0, "a disabled input started a cell");
  }
  finish(env, 200000);
  uint64_t dest = 0;
  uint64_t copies = 0;
  for (int p = 0; p < env.num_ports; ++p) {
    dest += env.disabled_dest_drops[p];
    copies += std::accumulate(env.copy_drops[p].begin(), env.copy_drops[p].end(), 0ull);
    if (!(keep >> p & 1)) {
      env.check(env.disabled_dest_drops[p] == 0 && env.copy_drops[p] == std::array<uint64_t, emb::kClasses>{},
                "a disabled input counted a drop for a disabled output");
    }
  }
  say("ports %d and %d kept: %d cells still in flight at the enable, %llu destination drops, %llu copies removed",
      kept[0], kept[1], started, static_cast<unsigned long long>(dest), static_cast<unsigned long long>(copies));
  env.check(dest > 0, "no cell from a kept input met a disabled output");
  env.check(!env.options.mcast_en || copies > 0, "no multicast fanout lost a disabled output");
  check_no_flush(env);
}

// Multicast cells with copies removed, each counted once, and a cell with every output disabled
void test_disable_mcast_copies(Env& env) {
  env.reset();
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  const uint32_t all = port_mask(env.num_ports);
  const uint32_t disabled = (0x24u | 0x90000000u | 0x00A00000u) & all & ~1u;
  env.set_port_disable(disabled);
  std::vector<std::pair<uint64_t, uint32_t>> sent;
  std::vector<std::array<uint64_t, emb::kClasses>> want(env.num_ports);
  uint64_t whole = 0;
  std::mt19937_64 rng(mix64(env.options.seed + 29));
  for (int n = 0; n < 48; ++n) {
    // Send from enabled inputs only, because a disabled port's input is stopped too
    int input = static_cast<int>(rng() % env.num_ports);
    while (disabled >> input & 1) input = (input + 1) % env.num_ports;
    const int cls = n % 4;
    uint32_t bitmap = static_cast<uint32_t>(rng()) & all;
    if (n == 7) bitmap = disabled;
    if ((bitmap & ~disabled) == 0 && n != 7) bitmap |= 1;
    if (bitmap == 0) bitmap = 1;
    const uint64_t id = env.send_multicast(input, bitmap, cls);
    if (n == 7) whole = id;
    sent.emplace_back(id, bitmap);
    if ((bitmap & ~disabled) != 0) want[input][cls] += static_cast<uint64_t>(std::popcount(bitmap & disabled));
  }
  env.run_until([&] { return env.ingress_idle(); }, 40000, "the multicast cells to be received");
  env.set_port_disable(0);
  finish(env, 40000);
  auto copies = copies_by_cell(env);
  for (const auto& [id, bitmap] : sent) {
    if (id == whole) continue;
    env.check(copies[id] == (bitmap & ~disabled), "cell " + std::to_string(id) + " did not reach exactly its enabled outputs");
  }
  env.check(env.disabled_drop_ids.count(whole) != 0 && copies[whole] == 0,
            "the cell whose every output was disabled was not a destination drop");
  uint64_t total = 0;
  for (int p = 0; p < env.num_ports; ++p) {
    for (int c = 0; c < emb::kClasses; ++c) {
      env.check(env.copy_drops[p][c] == want[p][c], "input " + std::to_string(p) + " class " + std::to_string(c) +
                                                         " copy drops differ from the disabled bits the test sent");
      total += want[p][c];
    }
  }
  say("%zu multicast cells, %llu copies removed and counted once, one cell dropped whole", sent.size(),
      static_cast<unsigned long long>(total));
  env.check_stat_counters();
}

// Random unicast and multicast traffic with ports disabled and enabled at random slots
void random_port_disable(Env& env) {
  env.reset();
  env.backpressure = env.options.backpressure >= 0 ? env.options.backpressure : 0.05;
  env.gap_probability = env.options.gap >= 0 ? env.options.gap : 0.02;
  Generator generator(
      mixed_traffic(Pattern::kUniform, env.options.load > 0 ? env.options.load : 0.5, env.options.mcast_en ? 0.2 : 0.0),
      env.num_ports, env.options.seed);
  std::mt19937_64 rng(mix64(env.options.seed + 41));
  const uint32_t all = port_mask(env.num_ports);
  const int slots = slots_or(env, 500);
  int changes = 0;
  for (int slot = 1; slot <= slots; ++slot) {
    offer_slot(env, generator);
    if (rng() % 12 == 0 && !env.writes_posted()) {
      uint32_t value = 0;
      for (int p = 0; p < env.num_ports; ++p) value |= (rng() % 4 == 0 ? 1u : 0u) << p;
      env.post_write(reg::kPortDisable, value & all);
      ++changes;
    }
    if (slot % 100 == 0) {
      say("slot %d: %zu delivered, %zu outstanding, PORT_DISABLE 0x%08x", slot, env.deliveries.size(),
          env.outstanding(), env.port_disable());
    }
  }
  env.post_write(reg::kPortDisable, 0);
  finish(env, 200000);
  check_no_flush(env);
  uint64_t dest = 0;
  uint64_t copies = 0;
  for (int p = 0; p < env.num_ports; ++p) {
    dest += env.disabled_dest_drops[p];
    copies += std::accumulate(env.copy_drops[p].begin(), env.copy_drops[p].end(), 0ull);
  }
  say("%d PORT_DISABLE writes, %llu destination drops, %llu copies removed", changes,
      static_cast<unsigned long long>(dest), static_cast<unsigned long long>(copies));
  env.check(changes > 0 && dest > 0 && (!env.options.mcast_en || copies > 0), "the run disabled no port that traffic met");
  if (env.options.stats_en) env.check_stat_counters();
}

// Drain status and discard tests

// Drain status of the ports under test: every read of PORT_IN_DRAINED and PORT_OUT_DRAINED with
// its setup cycle, the cycles in which irq_o rose, and the last cycle in which each input was not
// stopped (ready, or a class not paused)
class DrainLog {
 public:
  struct Read {
    int64_t setup;
    bool input;
    uint32_t value;
  };

  explicit DrainLog(Env& env) : env_(env), open_(env.num_ports, -1) {
    env.on_cycle_extra = [this](const emb::CycleOut& out) { observe(out); };
  }
  ~DrainLog() { env_.on_cycle_extra = nullptr; }

  uint32_t read(bool input) {
    const uint32_t value = env_.apb_read(input ? reg::kPortInDrained : reg::kPortOutDrained);
    reads_.push_back(Read{env_.last_setup(), input, value});
    return value;
  }

  // Read both registers in turn until a cycle
  void poll(int64_t until) {
    bool input = true;
    while (env_.cycle() < until) {
      read(input);
      input = !input;
    }
  }

  // Read both registers in turn until both bits of every listed port read 1, then four more times
  void poll_drained(uint32_t ports, int64_t bound, const std::string& what) {
    const int64_t limit = env_.cycle() + bound;
    uint32_t in = 0;
    uint32_t out = 0;
    bool input = true;
    while ((in & ports) != ports || (out & ports) != ports) {
      if (env_.cycle() > limit) {
        env_.fail("timed out after " + std::to_string(bound) + " cycles waiting for " + what + " to drain");
      }
      (input ? in : out) = read(input);
      input = !input;
    }
    poll(env_.cycle() + 8);
  }

  // First cycle from which input p is stopped, for a disable with its access phase in cycle a
  int64_t stop(int p, int64_t a) const { return std::max(a + 2, open_[p] + 1); }

  // Cycles at whose end the drained bits of port p are set, from the events the harness saw, for
  // a drain started in cycle a and ended, with nothing left for the port. later holds a condition
  // that the test knows of beyond the events, such as the end of a flush.
  int64_t in_set(int p, int64_t a, int64_t later = -1) const {
    return std::max({a + 2, stop(p, a), env_.last_issue_from(p) + 20, later}) + 2;
  }
  int64_t out_set(int p, int64_t a, int64_t later = -1) const {
    return std::max({a + 2, env_.last_issue_to(p) + 20, env_.last_beat7(p) + 1, env_.last_discard_drop(p) + 1, later}) + 2;
  }

  // Every read set up in [from, to] finds bit p set exactly when set up after cycle set (-1 never)
  void check(int p, bool input, int64_t set, int64_t from, int64_t to = INT64_MAX) const {
    int checked = 0;
    for (const Read& r : reads_) {
      if (r.input != input || r.setup < from || r.setup > to) continue;
      const bool want = set >= 0 && r.setup > set;
      if ((r.value >> p & 1) != static_cast<uint32_t>(want)) {
        env_.fail(std::string(input ? "PORT_IN_DRAINED[" : "PORT_OUT_DRAINED[") + std::to_string(p) + "] reads " +
                  std::to_string(r.value >> p & 1) + " set up in cycle " + std::to_string(r.setup) +
                  (set >= 0 ? ", the events give it set at the end of cycle " + std::to_string(set)
                            : ", which no event sets"));
      }
      ++checked;
    }
    env_.check(checked > 0, std::string("no read of ") + (input ? "PORT_IN_DRAINED[" : "PORT_OUT_DRAINED[") +
                                std::to_string(p) + "] to check from cycle " + std::to_string(from));
  }

  // irq_o rose exactly once after cycle after: PORT_DRAINED is set at the end of the cycle after
  // the edge that set the later drained bit, and irq_o follows it a cycle later
  void check_irq(int64_t after, int64_t set) const {
    std::vector<int64_t> rises;
    for (int64_t cycle : rises_) {
      if (cycle > after) rises.push_back(cycle);
    }
    env_.check(rises.size() == 1 && rises[0] == set + 3,
               "irq_o rose " + std::to_string(rises.size()) + " times after cycle " + std::to_string(after) +
                   (rises.empty() ? "" : ", first in cycle " + std::to_string(rises[0])) + ", the later drained bit due at the end of cycle " +
                   std::to_string(set));
  }
  size_t irq_rises_after(int64_t after) const {
    return static_cast<size_t>(std::count_if(rises_.begin(), rises_.end(), [&](int64_t c) { return c > after; }));
  }

 private:
  void observe(const emb::CycleOut& out) {
    if (env_.cycle() < 0) return;
    if (out.irq && !irq_) rises_.push_back(env_.cycle());
    irq_ = out.irq;
    for (int p = 0; p < env_.num_ports; ++p) {
      if (out.port[p].s_tready || out.port[p].ingress_xoff != 0xF) open_[p] = env_.cycle();
    }
  }

  Env& env_;
  std::vector<int64_t> open_;
  std::vector<Read> reads_;
  std::vector<int64_t> rises_;
  bool irq_ = false;
};

void enable_port_drained_irq(Env& env) {
  env.check(!env.apb_write(reg::kIrqEnable, EMB_CIOQ_IRQ_ENABLE_RESET | EMB_CIOQ_IRQ_PORT_DRAINED),
            "IRQ_ENABLE write failed");
}

void clear_port_drained(Env& env) {
  env.check(!env.apb_write(reg::kIrqStatus, EMB_CIOQ_IRQ_PORT_DRAINED), "IRQ_STATUS write failed");
  env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) == 0, "PORT_DRAINED not cleared by writing 1");
}

// Port disabled while idle, four times, so that the reads of each register fall on both cycles
// around its setting; PORT_DISCARD set on an enabled port
void test_drain_idle_port(Env& env) {
  env.reset();
  DrainLog log(env);
  enable_port_drained_irq(env);
  env.send(1, 2, 0);
  env.run(16);
  const int ports[4] = {5, 3, 6, 1};
  for (int round = 0; round < 4; ++round) {
    const int port = ports[round];
    env.set_port_disable(1u << port);
    const int64_t a = env.cycle();
    env.run(static_cast<uint64_t>(round));
    log.poll(a + 16);
    log.check(port, true, a + 4, a + 1);
    log.check(port, false, a + 4, a + 1);
    log.check_irq(a, a + 4);
    env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) != 0, "IRQ_STATUS.PORT_DRAINED not set");
    say("port %d drained in both directions at the end of cycle a+4, irq_o high from a+7", port);

    // Enable it again: both bits read 0 from cycle b+1, and PORT_DRAINED stays until cleared
    env.set_port_disable(0);
    const int64_t b = env.cycle();
    log.poll(b + 6);
    log.check(port, true, -1, b + 1);
    log.check(port, false, -1, b + 1);
    env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) != 0, "the enable cleared PORT_DRAINED");
    clear_port_drained(env);
  }

  // PORT_DISCARD on an enabled port changes nothing
  const int port = 2;
  env.set_port_discard(1u << port);
  std::vector<uint64_t> ids;
  for (int n = 0; n < 6; ++n) {
    ids.push_back(env.send(n % 2 ? 4 : 0, port, n % 4));
    ids.push_back(env.send(port, 5, n % 4));
  }
  if (env.options.mcast_en) ids.push_back(env.send_multicast(0, 1u << port | 1u << 3, 1));
  wait_gone(env, ids);
  env.check(env.discarded_cells == 0 && env.ended_ids.empty(), "PORT_DISCARD dropped a cell of an enabled port");
  env.set_port_discard(0);
  say("%zu cells through port %d with its PORT_DISCARD bit set and the port enabled, none dropped", ids.size(), port);
  finish(env);
}

// Cells of one input accepted so far
int accepted_count(const Env& env, const std::vector<uint64_t>& ids) {
  int count = 0;
  for (uint64_t id : ids) {
    auto it = env.expected.find(id);
    count += it == env.expected.end() || it->second.first_beat_cycle >= 0;
  }
  return count;
}

void test_drain_loaded_input(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int input = 2;
  const int outputs[2] = {4, 6};
  env.egress_xoff[outputs[0]] = 0xF;
  env.egress_xoff[outputs[1]] = 0xF;
  std::vector<uint64_t> ids;
  for (int n = 0; n < 24; ++n) {
    ids.push_back(env.send(input, outputs[n % 2], n % 4));
    if (env.options.mcast_en && n % 4 == 3) ids.push_back(env.send_multicast(input, 0x52, n % 4));
  }
  env.run_until([&] { return accepted_count(env, ids) >= 12; }, 400, "half the cells to be accepted");
  env.run(pick(env, 0, 7));

  // The input's cells wait in its buffer behind the paused outputs, and its bit with them
  env.set_port_disable(1u << input);
  const int64_t a = env.cycle();
  log.poll(a + 8 * 40);
  const int accepted = accepted_count(env, ids);
  log.check(input, true, -1, a + 1);
  say("input %d stopped with %d of %zu cells accepted, not drained while they wait", input, accepted, ids.size());

  // Release the outputs: the bit rises at y+22 of the input's last issue
  env.egress_xoff[outputs[0]] = 0;
  env.egress_xoff[outputs[1]] = 0;
  log.poll_drained(1u << input, 20000, "input 2");
  const int64_t in_set = log.in_set(input, a);
  const int64_t out_set = log.out_set(input, a);
  log.check(input, true, in_set, a + 1);
  log.check(input, false, out_set, a + 1);
  log.check_irq(a, std::max(in_set, out_set));
  env.check(accepted_count(env, ids) == accepted, "the disabled input admitted a cell while its queues drained");
  say("input bit set at the end of cycle %lld, y+22 of its last issue in cycle %lld, output bit at a+4",
      static_cast<long long>(in_set), static_cast<long long>(env.last_issue_from(input)));
  env.set_port_disable(0);
  finish(env, 20000);
}

void test_drain_loaded_output(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int output = 5;
  const int other = 2;
  env.tready_force[output] = 0;
  std::vector<uint64_t> held;
  for (int n = 0; n < 10; ++n) {
    for (int input : {0, 1, 3}) held.push_back(env.send(input, output, (input + n) % 4));
  }
  if (env.options.mcast_en) {
    for (int n = 0; n < 4; ++n) held.push_back(env.send_multicast(4, 1u << output | 1u << other, n % 4));
  }
  env.run_until([&] { return accepted_count(env, held) == static_cast<int>(held.size()); }, 4000,
                "the held cells to be accepted");

  // Disable the loaded output, offer it more, and watch its bit wait for its cells
  env.set_port_disable(1u << output);
  const int64_t a = env.cycle();
  std::vector<uint64_t> late;
  for (int n = 0; n < 4; ++n) late.push_back(env.send(n % 2, output, n % 4));
  if (env.options.mcast_en) late.push_back(env.send_multicast(4, 1u << output | 1u << other, 1));
  log.poll(a + 8 * 30);
  log.check(output, false, -1, a + 1);
  env.tready_force[output] = -1;
  log.poll_drained(1u << output, 20000, "output 5");
  const int64_t out_set = log.out_set(output, a);
  log.check(output, true, log.in_set(output, a), a + 1);
  log.check(output, false, out_set, a + 1);
  log.check_irq(a, out_set);
  env.check(out_set == env.last_beat7(output) + 3, "the output bit was not due at x+3 of the last beat 7");
  env.check(all_gone(env, held), "a held cell or copy was still in the core when the output drained");
  for (uint64_t id : late) {
    env.check(env.disabled_drop_ids.count(id) || env.removed_copies.count(id), "a cell for the disabled output was admitted");
  }
  say("output %d drained at the end of cycle %lld, x+3 of its last beat 7, with %zu held cells and copies delivered",
      output, static_cast<long long>(out_set), held.size());
  env.set_port_disable(0);
  finish(env, 20000);
}

// Sum of the drops at an output, counters 20 to 23, read and compared with the model
uint64_t output_drops(Env& env, int output) {
  uint64_t total = 0;
  for (int c = 0; c < emb::kClasses; ++c) {
    const int index = emb::stat_index(emb::kStatOutputDrop, c);
    env.read_stat(output, index);
    env.check(env.stat_sum(output, index) == env.model().stat_count(output, index),
              "output " + std::to_string(output) + " counter " + std::to_string(index) + " differs from the model");
    total += env.stat_sum(output, index);
  }
  return total;
}

// A drain held by egress_xoff_i and ended with PORT_DISCARD, then one held by m_axis_tready_i with
// cells already started, which are sent in full
void test_drain_xoff_discard(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int output = 5;
  const int other = 2;
  env.egress_xoff[output] = 0xF;
  std::vector<uint64_t> held;
  for (int n = 0; n < 6; ++n) {
    for (int input : {0, 1, 3}) held.push_back(env.send(input, output, (input + n) % 4));
  }
  if (env.options.mcast_en) {
    for (int n = 0; n < 3; ++n) held.push_back(env.send_multicast(4, 1u << output | 1u << other, n % 4));
  }
  wait_stored(env, held);
  env.set_port_disable(1u << output);
  const int64_t a = env.cycle();
  log.poll(a + 8 * 40);
  log.check(output, false, -1, a + 1);
  for (const auto& delivery : env.deliveries) env.check(delivery.output != output, "a paused cell left output 5");
  say("output %d paused and disabled with %zu cells for it, not drained", output, held.size());

  // Make the output a sink: every held cell is issued through the pause and dropped
  env.set_port_discard(1u << output);
  const int64_t sink = env.cycle();
  log.poll_drained(1u << output, 8000, "output 5 as a sink");
  const int64_t out_set = log.out_set(output, a);
  log.check(output, false, out_set, a + 1);
  log.check(output, true, a + 4, a + 1);
  log.check_irq(a, out_set);
  uint64_t dropped = 0;
  for (uint64_t id : held) {
    env.check(!env.expected.count(id), "cell " + std::to_string(id) + " still in the core after the sink drained");
    auto it = env.discarded_copies.find(id);
    env.check(it != env.discarded_copies.end() && it->second == 1u << output,
              "cell " + std::to_string(id) + " was not dropped at the sink");
    ++dropped;
  }
  if (env.options.stats_en) env.check(output_drops(env, output) == dropped, "counters 20 to 23 differ from the drops");
  say("%llu cells dropped at the sink from cycle %lld, output drained at the end of cycle %lld",
      static_cast<unsigned long long>(dropped), static_cast<long long>(sink + 2), static_cast<long long>(out_set));
  clear_port_drained(env);

  // Hold a second output by its ready, with cells started, and make it a sink too
  const int stalled = 6;
  env.tready_force[stalled] = 0;
  auto queue = send_queue(env, 1, stalled, 2, 8);
  env.run_until([&] { return env.issue_count[1][stalled] >= 8; }, 4000, "the eight cells to be issued");
  env.run(48);
  env.set_port_discard(1u << output | 1u << stalled);
  env.set_port_disable(1u << output | 1u << stalled);
  const int64_t b = env.cycle();
  log.poll(b + 8 * 20);
  log.check(stalled, false, -1, b + 1);
  size_t dropped_here = 0;
  for (uint64_t id : queue) dropped_here += env.discarded_copies.count(id);
  env.tready_force[stalled] = -1;
  log.poll_drained(1u << stalled, 4000, "output 6");
  const int64_t stalled_set = log.out_set(stalled, b);
  log.check(stalled, false, stalled_set, b + 1);
  log.check_irq(b, stalled_set);
  env.check(stalled_set == env.last_beat7(stalled) + 3, "output 6 was not drained at x+3 of its last beat 7");
  auto copies = copies_by_cell(env);
  size_t sent = 0;
  for (size_t k = 0; k < queue.size(); ++k) {
    const bool left = copies[queue[k]] == 1u << stalled;
    env.check(left != (env.discarded_copies.count(queue[k]) != 0), "a cell was both sent and dropped, or neither");
    env.check(!left || k == sent, "a cell behind a dropped one was sent");
    sent += left;
  }
  env.check(sent >= 1 && sent <= 2 && sent + dropped_here == queue.size(),
            "not one or two started cells sent in full and the rest dropped");
  say("output %d: %zu started cells sent in full after its ready returned, %zu dropped", stalled, sent, dropped_here);

  env.set_port_discard(0);
  env.set_port_disable(0);
  env.egress_xoff[output] = 0;
  finish(env, 20000);
  if (env.options.stats_en) env.check_stat_counters();
}

void test_drain_reenable(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);

  // Enabled again before its drain ends: nothing is set, and the output takes cells again
  const int output = 5;
  env.tready_force[output] = 0;
  auto ids = send_queue(env, 1, output, 0, 12);
  wait_stored(env, ids);
  env.set_port_disable(1u << output);
  const int64_t a = env.cycle();
  log.poll(a + 8 * 20);
  env.set_port_disable(0);
  const int64_t b = env.cycle();
  const uint64_t after = env.send(0, output, 1);
  env.tready_force[output] = -1;
  ids.push_back(after);
  wait_gone(env, ids);
  log.poll(env.cycle() + 16);
  log.check(output, false, -1, a + 1);
  log.check(output, true, -1, b + 1);
  env.check(log.irq_rises_after(a) == 0 && (env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) == 0,
            "PORT_DRAINED set for a drain that was ended by the enable");
  env.check(copies_by_cell(env)[after] == 1u << output, "the output took no cell after the enable");
  say("output %d enabled again in cycle %lld before its drain ended: no bit set, the output in service", output,
      static_cast<long long>(b));

  // Enabled again after the drain ends, then disabled once more for a new drain
  const int port = 3;
  for (int round = 0; round < 2; ++round) {
    env.set_port_disable(1u << port);
    const int64_t start = env.cycle();
    log.poll_drained(1u << port, 200, "port 3");
    log.check(port, true, start + 4, start + 1);
    log.check(port, false, start + 4, start + 1);
    log.check_irq(start, start + 4);
    env.set_port_disable(0);
    const int64_t end = env.cycle();
    log.poll(end + 8);
    log.check(port, true, -1, end + 1);
    log.check(port, false, -1, end + 1);
    env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) != 0, "the enable cleared PORT_DRAINED");
    clear_port_drained(env);
    say("round %d: port %d drained at a+4 and both bits clear from the enable on", round, port);
  }
  finish(env);
}

// Watch for the first cycle of a flush and post a PORT_DISABLE write for that port in it
struct FlushDisable {
  bool output = false;
  int64_t flush = -1;
  int64_t access = -1;
  int port = -1;
  void observe(Env& env, const emb::CycleOut& out) {
    const uint32_t started = output ? out.output_flush_start : out.flush_start;
    if (flush < 0 && started != 0) {
      flush = env.cycle();
      port = std::countr_zero(started);
      env.post_write(reg::kPortDisable, 1u << port);
    }
    if (access < 0 && port >= 0 && (env.port_disable() >> port & 1)) access = env.cycle();
  }
};

void test_drain_input_flush(Env& env) {
  env.reset();
  require_ecc(env);
  env.watchdog_cycles = 0;
  const int input = 5;
  Conservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  FlushWatch watch{IssueWatch{input, 7 % env.num_ports, 3}};
  FlushDisable disable;
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    disable.observe(env, out);
  };
  DrainLog log(env);
  enable_port_drained_irq(env);
  env.start_traffic(background(0.5, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 50);
  LogEntry log_entry;
  const int64_t flush = flush_by_link(env, watch, conservation, log_entry);
  log.poll(flush + 8 * 10);
  env.stop_traffic();
  log.poll_drained(1u << input, 20000, "port 5 after its flush");
  const int64_t a = disable.access;
  env.check(disable.port == input && a > flush && a <= flush + 7, "the port was not disabled within the flush");
  const int64_t in_set = log.in_set(input, a, flush + 8);
  const int64_t out_set = log.out_set(input, a);
  log.check(input, true, in_set, a + 1);
  log.check(input, false, out_set, a + 1);
  log.check_irq(a, std::max(in_set, out_set));
  say("input %d flushed from cycle %lld and disabled in %lld: input bit at the end of %lld, output bit at %lld", input,
      static_cast<long long>(flush), static_cast<long long>(a), static_cast<long long>(in_set),
      static_cast<long long>(out_set));
  env.set_port_disable(0);
  finish(env, 200000);
  conservation.check(input);
  check_log(env, log_entry);
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

void test_drain_output_flush(Env& env) {
  env.reset();
  require_ecc(env);
  env.watchdog_cycles = 0;
  const int input = 6;
  const int output = 13 % env.num_ports;
  OutputConservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  OutputWatch watch;
  FlushDisable disable{true};
  env.on_cycle = [&](const emb::CycleOut& out) {
    watch.observe(env, out);
    disable.observe(env, out);
  };
  DrainLog log(env);
  enable_port_drained_irq(env);
  env.start_traffic(background(0.5, {1, 1, 1, 0}), env.options.seed);
  env.run(8 * 50);
  HeldOutput held = hold_bad_link(env, input, output, 3);
  for (uint64_t id : held.ids) conservation.note(id);
  const int64_t flush = release_held(env, held);
  log.poll(flush + 8 * 10);
  env.stop_traffic();
  log.poll_drained(1u << output, 20000, "the flushed output");
  const int64_t a = disable.access;
  env.check(disable.port == output && a > flush && a <= flush + 19, "the port was not disabled within the flush");
  const int64_t out_set = log.out_set(output, a, flush + 20);
  log.check(output, false, out_set, a + 1);
  log.check(output, true, log.in_set(output, a), a + 1);
  env.check(out_set >= flush + 22, "the output bit was due before the end of cycle E+22");
  say("output %d flushed from cycle %lld and disabled in %lld: output bit at the end of %lld", output,
      static_cast<long long>(flush), static_cast<long long>(a), static_cast<long long>(out_set));
  env.set_port_disable(0);
  finish(env, 200000);
  check_held_fates(env, held, flush);
  conservation.check({output});
  check_log(env, held.log);
  check_output_registers(env, {output}, watch.fatal_seen);
}

void test_drain_all_but_two(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int kept[2] = {1, env.num_ports - 2};
  const uint32_t keep = 1u << kept[0] | 1u << kept[1];
  const uint32_t all = port_mask(env.num_ports);
  const uint32_t disabled = all & ~keep;
  Generator generator(mixed_traffic(Pattern::kUniform, 0.5, env.options.mcast_en ? 0.2 : 0.0), env.num_ports,
                      env.options.seed);
  for (int slot = 0; slot < 60; ++slot) offer_slot(env, generator);
  env.set_port_disable(disabled);
  const int64_t a = env.cycle();
  for (int slot = 0; slot < 60; ++slot) {
    offer_slot(env, generator);
    log.read(slot % 2 == 0);
  }
  log.poll_drained(disabled, 40000, "every disabled port");

  // Every disabled port at the cycles its events give, the kept ports never
  int64_t first = -1;
  for (int p = 0; p < env.num_ports; ++p) {
    if (keep >> p & 1) {
      log.check(p, true, -1, a + 1);
      log.check(p, false, -1, a + 1);
      continue;
    }
    const int64_t in_set = log.in_set(p, a);
    const int64_t out_set = log.out_set(p, a);
    log.check(p, true, in_set, a + 1);
    log.check(p, false, out_set, a + 1);
    const int64_t both = std::max(in_set, out_set);
    first = first < 0 ? both : std::min(first, both);
  }
  env.check(log.irq_rises_after(a) >= 1, "irq_o never rose");
  log.check_irq(a, first);
  say("%d ports drained, the first in both directions at the end of cycle %lld", std::popcount(disabled),
      static_cast<long long>(first));
  env.set_port_disable(0);
  finish(env, 200000);
  check_no_flush(env);
}

// Finding 26: an upstream stopped inside a cell, ended by PORT_DISCARD, then a second cell stopped
// while the port is disabled with PORT_DISCARD already set
void test_discard_stopped_upstream(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int port = 3;
  const int other = 5;
  const int cls = 2;
  env.ingress_hold[port] = 3;
  const uint64_t stuck = env.send(port, port, cls);
  const uint64_t next = env.send(port, 6, 1);
  env.run(24);
  const int64_t t0 = beat0_of(env, stuck);
  env.check(t0 >= 0 && env.expected.at(stuck).last_beat_cycle == 0, "the cell is not in progress at beat 3");
  env.set_port_disable(1u << port);
  const int64_t a = env.cycle();
  log.poll(a + 8 * 30);
  log.check(port, true, -1, a + 1);
  log.check(port, false, -1, a + 1);
  say("cell %llu stopped after beat 2 since cycle %lld: port %d disabled from %lld and not drained",
      static_cast<unsigned long long>(stuck), static_cast<long long>(t0), port, static_cast<long long>(a + 1));

  // End it: the cell is released and counted at n+1, and the port drains at n+4
  env.set_port_discard(1u << port);
  const int64_t n = env.cycle() + 2;
  log.poll(n + 24);
  env.check(env.ended_ids.count(stuck) && env.ended_drops[port][cls] == 1, "the discard did not cancel the cell");
  log.check(port, true, n + 4, a + 1);
  log.check(port, false, n + 4, a + 1);
  log.check_irq(a, n + 4);
  const uint16_t base = static_cast<uint16_t>(reg::kDrop + reg::kDropStride * port);
  env.check(env.apb_read(base + reg::kDropFlush) == 1 && env.apb_read(base + 8) == 0,
            "the cell was not counted once as a flush drop and never as a framing drop");
  if (env.options.stats_en) expect_stat(env, port, emb::stat_index(emb::kStatFlushDrop, cls), 1);
  say("cell ended in cycle %lld, counted once, port drained in both directions at the end of cycle %lld",
      static_cast<long long>(n), static_cast<long long>(n + 4));
  clear_port_drained(env);

  // Clear the discard while the input is stopped with the rest of the ended cell to come, then
  // enable again: beats 3 to 7 of the ended cell are discarded, and the next cell is a cell
  env.set_port_discard(0);
  env.ingress_hold[port] = -1;
  log.poll(env.cycle() + 40);
  log.check(port, true, n + 4, a + 1);
  env.set_port_disable(0);
  wait_gone(env, {next});
  env.check(copies_by_cell(env)[next] == 1u << 6 && !copies_by_cell(env).count(stuck),
            "the cell after the discarded beats was not delivered alone");
  say("the late beats discarded up to tlast, cell %llu after them delivered", static_cast<unsigned long long>(next));

  // PORT_DISCARD set ahead of the disable, with a cell owing output 5 a copy
  clear_port_drained(env);
  env.set_port_discard(1u << port);
  env.ingress_hold[port] = 5;
  const uint64_t second =
      env.options.mcast_en ? env.send_multicast(port, 1u << port | 1u << other, 1) : env.send(port, other, 1);
  const uint64_t third = env.send(port, 6, 0);
  env.run(24);
  const int64_t start = beat0_of(env, second);
  env.check(start >= 0, "the second cell did not start");
  env.set_port_disable(1u << port | 1u << other);
  const int64_t b = env.cycle();
  const int64_t ended = std::max(b + 2, start + 7);
  log.poll(ended + 24);
  env.check(env.ended_ids.count(second) != 0, "the second cell was not ended");
  log.check(port, true, ended + 4, b + 1);
  log.check(port, false, env.options.mcast_en ? ended + 4 : b + 4, b + 1);
  log.check(other, true, b + 4, b + 1);
  log.check(other, false, ended + 4, b + 1);
  log.check_irq(b, ended + 4);
  say("second cell ended in cycle %lld, ports %d and %d drained at the end of cycle %lld", static_cast<long long>(ended),
      port, other, static_cast<long long>(ended + 4));
  env.set_port_disable(0);
  env.set_port_discard(0);
  env.ingress_hold[port] = -1;
  wait_gone(env, {third});
  finish(env);
  env.check(env.ended_drops[port][cls] == 1 && env.ended_drops[port][1] == 1, "the ended cells were not counted once each");
}

// A cell ended by a discard right behind a cell that completes: its drop for a disabled output
// and the previous cell's enqueue notice are counted at the same input, at least six cycles apart
void test_discard_back_to_back(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  const int port = 3;
  env.set_port_discard(1u << port);
  int counted = 0;
  for (int round = 0; round < 4; ++round) {
    // The second cell starts in a+1 and is checked with its own port disabled, then ended in a+8.
    // Started at phase 1, the first cell ends in an even cycle and its enqueue notice comes a
    // cycle later than from phase 0, six cycles before the second cell's drop.
    env.run(16);
    env.run_to_phase(round % 2);
    const int64_t start = env.cycle() + 1;
    const uint64_t first = env.send(port, 6, round % 4);
    const uint64_t second = env.send(port, round % 2 ? port : 5, (round + 1) % 4);
    while (env.cycle() < start + 5) env.step();
    env.post_write(reg::kPortDisable, 1u << port | (round % 2 ? 0u : 1u << 5));
    while (env.cycle() < start + 7) env.step();
    env.ingress_hold[port] = 2 + round;
    env.run(24);
    env.check(beat0_of(env, first) == start || !env.expected.count(first), "the first cell did not start as planned");
    env.check(env.ended_ids.count(second) != 0 && env.disabled_drop_ids.count(second) != 0,
              "the second cell was not ended as a destination drop");
    counted += 1;
    env.set_port_disable(0);
    env.ingress_hold[port] = -1;
    env.run(24);
  }
  env.set_port_discard(0);
  finish(env);
  if (env.options.stats_en) env.check_stat_counters();
  say("%d cells ended as destination drops right behind a cell that completed", counted);
}

// Writes set up in the last cycle of internal reset and ended in cycle 0 change no register: to
// PORT_DISCARD, to PORT_DISABLE and to a shadow threshold, each after its own reset
void test_apb_held_across_reset(Env& env) {
  env.reset();

  // Reset values of the port disable registers, from the register map
  const RegisterReset port_resets[] = {{reg::kPortDisable, 0}, {reg::kPortDiscard, 0}};

  const uint16_t writes[] = {reg::kPortDiscard, reg::kPortDisable, reg::kThresh0};
  for (const uint16_t held : writes) {
    env.check(!env.reset_with_write(held, 0xFFFFFFFF), "the write set up in reset ended with pslverr_o");

    // Read back both port registers and every shadow word with its active copy
    const auto expect = [&](uint16_t addr, uint32_t want) {
      const uint32_t value = env.apb_read(addr);
      env.check(value == want, "register " + std::to_string(addr) + " reads " + std::to_string(value) +
                                   " after a write to " + std::to_string(held) + " set up in reset");
    };
    for (const RegisterReset& entry : port_resets) expect(entry.addr, entry.value);
    for (const RegisterReset& entry : kShadowResets) {
      expect(entry.addr, entry.value);
      expect(entry.addr + reg::kActive, entry.value);
    }

    // Every port takes a cell and delivers it
    std::vector<uint64_t> ids;
    for (int p = 0; p < env.num_ports; ++p) ids.push_back(env.send(p, (p + 1) % env.num_ports, p % 4));
    wait_gone(env, ids);
    say("write of all ones to 0x%03x set up in reset ended in cycle 0 and changed none of %zu registers, every port "
        "in service",
        held, std::size(port_resets) + 2 * std::size(kShadowResets));
  }
  finish(env);
}

// An input disabled while it discards after a missing tlast stops after the beat with tlast. With
// PORT_DISCARD set, a discard after a missing tlast whose upstream stopped is ended at once.
void test_discard_missing_tlast(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  const int port = 4;
  ReadyLog log{port, {}};
  also_on_cycle(env, [&](const emb::CycleOut& out) { log.observe(env, out); });

  // Beat 7 without tlast in t = s+7, tlast in u = s+13, the disable in between
  env.run_to_phase(0);
  const int64_t start = env.cycle() + 1;
  env.send(port, 2, 1, CellKind::kLong, 6);
  const uint64_t after = env.send(port, 2, 1);
  write_disable_at(env, start + 9, 1u << port);
  env.run(24);
  const int64_t u = start + 13;
  env.check(log.holds(start, u, true) && log.holds(u + 1, u + 20, false),
            "input not ready up to the tlast in cycle u and stopped exactly from u+1");
  env.check(beat0_of(env, after) == -1, "a cell started after the stop");
  say("disabled in cycle %lld while discarding after a missing tlast: stopped from u+1 = %lld",
      static_cast<long long>(start + 9), static_cast<long long>(u + 1));
  env.set_port_disable(0);
  wait_gone(env, {after});

  // Upstream stopped before the tlast, then the port disabled with PORT_DISCARD set
  env.set_port_discard(1u << port);
  env.run_to_phase(0);
  const int64_t begin = env.cycle() + 1;
  env.ingress_hold[port] = 10;
  env.send(port, 2, 2, CellKind::kLong, 5);
  const uint64_t next = env.send(port, 2, 2);
  env.run(16);
  env.set_port_disable(1u << port);
  const int64_t a = env.cycle();
  const int64_t n = std::max(a + 2, begin + 7);
  env.run(24);
  env.check(log.holds(a + 1, n, true) && log.holds(n + 1, n + 20, false),
            "the discard after the missing tlast was not ended in cycle n with the input stopped from n+1");
  env.set_port_disable(0);
  env.ingress_hold[port] = -1;
  wait_gone(env, {next});
  env.set_port_discard(0);
  say("the discard after a missing tlast ended in cycle %lld, the rest discarded after the enable", static_cast<long long>(n));
  finish(env);
}

// PORT_DISABLE cleared at the edge that sets both drained bits of an idle port hides them and sets
// no PORT_DRAINED. Cleared an edge later, the bits were set and PORT_DRAINED follows them.
void test_drain_enable_edge(Env& env) {
  env.reset();
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int port = 5;
  env.set_port_disable(1u << port);
  int64_t a = env.cycle();
  write_disable_at(env, a + 4, 0);
  log.poll(a + 24);
  log.check(port, true, -1, a + 1);
  log.check(port, false, -1, a + 1);
  env.check(log.irq_rises_after(a) == 0 && (env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) == 0,
            "PORT_DRAINED set by a drain hidden by the enable at the same edge");
  say("port %d enabled at the edge that set its drained bits: nothing set", port);

  env.set_port_disable(1u << port);
  a = env.cycle();
  write_disable_at(env, a + 5, 0);
  log.poll(a + 24);
  log.check(port, true, -1, a + 6);
  log.check(port, false, -1, a + 6);
  log.check_irq(a, a + 4);
  env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) != 0, "PORT_DRAINED not set");
  say("port %d enabled an edge after its drained bits were set: PORT_DRAINED set at the end of a+5", port);
  clear_port_drained(env);
  finish(env);
}

// An input flush cancels the cell in progress at a disabled input, and a discard set after the
// flush's first cycle then ends the cell, counting nothing more
void test_discard_after_flush(Env& env) {
  env.reset();
  require_ecc(env);
  env.watchdog_cycles = 0;
  const int input = 5;
  Conservation conservation(env);
  FlushWatch watch{IssueWatch{input, 7 % env.num_ports, 3}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  DrainLog log(env);
  enable_port_drained_irq(env);

  // Three cells held by a pause, the first with a bad link entry, as flush_full_load holds them
  set_pause(env, watch.queue.output, watch.queue.cls, true);
  auto ids = send_queue(env, input, watch.queue.output, watch.queue.cls, 3);
  for (uint64_t id : ids) conservation.note(id);
  wait_stored(env, ids);
  const int head = cell_number(env, ids[0], 0);
  cell_number(env, ids[2], 0);
  const std::vector<int> flips = two_bits(env, 0, kLinkBits - 1);
  env.check(env.inject_link_error(ids[0], flips), "cannot flip the link entry of a stored cell");
  const LogEntry log_entry{true, kMemLink, input, 0, head, expected_syndrome(kLinkBits, flips), false};

  // A cell stays in progress at the disabled input
  env.ingress_hold[input] = 3;
  const uint64_t held = env.send(input, 2, 1);
  conservation.note(held);
  env.run(16);
  env.check(beat0_of(env, held) >= 0, "the held cell did not start");
  env.set_port_disable(1u << input);
  const int64_t a = env.cycle();
  set_pause(env, watch.queue.output, watch.queue.cls, false);
  const int64_t flush =
      await_flush(env, input, true, [&] { return watch.queue.issue >= 0 ? watch.queue.issue + 3 : -1; }, 4000);
  env.set_port_discard(1u << input);
  const int64_t n = env.cycle() + 2;
  log.poll(n + 40);
  env.check(env.ended_ids.count(held) && env.input_flush_lost.count(held) && env.ended_drops[input][1] == 0,
            "the held cell was not cancelled by the flush alone and then ended");
  log.poll_drained(1u << input, 4000, "the flushed input");
  const int64_t in_set = log.in_set(input, a, flush + 8);
  log.check(input, true, in_set, a + 1);
  say("cell cancelled by the flush of cycle %lld and ended by the discard in %lld, input drained at the end of %lld",
      static_cast<long long>(flush), static_cast<long long>(n), static_cast<long long>(in_set));
  env.set_port_disable(0);
  env.set_port_discard(0);
  env.ingress_hold[input] = -1;
  finish(env);
  conservation.check(input);
  check_log(env, log_entry);
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

// A discard that ends a cell in the first cycle D of an input flush: the flush cancels and counts
// the cell. The write must be set up in the cycle y of the pop whose link entry starts the flush,
// which the test learns only in y+1, so it runs the same stimulus twice from reset and sets the
// write up from the first run's y.
void test_discard_flush_same_cycle(Env& env) {
  env.watchdog_cycles = 0;
  const int input = 5;
  int64_t pop = -1;
  for (int run = 0; run < 2; ++run) {
    env.ingress_hold[input] = -1;
    env.reset();
    require_ecc(env);
    Conservation conservation(env);
    FlushWatch watch{IssueWatch{input, 7 % env.num_ports, 3}};
    env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
    set_pause(env, watch.queue.output, watch.queue.cls, true);
    auto ids = send_queue(env, input, watch.queue.output, watch.queue.cls, 3);
    for (uint64_t id : ids) conservation.note(id);
    wait_stored(env, ids);
    const int head = cell_number(env, ids[0], 0);
    const std::vector<int> flips = two_bits(env, 0, kLinkBits - 1);
    env.check(env.inject_link_error(ids[0], flips), "cannot flip the link entry of a stored cell");
    const LogEntry log_entry{true, kMemLink, input, 0, head, expected_syndrome(kLinkBits, flips), false};
    env.ingress_hold[input] = 3;
    const uint64_t held = env.send(input, 2, 1);
    conservation.note(held);
    env.run(16);
    env.set_port_disable(1u << input);
    set_pause(env, watch.queue.output, watch.queue.cls, false);

    // The second run posts PORT_DISCARD so that its access phase is y+1 and the input discards
    // from y+3, the flush's first cycle
    const size_t before = env.flushes.size();
    env.run_until(
        [&] {
          if (run == 1 && env.cycle() == pop - 1) env.post_write(reg::kPortDiscard, 1u << input);
          return flush_seen(env, input, before) >= 0;
        },
        4000, "the flush of input " + std::to_string(input));
    const int64_t flush = flush_seen(env, input, before);
    env.check(flush == watch.queue.issue + 3, "the flush did not start in cycle y+3 of the pop that read the entry");
    if (run == 0) {
      pop = watch.queue.issue;
      say("first run: the pop in cycle %lld starts the flush in cycle %lld", static_cast<long long>(pop),
          static_cast<long long>(flush));
      continue;
    }
    env.check(watch.queue.issue == pop, "the second run did not pop in the same cycle as the first");
    env.run(24);
    env.check(env.port_discard() == 1u << input && env.ended_ids.count(held) && env.input_flush_lost.count(held) &&
                  env.ended_drops[input][1] == 0,
              "the held cell was not ended in the flush's first cycle and counted by the flush alone");
    say("second run: the discard ended the held cell in the flush's first cycle %lld, counted once by the flush",
        static_cast<long long>(flush));
    env.set_port_disable(0);
    env.set_port_discard(0);
    env.ingress_hold[input] = -1;
    finish(env);
    conservation.check(input);
    check_log(env, log_entry);
    check_flush_registers(env, input, watch.fatal_seen);
    env.check_stat_counters();
  }
}

// Finding 25: a multicast cell owes a disabled output a copy behind a pause while a CRC-failed
// multicast cell is released at the same input. The output bit waits for the copy, which leaves
// once the pause ends, or is dropped at once when PORT_DISCARD is set.
void test_drain_owed_copy(Env& env) {
  env.reset();
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int input = 3;
  const int paused = 5;
  const int other = 2;
  const int cls = 1;
  for (int round = 0; round < 2; ++round) {
    const bool discard = round == 1;
    set_pause(env, paused, cls, true);
    const uint64_t owing = env.send_multicast(input, 1u << paused | 1u << other, cls);
    env.run_until([&] { return copies_by_cell(env)[owing] == 1u << other; }, 4000, "the copy to the unpaused output");
    env.run(16);
    env.run_to_phase(0);

    // The CRC-failed cell starts in cycle s with output 5 still enabled, is allocated owing output 5
    // a copy at the end of s+1 and is released at the end of s+2
    const int64_t start = env.cycle() + 1;
    env.send_multicast(input, 1u << paused | 1u << 6, cls, CellKind::kCrc);
    while (env.cycle() < start + 1) env.step();
    env.check(env.model().owed(input, paused) == 2, "the CRC-failed cell was not allocated owing output 5 a copy");
    env.set_port_disable(1u << paused);
    const int64_t a = env.cycle();
    log.poll(a + 8 * 40);
    log.check(paused, false, -1, a + 1);
    env.check(env.model().owed(input, paused) == 1, "the model does not count the one copy owed to output 5");
    say("round %d: output %d disabled, the released cell's copy gone and the paused copy still owed", round, paused);
    if (discard) {
      env.set_port_discard(1u << paused);
    } else {
      set_pause(env, paused, cls, false);
    }
    log.poll_drained(1u << paused, 4000, "output 5");
    const int64_t out_set = log.out_set(paused, a);
    log.check(paused, false, out_set, a + 1);
    log.check_irq(a, out_set);
    if (discard) {
      env.check(env.discarded_copies[owing] == 1u << paused, "the owed copy was not dropped at the sink");
      env.check(out_set == env.last_issue_to(paused) + 22, "the output bit was not due at y+22 of the dropped copy");
    } else {
      env.check(copies_by_cell(env)[owing] == (1u << paused | 1u << other), "the owed copy did not leave");
      env.check(out_set == env.last_beat7(paused) + 3, "the output bit was not due at x+3 of the owed copy");
    }
    say("round %d: the owed copy %s, output drained at the end of cycle %lld", round,
        discard ? "dropped at the sink" : "sent after the pause", static_cast<long long>(out_set));
    env.set_port_disable(0);
    env.set_port_discard(0);
    set_pause(env, paused, cls, false);
    clear_port_drained(env);
  }
  finish(env);
}

// Finding 28: a disabled input whose last cells wait at a paused output. The input bit rises at
// y+22 of the last issue, while the cells are still in the egress buffer.
void test_drain_last_cell_paused(Env& env) {
  env.reset();
  env.watchdog_cycles = 0;
  DrainLog log(env);
  enable_port_drained_irq(env);
  const int input = 2;
  const int output = 4;
  std::vector<uint64_t> ids;
  for (int c = 0; c < 3; ++c) ids.push_back(env.send(input, output, c));
  env.run_until([&] { return accepted_count(env, ids) == 3; }, 400, "the cells to start");
  env.set_port_disable(1u << input);
  const int64_t a = env.cycle();

  // Pause the output as soon as the last cell is issued, before it reaches the egress
  env.run_until([&] { return env.issue_count[input][output] == 3; }, 400, "the three cells to be issued");
  env.egress_xoff[output] = 0xF;
  const int64_t y = env.last_issue_from(input);
  log.poll_drained(1u << input, 400, "input 2");
  const int64_t in_set = log.in_set(input, a);
  env.check(in_set == y + 22, "the input bit was not due at y+22 of its last issue");
  log.check(input, true, in_set, a + 1);
  log.check(input, false, a + 4, a + 1);
  log.check_irq(a, in_set);
  int waiting = 0;
  for (uint64_t id : ids) waiting += env.expected.count(id) != 0;
  env.check(waiting > 0, "every cell left the paused output before the input drained");
  say("input %d drained at the end of cycle %lld (y+22) with %d of its cells held at paused output %d", input,
      static_cast<long long>(in_set), waiting, output);
  env.egress_xoff[output] = 0;
  wait_gone(env, ids);
  env.set_port_disable(0);
  finish(env);
}

// Random traffic with ports disabled and enabled at random slots while the drained registers are
// read. With discard set, PORT_DISCARD changes too and upstream devices stop inside cells.
void random_drain(Env& env, double multicast, bool discard) {
  env.reset();
  env.watchdog_cycles = 0;
  env.backpressure = env.options.backpressure >= 0 ? env.options.backpressure : 0.05;
  env.gap_probability = env.options.gap >= 0 ? env.options.gap : 0.02;
  DrainLog log(env);
  enable_port_drained_irq(env);
  Generator generator(mixed_traffic(Pattern::kUniform, env.options.load > 0 ? env.options.load : 0.5,
                                    env.options.mcast_en ? multicast : 0.0),
                      env.num_ports, env.options.seed);
  std::mt19937_64 rng(mix64(env.options.seed + 43));
  const uint32_t all = port_mask(env.num_ports);
  const int slots = slots_or(env, 500);
  std::vector<int> hold_until(env.num_ports, -1);
  std::vector<int> pause_until(env.num_ports, -1);
  int changes = 0;
  auto random_ports = [&](int one_in) {
    uint32_t value = 0;
    for (int p = 0; p < env.num_ports; ++p) value |= (rng() % one_in == 0 ? 1u : 0u) << p;
    return value & all;
  };
  // With discard, one port is sure to be disabled and discarded while its upstream is stopped
  // inside a cell: it is enabled with its upstream stopped at beat 4, and disabled 10 slots later
  const int forced = static_cast<int>(env.options.seed % env.num_ports);
  const int forced_slot = slots / 2;
  for (int slot = 1; slot <= slots; ++slot) {
    offer_slot(env, generator);
    log.read(slot % 2 == 0);
    const bool quiet = discard && slot >= forced_slot && slot < forced_slot + 20;
    if (discard && slot == forced_slot) {
      env.post_write(reg::kPortDisable, env.port_disable() & ~(1u << forced));
      env.post_write(reg::kPortDiscard, env.port_discard() | 1u << forced);
      env.ingress_hold[forced] = 4;
      hold_until[forced] = slot + 40;
    }
    if (discard && slot == forced_slot + 10) env.post_write(reg::kPortDisable, env.port_disable() | 1u << forced);
    if (!quiet && rng() % 12 == 0 && !env.writes_posted()) {
      env.post_write(reg::kPortDisable, random_ports(4));
      if (discard) env.post_write(reg::kPortDiscard, random_ports(2));
      ++changes;
    }

    // Downstream pauses of a few slots, and upstream devices that stop inside a cell
    for (int p = 0; p < env.num_ports; ++p) {
      if (pause_until[p] == slot) env.egress_xoff[p] = 0;
      if (hold_until[p] == slot) env.ingress_hold[p] = -1;
    }
    if (rng() % 8 == 0) {
      const int p = static_cast<int>(rng() % env.num_ports);
      env.egress_xoff[p] = static_cast<uint8_t>(1 + rng() % 15);
      pause_until[p] = slot + 5 + static_cast<int>(rng() % 40);
    }
    if (discard && rng() % 16 == 0) {
      const int p = static_cast<int>(rng() % env.num_ports);
      env.ingress_hold[p] = 1 + static_cast<int>(rng() % 7);
      hold_until[p] = slot + 5 + static_cast<int>(rng() % 60);
    }
    if (slot % 100 == 0) {
      say("slot %d: %zu delivered, %zu outstanding, PORT_DISABLE 0x%08x, PORT_DISCARD 0x%08x, %llu dropped at sinks, "
          "%zu cells ended", slot, env.deliveries.size(), env.outstanding(), env.port_disable(), env.port_discard(),
          static_cast<unsigned long long>(env.discarded_cells), env.ended_ids.size());
    }
  }

  // Drain a random set of ports with traffic stopped, then return every port to service
  for (int p = 0; p < env.num_ports; ++p) {
    env.egress_xoff[p] = 0;
    env.ingress_hold[p] = -1;
  }
  const uint32_t last = random_ports(3) | 1u << (env.options.seed % env.num_ports);
  env.set_port_disable(last);
  log.poll_drained(last, 40000, "the last disabled ports");
  env.set_port_discard(0);
  env.set_port_disable(0);
  finish(env, 200000);
  check_no_flush(env);

  // Allocated cells ended by a discard are the flush drops of their input
  uint64_t ended = 0;
  for (int p = 0; p < env.num_ports; ++p) {
    const uint64_t count = std::accumulate(env.ended_drops[p].begin(), env.ended_drops[p].end(), 0ull);
    const uint32_t read = env.apb_read(static_cast<uint16_t>(reg::kDrop + reg::kDropStride * p + reg::kDropFlush));
    env.check(read == count, "input " + std::to_string(p) + " DROP flush register reads " + std::to_string(read) +
                                 ", harness saw " + std::to_string(count) + " cells ended by a discard");
    ended += count;
  }
  say("%d register changes, %llu copies dropped at sinks, %llu allocated cells ended by a discard", changes,
      static_cast<unsigned long long>(env.discarded_cells), static_cast<unsigned long long>(ended));
  env.check(changes > 0, "the run changed no register");
  if (discard) env.check(env.discarded_cells > 0 && !env.ended_ids.empty(), "no sink dropped a copy or no cell was ended");
  if (env.options.stats_en) env.check_stat_counters();
}

// Run a corner case of the requirements with one port disabled once a condition holds, and check
// that the port drained in both directions and that the enable cleared both bits
void with_drain(Env& env, int port, const std::function<bool()>& when, void (*test)(Env&)) {
  bool posted = false;
  int64_t access = -1;
  env.on_cycle_extra = [&](const emb::CycleOut&) {
    if (!posted && env.cycle() >= 8 && when()) {
      env.post_write(reg::kPortDisable, 1u << port);
      posted = true;
    }
    if (access < 0 && (env.port_disable() >> port & 1)) access = env.cycle();
  };
  test(env);
  env.on_cycle_extra = nullptr;
  env.check(access >= 0, "port " + std::to_string(port) + " was never disabled");
  const uint32_t in = env.apb_read(reg::kPortInDrained);
  const uint32_t out = env.apb_read(reg::kPortOutDrained);
  env.check(in == 1u << port && out == 1u << port, "port " + std::to_string(port) + " not drained after the test");
  env.check((env.apb_read(reg::kIrqStatus) & EMB_CIOQ_IRQ_PORT_DRAINED) != 0, "PORT_DRAINED not set");
  env.set_port_disable(0);
  env.check(env.apb_read(reg::kPortInDrained) == 0 && env.apb_read(reg::kPortOutDrained) == 0,
            "a drained bit still set after the enable");
  say("port %d disabled in cycle %lld drained in both directions, both bits clear after the enable", port,
      static_cast<long long>(access));
}

// Reset under full load with one port disabled and another disabled and discarding: reset returns
// every port to service
void test_drain_corner_reset_load(Env& env) {
  bool posted = false;
  size_t at_reset = 0;
  env.on_cycle_extra = [&](const emb::CycleOut&) {
    if (posted && env.cycle() == 0) at_reset = env.deliveries.size();
    if (posted || env.cycle() != 8 * 120) return;
    env.post_write(reg::kPortDiscard, 1u << 6);
    env.post_write(reg::kPortDisable, 1u << 2 | 1u << 6);
    posted = true;
  };
  test_reset_under_load(env);
  env.on_cycle_extra = nullptr;
  env.check(posted, "the ports were not disabled before the reset");
  for (uint16_t addr : {reg::kPortDisable, reg::kPortDiscard, reg::kPortInDrained, reg::kPortOutDrained}) {
    env.check(env.apb_read(addr) == 0, "register " + std::to_string(addr) + " not 0 after the reset");
  }
  size_t through = 0;
  for (size_t k = at_reset; k < env.deliveries.size(); ++k) {
    through += env.deliveries[k].input == 2 || env.deliveries[k].output == 6;
  }
  env.check(through > 0, "ports 2 and 6 carried no cell after the reset");
  say("ports 2 and 6 back in service after the reset, %zu cells through them", through);
}

// A double-bit link error while input 7 holds a multicast residue for an output that is then
// disabled: the flush clears the owed copy, and the output drains while its pause still holds
void test_drain_corner_link_residue(Env& env) {
  env.reset();
  require_ecc(env);
  env.check(env.options.mcast_en, "this test needs a build with multicast");
  env.watchdog_cycles = 0;
  const int input = 7;
  const int first_out = 2;
  const int second_out = 9 % env.num_ports;
  const int held = 21 % env.num_ports;
  const int mcast_cls = 2;
  Conservation conservation(env);
  env.on_generate = [&](uint64_t id) { conservation.note(id); };
  FlushWatch watch{IssueWatch{input, 11 % env.num_ports, 3}};
  env.on_cycle = [&](const emb::CycleOut& out) { watch.observe(env, out); };
  DrainLog log(env);
  enable_port_drained_irq(env);
  env.start_traffic(background(0.5, {1, 1, 0, 0}), env.options.seed);

  set_pause(env, held, mcast_cls, true);
  const uint32_t sent_to = (1u << first_out) | (1u << second_out);
  const uint64_t first = env.send_multicast(input, sent_to | (1u << held), mcast_cls);
  const uint64_t second = env.send_multicast(input, sent_to, mcast_cls);
  conservation.note(first);
  conservation.note(second);
  env.run_until([&] { return copies_by_cell(env)[first] == sent_to; }, 4000, "the copies to the unpaused outputs");
  env.set_port_disable(1u << held);
  const int64_t a = env.cycle();
  log.poll(a + 8 * 30);
  log.check(held, false, -1, a + 1);
  say("output %d disabled while input %d owes it a copy held by a pause: not drained", held, input);

  LogEntry log_entry;
  const int64_t flush = flush_by_link(env, watch, conservation, log_entry);
  env.stop_traffic();
  log.poll_drained(1u << held, 20000, "the output owed a flushed copy");
  const int64_t out_set = log.out_set(held, a, flush + 8);
  log.check(held, false, out_set, a + 1);
  log.check(held, true, log.in_set(held, a), a + 1);
  env.check(copies_by_cell(env)[first] == sent_to, "the flushed residue sent a copy");
  say("flush from cycle %lld cleared the owed copy: output %d drained at the end of cycle %lld with its pause held",
      static_cast<long long>(flush), held, static_cast<long long>(out_set));
  set_pause(env, held, mcast_cls, false);
  env.set_port_disable(0);
  const uint64_t third = env.send_multicast(input, sent_to | (1u << held), mcast_cls);
  conservation.note(third);
  finish(env, 200000);
  env.check(copies_by_cell(env)[third] == (sent_to | (1u << held)), "a multicast cell after the flush was not delivered");
  conservation.check(input);
  check_log(env, log_entry);
  check_flush_registers(env, input, watch.fatal_seen);
  env.check_stat_counters();
}

const TestEntry kTests[] = {
    {"single_cell", test_single_cell},
    {"zero_load_latency", test_zero_load_latency},
    {"pair_in_order", test_pair_in_order},
    {"burst_empty_queue", test_burst_empty_queue},
    {"burst_framing_error", test_burst_framing_error},
    {"header_errors", test_header_errors},
    {"ingress_gaps", test_ingress_gaps},
    {"egress_stalls", test_egress_stalls},
    {"single_cell_two_engines", test_single_cell_two_engines},
    {"one_credit_left", test_one_credit_left},
    {"two_cell_no_arrivals", test_two_cell_no_arrivals},
    {"isolated_cells", test_isolated_cells},
    {"pause_high_class", test_pause_high_class},
    {"paused_class_pool", test_paused_class_pool},
    {"reserve_raise", test_reserve_raise},
    {"credit_check_horizon", test_credit_check_horizon},
    {"threshold_rewrite", test_threshold_rewrite},
    {"apb_registers", test_apb_registers},
    {"apb_read_strobes", test_apb_read_strobes},
    {"reset_under_load", test_reset_under_load},
    {"power_up_reset", test_power_up_reset},
    {"mcast_broadcast", test_mcast_broadcast},
    {"mcast_paused_output", test_mcast_paused_output},
    {"mcast_no_credit", test_mcast_no_credit},
    {"mcast_alternating", test_mcast_alternating},
    {"mcast_vs_unicast", test_mcast_vs_unicast},
    {"mcast_reset_residue", test_mcast_reset_residue},
    {"mcast_build_off", test_mcast_build_off},
    {"promo_pointer", test_promo_pointer},
    {"promo_many_inputs", test_promo_many_inputs},
    {"promo_beside_heavy", test_promo_beside_heavy},
    {"promo_lone_cell", test_promo_lone_cell},
    {"promo_threshold_rewrite", test_promo_threshold_rewrite},
    {"promo_diag_pattern", test_promo_diag_pattern},
    {"promo_hot_spot", test_promo_hot_spot},
    {"promo_classes_one_pair", test_promo_classes_one_pair},
    {"promo_scarce_credit", test_promo_scarce_credit},
    {"turn_three_inputs", test_turn_three_inputs},
    {"turn_owner_flushed", test_turn_owner_flushed},
    {"turn_promoted_ahead", test_turn_promoted_ahead},
    {"turn_mcast_last_credit", test_turn_mcast_last_credit},
    {"turn_pool_one", test_turn_pool_one},
    {"turn_pool_two", test_turn_pool_two},
    {"turn_credits_plentiful", test_turn_credits_plentiful},
    {"turn_classes_share_pool", test_turn_classes_share_pool},
    {"turn_mcast_held_owner", test_turn_mcast_held_owner},
    {"turn_unfunded_class", test_turn_unfunded_class},
    {"turn_owner_pool_paused", test_turn_owner_pool_paused},
    {"turn_owner_strict_wait", test_turn_owner_strict_wait},
    {"turn_owner_strict_one_window", test_turn_owner_strict_one_window},
    {"drr_shares", test_drr_shares},
    {"drr_strict", test_drr_strict},
    {"drr_xoff", test_drr_xoff},
    {"drr_weight_rewrite", test_drr_weight_rewrite},
    {"stats_counters", test_stats_counters},
    {"stats_same_cycle", test_stats_same_cycle},
    {"stats_reads_in_traffic", test_stats_reads_in_traffic},
    {"stats_reset", test_stats_reset},
    {"stats_build_off", test_stats_build_off},
    {"ecc_single_input", test_ecc_single_input},
    {"ecc_single_fanout", test_ecc_single_fanout},
    {"ecc_single_free_list", test_ecc_single_free_list},
    {"ecc_single_egress", test_ecc_single_egress},
    {"ecc_single_egress_queue", test_ecc_single_egress_queue},
    {"poison_payload", [](Env& env) { poison_run(env, false); }},
    {"poison_header_class", [](Env& env) { poison_run(env, true); }},
    {"egress_tuser", test_egress_tuser},
    {"flush_full_load", test_flush_full_load},
    {"flush_mcast_residue", test_flush_mcast_residue},
    {"flush_free_list", test_flush_free_list},
    {"flush_fanout", test_flush_fanout},
    {"irq_registers", test_irq_registers},
    {"flush_reset", test_flush_reset},
    {"output_flush_link", [](Env& env) { output_flush_link(env, false); }},
    {"output_flush_drr", [](Env& env) { output_flush_link(env, true); }},
    {"output_flush_free_list", test_output_flush_free_list},
    {"output_flush_mcast_residue", test_output_flush_mcast_residue},
    {"output_input_flush", test_output_input_flush},
    {"output_flush_two", test_output_flush_two},
    {"output_flush_reset", test_output_flush_reset},
    {"pause_flush_phases", test_pause_flush_phases},
    {"pause_issue_phase", test_pause_issue_phase},
    {"pause_square_waves", test_pause_square_waves},
    {"pause_pattern_sweep", test_pause_pattern_sweep},
    {"pause_odd_cycles", test_pause_odd_cycles},
    {"apb_read_wait_data", test_apb_read_wait_data},
    {"plane_fence_full_load", test_plane_fence_full_load},
    {"plane_fence_move", test_plane_fence_move},
    {"plane_fence_mcast_residue", test_plane_fence_mcast_residue},
    {"plane_fence_input_flush", [](Env& env) { fence_during_flush(env, false); }},
    {"plane_fence_output_flush", [](Env& env) { fence_during_flush(env, true); }},
    {"plane_fence_threshold_rewrite", test_plane_fence_threshold_rewrite},
    {"plane_fence_reset_load", test_plane_fence_reset_load},
    {"plane_fence_register", test_plane_fence_register},
    {"plane_fenced_beat", test_plane_fenced_beat},
    {"plane_single_every_output", test_plane_single_every_output},
    {"plane_corner_two_engines", [](Env& env) { with_fence(env, 1, test_single_cell_two_engines); }},
    {"plane_corner_one_credit", [](Env& env) { with_fence(env, 2, test_one_credit_left); }},
    {"plane_corner_reset_load", [](Env& env) { with_fence(env, 1, test_reset_under_load); }},
    {"cov_port_toggles", test_cov_port_toggles},
    {"cov_commit_cycles", test_cov_commit_cycles},
    {"cov_bands_iterations", test_cov_bands_iterations},
    {"cov_mcast_fanout", test_cov_mcast_fanout},
    {"cov_memory_positions", test_cov_memory_positions},
    {"cov_engine_iterations", test_cov_engine_iterations},
    {"cov_free_list_positions", test_cov_free_list_positions},
    {"cov_config_limits", test_cov_config_limits},
    {"cov_free_list_skid", test_cov_free_list_skid},
    {"cov_pause_at_issue", test_cov_pause_at_issue},
    {"random_mcast_uniform", [](Env& env) { random_mcast(env, Pattern::kUniform, 0.5); }},
    {"random_mcast_nonuniform", [](Env& env) { random_mcast(env, Pattern::kNonuniform, 0.5); }},
    {"random_mcast_bursty", [](Env& env) { random_mcast(env, Pattern::kBursty, 0.5); }},
    {"random_uniform_moderate", [](Env& env) { random_run(env, Pattern::kUniform, 0.5, 0.05, 0.05); }},
    {"random_uniform_full", [](Env& env) { random_run(env, Pattern::kUniform, 1.0, 0.0, 0.1); }},
    {"random_nonuniform", [](Env& env) { random_run(env, Pattern::kNonuniform, 0.9, 0.05, 0.05); }},
    {"random_bursty", [](Env& env) { random_run(env, Pattern::kBursty, 0.9, 0.05, 0.1); }},
    {"random_plane_fence", random_plane_fence},
    {"wait_uniform_95", [](Env& env) { wait_load(env, Pattern::kUniform, 0.95); }},
    {"wait_uniform_80", [](Env& env) { wait_load(env, Pattern::kUniform, 0.80); }},
    {"wait_nonuniform_95", [](Env& env) { wait_load(env, Pattern::kNonuniform, 0.95); }},
    {"wait_nonuniform_80", [](Env& env) { wait_load(env, Pattern::kNonuniform, 0.80); }},
    {"wait_bursty_95", [](Env& env) { wait_load(env, Pattern::kBursty, 0.95); }},
    {"wait_bursty_80", [](Env& env) { wait_load(env, Pattern::kBursty, 0.80); }},
    {"wait_hot_pair", test_wait_hot_pair},
    {"wait_issue_empties", test_wait_issue_empties},
    {"wait_switch_mid_matching", test_wait_switch_mid_matching},
    {"wait_long_pause", test_wait_long_pause},
    {"wait_promotion", test_wait_promotion},
    {"wait_service_bound", test_wait_service_bound},
    {"wait_plane_fenced", test_wait_plane_fenced},
    {"random_weight_switch", random_weight_switch},
    {"disable_idle_port", test_disable_idle_port},
    {"disable_loaded_input", test_disable_loaded_input},
    {"disable_loaded_output", test_disable_loaded_output},
    {"disable_cell_states", test_disable_cell_states},
    {"disable_own_traffic", test_disable_own_traffic},
    {"disable_input_flush", [](Env& env) { disable_during_flush(env, false); }},
    {"disable_output_flush", [](Env& env) { disable_during_flush(env, true); }},
    {"disable_all_but_two", test_disable_all_but_two},
    {"disable_mcast_copies", test_disable_mcast_copies},
    {"random_port_disable", random_port_disable},
    {"drain_idle_port", test_drain_idle_port},
    {"drain_loaded_input", test_drain_loaded_input},
    {"drain_loaded_output", test_drain_loaded_output},
    {"drain_xoff_discard", test_drain_xoff_discard},
    {"drain_reenable", test_drain_reenable},
    {"drain_input_flush", test_drain_input_flush},
    {"drain_output_flush", test_drain_output_flush},
    {"drain_all_but_two", test_drain_all_but_two},
    {"discard_stopped_upstream", test_discard_stopped_upstream},
    {"discard_back_to_back", test_discard_back_to_back},
    {"apb_held_across_reset", test_apb_held_across_reset},
    {"discard_missing_tlast", test_discard_missing_tlast},
    {"drain_enable_edge", test_drain_enable_edge},
    {"discard_after_flush", test_discard_after_flush},
    {"discard_flush_same_cycle", test_discard_flush_same_cycle},
    {"drain_owed_copy", test_drain_owed_copy},
    {"drain_last_cell_paused", test_drain_last_cell_paused},
    {"random_port_drain", [](Env& env) { random_drain(env, 0.4, false); }},
    {"random_port_discard", [](Env& env) { random_drain(env, 0.2, true); }},
    {"drain_corner_two_engines",
     [](Env& env) {
       with_drain(
           env, 2,
           [&env] { return !env.expected.empty() && env.expected.begin()->second.last_beat_cycle != 0; },
           test_single_cell_two_engines);
     }},
    {"drain_corner_one_credit",
     [](Env& env) { with_drain(env, 1, [&env] { return env.issue_count[1][6] >= 2; }, test_one_credit_left); }},
    {"drain_corner_reset_load", test_drain_corner_reset_load},
    {"drain_corner_link_residue", test_drain_corner_link_residue},
    {"target_uniform", [](Env& env) { target_throughput(env, Pattern::kUniform); }},
    {"target_nonuniform", [](Env& env) { target_throughput(env, Pattern::kNonuniform); }},
    {"target_bursty", [](Env& env) { target_throughput(env, Pattern::kBursty); }},
    {"target_latency", [](Env& env) { target_latency(env); }},
};

// Runs that print figures for information, left out of --list so that no test list runs them
const TestEntry kInfoTests[] = {
    {"info_plane_fenced_95", [](Env& env) { info_plane_fenced(env, 0.95); }},
    {"info_plane_fenced_50", [](Env& env) { info_plane_fenced(env, 0.50); }},
    {"info_wait_uniform_95", [](Env& env) { info_wait_throughput(env, Pattern::kUniform); }},
    {"info_wait_nonuniform_95", [](Env& env) { info_wait_throughput(env, Pattern::kNonuniform); }},
    {"info_wait_bursty_95", [](Env& env) { info_wait_throughput(env, Pattern::kBursty); }},
    {"info_wait_latency_80", [](Env& env) { target_latency(env, true); }},
};

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  tb::Options options;
  options.argc = argc;
  options.argv = argv;
#ifndef EMB_WITH_RTL
  options.model_only = true;
#endif
#ifdef EMB_NUM_PORTS
  options.num_ports = EMB_NUM_PORTS;
#endif
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    auto value = [&]() -> std::string {
      if (k + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++k];
    };
    if (arg == "--test") {
      options.test = value();
    } else if (arg == "--seed") {
      options.seed = std::stoull(value());
    } else if (arg == "--slots") {
      options.slots = std::stoi(value());
    } else if (arg == "--warmup") {
      options.warmup = std::stoi(value());
    } else if (arg == "--load") {
      options.load = std::stod(value());
    } else if (arg == "--gap") {
      options.gap = std::stod(value());
    } else if (arg == "--backpressure") {
      options.backpressure = std::stod(value());
    } else if (arg == "--targets-out") {
      options.targets_out = value();
    } else if (arg == "--assertions-off") {
      continue;
    } else if (arg == "--model-only") {
      options.model_only = true;
    } else if (arg == "--list") {
      for (const auto& entry : tb::kTests) std::printf("%s\n", entry.name);
      return 0;
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      std::fprintf(stderr, "unknown option %s\n", arg.c_str());
      return 2;
    }
  }

  const tb::TestEntry* entry = nullptr;
  for (const auto& candidate : tb::kTests) {
    if (options.test == candidate.name) entry = &candidate;
  }
  for (const auto& candidate : tb::kInfoTests) {
    if (options.test == candidate.name) entry = &candidate;
  }
  if (!entry) {
    std::fprintf(stderr, "unknown test '%s', try --list\n", options.test.c_str());
    return 2;
  }

  options.check_power_up = entry->name == std::string("power_up_reset");
  std::printf("%s: seed %llu, %d ports, MCAST_EN %d, STATS_EN %d, ECC_EN %d, %s\n", entry->name,
              static_cast<unsigned long long>(options.seed), options.num_ports, options.mcast_en, options.stats_en,
              options.ecc_en, options.model_only ? "model only" : "RTL against the model");
  std::fflush(stdout);
  try {
    tb::Env env(options);
    entry->run(env);
  } catch (const tb::TestFailure& failure) {
    std::printf("FAIL %s seed %llu: %s\n", entry->name, static_cast<unsigned long long>(options.seed), failure.what());
    return 1;
  } catch (const std::exception& error) {
    std::printf("FAIL %s seed %llu: exception: %s\n", entry->name, static_cast<unsigned long long>(options.seed),
                error.what());
    return 1;
  }
  std::printf("PASS %s seed %llu\n", entry->name, static_cast<unsigned long long>(options.seed));
  return 0;
}
