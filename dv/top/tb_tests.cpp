// Top-level tests

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <numeric>
#include <unordered_map>

#include "tb_env.h"

namespace tb {

namespace {

constexpr int kZeroLoadRequirement = 56;
constexpr double kThroughputRequirement = 0.99;
constexpr double kLatencyRatioRequirement = 1.5;

void say(const char* format, ...) __attribute__((format(printf, 1, 2)));
void say(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("  ");
  std::vprintf(format, args);
  std::printf("\n");
  std::fflush(stdout);
  va_end(args);
}

// Print a target figure and keep it for the summary file
void report_target(Env& env, const std::string& name, const std::string& value, const std::string& requirement,
                   bool met) {
  std::string line = "TARGET " + name + ": " + value + " (requirement " + requirement + ") " + (met ? "MET" : "MISSED");
  std::printf("  %s\n", line.c_str());
  std::fflush(stdout);
  if (!env.options.targets_out.empty()) {
    std::ofstream file(env.options.targets_out, std::ios::app);
    file << line << "\n";
  }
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

void finish(Env& env, uint64_t bound = 40000) {
  env.drain(bound);
  say("drained: %zu cells delivered", env.deliveries.size());
  env.check_drop_counters();
  say("drop counters agree");
}

TrafficConfig traffic(Pattern pattern, double load, bool all_classes) {
  TrafficConfig config;
  config.pattern = pattern;
  config.load = load;
  if (all_classes) config.class_weight = {1, 1, 1, 1};
  return config;
}

int slots_or(const Env& env, int value) { return env.options.slots > 0 ? env.options.slots : value; }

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
  int output = 8;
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

// Fill output 10's egress with class 0 cells, then pause class 0 there
void hold_class0(Env& env, int output) {
  env.watchdog_cycles = 0;
  env.tready_force[output] = 0;
  for (int i = 0; i < 8; ++i) {
    for (int n = 0; n < 12; ++n) env.send(i, output, 0);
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
  int output = 10;
  hold_class0(env, output);
  size_t before = env.deliveries.size();
  for (int n = 0; n < 20; ++n) env.send(9, output, 1);
  env.run_until(
      [&] {
        int flowing = 0;
        for (size_t k = before; k < env.deliveries.size(); ++k) flowing += env.deliveries[k].input == 9;
        return flowing == 20;
      },
      3000, "class 1 to flow beside the paused class 0");
  int class0 = 0;
  for (const auto& delivery : env.deliveries) class0 += delivery.input < 8;
  env.check(class0 <= 2, "paused class 0 delivered " + std::to_string(class0) + " cells");
  say("class 1 delivered 20 cells, paused class 0 sent %d already started", class0);
  env.egress_xoff[output] = 0;
  finish(env);
}

void test_reserve_raise(Env& env) {
  env.reset();
  int output = 10;
  hold_class0(env, output);
  env.check(!env.apb_write(reg::kCreditReserve, 0x10101010), "CREDIT_RESERVE write failed");
  env.commit();
  for (int n = 0; n < 24; ++n) env.send(9 + n % 3, output, 1 + n % 3);
  env.run(1500);
  env.egress_xoff[output] = 0;
  finish(env);
}

void test_threshold_rewrite(Env& env) {
  env.reset();
  env.start_traffic(traffic(Pattern::kUniform, 0.7, true), env.options.seed);
  env.run(400);
  for (int round = 0; round < 12; ++round) {
    int count = pick(env, 1, 4);
    int base = pick(env, 1, 3);
    env.run_to_phase(pick(env, 0, 7));
    env.apb_write(reg::kThreshCount, count);
    for (int k = 0; k < 4; ++k) env.apb_write(reg::kThresh0 + 4 * k, base + k * pick(env, 1, 3));
    env.apb_write(reg::kCaps, pick(env, 1, 4) | (pick(env, 2, 8) << 8));
    env.run_to_phase(pick(env, 0, 7));
    env.check(!env.apb_write(reg::kCtrl, 1), "commit write failed");
    env.run(pick(env, 20, 120));
  }
  finish(env);
}

struct RegisterReset {
  uint16_t addr;
  uint32_t value;
};

void test_apb_registers(Env& env) {
  env.reset();

  // Access in the first cycle after reset
  env.check(env.cycle() == -1, "reset did not end where expected");
  env.check(env.apb_read(reg::kId) == 0x454D4201, "ID read in the first cycle after reset");

  // Reset values, shadow and active
  uint32_t build = static_cast<uint32_t>(env.num_ports) | (256u << 16);
  const RegisterReset resets[] = {
      {reg::kId, 0x454D4201},   {reg::kBuild, build},      {reg::kCtrl, 0},          {0x100, 2},
      {0x104, 1},               {0x108, 2},                {0x10C, 4},               {0x110, 8},
      {reg::kCaps, 0x0804},     {reg::kAdmitShift, 0x3333}, {reg::kCreditReserve, 0x08080808},
      {reg::kXoffLevel, 512},   {reg::kXonLevel, 384}};
  for (const auto& entry : resets) {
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
  const RegisterReset masks[] = {{0x100, 0x7},       {0x104, 0x7FF},        {reg::kCaps, 0x0F0F},
                                 {reg::kAdmitShift, 0xFFFF}, {reg::kCreditReserve, 0x7F7F7F7F},
                                 {reg::kXoffLevel, 0x7FF}};
  for (const auto& entry : masks) {
    env.check(!env.apb_write(entry.addr, 0xFFFFFFFF), "write error at a read-write register");
    env.check(env.apb_read(entry.addr) == entry.value, "field mask of " + std::to_string(entry.addr));
  }

  // Write strobes select bytes
  env.apb_write(reg::kXoffLevel, 0x000, 0x2);
  env.check(env.apb_read(reg::kXoffLevel) == 0x0FF, "strobe 0x2 did not clear byte 1 only");
  env.apb_write(reg::kCreditReserve, 0x01020304, 0x5);
  env.check(env.apb_read(reg::kCreditReserve) == 0x7F027F04, "strobe 0x5 wrote other bytes");

  // Put sane values back in the shadow set
  for (const auto& entry : resets) {
    if (entry.addr >= 0x100) env.apb_write(entry.addr, entry.value);
  }
  env.check(env.apb_read(0x204) == 1, "active THRESH0 changed before any commit");

  // Commit at phases 3 and 7 and watch the active copy change at the slot boundary
  const int values[3] = {5, 6, 7};
  const int phases[3] = {3, 7, 0};
  for (int k = 0; k < 3; ++k) {
    uint32_t old_value = env.apb_read(0x204);
    env.apb_write(reg::kThresh0, values[k]);
    env.check(env.apb_read(reg::kThresh0) == static_cast<uint32_t>(values[k]), "shadow THRESH0 readback");
    env.check(env.apb_read(0x204) == old_value, "active THRESH0 changed on a shadow write");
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
    env.check(env.apb_read(reg::kCtrl) == 0, "COMMIT still pending after the copy");
    say("commit completing at phase %d applied at the end of cycle %lld", phases[k], static_cast<long long>(copy));
  }

  // Errors: unmapped addresses and read-only registers
  const uint16_t unmapped[] = {0x010, 0x0FC, 0x128, 0x1FC, 0x228, 0x300, 0x41C, 0x43C, 0xFFC};
  for (uint16_t addr : unmapped) {
    bool error = false;
    env.apb_read(addr, &error);
    env.check(error, "no pslverr on read of unmapped " + std::to_string(addr));
    env.check(env.apb_write(addr, 0x1234), "no pslverr on write of unmapped " + std::to_string(addr));
  }
  const uint16_t read_only[] = {reg::kId, reg::kBuild, reg::kSlot, 0x200, 0x204, 0x21C, 0x400, 0x40C};
  for (uint16_t addr : read_only) {
    bool error = false;
    uint32_t before = env.apb_read(addr);
    env.check(env.apb_write(addr, ~before), "no pslverr on write of read-only " + std::to_string(addr));
    uint32_t after = env.apb_read(addr, &error);
    env.check(!error, "read error at a read-only register");
    if (addr != reg::kSlot) env.check(after == before, "write changed read-only " + std::to_string(addr));
  }
  say("pslverr on unmapped and read-only registers");

  // Restore the lowest threshold so that a lone cell is requested again
  env.apb_write(reg::kThresh0, 1);
  env.commit();
  env.send(0, 1, 0);
  finish(env);
}

void test_reset_under_load(Env& env) {
  env.reset();
  env.start_traffic(traffic(Pattern::kUniform, 1.0, true), env.options.seed);
  env.run(8 * 200 + pick(env, 0, 7));
  say("asserting reset with %zu cells outstanding", env.outstanding());
  for (int p = 0; p < env.num_ports; ++p) env.send(p, (p + 3) % env.num_ports, p % 4);
  bool all_ready = false;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (env.cycle() != 0) return;
    all_ready = true;
    for (int p = 0; p < env.num_ports; ++p) all_ready = all_ready && out.port[p].s_tready;
  };
  env.reset(3);
  env.check(env.apb_read(reg::kId) == 0x454D4201, "ID read in the first cycle after reset");
  env.check(all_ready, "a port did not accept a beat in the first cycle after reset");
  say("every port ready and APB served in the first cycle after reset");
  env.run(8 * 200);
  finish(env);
}

void test_power_up_reset(Env& env) {
  env.reset();
  env.check(env.apb_read(reg::kId) == 0x454D4201, "ID read in the first cycle after reset");
  for (int p = 0; p < env.num_ports; ++p) env.send(p, (p + 1) % env.num_ports, p % 4);
  finish(env);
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
  say("%llu matched pairs moved nothing", static_cast<unsigned long long>(env.zero_count_matches));
}

// Target measurements

struct Window {
  uint64_t start_cycle;
  uint64_t end_cycle;
};

Window measure(Env& env, Pattern pattern, double load) {
  int warmup = env.options.warmup >= 0 ? env.options.warmup : 2000;
  int slots = slots_or(env, 20000);
  env.reset();
  env.watchdog_cycles = 200000;
  env.progress = false;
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

  std::string tag = std::string(pattern_name(pattern)) + " " + std::to_string(static_cast<int>(load * 100 + 0.5)) + "%";
  double ratio = offered ? static_cast<double>(delivered) / offered : 0.0;
  char text[128];
  std::snprintf(text, sizeof text, "%.4f (%llu of %llu), %llu admission drops", ratio,
                static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(offered),
                static_cast<unsigned long long>(drops));
  if (load > 0.9) {
    report_target(env, "delivered/offered, " + tag, text, "at least 0.99, no admission drops",
                  ratio >= kThroughputRequirement && drops == 0);
  } else {
    say("delivered/offered, %s: %s", tag.c_str(), text);
  }
  std::snprintf(text, sizeof text, "%llu matchings in %d slots", static_cast<unsigned long long>(pulses), slots);
  report_target(env, "matching every slot, " + tag, text, "one per slot", pulses == static_cast<uint64_t>(slots));
  return window;
}

void target_throughput(Env& env, Pattern pattern) {
  measure(env, pattern, env.options.load > 0 ? env.options.load : 0.95);
  finish(env, 400000);
}

void target_latency(Env& env) {
  double load = env.options.load > 0 ? env.options.load : 0.80;
  Window window = measure(env, Pattern::kUniform, load);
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
  report_target(env, "mean latency ratio, uniform " + std::to_string(static_cast<int>(load * 100 + 0.5)) + "%", text,
                "at most 1.5", ratio <= kLatencyRatioRequirement);
  double queue_ratio = ideal_queue > 0 ? core_queue / ideal_queue : 0.0;
  say("queueing delay ratio (for information): %.3f (core %.2f, ideal %.2f cycles)", queue_ratio, core_queue / cells,
      ideal_queue / cells);
  if (!env.options.targets_out.empty()) {
    std::ofstream file(env.options.targets_out, std::ios::app);
    char line[160];
    std::snprintf(line, sizeof line, "INFO queueing delay ratio, uniform 80%%: %.3f (core %.2f, ideal %.2f cycles)\n",
                  queue_ratio, core_queue / cells, ideal_queue / cells);
    file << line;
  }
}

struct TestEntry {
  const char* name;
  void (*run)(Env&);
};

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
    {"threshold_rewrite", test_threshold_rewrite},
    {"apb_registers", test_apb_registers},
    {"reset_under_load", test_reset_under_load},
    {"power_up_reset", test_power_up_reset},
    {"random_uniform_moderate", [](Env& env) { random_run(env, Pattern::kUniform, 0.5, 0.05, 0.05); }},
    {"random_uniform_full", [](Env& env) { random_run(env, Pattern::kUniform, 1.0, 0.0, 0.1); }},
    {"random_nonuniform", [](Env& env) { random_run(env, Pattern::kNonuniform, 0.9, 0.05, 0.05); }},
    {"random_bursty", [](Env& env) { random_run(env, Pattern::kBursty, 0.9, 0.05, 0.1); }},
    {"target_uniform", [](Env& env) { target_throughput(env, Pattern::kUniform); }},
    {"target_nonuniform", [](Env& env) { target_throughput(env, Pattern::kNonuniform); }},
    {"target_bursty", [](Env& env) { target_throughput(env, Pattern::kBursty); }},
    {"target_latency", target_latency},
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
  if (!entry) {
    std::fprintf(stderr, "unknown test '%s', try --list\n", options.test.c_str());
    return 2;
  }

  options.check_power_up = entry->name == std::string("power_up_reset");
  std::printf("%s: seed %llu, %d ports, %s\n", entry->name, static_cast<unsigned long long>(options.seed),
              options.num_ports, options.model_only ? "model only" : "RTL against the model");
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
