// Top-level tests that close coverage

#include <cstdio>
#include <string>
#include <vector>

#include "tb_tests_cov.h"

#include "tb_env.h"

namespace tb {

namespace {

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
  say("every class paused at every output with three cells per class and input");

  // Release and raise the pause of one output in every phase, both edges
  for (int phase = 0; phase < 8; ++phase) {
    env.run_to_phase(phase);
    env.egress_xoff[phase % ports] = 0;
    env.run(1);
    env.run_to_phase(phase);
    env.egress_xoff[phase % ports] = 0xF;
    env.run(1);
  }
  say("pauses raised and released in every phase");

  // Release every class, one output and class at a time
  for (int port = 0; port < ports; ++port) {
    for (int cls = 0; cls < emb::kClasses; ++cls) {
      env.egress_xoff[port] = static_cast<uint8_t>(env.egress_xoff[port] & ~(1 << cls));
      env.run(3);
    }
  }
  finish(env, 60000);

  // With both levels at 1 one allocated cell raises the ingress pause, and a framing error releases
  // it at the cell's end. Gaps spread both edges over the phases.
  write_and_commit(env, {{reg::kXoffLevel, 1}, {reg::kXonLevel, 1}});
  env.gap_probability = 0.4;
  env.gap_max = 7;
  for (int round = 0; round < 8; ++round) {
    for (int input = 0; input < ports; ++input) {
      env.send(input, (input + 1) % ports, round % emb::kClasses, CellKind::kShort, 2 + (round + input) % 6);
    }
  }
  env.run_until([&] { return env.ingress_idle(); }, 20000, "the framing errors to be sent");
  env.run(40);
  env.gap_probability = 0.0;
  say("ingress pauses raised and released by cells with framing errors");
  finish(env, 60000);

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
    finish(env, 60000);
    say("%llu cells delivered with tuser", static_cast<unsigned long long>(env.tuser_cells));
    env.check(env.tuser_cells == static_cast<uint64_t>(ports), "expected one tuser cell per output");
  }
}

// Every pointer at its reset value and a request from every input to every output in one band,
// so that each iteration of the first run matches one more pair
void test_cov_engine_iterations(Env& env) {
  const int ports = env.num_ports;
  for (int band = 1; band <= 4; ++band) {
    env.reset();
    write_and_commit(env, {{reg::kThreshCount, static_cast<uint32_t>(band)},
                           {reg::kThresh0, 1},
                           {reg::kThresh0 + 4, 2},
                           {reg::kThresh0 + 8, 3},
                           {reg::kThresh0 + 12, 4},
                           {reg::kAgeLimit, 1023},
                           {reg::kCaps, 0x0808}});

    // Fill every queue of class 0 behind a pause, so that no run sees a request
    for (int port = 0; port < ports; ++port) env.egress_xoff[port] = 1;
    for (int round = 0; round < band; ++round) {
      for (int output = 0; output < ports; ++output) {
        for (int input = 0; input < ports; ++input) env.send(input, output, 0);
      }
    }
    env.run_until([&] { return env.ingress_idle(); }, 200000, "every queue to be filled");
    env.run(8 * 8);
    for (int port = 0; port < ports; ++port) env.egress_xoff[port] = 0;
    env.run(8 * 4);
    say("band %d: %d cells in every queue released at once", band, band);
    env.drain(200000);
    env.check_drop_counters();
  }

  // In band 5 the first iteration searches from the run's diagonal d, which would match every
  // pair of a full request matrix at once. Input i requests output j only when i < (j - d) mod
  // N, so every output grants input 0 in that iteration, and the stored pointers, still at 0,
  // then match one more input per iteration.
  env.reset();
  write_and_commit(env, {{reg::kThreshCount, 1}, {reg::kAgeLimit, 1}, {reg::kCaps, 0x0808}});
  const int diagonal = 5 % ports;
  for (int port = 0; port < ports; ++port) env.egress_xoff[port] = 1;
  for (int output = 0; output < ports; ++output) {
    const int offset = (output - diagonal + ports) % ports;
    for (int input = 0; input < offset; ++input) env.send(input, output, 0);
  }
  env.run_until([&] { return env.ingress_idle(); }, 200000, "the staircase to be filled");
  env.run(8 * 4);

  // Release in phase 0 of slot m, so that the engine of slot m + 1 (d = m + 1) sees the requests
  // first
  for (;;) {
    env.run_to_phase(0);
    if (((env.cycle() + 1) / 8 + 1) % ports == diagonal) break;
    env.step();
  }
  int first_input = -1;
  int first_output = -1;
  int pairs = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid || first_input >= 0) return;
    for (int input = 0; input < ports; ++input) {
      if (!out.issue[input].matched) continue;
      ++pairs;
      if (first_input < 0 || input < first_input) {
        first_input = input;
        first_output = out.issue[input].output;
      }
    }
  };
  for (int port = 0; port < ports; ++port) env.egress_xoff[port] = 0;
  env.run(8 * 4);
  env.on_cycle = nullptr;
  say("band 5: the first matching after the release pairs input %d with output %d, %d pairs", first_input,
       first_output, pairs);
  env.check(first_input == 0 && first_output == (diagonal + 1) % ports,
            "the first band-5 run did not see the staircase on its diagonal");
  env.drain(200000);
  env.check_drop_counters();
  say("%zu cells delivered", env.deliveries.size());
}

