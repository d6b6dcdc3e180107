// Embrun-CIOQ reference model

#include "emb_model.h"

#include <algorithm>
#include <bit>
#include <deque>

namespace emb {

namespace {

constexpr int kSlotCycles = 8;
constexpr int kBeats = 8;
constexpr int kQueues = kMaxPorts * kClasses;
constexpr int kAllQueues = kQueues + kClasses;  // unicast, then one multicast queue per class
constexpr int kRing = 32;
constexpr int kPending = 4;
constexpr int kShadowRegs = 13;
constexpr int kStampSlots = 1024;
constexpr int kTopBand = 5;
constexpr uint64_t kStatMask = (uint64_t{1} << 48) - 1;

// Register offsets
constexpr uint16_t kRegId = 0x000;
constexpr uint16_t kRegBuild = 0x004;
constexpr uint16_t kRegCtrl = 0x008;
constexpr uint16_t kRegSlot = 0x00C;
constexpr uint16_t kShadowBase = 0x100;
constexpr uint16_t kActiveBase = 0x200;
constexpr uint16_t kDropBase = 0x400;
constexpr uint16_t kDropStride = 0x20;
constexpr int kDropCounters = 7;
constexpr uint32_t kIdValue = 0x454D4201;

// Shadow register indices, in address order
enum ShadowReg {
  kThreshCount,
  kThresh0,
  kThresh1,
  kThresh2,
  kThresh3,
  kCaps,
  kAdmitShift,
  kCreditReserve,
  kXoffLevel,
  kXonLevel,
  kAgeLimit,
  kEgressMode,
  kQuantum
};

constexpr std::array<uint32_t, kShadowRegs> kShadowReset = {
    2, 1, 2, 4, 8, 0x0804, 0x3333, 0x08080808, 512, 384, 64, 0xF, 0x01010101};
constexpr std::array<uint32_t, kShadowRegs> kShadowMask = {
    0x7,   0x7FF, 0x7FF, 0x7FF, 0x7FF, 0x0F0F, 0xFFFF, 0x7F7F7F7F, 0x7FF, 0x7FF,
    0x3FF, 0xF,   0xFFFFFFFF};

// Drop counter slots, in register order
enum DropSlot { kSlotCrc, kSlotDest, kSlotFraming, kSlotAdmission };

struct Config {
  int thresh_count = 2;
  std::array<uint32_t, 4> thresh{1, 2, 4, 8};
  int band_cap = 4;
  int total_cap = 8;
  std::array<int, kClasses> admit_shift{3, 3, 3, 3};
  std::array<int, kClasses> reserve{8, 8, 8, 8};
  uint32_t xoff_level = 512;
  uint32_t xon_level = 384;
  int age_limit = 64;
  uint8_t strict = 0xF;
  std::array<int, kClasses> quantum{1, 1, 1, 1};
};

int limit_count(uint32_t value, int high) {
  if (value == 0) {
    return 1;
  }
  return std::min<int>(static_cast<int>(value), high);
}

struct Cell {
  uint64_t id = 0;
  int input = 0;
  int output = 0;
  int cls = 0;
  bool multicast = false;
  uint32_t dest_map = 0;
  std::array<Beat, kBeats> beats{};
  bool framing = false;
  bool checked = false;
  bool dropped = false;
  Drop reason = Drop::kCrc;
  bool allocated = false;
  int bank = 0;
  int stamp = 0;
  int copies = 0;        // egress copies not yet transmitted
  bool all_issued = false;  // no copy left to issue, so the last transmitted copy releases it
};

enum class ActionKind { kFinalize, kLink, kPop, kFree, kEgressQueue, kCreditReturn };

struct Action {
  ActionKind kind;
  int cell = -1;
  int port = 0;
  int queue = 0;
  int count = 0;
  int bank = 0;
  int cls = 0;
};

struct Allocation {
  int cell;
  int bank;
};

struct TxCell {
  int cell;
  int64_t start;
  int next_beat;
};

struct Ingress {
  int beat = 0;
  bool discard = false;
  int cell = -1;
  int check_cell = -1;
  int64_t check_cycle = -1;
  std::array<int, kClasses> occ{};
  std::array<int, 2> free{};
  std::array<int, kAllQueues> buffered{};
  std::array<uint8_t, kAllQueues> next_bank{};
  uint8_t xoff = 0;
  std::array<uint32_t, kDropCounters> drops{};
};

struct CommittedQueue {
  std::deque<int> cells;
  int h = 0;
  bool promoted = false;
  int64_t moved_slot = -1;  // slot whose issue step last moved a cell
};

// Linked multicast cells with a copy still to issue, the front one being the committed head
struct McastQueue {
  std::deque<int> cells;
  uint32_t residue = 0;
};

// Result of one multicast step
struct McastGrants {
  std::array<bool, kMaxPorts> valid{};
  std::array<int, kMaxPorts> cls{};
  std::array<uint32_t, kMaxPorts> grant{};
  uint32_t inputs = 0;
  uint32_t outputs = 0;
};

// What an engine takes at its snapshot
struct Snapshot {
  bool valid = false;
  EngineRequests requests;
  int thresh_count = 2;
  int band_cap = 4;
  int total_cap = 8;
};

struct Egress {
  std::array<std::deque<int>, kClasses> class_queue;
  std::deque<TxCell> tx;
  int outstanding = 0;
  int64_t last_start = -kSlotCycles;
  bool presented = false;
  std::array<std::array<int, kClasses>, 2> used{};
  uint8_t pause = 0;
  int current = 0;
  std::array<int, kClasses> deficit{};
};

uint32_t crc_table_entry(uint32_t value) {
  for (int k = 0; k < 8; ++k) {
    value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
  }
  return value;
}

const std::array<uint32_t, 256>& crc_table() {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> entries{};
    for (uint32_t k = 0; k < 256; ++k) {
      entries[k] = crc_table_entry(k);
    }
    return entries;
  }();
  return table;
}

// First set bit at or above start, with wrap-around
int first_from(uint32_t mask, int start) {
  uint32_t upper = start >= 32 ? 0 : mask & (~0u << start);
  return std::countr_zero(upper ? upper : mask);
}

}  // namespace

