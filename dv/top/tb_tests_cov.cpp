// Top-level tests that close coverage

#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_tests_cov.h"

#include "tb_env.h"

namespace tb {

namespace {

void note(const char* format, ...) __attribute__((format(printf, 1, 2)));
void note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void drain_and_check(Env& env, uint64_t bound = 60000) {
  env.drain(bound);
  note("drained: %zu cells delivered", env.deliveries.size());
  env.check_drop_counters();
  note("drop counters agree");
}

void write_and_commit(Env& env, const std::vector<std::pair<uint16_t, uint32_t>>& writes) {
  for (const auto& [address, value] : writes) {
    env.check(!env.apb_write(address, value), "write of " + std::to_string(address) + " failed");
  }
  env.commit();
}

// Run until the stored cells have their last row written and are linked
void wait_linked(Env& env, const std::vector<uint64_t>& ids) {
  env.run_until(
      [&] {
        for (uint64_t id : ids) {
          auto it = env.expected.find(id);
          if (it == env.expected.end() || it->second.last_beat_cycle == 0) return false;
          if (env.cycle() < static_cast<int64_t>(it->second.last_beat_cycle) + 8) return false;
        }
        return true;
      },
      4000, "the cells to be stored");
}

}  // namespace

// Toggle every ingress pause, every egress pause bit and every egress tuser bit
void test_cov_port_toggles(Env& env) {
  env.reset();
  const int ports = env.num_ports;

  // Pause every class everywhere and fill each input's class occupancy past a low XOFF level
  write_and_commit(env, {{reg::kXoffLevel, 2}, {reg::kXonLevel, 1}});
  for (int port = 0; port < ports; ++port) env.egress_xoff[port] = 0xF;
  for (int round = 0; round < 3; ++round) {
    for (int input = 0; input < ports; ++input) {
      for (int cls = 0; cls < emb::kClasses; ++cls) env.send(input, (input + 1 + cls) % ports, cls);
    }
  }
  env.run_until(
      [&] { return env.ingress_idle(); }, 20000, "the paused cells to be received");
  env.run(40);
  note("every class paused at every output with three cells per class and input");

  // Release and raise the pause of one output in every phase, both edges
  for (int phase = 0; phase < 8; ++phase) {
    env.run_to_phase(phase);
    env.egress_xoff[phase % ports] = 0;
    env.run(1);
    env.run_to_phase(phase);
    env.egress_xoff[phase % ports] = 0xF;
    env.run(1);
  }
  note("pauses raised and released in every phase");

  // Release every class, one output and class at a time
  for (int port = 0; port < ports; ++port) {
    for (int cls = 0; cls < emb::kClasses; ++cls) {
      env.egress_xoff[port] = static_cast<uint8_t>(env.egress_xoff[port] & ~(1 << cls));
      env.run(3);
    }
  }
  drain_and_check(env);

  // One cell with an uncorrectable egress row at every output
  if (env.options.ecc_en) {
    for (int port = 0; port < ports; ++port) env.tready_force[port] = 0;
    std::vector<uint64_t> third(static_cast<size_t>(ports));
    for (int output = 0; output < ports; ++output) {
      const int input = (output + 3) % ports;
      for (int k = 0; k < 3; ++k) third[static_cast<size_t>(output)] = env.send(input, output, 2);
    }
    env.run_until(
        [&] {
          for (int output = 0; output < ports; ++output) {
            if (env.issue_count[(output + 3) % ports][output] < 3) return false;
          }
          return true;
        },
        8000, "three cells issued to every output");
    env.run(40);
    for (int output = 0; output < ports; ++output) {
      env.check(env.inject_egress_error(third[static_cast<size_t>(output)], output, output % 4, {5, 300}),
                "cannot flip a row of the third cell at output " + std::to_string(output));
    }
    for (int port = 0; port < ports; ++port) env.tready_force[port] = -1;
    drain_and_check(env);
    note("%llu cells delivered with tuser", static_cast<unsigned long long>(env.tuser_cells));
    env.check(env.tuser_cells == static_cast<uint64_t>(ports), "expected one tuser cell per output");
  }
}

// Commit writes that complete in every cycle of both engines' runs
void test_cov_commit_cycles(Env& env) {
  env.reset();
  TrafficConfig config;
  config.load = 0.5;
  config.class_weight = {1, 1, 1, 1};
  env.start_traffic(config, env.options.seed);
  for (int k = 0; k < 48; ++k) {
    env.run(static_cast<uint64_t>(1 + (k * 5) % 17));
    write_and_commit(env, {{static_cast<uint16_t>(reg::kThresh0 + 4 * (k % 2)), static_cast<uint32_t>(1 + k % 3)}});
  }
  note("48 commits written at spread cycles");
  env.stop_traffic();
  drain_and_check(env);
}

// Four threshold bands, promotion and several caps under full load
void test_cov_bands_iterations(Env& env) {
  env.reset();
  write_and_commit(env, {{reg::kThreshCount, 4},
                         {reg::kThresh0, 1},
                         {reg::kThresh0 + 4, 2},
                         {reg::kThresh0 + 8, 3},
                         {reg::kThresh0 + 12, 4},
                         {reg::kAgeLimit, 6}});
  TrafficConfig config;
  config.load = 1.0;
  config.class_weight = {1, 1, 1, 1};
  env.start_traffic(config, env.options.seed);
  const uint32_t caps[] = {0x0801, 0x0802, 0x0808, 0x0604};
  for (uint32_t value : caps) {
    write_and_commit(env, {{reg::kCaps, value}});
    env.run(8 * 300);
    note("caps 0x%04x: %zu delivered, %zu outstanding", value, env.deliveries.size(), env.outstanding());
  }
  env.stop_traffic();
  drain_and_check(env, 200000);
}

// Multicast copies of every size, with and without a residue, on both planes
void test_cov_mcast_fanout(Env& env) {
  env.reset();
  env.check(env.options.mcast_en, "this test needs a build with MCAST_EN set");
  const int ports = env.num_ports;
  const int cls = 1;
  const int input = 0;
  const int sizes[][2] = {{1, 0}, {2, 0}, {2, 1}, {4, 2}, {6, 3}, {8, 4}, {16, 6}, {16, 0}, {31, 13}, {31, 0}};
  for (const auto& size : sizes) {
    const int fanout = size[0];
    const int paused = size[1];
    if (fanout >= ports) continue;
    uint32_t bitmap = 0;
    for (int k = 0; k < fanout; ++k) bitmap |= 1u << (1 + k);

    // Pause the upper part of the bitmap so the first copies leave a residue
    for (int k = fanout - paused; k < fanout; ++k) env.egress_xoff[1 + k] = static_cast<uint8_t>(1 << cls);
    env.send_multicast(input, bitmap, cls);
    env.send_multicast(input, bitmap, cls);
    env.run(8 * 12);
    for (int k = 0; k < fanout; ++k) env.egress_xoff[1 + k] = 0;
    env.run(8 * 12);
    note("fanout %d with %d outputs paused at first", fanout, paused);
  }

  // Every output of the build
  if (ports <= 32) {
    const uint32_t all = ports == 32 ? 0xFFFFFFFFu : ((1u << ports) - 1);
    env.send_multicast(input, all, cls);
    env.send_multicast(input, all, cls);
  }
  drain_and_check(env);
}

// Corrected and uncorrectable rows at the first, a middle and the last port
void test_cov_memory_positions(Env& env) {
  env.reset();
  env.check(env.options.ecc_en, "this test needs a build with ECC_EN set");
  const int ports = env.num_ports;
  const int positions[] = {0, ports / 2, ports - 1};
  const int cls = 1;

  // Input cell banks: hold the cell with its class paused, flip, release
  for (int input : positions) {
    const int output = (input + 1) % ports;
    for (int flips = 1; flips <= 2; ++flips) {
      env.egress_xoff[output] = static_cast<uint8_t>(1 << cls);
      uint64_t id = env.send(input, output, cls);
      wait_linked(env, {id});
      std::vector<int> bits = flips == 1 ? std::vector<int>{7} : std::vector<int>{7, 200};
      env.check(env.inject_cell_error(id, 1, bits), "cannot flip a row of the held cell");
      env.egress_xoff[output] = 0;
      env.run(8 * 10);
      note("input %d: %d flipped bits in an input row", input, flips);
    }
  }

  // Egress cell banks: hold three cells behind a stopped egress, flip the third
  for (int output : positions) {
    const int input = (output + 2) % ports;
    for (int flips = 1; flips <= 2; ++flips) {
      env.tready_force[output] = 0;
      const uint64_t before = env.issue_count[input][output];
      uint64_t id = 0;
      for (int k = 0; k < 3; ++k) id = env.send(input, output, cls);
      env.run_until([&] { return env.issue_count[input][output] >= before + 3; }, 4000, "three cells issued");
      env.run(40);
      std::vector<int> bits = flips == 1 ? std::vector<int>{9} : std::vector<int>{9, 400};
      env.check(env.inject_egress_error(id, output, 2, bits), "cannot flip a row of the queued egress copy");
      env.tready_force[output] = -1;
      env.run(8 * 10);
      note("output %d: %d flipped bits in an egress row", output, flips);
    }
  }
  drain_and_check(env);
}

}  // namespace tb