// Free-list words in error at the first and the last port. Every word of a list is written once
// before it is flipped, because a word never written is never read.
void test_cov_free_list_positions(Env& env) {
  env.reset();
  env.check(env.options.ecc_en, "this test needs a build with ECC_EN set");
  const int ports = env.num_ports;
  const int ends[] = {0, ports - 1};

  for (int input : ends) {
    // Send cells in pairs to one queue, so that both banks take their share
    for (int n = 0; n < 2 * kInputBankCells + 64; ++n) env.send(input, (n / 2) % ports, (n / 2) % emb::kClasses);
    env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 60000, "the fill traffic to drain");

    // One flipped bit in every word of the bank 0 list, read by the next allocation from bank 0
    for (int position = 0; position < kInputBankCells; ++position) {
      env.check(env.inject_free_error(input, 0, position, {0}), "cannot flip an input free-list word");
    }
    uint64_t probe = env.send(input, (input + 1) % ports, 1);
    env.run_until([&] { return !env.expected.count(probe); }, 4000, "the probe cell to leave");
    env.settle_unplaced_errors();
    say("input %d: corrected free-list words", input);

    // Two flipped bits in every word of the bank 1 list flush the input at the next allocation from
    // bank 1, the second cell of a queue. The model-only build cannot place that read.
    if (!env.options.model_only) {
      for (int position = 0; position < kInputBankCells; ++position) {
        env.check(env.inject_free_error(input, 1, position, {0, 1}), "cannot flip an input free-list word");
      }
      const size_t before = env.flushes.size();
      env.send(input, (input + 2) % ports, 2);
      env.send(input, (input + 2) % ports, 2);
      env.run(8 * 30);
      env.check(env.flushes.size() > before, "no flush from the bank 1 free list of input " + std::to_string(input));
      say("input %d: uncorrectable free-list word flushed the input", input);
    }
  }

  // Egress free lists
  for (int output : ends) {
    const int fill = 3 * kEgressBankCells;
    for (int n = 0; n < fill; ++n) env.send((output + 1 + n % 6) % ports, output, n % emb::kClasses);
    env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 60000, "the fill traffic to drain");
    for (int position = 0; position < kEgressBankCells; ++position) {
      env.check(env.inject_egress_free_error(output, 0, position, {0}), "cannot flip an egress free-list word");
    }
    uint64_t probe = env.send((output + 1) % ports, output, 1);
    env.run_until([&] { return !env.expected.count(probe); }, 4000, "the probe cell to leave");
    env.settle_unplaced_errors();
    say("output %d: corrected egress free-list words", output);

    // Two flipped bits in every word of the bank 1 list flush the output at the next arrival in
    // bank 1. Cells go in pairs to one queue, so that every bank 1 word is written first. The
    // model-only build cannot place that read.
    if (!env.options.model_only) {
      for (int n = 0; n < 2 * fill; ++n) env.send((output + 1 + (n / 2) % 6) % ports, output, (n / 2) % emb::kClasses);
      env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 60000, "the paired cells to drain");
      for (int position = 0; position < kEgressBankCells; ++position) {
        env.check(env.inject_egress_free_error(output, 1, position, {0, 1}), "cannot flip an egress free-list word");
      }
      const size_t flushes = env.output_flushes.size();
      const int input = (output + 1) % ports;
      env.send(input, output, 2);
      env.send(input, output, 2);
      env.run_until([&] { return env.output_flushes.size() > flushes; }, 4000,
                    "the flush of output " + std::to_string(output));
      env.check(env.output_flushes.back().first == output, "a flush started at another output");
      env.run(8 * 30);
      say("output %d: uncorrectable egress free-list word flushed the output", output);
    }
  }
  finish(env, 60000);
}

