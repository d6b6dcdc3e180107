// Port toggle and credit turn coverage

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "emb_model.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace tb {

// Counts both transitions of every bit of the core's ports and adds them to the context's
// coverage data as toggle points. Verilator's own toggle coverage would instrument every
// signal of the core, so the ports are sampled here instead, after each evaluation.
class PortToggles {
 public:
  template <typename T>
  void add(VerilatedContext* context, const std::string& name, const T& signal, int width) {
    // Drop every count made before the first reset, because random initial state is not the
    // core's. The first port is added once the harness has asserted reset.
    if (signals_.empty()) context->coveragep()->zero();

    Signal entry;
    entry.name = name;
    entry.width = width;
    entry.words = (width + 31) / 32;
    if constexpr (std::is_integral_v<T>) {
      entry.read = [&signal](std::vector<uint32_t>& out) {
        const uint64_t value = static_cast<uint64_t>(signal);
        out[0] = static_cast<uint32_t>(value);
        if (out.size() > 1) out[1] = static_cast<uint32_t>(value >> 32);
      };
    } else {
      entry.read = [&signal](std::vector<uint32_t>& out) {
        for (size_t w = 0; w < out.size(); ++w) out[w] = signal[w];
      };
    }
    entry.previous.assign(static_cast<size_t>(entry.words), 0);
    entry.current.assign(static_cast<size_t>(entry.words), 0);
    entry.rise = std::make_unique<uint32_t[]>(static_cast<size_t>(width));
    entry.fall = std::make_unique<uint32_t[]>(static_cast<size_t>(width));
    for (int b = 0; b < width; ++b) {
      entry.rise[b] = 0;
      entry.fall[b] = 0;
    }
    signals_.push_back(std::move(entry));
    Signal& added = signals_.back();

    // Register one point per bit and direction, named as Verilator names its toggle points
    for (int b = 0; b < width; ++b) {
      const std::string bit = width > 1 ? name + "[" + std::to_string(b) + "]" : name;
      const std::string rise = bit + ":0->1";
      const std::string fall = bit + ":1->0";
      insert(context, &added.rise[b], rise);
      insert(context, &added.fall[b], fall);
    }
  }

  // Compare every port with its value at the last sample
  void sample() {
    for (auto& entry : signals_) {
      entry.read(entry.current);
      if (!started_) {
        entry.previous = entry.current;
        continue;
      }
      for (int w = 0; w < entry.words; ++w) {
        uint32_t changed = entry.current[w] ^ entry.previous[w];
        while (changed) {
          const int bit = __builtin_ctz(changed);
          changed &= changed - 1;
          const int index = 32 * w + bit;
          if (index >= entry.width) break;
          if ((entry.current[w] >> bit) & 1) {
            ++entry.rise[index];
          } else {
            ++entry.fall[index];
          }
        }
        entry.previous[w] = entry.current[w];
      }
    }
    started_ = true;
  }

 private:
  static void insert(VerilatedContext* context, uint32_t* counter, const std::string& comment) {
    VerilatedCovContext* coverage = context->coveragep();
    coverage->_inserti(counter);
    coverage->_insertf("rtl/emb_cioq.sv", 1);
    coverage->_insertp("hier", "TOP.emb_cioq", "page", "v_toggle/emb_cioq", "comment", comment.c_str());
  }

  struct Signal {
    std::string name;
    int width = 0;
    int words = 0;
    std::function<void(std::vector<uint32_t>&)> read;
    std::vector<uint32_t> previous;
    std::vector<uint32_t> current;
    std::unique_ptr<uint32_t[]> rise;
    std::unique_ptr<uint32_t[]> fall;
  };
  std::vector<Signal> signals_;
  bool started_ = false;
};

// Functional coverage of the credit turn, written as the covergroup cg_credit_turn so that the
// report reads it beside the covergroups of dv/coverage/emb_cov.sv. The events come from the
// reference model, which the core has matched in every cycle and every issued matching.
class TurnPoints {
 public:
  void add(VerilatedContext* context) {
    insert(context, &counts_[0], "turn_passed");
    insert(context, &counts_[1], "turn_passed_after_flush");
    insert(context, &counts_[2], "last_credit_withheld");
    insert(context, &counts_[3], "owner_took_last_credit");
    insert(context, &counts_[4], "multicast_took_last_credit");
    insert(context, &counts_[5], "pool_turn_passed");
    insert(context, &counts_[6], "turn_left_owner_paused");
    insert(context, &counts_[7], "turn_passed_owner_held");
    insert(context, &counts_[8], "other_class_took_owner_class_out");
    insert(context, &counts_[9], "other_class_withheld");
    insert(context, &counts_[10], "same_class_withheld_in_owner_bank");
    insert(context, &counts_[11], "other_bank_taken_during_turn");
  }

  void sample(const emb::TurnEvents& events) {
    counts_[0] += static_cast<uint32_t>(events.passed);
    counts_[1] += static_cast<uint32_t>(events.passed_after_flush);
    counts_[2] += static_cast<uint32_t>(events.withheld);
    counts_[3] += static_cast<uint32_t>(events.owner_last_credit);
    counts_[4] += static_cast<uint32_t>(events.mcast_last_credit);
    counts_[5] += static_cast<uint32_t>(events.pool_passed);
    counts_[6] += static_cast<uint32_t>(events.left_paused);
    counts_[7] += static_cast<uint32_t>(events.passed_held);
    counts_[8] += static_cast<uint32_t>(events.other_class_no_owner_credit);
    counts_[9] += static_cast<uint32_t>(events.withheld_other_class);
    counts_[10] += static_cast<uint32_t>(events.withheld_head_bank);
    counts_[11] += static_cast<uint32_t>(events.other_bank_take);
  }

 private:
  static void insert(VerilatedContext* context, uint32_t* counter, const std::string& bin) {
    VerilatedCovContext* coverage = context->coveragep();
    const std::string hier = "cg_credit_turn.cp_event." + bin;
    coverage->_inserti(counter);
    coverage->_insertf("dv/top/tb_coverage.h", 1);
    coverage->_insertp("type", "covergroup", "page", "v_covergroup/cg_credit_turn", "bin", bin.c_str(), "hier",
                       hier.c_str());
  }

  std::array<uint32_t, 12> counts_{};
};

}  // namespace tb