uint32_t header_crc(const uint8_t* bytes, int length) {
  const auto& table = crc_table();
  uint32_t crc = 0xFFFFFFFFu;
  for (int k = 0; k < length; ++k) {
    crc = table[(crc ^ bytes[k]) & 0xFF] ^ (crc >> 8);
  }
  return ~crc;
}

// Matching engine

MatchEngine::MatchEngine(int num_ports) : num_ports_(num_ports) { reset(); }

void MatchEngine::reset() {
  for (PointerSet* set : {&grant_, &accept_, &grant_first_, &accept_first_}) {
    for (auto& band : *set) {
      band.fill(0);
    }
  }
  moves_.clear();
  previous_.fill(-1);
  for (auto& matching : history_) {
    matching.fill(-1);
  }
  iterations_ = 0;
}

void MatchEngine::keep_moves(const std::array<int, kMaxPorts>& keep) {
  grant_first_ = grant_;
  accept_first_ = accept_;
  for (const Move& move : moves_) {
    if (keep[move.input] != 0) {
      grant_[move.band - 1][move.output] = (move.input + 1) % num_ports_;
      accept_[move.band - 1][move.input] = (move.output + 1) % num_ports_;
    }
  }
  moves_.clear();
}

std::array<int, kMaxPorts> MatchEngine::run(const EngineRequests& requests, int thresh_count,
                                            int band_cap, int total_cap, const MatchEngine* other,
                                            uint32_t taken_inputs, uint32_t taken_outputs) {
  const int n = num_ports_;
  std::array<int, kMaxPorts> match;
  match.fill(-1);

  // Effective band of a pair in iteration k: the second band on pairs of the own previous
  // matching and on pairs the other engine has matched in its first 4+k iterations
  auto effective = [&](int k, int i, int j) {
    const bool other_matched =
        other != nullptr && other->history_[std::min(k + kOtherLead, kMaxIterations)][i] == j;
    const bool second = previous_[i] == j || other_matched;
    return second ? requests.req2[i][j] : requests.req[i][j];
  };
  std::array<std::array<int, kMaxPorts>, kMaxIterations + 1> history;
  history[0] = match;

  // List phases, promoted band first
  std::array<int, kBands> phases{};
  int phase_count = 0;
  phases[phase_count++] = kBands;
  for (int band = thresh_count; band >= 1; --band) {
    phases[phase_count++] = band;
  }

  uint32_t input_matched = taken_inputs;
  uint32_t output_matched = taken_outputs;
  int total = 0;
  moves_.clear();
  for (int p = 0; p < phase_count && total < total_cap; ++p) {
    const int band = phases[p];

    for (int iteration = 0; iteration < band_cap && total < total_cap; ++iteration) {
      // Iteration 0 of the run still holds the pointers from before the kept moves
      const auto& grant_pointer = total == 0 ? grant_first_[band - 1] : grant_[band - 1];
      const auto& accept_pointer = total == 0 ? accept_first_[band - 1] : accept_[band - 1];

      // Collect requests of this band or higher per output
      std::array<uint32_t, kMaxPorts> request_mask{};
      for (int j = 0; j < n; ++j) {
        for (int i = 0; i < n; ++i) {
          if (effective(total, i, j) >= band) {
            request_mask[j] |= 1u << i;
          }
        }
      }

      // Grant
      std::array<uint32_t, kMaxPorts> grants{};
      bool any = false;
      for (int j = 0; j < n; ++j) {
        if (output_matched & (1u << j)) {
          continue;
        }
        const uint32_t mask = request_mask[j] & ~input_matched;
        if (mask == 0) {
          continue;
        }
        const int i = first_from(mask, grant_pointer[j]);
        grants[i] |= 1u << j;
        any = true;
      }
      if (!any) {
        break;
      }

      // Accept, recording pointer moves in the first iteration of the phase
      for (int i = 0; i < n; ++i) {
        if (grants[i] == 0) {
          continue;
        }
        const int j = first_from(grants[i], accept_pointer[i]);
        match[i] = j;
        input_matched |= 1u << i;
        output_matched |= 1u << j;
        if (iteration == 0) {
          moves_.push_back(Move{band, i, j});
        }
      }
      ++total;
      history[total] = match;
    }
  }
  for (int k = total + 1; k <= kMaxIterations; ++k) {
    history[k] = match;
  }

  // Nothing is kept until the issue step says which pairs moved a cell
  grant_first_ = grant_;
  accept_first_ = accept_;
  history_ = history;
  iterations_ = total;
  previous_ = match;
  return match;
}

// Core model

struct Model::Impl {
  ModelParams params;
  int n = 32;
  int bank_cells = 512;
  int egress_bank_cells = 64;
  uint32_t port_mask = 0xFFFFFFFFu;

  // Reset synchronizer history, rst_n of the last two cycles
  bool reset_history1 = false;
  bool reset_history2 = false;
  bool in_reset = true;
  bool state_clear = false;
  int64_t cycle = 0;

  std::vector<Cell> cells;
  std::vector<int> free_cells;
  uint64_t next_id = 0;
  std::vector<CellEvent> events;

  std::array<Ingress, kMaxPorts> ingress;
  std::array<std::array<CommittedQueue, kQueues>, kMaxPorts> committed;
  std::array<std::array<McastQueue, kClasses>, kMaxPorts> mcast_queue;
  std::array<std::array<int, kMaxPorts>, kMaxPorts> promoted_rr{};
  std::array<Egress, kMaxPorts> egress;
  std::array<MatchEngine, 2> engines{MatchEngine(32), MatchEngine(32)};
  std::array<std::array<int, kMaxPorts>, kPending> pending{};
  std::array<Snapshot, kPending> snapshots{};
  std::array<McastGrants, kPending> mcast_grants{};
  std::array<int, kMaxPorts> mcast_pointer{};

  std::array<std::vector<Action>, kRing> ring;
  std::vector<Allocation> allocations;

  bool issue_valid = false;
  std::array<Xfer, kMaxPorts> issue{};
  std::array<McastXfer, kMaxPorts> issue_mcast{};