// Caps, threshold counts and quanta outside their range, which the commit limits
void test_cov_config_limits(Env& env) {
  env.reset();
  TrafficConfig config;
  config.load = 0.8;
  config.class_weight = {1, 1, 1, 1};
  env.start_traffic(config, env.options.seed);
  const uint32_t settings[][2] = {{0x0000, 0}, {0x0F0F, 7}, {0x0900, 5}, {0x000C, 0}};
  for (const auto& setting : settings) {
    write_and_commit(env, {{reg::kCaps, setting[0]}, {reg::kThreshCount, setting[1]}});
    env.run(8 * 100);
    say("caps 0x%04x, threshold count %u: %zu delivered", setting[0], setting[1], env.deliveries.size());
  }

  // Quanta of 0 act as 1, here with every class in the deficit round robin group
  write_and_commit(env, {{reg::kQuantum, 0}, {reg::kEgressMode, 0}});
  env.run(8 * 100);
  say("quanta of 0 committed: %zu delivered", env.deliveries.size());
  env.stop_traffic();

  // Address bit 0 is set only by an unaligned access, which is unmapped
  bool error = false;
  env.apb_read(0x005, &error);
  env.check(error, "an unaligned read completed without pslverr_o");
  finish(env, 60000);
}

// Framing errors beside transfers of the same input once its fill counters are spent, so that a
// release and a read free meet and the next allocation takes the cell held aside
void test_cov_free_list_skid(Env& env) {
  env.reset();
  const int ports = env.num_ports;
  const int input = 1;
  for (int n = 0; n < 2 * kInputBankCells + 64; ++n) env.send(input, (n / 2) % ports, 0);
  env.run_until([&] { return env.outstanding() == 0 && env.ingress_idle(); }, 60000, "the fill traffic to drain");
  say("every cell of both banks of input %d used once", input);

  env.gap_probability = 0.2;
  env.gap_max = 3;
  for (int n = 0; n < 1200; ++n) {
    const int output = (input + 1 + n % 3) % ports;
    if (n % 4 == 3) {
      env.send(input, output, 1, CellKind::kShort, 2 + n % 6);
    } else {
      env.send(input, output, n % emb::kClasses);
    }
  }
  env.run_until([&] { return env.ingress_idle(); }, 200000, "the mixed cells to be sent");
  env.gap_probability = 0.0;
  finish(env, 60000);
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
  say("48 commits written at spread cycles");
  env.stop_traffic();
  finish(env, 60000);
}

