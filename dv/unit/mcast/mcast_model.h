// Multicast scheduling reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace mcast {

constexpr int kClasses = 4;

struct Cell {
  int bank = 0;
  uint32_t dest = 0;
};

// One input's grant from a multicast step
struct Grant {
  bool valid = false;
  int cls = 0;
  uint32_t outputs = 0;
};

// What the issue step reports for one input
struct Issued {
  bool valid = false;
  int cls = 0;
  int head_bank = 0;
  int plane = 0;
  bool last = false;
  uint32_t grant = 0;
  uint32_t dest = 0;

  bool operator==(const Issued& other) const {
    return valid == other.valid && cls == other.cls && head_bank == other.head_bank &&
           plane == other.plane && last == other.last && grant == other.grant && dest == other.dest;
  }
};

using PauseMask = std::vector<std::array<bool, kClasses>>;

// Pauses, output fences and credits seen in one cycle, indexed [output][class], [output] and
// [output][bank][class]. The pause mask holds the fence too.
struct Gates {
  PauseMask paused;
  std::vector<bool> fenced;
  std::vector<std::array<std::array<bool, kClasses>, 2>> can_take;

  bool open(int output, int bank, int cls) const {
    return !paused[output][cls] && can_take[output][bank][cls];
  }

  // An issue keeps the pauses of its step and adds the fence of its own cycle
  bool open_at_issue(int output, int bank, int cls, const PauseMask& step_paused) const {
    return !step_paused[output][cls] && !fenced[output] && can_take[output][bank][cls];
  }
};

class Model {
 public:
  explicit Model(int ports) : ports_(ports) { reset(); }

  void reset() {
    queues_.assign(ports_, std::vector<std::deque<Cell>>(kClasses));
    residue_.assign(ports_, std::vector<uint32_t>(kClasses, 0));
    pointer_.assign(ports_, 0);
    steps_.clear();
    step_paused_.clear();
  }

  // A cell linked at the end of the current cycle
  void link(int input, int cls, const Cell& cell) {
    auto& queue = queues_[input][cls];
    if (queue.empty()) residue_[input][cls] = cell.dest;
    queue.push_back(cell);
  }

  // The first flush cycle of an input ends: its committed heads and residues are gone
  void flush(int input) {
    for (int c = 0; c < kClasses; c++) {
      queues_[input][c].clear();
      residue_[input][c] = 0;
    }
  }

  // The step for the engine of slot `slot`, run on this cycle's state. A flushing input
  // shows no cell.
  void step(int64_t slot, const Gates& gates, const std::vector<bool>& flushing,
            uint32_t* taken_inputs, uint32_t* taken_outputs) {
    std::vector<uint32_t> offer(ports_, 0);
    std::vector<int> offer_cls(ports_, 0);
    for (int i = 0; i < ports_; i++) {
      if (flushing[i]) continue;
      for (int c = kClasses - 1; c >= 0; c--) {
        uint32_t request = speculative_request(i, c, gates);
        if (request != 0) {
          offer[i] = request;
          offer_cls[i] = c;
          break;
        }
      }
    }

    std::vector<Grant> grants(ports_);
    *taken_inputs = 0;
    *taken_outputs = 0;
    for (int j = 0; j < ports_; j++) {
      for (int k = 0; k < ports_; k++) {
        int i = (pointer_[j] + k) % ports_;
        if ((offer[i] >> j) & 1u) {
          grants[i].valid = true;
          grants[i].cls = offer_cls[i];
          grants[i].outputs |= 1u << j;
          pointer_[j] = (i + 1) % ports_;
          *taken_inputs |= 1u << i;
          *taken_outputs |= 1u << j;
          break;
        }
      }
    }
    steps_[slot] = grants;
    step_paused_[slot] = gates.paused;
  }

  // The issue in phase 0 of slot `slot`, of the step made for the engine of slot - 2, under the
  // active plane fence (0 none, 1 plane 0, 2 plane 1). A flushing input gets nothing, and an
  // output is closed to a class that was paused at the step or is fenced now.
  std::vector<Issued> issue(int64_t slot, const Gates& gates, const std::vector<bool>& flushing,
                            int plane_fence) {
    std::vector<Issued> result(ports_);
    auto found = steps_.find(slot - 2);
    if (found == steps_.end()) return result;
    std::vector<Grant> grants = found->second;
    steps_.erase(found);
    const PauseMask step_paused = step_paused_[slot - 2];
    step_paused_.erase(slot - 2);

    for (int i = 0; i < ports_; i++) {
      const Grant& grant = grants[i];
      if (!grant.valid) continue;
      if (flushing[i]) {
        flushed_grants_++;
        continue;
      }
      Issued& out = result[i];
      out.valid = true;
      out.cls = grant.cls;
      out.grant = grant.outputs;
      auto& queue = queues_[i][grant.cls];
      if (queue.empty()) continue;
      const Cell head = queue.front();
      uint32_t& residue = residue_[i][grant.cls];
      uint32_t copies = 0;
      for (int j = 0; j < ports_; j++) {
        if (((grant.outputs & residue) >> j) & 1u) {
          if (gates.open_at_issue(j, head.bank, grant.cls, step_paused)) copies |= 1u << j;
        }
      }
      if (copies == 0) continue;
      residue &= ~copies;
      out.dest = copies;
      out.head_bank = head.bank;
      out.plane = plane_fence == 1 ? 1 : plane_fence == 2 ? 0 : head.bank;
      out.last = (residue == 0);
      if (out.last) {
        queue.pop_front();
        popped_.push_back({i, grant.cls});
        residue = queue.empty() ? 0 : queue.front().dest;
      }
    }
    return result;
  }

  // Queues whose head left at the last issue, for the buffer emulation
  std::vector<std::pair<int, int>> take_pops() {
    auto pops = popped_;
    popped_.clear();
    return pops;
  }

  size_t cells_waiting() const {
    size_t total = 0;
    for (const auto& per_input : queues_) {
      for (const auto& queue : per_input) total += queue.size();
    }
    return total;
  }

  int advances_seen() const { return advances_; }
  int flushed_grants() const { return flushed_grants_; }

 private:
  // Residue of the speculative head after the outstanding steps, masked by the gates
  uint32_t speculative_request(int input, int cls, const Gates& gates) {
    const auto& queue = queues_[input][cls];
    size_t position = 0;
    bool has_head = !queue.empty();
    uint32_t residue = has_head ? residue_[input][cls] : 0;
    for (const auto& [slot, grants] : steps_) {
      const Grant& grant = grants[input];
      if (!grant.valid || grant.cls != cls) continue;
      residue &= ~grant.outputs;
      if (has_head && residue == 0) {
        position++;
        advances_++;
        has_head = position < queue.size();
        residue = has_head ? queue[position].dest : 0;
      }
    }
    if (!has_head) return 0;
    uint32_t request = 0;
    for (int j = 0; j < ports_; j++) {
      if (((residue >> j) & 1u) && gates.open(j, queue[position].bank, cls)) request |= 1u << j;
    }
    return request;
  }

  int ports_;
  std::vector<std::vector<std::deque<Cell>>> queues_;
  std::vector<std::vector<uint32_t>> residue_;
  std::vector<int> pointer_;
  std::map<int64_t, std::vector<Grant>> steps_;
  std::map<int64_t, PauseMask> step_paused_;
  std::vector<std::pair<int, int>> popped_;
  int advances_ = 0;
  int flushed_grants_ = 0;
};

}  // namespace mcast