  // Statistics totals, and the part of each already returned by window reads
  std::array<std::array<uint64_t, kStatCounters>, kMaxPorts> stats{};
  std::array<std::array<uint64_t, kStatCounters>, kMaxPorts> stats_read{};
  uint32_t stat_port = 0;
  uint32_t stat_high = 0;
  int access_waits = 0;  // wait states given in the current access phase

  // Configuration
  std::array<uint32_t, kShadowRegs> shadow = kShadowReset;
  std::array<uint32_t, kShadowRegs> active = kShadowReset;
  Config config;
  bool commit_pending = false;
  uint32_t read_latch = 0;

  explicit Impl(const ModelParams& p)
      : params(p),
        n(p.num_ports),
        bank_cells(p.voq_cells / 2),
        egress_bank_cells(p.egress_cells / 2),
        port_mask(p.num_ports >= 32 ? 0xFFFFFFFFu : (1u << p.num_ports) - 1),
        engines{MatchEngine(p.num_ports), MatchEngine(p.num_ports)} {
    clear_state();
  }

  int new_cell() {
    if (free_cells.empty()) {
      cells.emplace_back();
      return static_cast<int>(cells.size()) - 1;
    }
    const int index = free_cells.back();
    free_cells.pop_back();
    cells[index] = Cell{};
    return index;
  }

  void release_cell(int index) { free_cells.push_back(index); }

  void schedule(int64_t when, const Action& action) { ring[when % kRing].push_back(action); }

  void clear_state() {
    cells.clear();
    free_cells.clear();
    next_id = 0;
    for (auto& port : ingress) {
      port = Ingress{};
      port.free = {bank_cells, bank_cells};
    }
    for (auto& port : committed) {
      for (auto& queue : port) {
        queue = CommittedQueue{};
      }
    }
    for (auto& port : mcast_queue) {
      for (auto& queue : port) {
        queue = McastQueue{};
      }
    }
    for (auto& row : promoted_rr) {
      row.fill(0);
    }
    for (auto& port : egress) {
      port = Egress{};
    }
    for (auto& engine : engines) {
      engine.reset();
    }
    for (auto& matching : pending) {
      matching.fill(-1);
    }
    snapshots = {};
    mcast_grants = {};
    mcast_pointer.fill(0);
    for (auto& slot : ring) {
      slot.clear();
    }
    allocations.clear();
    issue_valid = false;
    issue = {};
    issue_mcast = {};
    stats = {};
    stats_read = {};
    stat_port = 0;
    stat_high = 0;
    access_waits = 0;
    shadow = kShadowReset;
    active = kShadowReset;
    apply_active();
    commit_pending = false;
    read_latch = 0;
    cycle = 0;
    state_clear = true;
  }

  // Decode the active words into the working configuration
  void apply_active() {
    config.thresh_count = static_cast<int>(active[kThreshCount]);
    for (int k = 0; k < 4; ++k) {
      config.thresh[k] = std::max<uint32_t>(1, active[kThresh0 + k]);
    }
    config.band_cap = static_cast<int>(active[kCaps] & 0xF);
    config.total_cap = static_cast<int>((active[kCaps] >> 8) & 0xF);
    for (int c = 0; c < kClasses; ++c) {
      config.admit_shift[c] = static_cast<int>((active[kAdmitShift] >> (4 * c)) & 0xF);
      config.reserve[c] = static_cast<int>((active[kCreditReserve] >> (8 * c)) & 0x7F);
      config.quantum[c] = std::max(1, static_cast<int>((active[kQuantum] >> (8 * c)) & 0xFF));
    }
    config.xoff_level = active[kXoffLevel];
    config.xon_level = active[kXonLevel];
    config.age_limit = std::max(1, static_cast<int>(active[kAgeLimit]));
    config.strict = static_cast<uint8_t>(active[kEgressMode] & 0xF);
  }

  // Copy shadow to active, limiting counts and caps
  void commit() {
    active = shadow;
    active[kThreshCount] = static_cast<uint32_t>(limit_count(shadow[kThreshCount], 4));
    const uint32_t band_cap = static_cast<uint32_t>(limit_count(shadow[kCaps] & 0xF, 8));
    const uint32_t total_cap = static_cast<uint32_t>(limit_count((shadow[kCaps] >> 8) & 0xF, 8));
    active[kCaps] = band_cap | (total_cap << 8);
    active[kAgeLimit] = std::max<uint32_t>(1, shadow[kAgeLimit]);
    for (int c = 0; c < kClasses; ++c) {
      if (((shadow[kQuantum] >> (8 * c)) & 0xFF) == 0) {
        active[kQuantum] |= 1u << (8 * c);
      }
    }
    apply_active();
  }

  int bandof(int occupancy) const {
    if (occupancy == 0) {
      return 0;
    }
    int band = 0;
    for (int k = 0; k < config.thresh_count; ++k) {
      if (static_cast<uint32_t>(occupancy) >= config.thresh[k]) {
        ++band;
      }
    }
    return band;
  }

  int band_of_queue(const CommittedQueue& queue) const {
    const int cocc = static_cast<int>(queue.cells.size());
    if (queue.promoted && cocc >= 1) {
      return kTopBand;
    }
    return bandof(cocc);
  }

  bool can_take(int output, int bank, int cls) const {
    const auto& used = egress[output].used[bank];
    int reserve_sum = 0;
    int total = 0;
    int pool_used = 0;
    for (int c = 0; c < kClasses; ++c) {
      reserve_sum += config.reserve[c];
      total += used[c];
      pool_used += std::max(0, used[c] - config.reserve[c]);
    }
    const int pool = std::max(0, egress_bank_cells - reserve_sum);
    if (total >= egress_bank_cells) {
      return false;
    }
    return used[cls] < config.reserve[cls] || pool_used < pool;
  }

  void credit_table(int output, std::array<std::array<bool, kClasses>, 2>& credit) const {
    for (int bank = 0; bank < 2; ++bank) {
      for (int c = 0; c < kClasses; ++c) {
        credit[bank][c] = can_take(output, bank, c);
      }
    }
  }