// Four threshold bands, promotion and several caps under full load
void test_cov_bands_iterations(Env& env) {
  env.reset();
  write_and_commit(env, {{reg::kThreshCount, 4},
                         {reg::kThresh0, 1},
                         {reg::kThresh0 + 4, 2},
                         {reg::kThresh0 + 8, 3},
                         {reg::kThresh0 + 12, 4}});

  // Sections of age limit, caps, load and traffic model: promotion fills the top band, a long age
  // limit leaves the threshold bands to run first, and small band caps push the lower bands to
  // later iterations
  struct Section {
    uint32_t age_limit;
    uint32_t caps;
    double load;
    Pattern pattern;
  };
  const Section sections[] = {
      {6, 0x0801, 1.0, Pattern::kUniform},     {6, 0x0802, 1.0, Pattern::kUniform},
      {6, 0x0808, 1.0, Pattern::kUniform},     {1023, 0x0801, 1.0, Pattern::kUniform},
      {1023, 0x0802, 1.0, Pattern::kBursty},   {1023, 0x0808, 0.7, Pattern::kUniform},
      {1023, 0x0801, 0.5, Pattern::kUniform},  {3, 0x0802, 0.9, Pattern::kBursty},
      {1023, 0x0604, 0.9, Pattern::kNonuniform},
  };
  int index = 0;
  for (const Section& section : sections) {
    write_and_commit(env, {{reg::kAgeLimit, section.age_limit}, {reg::kCaps, section.caps}});
    TrafficConfig config;
    config.pattern = section.pattern;
    config.load = section.load;
    config.class_weight = {1, 1, 1, 1};
    env.start_traffic(config, env.options.seed + static_cast<uint64_t>(index++));
    env.run(8 * 200);
    say("age limit %u, caps 0x%04x, load %.1f: %zu delivered, %zu outstanding", section.age_limit, section.caps,
         section.load, env.deliveries.size(), env.outstanding());
  }
  env.stop_traffic();
  finish(env, 200000);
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
    say("fanout %d with %d outputs paused at first", fanout, paused);
  }

  // Every output of the build
  if (ports <= 32) {
    const uint32_t all = ports == 32 ? 0xFFFFFFFFu : ((1u << ports) - 1);
    env.send_multicast(input, all, cls);
    env.send_multicast(input, all, cls);
  }
  finish(env, 60000);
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
      say("input %d: %d flipped bits in an input row", input, flips);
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
      say("output %d: %d flipped bits in an egress row", output, flips);
    }
  }

  // Input link memories: the head's entry names the third cell of the queue and is read at its pop.
  // Two flipped bits flush the input.
  for (int input : positions) {
    const int output = (input + 3) % ports;
    for (int flips = 1; flips <= 2; ++flips) {
      env.egress_xoff[output] = static_cast<uint8_t>(1 << cls);
      std::vector<uint64_t> ids;
      for (int k = 0; k < 3; ++k) ids.push_back(env.send(input, output, cls));
      wait_linked(env, ids);
      std::vector<int> bits = flips == 1 ? std::vector<int>{kLinkBits} : std::vector<int>{0, 2};
      env.check(env.inject_link_error(ids[0], bits), "cannot flip the link entry of the held head");

      // Keep cells arriving back to back, so that a header is checked during the flush
      if (flips == 2) {
        env.run_to_phase(2);
        for (int k = 0; k < 6; ++k) env.send(input, (input + 5) % ports, 0);
      }
      env.egress_xoff[output] = 0;
      env.run(8 * 20);
      say("input %d: %d flipped bits in a link entry, %zu flushes so far", input, flips, env.flushes.size());
    }
  }

  // Fanout RAMs: flip the bitmap between allocation and linking, with the ingress idle so that
  // the cell ends seven cycles after it starts
  if (env.options.mcast_en) {
    for (int input : positions) {
      const uint32_t bitmap = (1u << ((input + 1) % ports)) | (1u << ((input + 2) % ports));
      for (int flips = 1; flips <= 2; ++flips) {
        env.run_until([&] { return env.ingress_idle(); }, 4000, "the ingress drivers to empty");
        const int64_t start = env.cycle() + 1;
        const uint64_t id = env.send_multicast(input, bitmap, cls);
        while (env.cycle() < start + 7) env.step();
        env.check(env.expected.at(id).last_beat_cycle == static_cast<uint64_t>(start + 7),
                  "the multicast cell did not end in the cycle planned");
        std::vector<int> bits = flips == 1 ? std::vector<int>{1} : std::vector<int>{1, 3};
        env.check(env.inject_fanout_error(id, bits), "cannot flip the bitmap of the multicast cell");
        env.run(8 * 20);
        say("input %d: %d flipped bits in a bitmap word", input, flips);
      }
    }
  }

  // Egress link memory: the fourth of five held copies names the fifth and is read when it starts
  for (int output : positions) {
    const int input = (output + 4) % ports;
    env.tready_force[output] = 0;
    const uint64_t before = env.issue_count[input][output];
    std::vector<uint64_t> ids;
    for (int k = 0; k < 5; ++k) ids.push_back(env.send(input, output, cls));
    env.run_until([&] { return env.issue_count[input][output] >= before + 5; }, 4000, "five cells issued");
    env.run(40);
    env.check(env.inject_egress_link_error(ids[3], output, {0}), "cannot flip the egress link entry");
    env.tready_force[output] = -1;
    env.run(8 * 20);
    say("output %d: one flipped bit in an egress link entry", output);
  }

  // The same with two flipped bits, which flush the output when the fourth copy starts
  for (int output : positions) {
    const int input = (output + 4) % ports;
    env.tready_force[output] = 0;
    const uint64_t before = env.issue_count[input][output];
    std::vector<uint64_t> ids;
    for (int k = 0; k < 5; ++k) ids.push_back(env.send(input, output, cls));
    env.run_until([&] { return env.issue_count[input][output] >= before + 5; }, 4000, "five cells issued");
    env.run(40);
    env.check(env.inject_egress_link_error(ids[3], output, {0, 1}), "cannot flip the egress link entry");
    const size_t flushes = env.output_flushes.size();
    env.tready_force[output] = -1;
    env.run_until([&] { return env.output_flushes.size() > flushes; }, 400,
                  "the flush of output " + std::to_string(output));
    env.check(env.output_flushes.back().first == output, "a flush started at another output");
    env.run(8 * 20);
    say("output %d: two flipped bits in an egress link entry flushed the output in cycle %lld", output,
         static_cast<long long>(env.output_flushes.back().second));
  }
  finish(env, 60000);
}