  // Chosen class of a pair from the committed state of this cycle, -1 for none. bands[c] is the
  // band of each eligible class and -1 for the others.
  int choose_class(int input, int output, const std::array<std::array<bool, kClasses>, 2>& credit,
                   std::array<int, kClasses>& bands) const {
    for (int c = 0; c < kClasses; ++c) {
      const auto& queue = committed[input][output * kClasses + c];
      const int band = band_of_queue(queue);
      const bool eligible = band >= 1 && !(egress[output].pause >> c & 1) && credit[queue.h][c];
      bands[c] = eligible ? band : -1;
    }
    int best = -1;
    int best_band = 0;
    for (int c = 0; c < kClasses; ++c) {
      if (bands[c] >= 1 && bands[c] >= best_band && bands[c] != kTopBand) {
        best = c;
        best_band = bands[c];
      }
    }

    // Promoted classes tie by the pair's round robin
    for (int k = 0; k < kClasses; ++k) {
      const int c = (promoted_rr[input][output] + k) % kClasses;
      if (bands[c] == kTopBand) {
        return c;
      }
    }
    return best;
  }

  // Request matrix for the engine of a slot, from this cycle's committed state
  void take_snapshot(int64_t slot) {
    Snapshot& snapshot = snapshots[slot % kPending];
    snapshot = Snapshot{};
    snapshot.valid = true;
    snapshot.thresh_count = config.thresh_count;
    snapshot.band_cap = config.band_cap;
    snapshot.total_cap = config.total_cap;
    for (int j = 0; j < n; ++j) {
      std::array<std::array<bool, kClasses>, 2> credit;
      credit_table(j, credit);
      for (int i = 0; i < n; ++i) {
        std::array<int, kClasses> bands;
        const int chosen = choose_class(i, j, credit, bands);
        if (chosen < 0) {
          continue;
        }
        const int cocc = static_cast<int>(committed[i][j * kClasses + chosen].cells.size());
        int second = bandof(cocc - std::min(2, cocc));
        for (int c = 0; c < kClasses; ++c) {
          if (c != chosen) {
            second = std::max(second, bands[c]);
          }
        }
        snapshot.requests.req[i][j] = static_cast<uint8_t>(bands[chosen]);
        snapshot.requests.req2[i][j] = static_cast<uint8_t>(second);
      }
    }
  }

  // Unicast run of the engine of a slot, started after the issue step of its cycle
  void run_engine(int64_t slot) {
    const Snapshot& snapshot = snapshots[slot % kPending];
    const McastGrants& taken = mcast_grants[slot % kPending];
    if (!snapshot.valid) {
      pending[slot % kPending].fill(-1);
      return;
    }
    pending[slot % kPending] = engines[slot % 2].run(
        snapshot.requests, snapshot.thresh_count, snapshot.band_cap, snapshot.total_cap,
        &engines[1 - slot % 2], taken.inputs, taken.outputs);
  }

  // Multicast step for the engine of a slot, on this cycle's state
  void mcast_step(int64_t slot) {
    McastGrants& result = mcast_grants[slot % kPending];
    result = McastGrants{};
    if (!params.mcast_en) {
      return;
    }
    const McastGrants* outstanding[2] = {slot >= 2 ? &mcast_grants[(slot - 2) % kPending] : nullptr,
                                         slot >= 1 ? &mcast_grants[(slot - 1) % kPending] : nullptr};

    // Speculative head and offer of every input
    std::array<uint32_t, kMaxPorts> offer{};
    for (int i = 0; i < n; ++i) {
      for (int c = kClasses - 1; c >= 0; --c) {
        const McastQueue& queue = mcast_queue[i][c];
        if (queue.cells.empty()) {
          continue;
        }
        size_t head = 0;
        uint32_t residue = queue.residue;
        bool exists = true;
        for (const McastGrants* grants : outstanding) {
          if (grants == nullptr || !exists || !grants->valid[i] || grants->cls[i] != c) {
            continue;
          }
          residue &= ~grants->grant[i];
          if (residue == 0) {
            ++head;
            exists = head < queue.cells.size();
            residue = exists ? cells[queue.cells[head]].dest_map : 0;
          }
        }
        if (!exists) {
          continue;
        }
        const int bank = cells[queue.cells[head]].bank;
        uint32_t request = 0;
        for (int j = 0; j < n; ++j) {
          if ((residue >> j & 1) && !(egress[j].pause >> c & 1) && can_take(j, bank, c)) {
            request |= 1u << j;
          }
        }
        if (request != 0) {
          offer[i] = request;
          result.cls[i] = c;
          break;
        }
      }
    }

    // Each output grants one offering input from its shared pointer
    for (int j = 0; j < n; ++j) {
      uint32_t inputs = 0;
      for (int i = 0; i < n; ++i) {
        if (offer[i] >> j & 1) {
          inputs |= 1u << i;
        }
      }
      if (inputs == 0) {
        continue;
      }
      const int i = first_from(inputs, mcast_pointer[j]);
      mcast_pointer[j] = (i + 1) % n;
      result.valid[i] = true;
      result.grant[i] |= 1u << j;
      result.inputs |= 1u << i;
      result.outputs |= 1u << j;
    }
    for (int i = 0; i < n; ++i) {
      if (!result.valid[i]) {
        result.cls[i] = 0;
      }
    }
  }

  // Issue step of the matching and multicast grants of the engine that started two slots before
  void issue_step(int64_t slot) {
    const auto& matching = pending[(slot - 2) % kPending];
    issue = {};
    issue_mcast = {};
    std::array<int, kMaxPorts> keep{};
    for (int i = 0; i < n; ++i) {
      const int j = matching[i];
      if (j < 0) {
        continue;
      }
      issue[i].matched = true;
      issue[i].output = j;

      // The pair keeps its pointer moves unless every class of it is drained
      for (int c = 0; c < kClasses; ++c) {
        if (!committed[i][j * kClasses + c].cells.empty()) {
          keep[i] = 1;
        }
      }
      std::array<std::array<bool, kClasses>, 2> credit;
      credit_table(j, credit);
      std::array<int, kClasses> bands;
      const int c = choose_class(i, j, credit, bands);
      if (c < 0) {
        continue;
      }
      if (bands[c] == kTopBand) {
        promoted_rr[i][j] = (c + 1) % kClasses;
      }
      auto& queue = committed[i][j * kClasses + c];
      const int h = queue.h;
      int g = std::min<int>(2, static_cast<int>(queue.cells.size()));
      if (g == 2 && !credit[1 - h][c]) {
        g = 1;
      }
      issue[i].cls = c;
      issue[i].count = g;
      issue[i].head_bank = h;

      // Take the cells and their credits
      for (int k = 0; k < g; ++k) {
        const int index = queue.cells.front();
        queue.cells.pop_front();
        const int bank = k == 0 ? h : 1 - h;
        egress[j].used[bank][c] += 1;
        cells[index].copies = 1;
        cells[index].all_issued = true;
        schedule(cycle + 9, Action{ActionKind::kFree, index});
        schedule(cycle + 19, Action{ActionKind::kEgressQueue, index, j, 0, 0, bank, c});
      }
      if (g & 1) {
        queue.h = 1 - h;
      }
      queue.promoted = false;
      queue.moved_slot = slot;
      schedule(cycle + 1, Action{ActionKind::kPop, -1, i, j * kClasses + c, g});
    }
    engines[(slot - 2) % 2].keep_moves(keep);

    // Multicast copies, checked again against this cycle's residue, pauses and credits
    const McastGrants& grants = mcast_grants[(slot - 2) % kPending];
    for (int i = 0; i < n; ++i) {
      if (!grants.valid[i]) {
        continue;
      }
      const int c = grants.cls[i];
      McastXfer& entry = issue_mcast[i];
      entry.valid = true;
      entry.cls = c;
      entry.grant = grants.grant[i];
      McastQueue& queue = mcast_queue[i][c];
      if (queue.cells.empty()) {
        continue;
      }
      const int index = queue.cells.front();
      Cell& cell = cells[index];
      uint32_t copies = 0;
      for (int j = 0; j < n; ++j) {
        if ((grants.grant[i] & queue.residue) >> j & 1 && !(egress[j].pause >> c & 1) &&
            can_take(j, cell.bank, c)) {
          copies |= 1u << j;
        }
      }
      if (copies == 0) {
        continue;
      }
      for (int j = 0; j < n; ++j) {
        if (copies >> j & 1) {
          egress[j].used[cell.bank][c] += 1;
          schedule(cycle + 19, Action{ActionKind::kEgressQueue, index, j, 0, 0, cell.bank, c});
        }
      }
      cell.copies += std::popcount(copies);
      queue.residue &= ~copies;
      entry.dest = copies;
      entry.head_bank = cell.bank;
      entry.last = queue.residue == 0;
      if (entry.last) {
        cell.all_issued = true;
        queue.cells.pop_front();
        queue.residue = queue.cells.empty() ? 0 : cells[queue.cells.front()].dest_map;
        schedule(cycle + 1, Action{ActionKind::kPop, -1, i, kQueues + c, 1});
        schedule(cycle + 9, Action{ActionKind::kFree, index});
      }
    }
  }

  // Age sweep of one class in phases 0 to 3
  void sweep(int64_t slot, int cls) {
    for (int i = 0; i < n; ++i) {
      for (int j = 0; j < n; ++j) {
        CommittedQueue& queue = committed[i][j * kClasses + cls];
        if (queue.cells.empty() || queue.moved_slot == slot) {
          continue;
        }
        const int stamp = cells[queue.cells.front()].stamp;
        const int waited = static_cast<int>(((slot - stamp) % kStampSlots + kStampSlots) % kStampSlots);
        if (waited >= config.age_limit) {
          queue.promoted = true;
        }
      }
    }
  }

  // Header check in the cycle after beat 0
  void header_check(int port, int index) {
    Cell& cell = cells[index];
    cell.checked = true;
    const uint8_t* header = cell.beats[0].data();
    const uint32_t carried = static_cast<uint32_t>(header[12]) |
                             (static_cast<uint32_t>(header[13]) << 8) |
                             (static_cast<uint32_t>(header[14]) << 16) |
                             (static_cast<uint32_t>(header[15]) << 24);
    if (header_crc(header, 12) != carried) {
      cell.dropped = true;
      cell.reason = Drop::kCrc;
      return;
    }
    const bool bad_destination =
        cell.multicast ? !params.mcast_en || cell.dest_map == 0 || (cell.dest_map & ~port_mask) != 0
                       : cell.output >= n;
    if (bad_destination) {
      cell.dropped = true;
      cell.reason = Drop::kDest;
      return;
    }

    // Admission against the dynamic threshold and the alternation bank
    const Ingress& state = ingress[port];
    const int queue = queue_index(cell);
    const int bank = state.buffered[queue] == 0 ? 0 : state.next_bank[queue];
    const uint64_t limit =
        (static_cast<uint64_t>(state.free[0] + state.free[1]) << 3) >> config.admit_shift[cell.cls];
    if (static_cast<uint64_t>(state.occ[cell.cls]) >= limit || state.free[bank] == 0) {
      cell.dropped = true;
      cell.reason = Drop::kAdmission;
      return;
    }
    allocations.push_back(Allocation{index, bank});
  }

  static int queue_index(const Cell& cell) {
    return cell.multicast ? kQueues + cell.cls : cell.output * kClasses + cell.cls;
  }

  void end_cell(int port, int index, int64_t now) {
    Cell& cell = cells[index];
    if (!cell.framing && !cell.dropped) {
      cell.id = next_id++;
      const int output = cell.multicast ? std::countr_zero(cell.dest_map) : cell.output;
      events.push_back(CellEvent{CellEvent::Kind::kAccepted, static_cast<uint64_t>(now), port,
                                 output, cell.cls, Drop::kCrc, cell.id, cell.multicast,
                                 cell.multicast ? cell.dest_map : 0});
      const int64_t write_cycle = (now & 1) ? now + 1 : now + 2;
      schedule(write_cycle + 1, Action{ActionKind::kLink, index, port});
      return;
    }
    schedule(now + 1, Action{ActionKind::kFinalize, index, port});
  }