// A pair matched while its class had one credit left in its head bank, and paused again before
// the issue, which reads the pause of the snapshot and so takes the last credit
void test_cov_pause_at_issue(Env& env) {
  env.reset();
  const int ports = env.num_ports;
  const int output = 3 % ports;
  const int cls = 1;
  const int target = (output + 1) % ports;

  // Hold the output and send cells of the class one at a time until 39 sit in its bank 0. The
  // class may hold its reserve of 8 and the shared pool of 32 there, so one credit is left.
  env.tready_force[output] = 0;
  int bank0 = 0;
  env.on_cycle = [&](const emb::CycleOut& out) {
    if (!out.issue_valid) return;
    for (int input = 0; input < ports; ++input) {
      const emb::Xfer& xfer = out.issue[input];
      if (!xfer.matched || xfer.output != output || xfer.cls != cls) continue;
      bank0 += (xfer.count >= 1 && xfer.head_bank == 0) + (xfer.count == 2 && xfer.head_bank == 1);
    }
  };
  for (int n = 0; bank0 < 39; ++n) {
    int input = n % ports;
    if (input == output || input == target) continue;
    const uint64_t before = env.issue_count[input][output];
    env.send(input, output, cls);
    env.run_until([&] { return env.issue_count[input][output] > before; }, 4000, "the cell to be issued");
    env.run(8 * 3);
  }
  env.on_cycle = nullptr;
  say("%d cells of class %d held in bank 0 of output %d", bank0, cls, output);
  env.check(bank0 == 39, "more than 39 cells went to bank 0");

  // Queue one more cell behind a pause, then lower the pause in phase 0 of slot m and raise it
  // again 12 cycles later, so that the run of slot m + 1 matches the pair and its issue comes
  // after the raise
  env.egress_xoff[output] = static_cast<uint8_t>(1 << cls);
  const uint64_t id = env.send(target, output, cls);
  wait_linked(env, {id});
  env.run(8 * 4);
  std::vector<int64_t> moves;
  env.on_cycle = [&](const emb::CycleOut& out) {
    const emb::Xfer& xfer = out.issue[target];
    if (out.issue_valid && xfer.matched && xfer.output == output && xfer.count > 0) moves.push_back(env.cycle() - 1);
  };
  env.run_to_phase(0);
  const int64_t release = env.cycle() + 1;
  env.egress_xoff[output] = 0;
  while (env.cycle() + 1 < release + 12) env.step();
  env.egress_xoff[output] = static_cast<uint8_t>(1 << cls);
  env.run(8 * 6);
  env.on_cycle = nullptr;
  env.check(moves.size() == 1, "the cell behind the pause was issued " + std::to_string(moves.size()) + " times");
  say("input %d sent its cell to output %d in cycle %lld, after the raise in cycle %lld", target, output,
      static_cast<long long>(moves[0]), static_cast<long long>(release + 12));
  env.check(moves[0] > release + 12, "the cell was issued before the pause was raised again");

  env.egress_xoff[output] = 0;
  env.tready_force[output] = -1;
  finish(env, 60000);
}

}  // namespace tb