  void ingress_beat(int port, const CycleIn::Port& in) {
    Ingress& state = ingress[port];
    if (state.discard) {
      if (in.s_tlast) {
        state.discard = false;
      }
      return;
    }

    if (state.beat == 0) {
      const int index = new_cell();
      Cell& cell = cells[index];
      cell.input = port;
      cell.beats[0] = in.s_tdata;
      cell.multicast = in.s_tdata[0] & 1;
      cell.cls = (in.s_tdata[0] >> 1) & 3;
      cell.output = in.s_tdata[1];
      cell.dest_map = static_cast<uint32_t>(in.s_tdata[4]) |
                      (static_cast<uint32_t>(in.s_tdata[5]) << 8) |
                      (static_cast<uint32_t>(in.s_tdata[6]) << 16) |
                      (static_cast<uint32_t>(in.s_tdata[7]) << 24);
      state.cell = index;
      if (in.s_tlast) {
        cell.framing = true;
        end_cell(port, index, cycle);
        state.cell = -1;
        return;
      }
      state.check_cell = index;
      state.check_cycle = cycle + 1;
      state.beat = 1;
      return;
    }

    const int index = state.cell;
    Cell& cell = cells[index];
    cell.beats[state.beat] = in.s_tdata;
    if (state.beat < kBeats - 1) {
      if (in.s_tlast) {
        cell.framing = true;
        end_cell(port, index, cycle);
        state.beat = 0;
        state.cell = -1;
      } else {
        ++state.beat;
      }
      return;
    }
    if (!in.s_tlast) {
      cell.framing = true;
      state.discard = true;
    }
    end_cell(port, index, cycle);
    state.beat = 0;
    state.cell = -1;
  }

  void count_drop(int port, Cell& cell, Drop reason) {
    int slot = kSlotFraming;
    int stat = kStatFramingDrop;
    switch (reason) {
      case Drop::kFraming:
        slot = kSlotFraming;
        stat = kStatFramingDrop;
        break;
      case Drop::kCrc:
        slot = kSlotCrc;
        stat = kStatCrcDrop;
        break;
      case Drop::kDest:
        slot = kSlotDest;
        stat = stat_index(kStatDestinationDrop, cell.cls);
        break;
      case Drop::kAdmission:
        slot = kSlotAdmission + cell.cls;
        stat = stat_index(kStatAdmissionDrop, cell.cls);
        break;
    }
    ingress[port].drops[slot] += 1;
    stats[port][stat] += 1;
    events.push_back(CellEvent{CellEvent::Kind::kDropped, static_cast<uint64_t>(cycle), port,
                               cell.output, cell.cls, reason, 0, cell.multicast,
                               cell.multicast ? cell.dest_map : 0});
  }

  void apply_action(const Action& action) {
    switch (action.kind) {
      case ActionKind::kFinalize: {
        Cell& cell = cells[action.cell];
        Ingress& state = ingress[action.port];
        if (cell.framing) {
          if (cell.allocated) {
            const int queue = queue_index(cell);
            state.free[cell.bank] += 1;
            state.occ[cell.cls] -= 1;
            state.buffered[queue] -= 1;
            state.next_bank[queue] = static_cast<uint8_t>(cell.bank);
          }
          count_drop(action.port, cell, Drop::kFraming);
        } else {
          count_drop(action.port, cell, cell.reason);
        }
        release_cell(action.cell);
        break;
      }
      case ActionKind::kLink: {
        Cell& cell = cells[action.cell];
        cell.stamp = static_cast<int>((cycle / kSlotCycles) % kStampSlots);
        stats[cell.input][stat_index(kStatEnqueued, cell.cls)] += 1;
        if (cell.multicast) {
          auto& queue = mcast_queue[cell.input][cell.cls];
          if (queue.cells.empty()) {
            queue.residue = cell.dest_map;
          }
          queue.cells.push_back(action.cell);
          break;
        }
        auto& queue = committed[cell.input][cell.output * kClasses + cell.cls];
        if (queue.cells.empty()) {
          queue.h = cell.bank;
        }
        queue.cells.push_back(action.cell);
        break;
      }
      case ActionKind::kPop:
        ingress[action.port].buffered[action.queue] -= action.count;
        break;
      case ActionKind::kFree: {
        const Cell& cell = cells[action.cell];
        ingress[cell.input].free[cell.bank] += 1;
        ingress[cell.input].occ[cell.cls] -= 1;
        break;
      }
      case ActionKind::kEgressQueue:
        egress[action.port].class_queue[action.cls].push_back(action.cell);
        break;
      case ActionKind::kCreditReturn:
        egress[action.port].used[action.bank][action.cls] -= 1;
        stats[action.port][stat_index(kStatTransmitted, action.cls)] += 1;
        break;
    }
  }

  // Class an egress port starts in this cycle, -1 for none
  int egress_choice(Egress& eg) {
    uint8_t candidates = 0;
    for (int c = 0; c < kClasses; ++c) {
      if (!eg.class_queue[c].empty() && !(eg.pause >> c & 1)) {
        candidates |= static_cast<uint8_t>(1u << c);
      }
    }
    const uint8_t strict = candidates & config.strict;
    if (strict != 0) {
      return 31 - std::countl_zero(static_cast<uint32_t>(strict));
    }
    if (candidates == 0) {
      return -1;
    }

    // Deficit round robin among the group classes
    if (!((candidates >> eg.current & 1) && eg.deficit[eg.current] >= 1)) {
      for (int k = 1; k <= kClasses; ++k) {
        const int c = (eg.current + k) % kClasses;
        if (candidates >> c & 1) {
          eg.current = c;
          eg.deficit[c] = config.quantum[c];
          break;
        }
      }
    }
    eg.deficit[eg.current] -= 1;
    return eg.current;
  }

  bool stat_address(uint16_t address) const {
    return params.stats_en && (address == kRegStatPort || is_stat_window(address));
  }

  // APB decode: returns false for an unmapped address
  bool apb_read(uint16_t address, uint32_t& value) const {
    value = 0;
    if (address & 3) {
      return false;
    }
    if (address == kRegId) {
      value = kIdValue;
      return true;
    }
    if (address == kRegBuild) {
      value = static_cast<uint32_t>(n) | (params.mcast_en ? 1u << 8 : 0) |
              (params.stats_en ? 1u << 9 : 0) |
              (static_cast<uint32_t>(params.voq_cells / 4) << 16);
      return true;
    }
    if (address == kRegCtrl) {
      value = commit_pending ? 1 : 0;
      return true;
    }
    if (address == kRegSlot) {
      value = static_cast<uint32_t>((cycle / kSlotCycles) & 0xFFFF);
      return true;
    }
    if (address >= kShadowBase && address < kShadowBase + 4 * kShadowRegs) {
      value = shadow[(address - kShadowBase) / 4];
      return true;
    }
    if (address >= kActiveBase && address < kActiveBase + 4 * kShadowRegs) {
      value = active[(address - kActiveBase) / 4];
      return true;
    }
    if (address >= kDropBase && address < kDropBase + kDropStride * kMaxPorts) {
      const int port = (address - kDropBase) / kDropStride;
      const int slot = ((address - kDropBase) % kDropStride) / 4;
      if (port < n && slot < kDropCounters) {
        value = ingress[port].drops[slot];
        return true;
      }
      return false;
    }
    if (stat_address(address)) {
      value = address == kRegStatPort ? stat_port : 0;
      return address == kRegStatPort || static_cast<int>(stat_port) < n;
    }
    return false;
  }

  // Window read at the end of its access: the low word clears the counter
  uint32_t stat_window_read(uint16_t address) {
    const int index = (address - kRegStatWindow) / 8;
    const bool high = (address - kRegStatWindow) % 8 == 4;
    if (high) {
      return stat_high;
    }
    const int port = static_cast<int>(stat_port);
    const uint64_t value = (stats[port][index] - stats_read[port][index]) & kStatMask;
    stats_read[port][index] = stats[port][index];
    stat_high = static_cast<uint32_t>(value >> 32);
    return static_cast<uint32_t>(value);
  }

  bool apb_writable(uint16_t address) const {
    return address == kRegCtrl || (params.stats_en && address == kRegStatPort) ||
           (!(address & 3) && address >= kShadowBase && address < kShadowBase + 4 * kShadowRegs);
  }

  void apb_write(uint16_t address, uint32_t data, uint8_t strobe) {
    uint32_t byte_mask = 0;
    for (int k = 0; k < 4; ++k) {
      if (strobe >> k & 1) {
        byte_mask |= 0xFFu << (8 * k);
      }
    }
    if (address == kRegCtrl) {
      if (data & byte_mask & 1) {
        commit_pending = true;
      }
      return;
    }
    if (address == kRegStatPort) {
      stat_port = ((stat_port & ~byte_mask) | (data & byte_mask)) & 0x1F;
      return;
    }
    const int index = (address - kShadowBase) / 4;
    const uint32_t value = (shadow[index] & ~byte_mask) | (data & byte_mask);
    shadow[index] = value & kShadowMask[index];
  }

  void step(const CycleIn& in, CycleOut& out) {
    out = CycleOut{};
    in_reset = !in.rst_n || !(reset_history1 && reset_history2);
    reset_history2 = reset_history1;
    reset_history1 = in.rst_n;
    if (in_reset) {
      if (!state_clear) {
        clear_state();
      }
      return;
    }
    state_clear = false;

    const int64_t now = cycle;
    const int phase = static_cast<int>(now % kSlotCycles);
    const int64_t slot = now / kSlotCycles;

    // Present registered outputs
    for (int p = 0; p < n; ++p) {
      auto& port = out.port[p];
      port.s_tready = true;
      port.ingress_xoff = ingress[p].xoff;
      Egress& eg = egress[p];
      eg.presented = false;
      if (!eg.tx.empty()) {
        const TxCell& head = eg.tx.front();
        if (head.start + 5 + head.next_beat <= now) {
          eg.presented = true;
          port.m_tvalid = true;
          port.m_tdata = cells[head.cell].beats[head.next_beat];
          port.m_tlast = head.next_beat == kBeats - 1;
        }
      }
    }
    out.issue_valid = issue_valid;
    out.issue = issue;
    out.mcast = issue_mcast;

    // APB handshake, data latched in the setup phase. A window read waits its fixed wait
    // states first, and a held access waits with no effect.
    bool write_now = false;
    if (in.psel && !in.penable) {
      apb_read(in.paddr, read_latch);
      access_waits = 0;
    }
    if (in.psel && in.penable) {
      uint32_t ignored;
      const bool mapped = apb_read(in.paddr, ignored);
      const bool window_read = mapped && !in.pwrite && params.stats_en && is_stat_window(in.paddr);
      if (window_read && access_waits < kStatWaitStates) {
        ++access_waits;
      } else if (!in.apb_hold) {
        out.pready = true;
        access_waits = 0;
        if (in.pwrite) {
          out.pslverr = !mapped || !apb_writable(in.paddr);
          write_now = !out.pslverr;
        } else {
          out.pslverr = !mapped;
          if (window_read) {
            out.prdata = stat_window_read(in.paddr);
          } else {
            out.prdata = mapped ? read_latch : 0;
          }
        }
      }
    }

    // Ingress: header checks of last cycle's first beats, then this cycle's beats
    allocations.clear();
    for (int p = 0; p < n; ++p) {
      Ingress& state = ingress[p];
      if (state.check_cycle == now) {
        header_check(p, state.check_cell);
        state.check_cycle = -1;
      }
      if (in.port[p].s_tvalid) {
        ingress_beat(p, in.port[p]);
      }
    }

    // Egress: start a cell on even cycles, then accept the presented beat
    for (int p = 0; p < n; ++p) {
      Egress& eg = egress[p];
      if ((now & 1) == 0 && now - eg.last_start >= kSlotCycles && eg.outstanding <= kBeats) {
        const int c = egress_choice(eg);
        if (c >= 0) {
          eg.tx.push_back(TxCell{eg.class_queue[c].front(), now, 0});
          eg.class_queue[c].pop_front();
          eg.outstanding += kBeats;
          eg.last_start = now;
        }
      }
      if (eg.presented && in.port[p].m_tready) {
        TxCell& head = eg.tx.front();
        Cell& cell = cells[head.cell];
        eg.outstanding -= 1;
        if (head.next_beat == 0) {
          events.push_back(CellEvent{CellEvent::Kind::kDeparted, static_cast<uint64_t>(now),
                                     cell.input, p, cell.cls, Drop::kCrc, cell.id, cell.multicast,
                                     cell.multicast ? cell.dest_map : 0});
        }
        if (head.next_beat == kBeats - 1) {
          schedule(now + 1, Action{ActionKind::kCreditReturn, head.cell, p, 0, 0, cell.bank,
                                   cell.cls});
          if (--cell.copies == 0 && cell.all_issued) {
            release_cell(head.cell);
          }
          eg.tx.pop_front();
        } else {
          ++head.next_beat;
        }
      }
    }

    // Scheduler: snapshot and multicast step for the next slot's engine, issue in phase 0,
    // then the engine of this slot, which needs the pointer moves the issue step kept
    if (phase == kSlotCycles - 2) {
      take_snapshot(slot + 1);
      mcast_step(slot + 1);
    }
    bool issued = false;
    if (phase == 0 && slot >= 2) {
      issue_step(slot);
      issued = true;
    }
    if (phase == 0) {
      run_engine(slot);
    }
    if (phase < kClasses) {
      sweep(slot, phase);
    }

    // Ingress pause from this cycle's occupancy
    std::array<uint8_t, kMaxPorts> xoff{};
    for (int p = 0; p < n; ++p) {
      uint8_t flags = ingress[p].xoff;
      for (int c = 0; c < kClasses; ++c) {
        const uint32_t occ = static_cast<uint32_t>(ingress[p].occ[c]);
        if (occ >= config.xoff_level) {
          flags |= static_cast<uint8_t>(1u << c);
        } else if (occ < config.xon_level) {
          flags &= static_cast<uint8_t>(~(1u << c));
        }
      }
      xoff[p] = flags;
    }

    // Clock edge: scheduled events, allocations, registers
    auto& due = ring[now % kRing];
    for (const Action& action : due) {
      apply_action(action);
    }
    due.clear();
    for (const Allocation& allocation : allocations) {
      Cell& cell = cells[allocation.cell];
      Ingress& state = ingress[cell.input];
      const int queue = queue_index(cell);
      state.free[allocation.bank] -= 1;
      state.occ[cell.cls] += 1;
      state.buffered[queue] += 1;
      state.next_bank[queue] = static_cast<uint8_t>(1 - allocation.bank);
      cell.allocated = true;
      cell.bank = allocation.bank;
    }
    if (!issued) {
      issue = {};
      issue_mcast = {};
    }
    issue_valid = issued;
    if (phase == kSlotCycles - 1 && commit_pending) {
      commit();
      commit_pending = false;
    }
    if (write_now) {
      apb_write(in.paddr, in.pwdata, in.pstrb);
    }
    for (int p = 0; p < n; ++p) {
      ingress[p].xoff = xoff[p];
      egress[p].pause = in.port[p].egress_xoff & 0xF;
    }
    ++cycle;

    // Asynchronous reset assertion clears everything at this edge
    if (!in.rst_n) {
      clear_state();
    }
  }
};

Model::Model(const ModelParams& params) : impl_(std::make_unique<Impl>(params)) {}

Model::~Model() = default;

void Model::cycle(const CycleIn& in, CycleOut& out) { impl_->step(in, out); }

std::vector<CellEvent> Model::take_events() {
  std::vector<CellEvent> taken;
  taken.swap(impl_->events);
  return taken;
}

int64_t Model::now() const {
  const bool next_in_reset = !(impl_->reset_history1 && impl_->reset_history2);
  return next_in_reset ? -1 : impl_->cycle;
}

uint64_t Model::stat_count(int port, int index) const {
  if (port < 0 || port >= impl_->n || index < 0 || index >= kStatCounters) {
    return 0;
  }
  return impl_->stats[port][index];
}

// Ideal output-queued switch

uint64_t zero_load_latency(uint64_t t) {
  // Link at the end of W+1, snapshot of slot S takes events up to 8S-3, first beat at 8S+41
  const uint64_t write_cycle = (t & 1) ? t + 1 : t + 2;
  const uint64_t slot = (write_cycle + 4 + kSlotCycles - 1) / kSlotCycles;
  return kSlotCycles * slot + 41 - t;
}

std::vector<uint64_t> ideal_oq_departures(const std::vector<Arrival>& arrivals, int num_ports) {
  std::vector<uint64_t> departures(arrivals.size(), 0);
  std::vector<size_t> order(arrivals.size());
  for (size_t k = 0; k < order.size(); ++k) {
    order[k] = k;
  }
  std::sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    const Arrival& x = arrivals[a];
    const Arrival& y = arrivals[b];
    if (x.output != y.output) {
      return x.output < y.output;
    }
    if (x.last_beat_cycle != y.last_beat_cycle) {
      return x.last_beat_cycle < y.last_beat_cycle;
    }
    return x.input < y.input;
  });

  // Serve each output first come first served, one cell per slot
  std::vector<uint64_t> next_free(static_cast<size_t>(std::max(num_ports, kMaxPorts)), 0);
  std::vector<bool> busy(next_free.size(), false);
  for (size_t k : order) {
    const Arrival& arrival = arrivals[k];
    const uint64_t floor_latency = arrival.zero_load_latency != 0
                                       ? arrival.zero_load_latency
                                       : zero_load_latency(arrival.last_beat_cycle);
    uint64_t departure = arrival.last_beat_cycle + floor_latency;
    const size_t output = static_cast<size_t>(arrival.output);
    if (busy[output]) {
      departure = std::max(departure, next_free[output]);
    }
    departures[k] = departure;
    next_free[output] = departure + kSlotCycles;
    busy[output] = true;
  }
  return departures;
}

}  // namespace emb
