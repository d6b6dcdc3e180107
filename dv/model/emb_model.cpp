// Embrun-CIOQ reference model

#include "emb_model.h"

#include <algorithm>
#include <bit>
#include <deque>
#include <limits>
#include <set>
#include <unordered_map>

namespace emb {

namespace {

constexpr int kSlotCycles = 8;
constexpr int kBeats = 8;
constexpr int kQueues = kMaxPorts * kClasses;
constexpr int kAllQueues = kQueues + kClasses;  // unicast, then one multicast queue per class
constexpr int kRing = 32;
constexpr int kPending = 4;
constexpr int kShadowRegs = 19;
constexpr int kStampSlots = 1024;
constexpr int kTopBand = 5;
constexpr uint64_t kStatMask = (uint64_t{1} << 48) - 1;

// Register offsets
constexpr uint16_t kRegId = 0x000;
constexpr uint16_t kRegBuild = 0x004;
constexpr uint16_t kRegCtrl = 0x008;
constexpr uint16_t kRegSlot = 0x00C;
constexpr uint16_t kRegIrqStatus = 0x014;
constexpr uint16_t kRegIrqEnable = 0x018;
constexpr uint16_t kRegFlushPorts = 0x01C;
constexpr uint16_t kRegErrLog = 0x020;
constexpr uint16_t kRegErrAddr = 0x024;
constexpr uint16_t kRegErrSyndrome = 0x028;
constexpr uint16_t kRegFlushOutputs = 0x02C;
constexpr uint16_t kRegPlaneStatus = 0x030;
constexpr uint16_t kShadowBase = 0x100;
constexpr uint16_t kActiveBase = 0x200;
constexpr uint16_t kDropBase = 0x400;
constexpr uint16_t kDropStride = 0x20;
constexpr int kDropCounters = 8;
constexpr uint16_t kFencedBase = 0x900;
constexpr uint16_t kFencedStride = 0x8;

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
  kQuantum,
  kPlaneFence,
  kWeight,
  kWaitThresh0,
  kWaitThresh1,
  kWaitThresh2,
  kWaitThresh3
};

constexpr std::array<uint32_t, kShadowRegs> kShadowReset = {
    2, 1, 2, 4, 8, 0x0804, 0x3333, 0x08080808, 512, 384, 64, 0xF, 0x01010101, 0, 0, 0, 4, 16, 48};
constexpr std::array<uint32_t, kShadowRegs> kShadowMask = {
    0x7,   0x7FF, 0x7FF, 0x7FF, 0x7FF, 0x0F0F, 0xFFFF, 0x7F7F7F7F, 0x7FF, 0x7FF,
    0x3FF, 0xF,   0xFFFFFFFF, 0x3, 0x1, 0x3FF, 0x3FF, 0x3FF, 0x3FF};

// Drop counter slots, in register order
enum DropSlot { kSlotCrc, kSlotDest, kSlotFraming, kSlotAdmission, kSlotFlush = 7 };

// Interrupt status bits
constexpr int kIrqCorrected = 0;
constexpr int kIrqPoisoned = 1;
constexpr int kIrqEgressUncorrectable = 2;
constexpr int kIrqIngressDrop = 3;
constexpr int kIrqFlush = 4;
constexpr int kIrqOutputFlush = 5;
constexpr int kIrqPlaneDrained = 6;
constexpr int kIrqFencedBeat = 7;
constexpr uint32_t kIrqFatalMask = 0x30;
constexpr uint32_t kIrqMask = 0x1FF;

// Status set "within 4 cycles" of its event is sure from this many cycles after it
constexpr int64_t kStatusSettle = 5;
constexpr int64_t kNever = std::numeric_limits<int64_t>::max();
constexpr int kFlushCycles = 8;
constexpr int kOutputFlushCycles = 20;
constexpr int kRowDataBits = 512;
constexpr int kLinkDataBits = 19;
constexpr int kPlaneDrainCycles = 11;
constexpr int64_t kFirstWindow = 25;  // arrival window of the first issue step, cycle 16
constexpr int64_t kTransferCycles = 20;  // an issue of cycle y is queued or dropped at the egress by y+19
constexpr int64_t kDrainDelay = 2;       // a drained bit is set at the end of m+2 for conditions of m
constexpr int64_t kDiscardAge = 7;       // a discard ends a cell whose beat 0 is this many cycles old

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
  int plane_fence = 0;  // 0 none, 1 plane 0, 2 plane 1
  bool wait_weight = false;  // bands from the head's wait instead of the committed occupancy
  std::array<uint32_t, 4> wait_thresh{0, 4, 16, 48};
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
  uint32_t disabled = 0;  // PORT_DISABLE in the cycle of beat 0
  uint32_t fanout = 0;    // outputs the cell is admitted to
  uint32_t removed = 0;   // outputs taken away by disabled outputs
  int64_t first_beat = -1;  // cycle t0 of beat 0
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
  bool live = false;
  bool accepted = false;    // terminating beat seen as a good cell, so it has an id
  int64_t written = -1;     // cycle W of its last row
  bool cancelled = false;   // in reception when its input was flushed
  bool linked = false;
  int64_t link_cycle = -1;
  uint32_t issued_map = 0;     // outputs with a copy issued and not cancelled
  uint32_t cancelled_map = 0;  // outputs whose issued copy a flush cancelled
  std::array<bool, 4> row_fault{};
  std::array<WordError, 4> row_error{};
  bool link_fault = false;
  WordError link_error;
  bool fanout_fault = false;
  WordError fanout_error;
};

// A transfer issued in one cycle from one input, kept until a flush can no longer cancel it
struct Transfer {
  int input = 0;
  int64_t issue = 0;
  bool cancelled = false;
  std::vector<int> cells;
  std::vector<int> poisoned;
  struct Credit {
    int output;
    int bank;
    int cls;
    int cell;
  };
  std::vector<Credit> credits;
};

// A status register whose bits are set within a few cycles of their events
struct StatusRegister {
  uint32_t value = 0;
  std::array<int64_t, 32> sure_from{};   // the bit is known from this cycle on
  std::array<int64_t, 32> last_event{};
  std::array<int64_t, 32> clear_from{};  // a clear of an unknown bit from this cycle on leaves it 0

  StatusRegister() { last_event.fill(-1); }

  void set(int bit, int64_t event, int64_t settle = -1) {
    value |= 1u << bit;
    settle = std::max(settle, event + kStatusSettle);
    sure_from[bit] = sure_from[bit] == kNever ? settle : std::max(sure_from[bit], settle);
    last_event[bit] = std::max(last_event[bit], event);
  }

  // Set a bit at one exact edge, the end of cycle edge
  void set_at(int bit, int64_t edge) {
    value |= 1u << bit;
    sure_from[bit] = sure_from[bit] == kNever ? edge + 1 : std::max(sure_from[bit], edge + 1);
    last_event[bit] = std::max(last_event[bit], edge);
  }

  // Events the model cannot count may set the bit until release() names when they end
  void hide(int bit) {
    value |= 1u << bit;
    sure_from[bit] = kNever;
    clear_from[bit] = kNever;
  }

  void release(int bit, int64_t until) {
    if (clear_from[bit] == kNever) {
      clear_from[bit] = until;
    }
  }

  // A clear written in cycle now, applied at its end
  void clear(uint32_t mask, int64_t now) {
    for (int bit = 0; bit < 32; ++bit) {
      if (!(mask >> bit & 1)) {
        continue;
      }
      if (last_event[bit] >= now) {
        continue;  // set in or after the write cycle, so it stays set
      }
      if (now >= sure_from[bit] || (sure_from[bit] == kNever && now >= clear_from[bit])) {
        value &= ~(1u << bit);
        sure_from[bit] = 0;
      } else {
        // The event may land after the clear, so the bit stays unknown until a later clear
        if (sure_from[bit] != kNever) {
          clear_from[bit] = std::max(clear_from[bit], sure_from[bit]);
        }
        sure_from[bit] = kNever;
      }
    }
  }

  uint32_t known(int64_t now) const {
    uint32_t mask = 0;
    for (int bit = 0; bit < 32; ++bit) {
      if (now >= sure_from[bit]) {
        mask |= 1u << bit;
      }
    }
    return mask;
  }
};

struct LogEntry {
  int64_t detect = 0;
  bool uncorrectable = false;
  int memory = 0;
  int port = 0;
  int bank = 0;
  uint32_t address = 0;
  uint32_t syndrome = 0;
  bool fields_known = true;
  int64_t sure = 0;            // the register holds it from this cycle on
  bool address_known = true;   // false for a free-list word, whose position the model cannot know
};

enum class ActionKind {
  kFinalize,
  kLink,
  kPop,
  kFree,
  kEgressQueue,
  kCreditReturn,
  kRowRead,
  kCreditCancel,
  kRelease,
  kStampLoad,
  kCopyDrop,
  kDiscardEnd,
  kOwedIssue
};

struct Action {
  ActionKind kind;
  int cell = -1;
  int port = 0;
  int queue = 0;
  int count = 0;
  int bank = 0;
  int cls = 0;
  int transfer = -1;
  int row = 0;
  int64_t started = -1;  // start cycle of a transmitted copy, for its credit return
  uint32_t outputs = 0;  // copies issued, for the owed counts
};

struct Allocation {
  int cell;
  int bank;
};

struct TxCell {
  int cell;
  int64_t start;
  int next_beat;
  std::array<Beat, kBeats> beats{};
  bool error = false;  // an egress row was uncorrectable, so tuser is set on beat 7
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
  int64_t flush = -1;  // first cycle D of the last flush
  std::set<int> held;  // allocated cells not yet freed
  bool stopped = false;         // stop flag of a disabled input
  bool rest = false;            // discarding the rest of a cell that a discard ended, between cells
  uint32_t disabled_drops = 0;  // DISABLED_DROP
};

struct CommittedQueue {
  std::deque<int> cells;
  int h = 0;
  bool promoted = false;
  int64_t moved_slot = -1;  // slot whose issue step last moved a cell
  int stamp = 0;            // arrival stamp register of the committed head
  int sband = 0;            // stored band
  int64_t issue_cycle = -1;  // cycle of the last issue that moved a cell, and its count
  int issue_count = 0;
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
  std::array<uint8_t, kMaxPorts> pause{};  // PD of the snapshot cycle, the issue pause of the matching
};

struct Egress {
  std::array<std::deque<int>, kClasses> class_queue;
  std::deque<TxCell> tx;
  int outstanding = 0;
  int64_t last_start = -kSlotCycles;
  bool presented = false;
  std::array<std::array<int, kClasses>, 2> used{};
  uint8_t pause = 0;          // P, read by the egress scheduler
  uint8_t pause_before = 0;   // P of the cycle before, with the discard applied
  uint8_t pause_held = 0;     // PD: P high in each of the eight cycles before
  std::array<uint8_t, kClasses> high_run{};  // cycles up to the one before with P high, at most 8
  int current = 0;
  std::array<int, kClasses> deficit{};
  std::unordered_map<int, std::array<std::pair<bool, WordError>, 4>> copy_error;  // by cell
  std::unordered_map<int, WordError> link_error;  // egress link entry of a queued copy, by cell
  int64_t flush = -1;                    // first cycle E of the last output flush
  std::array<int, kClasses> flush_drops{};  // arrivals dropped in the flush, by class at issue
  int64_t link_due = -1;                 // flush called for by an uncorrectable link entry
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

// SECDED code

namespace secded {

int hamming_bits(int data_bits) {
  int r = 1;
  while ((1 << r) < data_bits + r + 1) {
    ++r;
  }
  return r;
}

int stored_bits(int data_bits) { return data_bits + hamming_bits(data_bits) + 1; }

uint32_t column(int data_bit) {
  static const std::vector<uint32_t> table = [] {
    std::vector<uint32_t> columns;
    for (uint32_t value = 3; columns.size() < 1024; ++value) {
      if (value & (value - 1)) {
        columns.push_back(value);
      }
    }
    return columns;
  }();
  return table[static_cast<size_t>(data_bit)];
}

uint32_t syndrome_of_flips(int data_bits, const std::vector<int>& flips) {
  const int r = hamming_bits(data_bits);
  uint32_t s = 0;
  uint32_t e = 0;
  for (int bit : flips) {
    e ^= 1;
    if (bit < data_bits) {
      s ^= column(bit);
    } else if (bit < data_bits + r) {
      s ^= 1u << (bit - data_bits);
    }
  }
  return (e << r) | s;
}

uint32_t encode(const uint32_t* data, int data_bits) {
  const int r = hamming_bits(data_bits);
  uint32_t check = 0;
  uint32_t parity = 0;
  for (int k = 0; k < data_bits; ++k) {
    if (data[k / 32] >> (k % 32) & 1) {
      check ^= column(k);
      parity ^= 1;
    }
  }
  parity ^= static_cast<uint32_t>(std::popcount(check) & 1);
  return (parity << r) | check;
}

int classify(int data_bits, uint32_t syndrome, int& corrected_bit) {
  const int r = hamming_bits(data_bits);
  const uint32_t e = syndrome >> r & 1;
  const uint32_t s = syndrome & ((1u << r) - 1);
  corrected_bit = -1;
  if (e == 0) {
    return s == 0 ? 0 : 2;
  }
  if ((s & (s - 1)) == 0) {
    return 1;
  }
  const int k = static_cast<int>(s) - (31 - std::countl_zero(s)) - 2;
  if (k < data_bits) {
    corrected_bit = k;
    return 1;
  }
  return 2;
}

}  // namespace secded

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

std::array<int, kMaxPorts> MatchEngine::run(const EngineRequests& requests, int diagonal,
                                            int thresh_count, int band_cap, int total_cap,
                                            const MatchEngine* other, uint32_t taken_inputs,
                                            uint32_t taken_outputs) {
  const int n = num_ports_;
  diagonal %= n;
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
      std::array<int, kMaxPorts> grant_pointer = total == 0 ? grant_first_[band - 1] : grant_[band - 1];
      std::array<int, kMaxPorts> accept_pointer = total == 0 ? accept_first_[band - 1] : accept_[band - 1];

      // Search the first top-band iteration from the run's diagonal in place of the pointers
      if (band == kBands && iteration == 0) {
        for (int port = 0; port < n; ++port) {
          grant_pointer[port] = (port - diagonal + n) % n;
          accept_pointer[port] = (port + diagonal) % n;
        }
      }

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
  // Outputs whose committed queue of a class holds a cell, by input and class, so that the slot
  // scans skip the empty queues
  std::array<std::array<uint32_t, kClasses>, kMaxPorts> queued{};
  std::array<std::array<McastQueue, kClasses>, kMaxPorts> mcast_queue;
  std::array<std::array<int, kMaxPorts>, kMaxPorts> promoted_rr{};
  // Queues the issue of this slot moved, and the bands the sweep of this cycle writes
  std::vector<std::pair<int, int>> moved;
  struct SweptBand {
    int input;
    int queue;
    int band;
  };
  std::vector<SweptBand> swept;
  std::array<Egress, kMaxPorts> egress;
  // Registered credit check CT by output, egress bank and class, and its value for the next cycle
  using CreditCheck = std::array<std::array<std::array<bool, kClasses>, 2>, kMaxPorts>;
  CreditCheck credit_check{};
  CreditCheck credit_check_next{};
  // Room for two CT2 and room for the pool turn's class CTO, registered with CT
  CreditCheck room_for_two{};
  CreditCheck room_for_two_next{};
  CreditCheck room_for_pool{};
  CreditCheck room_for_pool_next{};
  // Credit turn O by output and class, pool turn K by output and bank, and the committed head bank
  // of each owner: held in this cycle, in the cycle before (which the unicast readers see), and
  // for the next cycle
  using TurnTable = std::array<std::array<Turn, kClasses>, kMaxPorts>;
  using PoolTable = std::array<std::array<PoolTurn, 2>, kMaxPorts>;
  using HeadTable = std::array<std::array<int, kClasses>, kMaxPorts>;
  TurnTable turn{};
  TurnTable turn_before{};
  TurnTable turn_next{};
  PoolTable pool{};
  PoolTable pool_before{};
  PoolTable pool_next{};
  HeadTable owner_head{};
  HeadTable owner_head_before{};
  TurnEvents turn_events{};
  // Why each owner stopped contending while still promoted: bit 0 its class is paused, bit 1 its
  // input is held by multicast
  std::array<std::array<uint8_t, kClasses>, kMaxPorts> turn_stop{};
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
  bool reset_access = false;  // an APB access whose setup phase fell in internal reset is pending

  // Error path: transfers a flush may cancel, interrupt status, error log, pending flushes
  std::unordered_map<int, Transfer> transfers;
  int next_transfer = 0;
  StatusRegister irq_status;
  StatusRegister flush_ports;
  StatusRegister flush_outputs;
  std::array<bool, kMaxPorts> output_flush_request{};
  std::array<std::vector<std::pair<Memory, WordError>>, kMaxPorts> output_queue_errors{};
  uint32_t output_flush_start_now = 0;
  uint32_t irq_enable = kIrqFatalMask;
  bool irq_q = false;
  bool irq_known_q = true;
  bool irq_fatal_q = false;
  bool irq_fatal_known_q = true;
  std::vector<LogEntry> log_events;  // since the last clear
  bool log_unknown = false;
  int64_t log_sure_from = 0;
  std::array<bool, kMaxPorts> flush_request{};
  std::array<int64_t, kMaxPorts> predicted_flush{};
  std::array<std::vector<std::pair<Memory, WordError>>, kMaxPorts> queue_errors{};
  uint32_t flush_start_now = 0;
  uint32_t read_known_latch = 0xFFFFFFFFu;

  // Free-list errors the model cannot place, and the counters they leave inexact
  int unplaced_open = 0;
  int64_t unplaced_until = -1;
  std::array<std::array<bool, kStatCounters>, kMaxPorts> stat_inexact{};

  // Plane fence state
  // fence_value holds the active fence of the issue step of slot fence_slot, and fenced_arrival
  // the last discarded beat of each counter, for the reads that may or may not see it.
  bool plane_drained = true;
  int64_t drain_due = -1;
  bool drain_edge = false;
  std::array<int64_t, kPending> fence_slot{};
  std::array<int, kPending> fence_value{};
  std::vector<std::pair<int, int>> forced;
  std::array<std::array<uint32_t, 2>, kMaxPorts> fenced_beats{};
  std::array<std::array<int64_t, 2>, kMaxPorts> fenced_arrival{};

  // PORT_DISABLE and PORT_DISCARD, applied without a commit, and the ports that discard in this
  // cycle (both bits set in the cycle before)
  uint32_t port_disable = 0;
  uint32_t port_discard = 0;
  uint32_t discarding = 0;

  // Drain status: owed multicast copies by input and output, the drained registers, the access
  // phase of the write that last disabled each port, the edges at which the bits are due, and the
  // last issue step that moved a cell of each input and to each output
  std::array<std::array<int, kMaxPorts>, kMaxPorts> owed{};
  uint32_t in_drained = 0;
  uint32_t out_drained = 0;
  std::array<int64_t, kMaxPorts> disable_write{};
  std::array<int64_t, kMaxPorts> in_due{};
  std::array<int64_t, kMaxPorts> out_due{};
  std::array<int64_t, kMaxPorts> last_issue_from{};
  std::array<int64_t, kMaxPorts> last_issue_to{};
  uint32_t drained_event = 0;  // ports whose second bit was set at the last edge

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
      cells.back().live = true;
      return static_cast<int>(cells.size()) - 1;
    }
    const int index = free_cells.back();
    free_cells.pop_back();
    cells[index] = Cell{};
    cells[index].live = true;
    return index;
  }

  void release_cell(int index) {
    cells[index].live = false;
    free_cells.push_back(index);
  }

  // Live accepted cell with a model id, -1 for none
  int find_cell(uint64_t id) const {
    for (size_t k = 0; k < cells.size(); ++k) {
      if (cells[k].live && cells[k].accepted && cells[k].id == id) {
        return static_cast<int>(k);
      }
    }
    return -1;
  }

  bool stored(int index) const { return index >= 0 && ingress[cells[index].input].held.count(index) != 0; }

  static void add_flips(WordError& target, const WordError& error) {
    for (int bit : error.flips) {
      auto it = std::find(target.flips.begin(), target.flips.end(), bit);
      if (it == target.flips.end()) {
        target.flips.push_back(bit);
      } else {
        target.flips.erase(it);
      }
    }
    target.bank = error.bank;
    target.address = error.address;
    target.high_first = error.high_first;
  }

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
    queued = {};
    for (auto& port : mcast_queue) {
      for (auto& queue : port) {
        queue = McastQueue{};
      }
    }
    for (auto& row : promoted_rr) {
      row.fill(0);
    }
    moved.clear();
    swept.clear();
    for (auto& port : egress) {
      port = Egress{};
    }
    for (auto& output : credit_check) {
      for (auto& bank : output) {
        bank.fill(true);
      }
    }
    room_for_two = credit_check;
    room_for_pool = credit_check;
    clear_turns();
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
    transfers.clear();
    irq_status = StatusRegister{};
    flush_ports = StatusRegister{};
    flush_outputs = StatusRegister{};
    output_flush_request.fill(false);
    for (auto& list : output_queue_errors) {
      list.clear();
    }
    output_flush_start_now = 0;
    irq_enable = kIrqFatalMask;
    irq_q = false;
    irq_known_q = true;
    irq_fatal_q = false;
    irq_fatal_known_q = true;
    log_events.clear();
    log_unknown = false;
    log_sure_from = 0;
    flush_request.fill(false);
    predicted_flush.fill(-1);
    for (auto& list : queue_errors) {
      list.clear();
    }
    flush_start_now = 0;
    read_known_latch = 0xFFFFFFFFu;
    unplaced_open = 0;
    unplaced_until = -1;
    stat_inexact = {};
    plane_drained = true;
    drain_due = -1;
    drain_edge = false;
    fence_slot.fill(-1);
    fence_value.fill(0);
    forced.clear();
    fenced_beats = {};
    for (auto& port : fenced_arrival) {
      port.fill(-kFirstWindow);
    }
    port_disable = 0;
    port_discard = 0;
    discarding = 0;
    owed = {};
    in_drained = 0;
    out_drained = 0;
    disable_write.fill(-1);
    in_due.fill(-1);
    out_due.fill(-1);
    last_issue_from.fill(-kTransferCycles);
    last_issue_to.fill(-kTransferCycles);
    drained_event = 0;
    cycle = 0;
    state_clear = true;
  }

  bool flushing(int port, int64_t when) const {
    const int64_t start = ingress[port].flush;
    return start >= 0 && when >= start && when < start + kFlushCycles;
  }

  // Ingress closed and no allocation from D to D+8
  bool flush_closed(int port, int64_t when) const {
    const int64_t start = ingress[port].flush;
    return start >= 0 && when >= start && when <= start + kFlushCycles;
  }

  // Queue-memory errors found from D to D+9 start no new flush
  bool flush_guarded(int port, int64_t when) const {
    const int64_t start = ingress[port].flush;
    return start >= 0 && when >= start && when <= start + kFlushCycles + 1;
  }

  // Output flush cycles E to E+19
  bool output_flushing(int port, int64_t when) const {
    const int64_t start = egress[port].flush;
    return start >= 0 && when >= start && when < start + kOutputFlushCycles;
  }

  // Errors found from E to E+20 start no new flush of the output
  bool output_flush_held(int port, int64_t when) const {
    const int64_t start = egress[port].flush;
    return start >= 0 && when >= start && when <= start + kOutputFlushCycles;
  }

  // Pause mask PM: a pause held for a whole slot, and every class of a flushing output paused in
  // exactly the flush cycles
  uint8_t pause_of(int output) const {
    return output_flushing(output, cycle) ? static_cast<uint8_t>(0xF) : egress[output].pause_held;
  }

  // Issue pause of the matching of the engine of a slot: PD of its snapshot cycle, or a flush of
  // the output in this cycle
  uint8_t issue_pause(int64_t engine_slot, int output) const {
    const uint8_t held = snapshots[engine_slot % kPending].pause[output];
    return output_flushing(output, cycle) ? static_cast<uint8_t>(0xF) : held;
  }

  // A transmitted copy started before the output's last flush, whose credit return would fall in
  // the flush or later, is covered by the credit reset
  bool credit_covered(int port, int64_t started, int64_t now) const {
    const int64_t start = egress[port].flush;
    return start >= 0 && started < start && now >= start;
  }

  // Record one memory error found in cycle detect, for the status, the log and the counters
  void report_error(int64_t detect, int64_t sure, Memory memory, int port, const WordError& error,
                    uint32_t syndrome, bool uncorrectable) {
    const int number = static_cast<int>(memory);
    const bool egress = number >= static_cast<int>(Memory::kEgressCell);
    if (!uncorrectable) {
      irq_status.set(kIrqCorrected, detect, sure);
      stats[port][egress ? kStatOutputCorrected : kStatInputCorrected] += 1;
    } else if (memory == Memory::kCell) {
      irq_status.set(kIrqPoisoned, detect, sure);
      stats[port][kStatInputPoisoned] += 1;
    } else if (memory == Memory::kEgressCell) {
      irq_status.set(kIrqEgressUncorrectable, detect, sure);
      stats[port][kStatOutputUncorrectable] += 1;
    } else if (egress) {
      stats[port][kStatOutputQueueError] += 1;  // the output flush sets the status
    } else {
      stats[port][kStatInputQueueError] += 1;
    }
    LogEntry entry{detect, uncorrectable, number, port, error.bank, error.address, syndrome, true};
    log_error(entry, sure);
  }

  void log_error(const LogEntry& entry, int64_t sure) {
    log_events.push_back(entry);
    log_events.back().sure = sure;
    std::stable_sort(log_events.begin(), log_events.end(),
                     [](const LogEntry& a, const LogEntry& b) { return a.detect < b.detect; });

    // Errors found close together may reach the log in either order
    LogEntry& first = log_events.front();
    for (size_t k = 1; k < log_events.size(); ++k) {
      if (log_events[k].detect - first.detect < kStatusSettle) {
        first.fields_known = false;
      }
    }
    log_sure_from = std::max(log_sure_from, sure);
  }

  // ERR_LOG cleared by a write in cycle now
  void clear_log(int64_t now) {
    std::vector<LogEntry> kept;
    bool unsure = false;
    for (const LogEntry& entry : log_events) {
      if (entry.detect >= now) {
        kept.push_back(entry);
      } else if (entry.detect + kStatusSettle > now) {
        unsure = true;
      }
    }
    log_events = kept;

    // An error that may land after the clear leaves the log unknown until a later clear
    if (unsure || unplaced_open > 0 || now < unplaced_until) {
      log_unknown = true;
      log_sure_from = kNever;
      return;
    }
    log_unknown = false;
    log_sure_from = 0;
    for (const LogEntry& entry : log_events) {
      log_sure_from = std::max(log_sure_from, entry.sure);
    }
  }

  // Open a window in which planted free-list words of a port may be read any number of times
  void begin_unplaced(int port, Memory memory) {
    const bool egress = static_cast<int>(memory) >= static_cast<int>(Memory::kEgressCell);
    stat_inexact[port][egress ? kStatOutputCorrected : kStatInputCorrected] = true;
    irq_status.hide(kIrqCorrected);
    log_unknown = true;
    log_sure_from = kNever;
    ++unplaced_open;
  }

  void end_unplaced() {
    if (unplaced_open == 0) {
      return;
    }
    --unplaced_open;
    unplaced_until = std::max(unplaced_until, cycle + kStatusSettle);
    irq_status.release(kIrqCorrected, unplaced_until);
  }

  // Egress link entry of a copy popped in cycle start: used, and so checked, only when its class
  // queue still holds a cell
  void read_egress_link(int port, int index, int cls, int64_t start) {
    Egress& eg = egress[port];
    auto it = eg.link_error.find(index);
    if (it == eg.link_error.end()) {
      return;
    }
    const WordError error = it->second;
    eg.link_error.erase(it);
    if (eg.class_queue[cls].empty()) {
      return;
    }
    const int data_bits = egress_link_bits();
    const uint32_t syndrome = secded::syndrome_of_flips(data_bits, error.flips);
    int bit = -1;
    const int kind = secded::classify(data_bits, syndrome, bit);
    if (kind == 2 && !output_flush_held(port, start + 2)) {
      eg.link_due = start + 2;  // the flush counts and logs it
      return;
    }
    if (kind != 0) {
      report_error(start, start + 10, Memory::kEgressLink, port, error, syndrome, kind == 2);
    }
  }

  int egress_free_bits() const { return std::max(1, static_cast<int>(std::bit_width(static_cast<unsigned>(egress_bank_cells - 1)))); }
  int egress_link_bits() const { return 1 + egress_free_bits(); }

  // Count, flag and log a discarded beat as memory 7
  void discard_beat(int output, int plane, int64_t arrival) {
    fenced_beats[output][plane] += 1;
    fenced_arrival[output][plane] = arrival;
    irq_status.set(kIrqFencedBeat, arrival);
    if (params.ecc_en) {
      log_error(LogEntry{arrival + 1, false, static_cast<int>(Memory::kFencedPlane), output, plane, 0, 0, true},
                arrival + kStatusSettle);
    }
  }

  // Value of an interrupt or log register, and the bits of it the model is sure of
  uint32_t error_register(uint16_t address, uint32_t& known) const {
    known = 0xFFFFFFFFu;
    if (address == kRegIrqStatus) {
      known = irq_status.known(cycle) | ~kIrqMask;
      return irq_status.value & kIrqMask;
    }
    if (address == kRegIrqEnable) {
      return irq_enable;
    }
    if (address == kRegFlushPorts) {
      known = flush_ports.known(cycle) | ~port_mask;
      return flush_ports.value & port_mask;
    }
    if (address == kRegFlushOutputs) {
      known = flush_outputs.known(cycle) | ~port_mask;
      return flush_outputs.value & port_mask;
    }
    if (!params.ecc_en) {
      return 0;
    }
    if (log_unknown || cycle < log_sure_from) {
      known = 0;
      return 0;
    }
    if (log_events.empty()) {
      return 0;
    }
    const LogEntry& first = log_events.front();
    if (address == kRegErrLog) {
      if (!first.fields_known) {
        known = 0x3;
      }
      return 1u | (log_events.size() > 1 ? 2u : 0u) | (first.uncorrectable ? 4u : 0u) |
             static_cast<uint32_t>(first.memory) << 4 | static_cast<uint32_t>(first.port) << 8 |
             static_cast<uint32_t>(first.bank) << 16;
    }
    if (!first.fields_known || (address == kRegErrAddr && !first.address_known)) {
      known = 0;
    }
    return address == kRegErrAddr ? first.address & 0xFFF : first.syndrome & 0x7FF;
  }

  // Interrupt lines for the next cycle from the status of this one
  void update_irq() {
    const uint32_t known = irq_status.known(cycle);
    auto line = [&](uint32_t group, bool& level, bool& sure) {
      const uint32_t enabled = irq_enable & group;
      const bool sure_one = (irq_status.value & known & enabled) != 0;
      const bool maybe_one = ((irq_status.value | ~known) & enabled) != 0;
      level = sure_one;
      sure = sure_one || !maybe_one;
    };
    line(kIrqMask & ~kIrqFatalMask, irq_q, irq_known_q);
    line(kIrqFatalMask, irq_fatal_q, irq_fatal_known_q);
  }

  // Start of a flush of input port in cycle D = now
  void begin_flush(int port, int64_t now, bool reported) {
    Ingress& state = ingress[port];
    state.flush = now;
    flush_start_now |= 1u << port;
    irq_status.set(kIrqFlush, now);
    flush_ports.set(port, now);
    cancel_transfers(port, now);
    if (reported) {
      return;  // a predicted link error, counted and logged when read
    }
    stats[port][kStatInputQueueError] += 1;
    LogEntry entry{now, true, static_cast<int>(Memory::kLink), port, 0, 0, 0, false};
    if (!queue_errors[port].empty()) {
      const auto& [memory, error] = queue_errors[port].back();
      const int data_bits = memory == Memory::kLink ? kLinkDataBits
                            : memory == Memory::kFree ? std::max(1, static_cast<int>(std::bit_width(static_cast<unsigned>(bank_cells - 1))))
                                                      : n;  // the fanout word is the bitmap
      entry = LogEntry{now, true, static_cast<int>(memory), port, error.bank, error.address,
                       secded::syndrome_of_flips(data_bits, error.flips), true};
      entry.address_known = memory != Memory::kFree;
      queue_errors[port].clear();
    }
    log_error(entry, now + kStatusSettle);
  }

  // Cancel transfers issued one or two cycles before D
  void cancel_transfers(int port, int64_t now) {
    Ingress& state = ingress[port];
    for (auto& [handle, transfer] : transfers) {
      if (transfer.input != port || transfer.cancelled || transfer.issue < now - 2 || transfer.issue >= now) {
        continue;
      }
      transfer.cancelled = true;
      for (const auto& credit : transfer.credits) {
        schedule(transfer.issue + 2, Action{ActionKind::kCreditCancel, credit.cell, credit.output, 0, 0,
                                            credit.bank, credit.cls});
        Cell& cell = cells[credit.cell];
        cell.copies -= 1;
        cell.all_issued = false;
        cell.issued_map &= ~(1u << credit.output);
        cell.cancelled_map |= 1u << credit.output;
      }
    }

    // The cell in reception, once allocated, is neither linked nor released, unless its CRC failed
    if (state.cell >= 0 && cells[state.cell].allocated &&
        !(cells[state.cell].dropped && cells[state.cell].reason == Drop::kCrc)) {
      cells[state.cell].cancelled = true;
    }
  }

  // End of cycle D: committed and multicast state of the input start again
  void reset_committed(int port) {
    for (auto& queue : committed[port]) {
      queue = CommittedQueue{};
    }
    queued[port] = {};
    for (auto& queue : mcast_queue[port]) {
      queue = McastQueue{};
    }
    promoted_rr[port].fill(0);
  }

  // End of cycle D+7: the input buffer returns to its reset state and counts what it held
  void reset_buffer(int port) {
    Ingress& state = ingress[port];
    uint32_t total = 0;
    for (int c = 0; c < kClasses; ++c) {
      stats[port][stat_index(kStatFlushDrop, c)] += static_cast<uint64_t>(state.occ[c]);
      total += static_cast<uint32_t>(state.occ[c]);
    }
    state.drops[kSlotFlush] += total;
    for (int index : state.held) {
      Cell& cell = cells[index];
      if (cell.cancelled && !cell.accepted) {
        continue;  // still in reception, released at its terminating beat
      }
      const uint32_t dest = cell.multicast ? cell.fanout : 1u << cell.output;
      const uint32_t lost = dest & ~cell.issued_map;
      events.push_back(CellEvent{CellEvent::Kind::kLost, static_cast<uint64_t>(cycle), port, cell.output,
                                 cell.cls, Drop::kFlush, cell.id, cell.multicast, lost,
                                 cell.cancelled_map & lost});
      cell.all_issued = true;
      if (cell.copies == 0) {
        release_cell(index);
      }
    }
    state.held.clear();
    state.occ.fill(0);
    state.free = {bank_cells, bank_cells};
    state.buffered.fill(0);
    state.next_bank.fill(0);
    owed[port].fill(0);
  }

  // Start of a flush of output port in cycle E = now: counted and logged as the word named by the
  // last note for the port, or with unknown fields
  void begin_output_flush(int port, int64_t now) {
    Egress& eg = egress[port];
    eg.flush = now;
    eg.flush_drops.fill(0);
    eg.link_due = -1;
    output_flush_start_now |= 1u << port;
    irq_status.set(kIrqOutputFlush, now);
    flush_outputs.set(port, now);
    stats[port][kStatOutputQueueError] += 1;
    LogEntry entry{now, true, static_cast<int>(Memory::kEgressLink), port, 0, 0, 0, false};
    if (!output_queue_errors[port].empty()) {
      const auto& [memory, error] = output_queue_errors[port].back();
      const int data_bits = memory == Memory::kEgressLink ? egress_link_bits() : egress_free_bits();
      entry = LogEntry{now, true, static_cast<int>(memory), port, error.bank, error.address,
                       secded::syndrome_of_flips(data_bits, error.flips), true};
      entry.address_known = memory != Memory::kEgressFree;
      output_queue_errors[port].clear();
    }
    log_error(entry, now + kStatusSettle);
  }

  // One copy the output holds at its flush, lost and never sent
  void lose_copy(int port, int index) {
    Cell& cell = cells[index];
    events.push_back(CellEvent{CellEvent::Kind::kLost, static_cast<uint64_t>(cycle), cell.input, port, cell.cls,
                               Drop::kOutputFlush, cell.id, cell.multicast, 1u << port, 1u << port});
    egress[port].copy_error.erase(index);
    egress[port].link_error.erase(index);
    if (--cell.copies == 0 && cell.all_issued) {
      release_cell(index);
    }
  }

  // End of cycle E+19: queues, free lists and credits of the output start again, and the cells
  // it held are counted
  void reset_output(int port) {
    Egress& eg = egress[port];
    std::array<int, kClasses> count = eg.flush_drops;
    for (int c = 0; c < kClasses; ++c) {
      for (int index : eg.class_queue[c]) {
        lose_copy(port, index);
        ++count[c];
      }
      eg.class_queue[c].clear();
      stats[port][stat_index(kStatOutputDrop, c)] += static_cast<uint64_t>(count[c]);
    }
    eg.flush_drops.fill(0);
    for (auto& bank : eg.used) {
      bank.fill(0);
    }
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
    config.plane_fence = static_cast<int>(active[kPlaneFence] & 0x3);
    config.wait_weight = (active[kWeight] & 1) != 0;
    for (int k = 0; k < 4; ++k) {
      config.wait_thresh[k] = active[kWaitThresh0 + k];
    }
  }

  // Copy shadow to active, limiting counts and caps
  void commit() {
    const int old_fence = config.plane_fence;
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

    // Start a drain of the newly fenced plane, or end any drain when the fence is removed
    if (config.plane_fence != old_fence) {
      plane_drained = config.plane_fence == 0;
      drain_due = plane_drained ? -1 : cycle + kPlaneDrainCycles;
      drain_edge = drain_edge || plane_drained;
    }
  }

  // Plane that carries every cell while a plane is fenced, -1 in two-plane operation
  int plane_in_use() const { return config.plane_fence == 0 ? -1 : 2 - config.plane_fence; }

  // Whether plane p is in use in the arrival window that holds cycle t
  bool window_uses(int64_t t, int plane) const {
    if (t < kFirstWindow) {
      return false;
    }
    const int64_t slot = (t - 9) / kSlotCycles;
    const int fence = fence_slot[slot % kPending] == slot ? fence_value[slot % kPending] : 0;
    return fence != plane + 1;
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

  int wbandof(int wait) const {
    int band = 0;
    for (int k = 0; k < config.thresh_count; ++k) {
      if (static_cast<uint32_t>(wait) >= config.wait_thresh[k]) {
        ++band;
      }
    }
    return band;
  }

  static int wait_of(int64_t slot, int stamp) {
    return static_cast<int>(((slot - stamp) % kStampSlots + kStampSlots) % kStampSlots);
  }

  // Most cells one issue moves: one while a plane is fenced
  int pair_cells() const { return config.plane_fence == 0 ? 2 : 1; }

  int band_of_queue(const CommittedQueue& queue) const {
    const int cocc = static_cast<int>(queue.cells.size());
    if (cocc == 0) {
      return 0;
    }
    if (queue.promoted) {
      return kTopBand;
    }
    return config.wait_weight ? queue.sband : bandof(cocc);
  }

  // Band of the queue once a pair's drain has taken its head, never promoted
  int second_band_of_queue(const CommittedQueue& queue) const {
    const int cocc = static_cast<int>(queue.cells.size());
    const int drain = std::min(pair_cells(), cocc);
    if (config.wait_weight) {
      return cocc <= drain ? 0 : queue.sband;
    }
    return bandof(cocc - drain);
  }

  // Credit rule for class cls on the counters and reserves of this cycle, registered into the
  // check. With a taker, the counters are those after one more credit of the taker's class: the
  // taker itself gives room for two, and the pool turn's class gives room for that class.
  bool credit_rule(int output, int bank, int cls, int taker = -1) const {
    const auto& used = egress[output].used[bank];
    int reserve_sum = 0;
    int total = 0;
    int pool_used = 0;
    for (int c = 0; c < kClasses; ++c) {
      const int count = used[c] + (c == taker ? 1 : 0);
      reserve_sum += config.reserve[c];
      total += count;
      pool_used += std::max(0, count - config.reserve[c]);
    }
    const int pool = std::max(0, egress_bank_cells - reserve_sum);
    if (total >= egress_bank_cells) {
      return false;
    }
    return used[cls] + (cls == taker ? 1 : 0) < config.reserve[cls] || pool_used < pool;
  }

  // Credit check of this cycle, made from the counters and reserves of the cycle before. The
  // multicast readers use it as it is.
  bool can_take(int output, int bank, int cls) const { return credit_check[output][bank][cls]; }

  // Turns at reset, O[j][c] naming input 0 and K[j][e] class 0
  void clear_turns() {
    for (int j = 0; j < kMaxPorts; ++j) {
      for (int c = 0; c < kClasses; ++c) {
        turn[j][c] = Turn{0, c, false};
      }
    }
    turn_before = turn;
    turn_next = turn;
    pool = {};
    pool_before = {};
    pool_next = {};
    owner_head = {};
    owner_head_before = {};
    turn_events = {};
    turn_stop = {};
  }

  // Class turn of the cycle before: free, owned by this input, the owner's head in the other bank,
  // or room for two there
  bool class_turn_lets(int input, int output, int bank, int cls) const {
    const Turn& owner = turn_before[output][cls];
    return !owner.valid || owner.input == input || owner_head_before[output][cls] != bank ||
           room_for_two[output][bank][cls];
  }

  // Pool turn of the cycle before: free, naming this class, its class out of credit in the bank, or
  // room for that class after this take
  bool pool_turn_lets(int output, int bank, int cls) const {
    const PoolTurn& named = pool_before[output][bank];
    return !named.valid || named.cls == cls || !credit_check[output][bank][named.cls] ||
           room_for_pool[output][bank][cls];
  }

  // Credit check of the unicast queues of an input: CT, let by both turns of the cycle before
  bool unicast_can_take(int input, int output, int bank, int cls) const {
    return credit_check[output][bank][cls] && class_turn_lets(input, output, bank, cls) &&
           pool_turn_lets(output, bank, cls);
  }

  // A credit that CT allows, kept from a queue by a turn
  bool last_credit_withheld(int input, int output, int bank, int cls) const {
    return credit_check[output][bank][cls] && !unicast_can_take(input, output, bank, cls);
  }

  void credit_table(int input, int output, std::array<std::array<bool, kClasses>, 2>& credit) const {
    for (int bank = 0; bank < 2; ++bank) {
      for (int c = 0; c < kClasses; ++c) {
        credit[bank][c] = unicast_can_take(input, output, bank, c);
      }
    }
  }

  // Count a queue kept from a credit, by the turn of its own class, the pool turn, or both
  void note_withheld(int input, int output, int bank, int cls) {
    ++turn_events.withheld;
    if (!class_turn_lets(input, output, bank, cls)) {
      ++turn_events.withheld_head_bank;
    }
    if (!pool_turn_lets(output, bank, cls)) {
      ++turn_events.withheld_other_class;
    }
  }

  // Count the unicast queues of a pair that are eligible but for a last credit that a turn holds
  void count_withheld(int input, int output, uint8_t pause) {
    for (int c = 0; c < kClasses; ++c) {
      const auto& queue = committed[input][output * kClasses + c];
      if (band_of_queue(queue) >= 1 && !(pause >> c & 1) && last_credit_withheld(input, output, queue.h, c)) {
        note_withheld(input, output, queue.h, c);
      }
    }
  }

  // Count the turn events of one unicast credit take by queue (input, output, cls) in a bank
  void note_unicast_take(int input, int output, int bank, int cls) {
    const Turn& owner = turn_before[output][cls];
    const bool last = !room_for_two[output][bank][cls];
    if (owner.valid && owner.input == input && last) {
      ++turn_events.owner_last_credit;
    }
    if (owner.valid && owner.input != input && owner_head_before[output][cls] != bank && last) {
      ++turn_events.other_bank_take;
    }
    const PoolTurn& named = pool_before[output][bank];
    if (named.valid && named.cls != cls && !credit_check[output][bank][named.cls] &&
        !room_for_pool[output][bank][cls]) {
      ++turn_events.other_class_no_owner_credit;
    }
  }

  // Count a multicast copy that took a credit which a turn kept from the unicast queues of other inputs
  void note_mcast_take(int output, int bank, int cls) {
    const Turn& owner = turn_before[output][cls];
    const bool class_held = owner.valid && owner_head_before[output][cls] == bank && !room_for_two[output][bank][cls];
    const PoolTurn& named = pool_before[output][bank];
    const bool pool_held = named.valid && named.cls != cls && credit_check[output][bank][named.cls] &&
                           !room_for_pool[output][bank][cls];
    if (class_held || pool_held) {
      ++turn_events.mcast_last_credit;
    }
  }

  // Turns for the next cycle, from the contenders of this cycle: promoted queues whose class is not
  // paused at the output and has a reserve or a shared pool, and whose input no multicast step of
  // this slot holds. O[j][c] passes over the inputs after its owner, and K[j][e] over the classes
  // after its own whose owners contend with their committed head in bank e.
  void next_turns(int64_t slot) {
    const uint32_t held_inputs = params.mcast_en ? mcast_grants[slot % kPending].inputs : 0;
    int reserve_sum = 0;
    for (int c = 0; c < kClasses; ++c) {
      reserve_sum += config.reserve[c];
    }
    std::array<bool, kClasses> funded{};
    for (int c = 0; c < kClasses; ++c) {
      funded[c] = config.reserve[c] >= 1 || egress_bank_cells - reserve_sum >= 1;
    }
    std::array<std::array<uint32_t, kClasses>, kMaxPorts> contending{};
    for (int i = 0; i < n; ++i) {
      if (held_inputs >> i & 1) {
        continue;
      }
      for (int c = 0; c < kClasses; ++c) {
        for (uint32_t outputs = queued[i][c]; outputs != 0; outputs &= outputs - 1) {
          const int j = std::countr_zero(outputs);
          if (committed[i][j * kClasses + c].promoted && !(pause_of(j) >> c & 1) && funded[c]) {
            contending[j][c] |= 1u << i;
          }
        }
      }
    }

    for (int j = 0; j < n; ++j) {
      // Credit turn of each class, and the banks its owner waits in
      std::array<uint8_t, 2> waiting{};
      for (int c = 0; c < kClasses; ++c) {
        const Turn& held = turn[j][c];
        const uint32_t inputs = contending[j][c];
        const bool owner_contends = held.valid && (inputs >> held.input & 1);
        const auto& owner_queue = committed[held.input][j * kClasses + c];
        owner_head[j][c] = owner_queue.h;
        turn_stop[j][c] = 0;
        if (held.valid && !owner_contends && owner_queue.promoted) {
          turn_stop[j][c] =
              static_cast<uint8_t>((pause_of(j) >> c & 1) | (held_inputs >> held.input & 1) << 1);
        }
        if (owner_contends) {
          waiting[owner_queue.h] |= static_cast<uint8_t>(1u << c);
        }
        Turn next = held;
        if (!owner_contends) {
          next.valid = false;
          for (int step = 1; step <= n && !next.valid; ++step) {
            const int input = (held.input + step) % n;
            if (inputs >> input & 1) {
              next = Turn{input, c, true};
            }
          }
        }
        turn_next[j][c] = next;
      }

      // Pool turn of each bank
      for (int bank = 0; bank < 2; ++bank) {
        const PoolTurn& held = pool[j][bank];
        PoolTurn next = held;
        if (!(held.valid && (waiting[bank] >> held.cls & 1))) {
          next.valid = false;
          for (int step = 1; step <= kClasses && !next.valid; ++step) {
            const int cls = (held.cls + step) % kClasses;
            if (waiting[bank] >> cls & 1) {
              next = PoolTurn{cls, true};
            }
          }
        }
        pool_next[j][bank] = next;
      }
    }
  }

  // Move the turn registers at the clock edge and count the passes
  void clock_turns(int64_t now) {
    for (int j = 0; j < n; ++j) {
      for (int c = 0; c < kClasses; ++c) {
        const Turn& held = turn[j][c];
        const Turn& next = turn_next[j][c];
        if (held.valid && next.valid && next.input != held.input) {
          ++turn_events.passed;
          const int64_t flush = ingress[held.input].flush;
          if (flush >= 0 && now - flush <= 1) {
            ++turn_events.passed_after_flush;
          }
          if (turn_stop[j][c] & 2) {
            ++turn_events.passed_held;
          }
        }

        // A pause stops every queue of the class at once, so the turn of a paused owner clears
        if (held.valid && (!next.valid || next.input != held.input) && (turn_stop[j][c] & 1)) {
          ++turn_events.left_paused;
        }
      }
      for (int bank = 0; bank < 2; ++bank) {
        const PoolTurn& held = pool[j][bank];
        const PoolTurn& next = pool_next[j][bank];
        if (held.valid && next.valid && next.cls != held.cls) {
          ++turn_events.pool_passed;
        }
      }
    }
    turn_before = turn;
    turn = turn_next;
    pool_before = pool;
    pool = pool_next;
    owner_head_before = owner_head;
  }

  // Chosen class of a pair from the committed state of this cycle, -1 for none. bands[c] is the
  // band of each eligible class and -1 for the others.
  int choose_class(int input, int output, const std::array<std::array<bool, kClasses>, 2>& credit, uint8_t pause,
                   std::array<int, kClasses>& bands) const {
    for (int c = 0; c < kClasses; ++c) {
      const auto& queue = committed[input][output * kClasses + c];
      const int band = band_of_queue(queue);
      const bool eligible = band >= 1 && !(pause >> c & 1) && credit[queue.h][c];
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
      snapshot.pause[j] = egress[j].pause_held;
    }
    // Inputs with a cell for each output, in any class
    std::array<uint32_t, kMaxPorts> requesting{};
    for (int i = 0; i < n; ++i) {
      const uint32_t outputs = queued[i][0] | queued[i][1] | queued[i][2] | queued[i][3];
      for (int j = 0; j < n; ++j) {
        requesting[j] |= (outputs >> j & 1u) << i;
      }
    }
    for (int j = 0; j < n; ++j) {
      if (requesting[j] == 0) {
        continue;
      }
      for (int i = 0; i < n; ++i) {
        if (!(requesting[j] >> i & 1)) {
          continue;  // no class of the pair holds a cell
        }
        std::array<std::array<bool, kClasses>, 2> credit;
        credit_table(i, j, credit);
        count_withheld(i, j, pause_of(j));
        std::array<int, kClasses> bands;
        const int chosen = choose_class(i, j, credit, pause_of(j), bands);
        if (chosen < 0) {
          continue;
        }
        int second = second_band_of_queue(committed[i][j * kClasses + chosen]);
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
        snapshot.requests, static_cast<int>(slot % n), snapshot.thresh_count, snapshot.band_cap,
        snapshot.total_cap, &engines[1 - slot % 2], taken.inputs, taken.outputs);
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
      if (flushing(i, cycle)) {
        continue;
      }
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
            residue = exists ? cells[queue.cells[head]].fanout : 0;
          }
        }
        if (!exists) {
          continue;
        }
        const int bank = cells[queue.cells[head]].bank;
        uint32_t request = 0;
        for (int j = 0; j < n; ++j) {
          if ((residue >> j & 1) && !(pause_of(j) >> c & 1) && can_take(j, bank, c)) {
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

  // Transfer record, dropped once no flush can cancel it and its copies are queued
  int new_transfer(int input) {
    for (auto it = transfers.begin(); it != transfers.end();) {
      it = it->second.issue + 24 < cycle ? transfers.erase(it) : std::next(it);
    }
    const int handle = next_transfer++;
    transfers[handle] = Transfer{input, cycle, false, {}, {}, {}};
    return handle;
  }

  // Rows of a cell read by a transfer in cycles y+3, y+5, y+7 and y+9
  void schedule_reads(int index, int handle) {
    for (int row = 0; row < 4; ++row) {
      schedule(cycle + 3 + 2 * row, Action{ActionKind::kRowRead, index, 0, 0, 0, 0, 0, handle, row});
    }
  }

  // Issue step of the matching and multicast grants of the engine that started two slots before
  void issue_step(int64_t slot) {
    const auto& matching = pending[(slot - 2) % kPending];
    issue = {};
    issue_mcast = {};
    const int single = plane_in_use();
    fence_slot[slot % kPending] = slot;
    fence_value[slot % kPending] = config.plane_fence;
    std::array<int, kMaxPorts> keep{};
    for (int i = 0; i < n; ++i) {
      const int j = matching[i];
      if (j < 0 || flushing(i, cycle)) {
        continue;  // a flushing input gets nothing and keeps no pointer move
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
      credit_table(i, j, credit);
      count_withheld(i, j, issue_pause(slot - 2, j));
      std::array<int, kClasses> bands;
      const int c = choose_class(i, j, credit, issue_pause(slot - 2, j), bands);
      if (c < 0) {
        continue;
      }
      if (bands[c] == kTopBand) {
        promoted_rr[i][j] = (c + 1) % kClasses;
      }
      auto& queue = committed[i][j * kClasses + c];
      const int h = queue.h;
      int g = std::min<int>(pair_cells(), static_cast<int>(queue.cells.size()));
      if (g == 2 && !credit[1 - h][c]) {
        g = 1;
        if (last_credit_withheld(i, j, 1 - h, c)) {
          note_withheld(i, j, 1 - h, c);
        }
      }
      for (int k = 0; k < g; ++k) {
        note_unicast_take(i, j, k == 0 ? h : 1 - h, c);
      }
      issue[i].cls = c;
      issue[i].count = g;
      issue[i].head_bank = h;
      if (g >= 1) {
        issue[i].plane = single < 0 ? h | (g == 2 ? (1 - h) << 1 : 0) : single;
        last_issue_from[i] = cycle;
        last_issue_to[j] = cycle;
      }

      // Take the cells and their credits
      const int handle = new_transfer(i);
      Transfer& transfer = transfers.at(handle);
      for (int k = 0; k < g; ++k) {
        const int index = queue.cells.front();
        queue.cells.pop_front();
        const int bank = k == 0 ? h : 1 - h;
        egress[j].used[bank][c] += 1;
        cells[index].copies = 1;
        cells[index].all_issued = true;
        cells[index].issued_map = 1u << j;
        transfer.cells.push_back(index);
        transfer.credits.push_back(Transfer::Credit{j, bank, c, index});
        schedule_reads(index, handle);
        schedule(cycle + 9, Action{ActionKind::kFree, index, 0, 0, 0, 0, 0, handle});
        schedule(cycle + 19, Action{ActionKind::kEgressQueue, index, j, 0, 0, bank, c, handle});
      }
      if (g & 1) {
        queue.h = 1 - h;
      }
      if (queue.cells.empty()) {
        queued[i][c] &= ~(1u << j);
      }
      queue.promoted = false;
      queue.moved_slot = slot;
      queue.issue_cycle = cycle;
      queue.issue_count = g;
      moved.push_back({i, j * kClasses + c});

      // The input buffer reports the new head's stamp three cycles later
      schedule(cycle + 3, Action{ActionKind::kStampLoad, -1, i, j * kClasses + c});
      schedule(cycle + 1, Action{ActionKind::kPop, -1, i, j * kClasses + c, g, 0, 0, handle});
    }
    engines[(slot - 2) % 2].keep_moves(keep);

    // Multicast copies, checked again against this cycle's residue and credits and the issue pause
    const McastGrants& grants = mcast_grants[(slot - 2) % kPending];
    for (int i = 0; i < n; ++i) {
      if (!grants.valid[i] || flushing(i, cycle)) {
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
        if ((grants.grant[i] & queue.residue) >> j & 1 && !(issue_pause(slot - 2, j) >> c & 1) &&
            can_take(j, cell.bank, c)) {
          copies |= 1u << j;
        }
      }
      if (copies == 0) {
        continue;
      }
      const int handle = new_transfer(i);
      Transfer& transfer = transfers.at(handle);
      transfer.cells.push_back(index);
      schedule_reads(index, handle);
      for (int j = 0; j < n; ++j) {
        if (copies >> j & 1) {
          note_mcast_take(j, cell.bank, c);
          egress[j].used[cell.bank][c] += 1;
          transfer.credits.push_back(Transfer::Credit{j, cell.bank, c, index});
          schedule(cycle + 19, Action{ActionKind::kEgressQueue, index, j, 0, 0, cell.bank, c, handle});
        }
      }
      cell.copies += std::popcount(copies);
      cell.issued_map |= copies;
      queue.residue &= ~copies;
      last_issue_from[i] = cycle;
      for (uint32_t outputs = copies; outputs != 0; outputs &= outputs - 1) {
        last_issue_to[std::countr_zero(outputs)] = cycle;
      }
      Action owed_issue{ActionKind::kOwedIssue, index, i};
      owed_issue.outputs = copies;
      schedule(cycle + 1, owed_issue);
      entry.dest = copies;
      entry.head_bank = cell.bank;
      entry.plane = single < 0 ? cell.bank : single;
      entry.last = queue.residue == 0;
      if (entry.last) {
        cell.all_issued = true;
        queue.cells.pop_front();
        queue.residue = queue.cells.empty() ? 0 : cells[queue.cells.front()].fanout;
        schedule(cycle + 1, Action{ActionKind::kPop, -1, i, kQueues + c, 1, 0, 0, handle});
        schedule(cycle + 9, Action{ActionKind::kFree, index, 0, 0, 0, 0, 0, handle});
      }
    }
  }

  // Stored bands the sweep writes for one class, from the state at the start of the cycle. Only
  // queues holding a committed cell are listed, because an empty queue's band is 0 whatever it
  // stores and its first enqueue notice overwrites it.
  void sweep_bands(int64_t slot, int cls) {
    swept.clear();
    for (int i = 0; i < n; ++i) {
      for (uint32_t outputs = queued[i][cls]; outputs != 0; outputs &= outputs - 1) {
        const int j = std::countr_zero(outputs);
        const CommittedQueue& queue = committed[i][j * kClasses + cls];
        const int band = config.wait_weight ? wbandof(wait_of(slot, queue.stamp))
                                            : bandof(static_cast<int>(queue.cells.size()));
        swept.push_back({i, j * kClasses + cls, band});
      }
    }
  }

  // Age sweep of class p in phase p, after the issue step of the cycle
  void sweep(int64_t slot, int cls) {
    for (const auto& [i, q, band] : swept) {
      committed[i][q].sband = band;
    }
    swept.clear();

    // Refresh the queues the issue of phase 0 moved
    if (cls == 1 && !config.wait_weight) {
      for (const auto& [i, q] : moved) {
        CommittedQueue& queue = committed[i][q];
        queue.sband = bandof(static_cast<int>(queue.cells.size()));
      }
    }

    for (int i = 0; i < n; ++i) {
      for (uint32_t outputs = queued[i][cls]; outputs != 0; outputs &= outputs - 1) {
        const int j = std::countr_zero(outputs);
        CommittedQueue& queue = committed[i][j * kClasses + cls];
        if (queue.moved_slot == slot) {
          continue;
        }
        if (wait_of(slot, queue.stamp) >= config.age_limit) {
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
    // A cell with a bad CRC is still allocated when it would be admitted, and released a cycle
    // later, because the allocation is decided before the CRC result is known
    const bool bad_crc = header_crc(header, 12) != carried;
    if (bad_crc) {
      cell.dropped = true;
      cell.reason = Drop::kCrc;
    }
    const bool bad_destination =
        cell.multicast ? !params.mcast_en || cell.dest_map == 0 || (cell.dest_map & ~port_mask) != 0
                       : cell.output >= n;
    if (bad_destination) {
      if (!bad_crc) {
        cell.dropped = true;
        cell.reason = Drop::kDest;
      }
      return;
    }

    // Take the outputs disabled in the cycle of beat 0 out of the destinations
    const uint32_t destinations = cell.multicast ? cell.dest_map : 1u << cell.output;
    cell.fanout = destinations & ~cell.disabled;
    if (cell.fanout == 0) {
      if (!bad_crc) {
        cell.dropped = true;
        cell.reason = Drop::kDest;
        cell.removed = destinations;
      }
      return;
    }

    if (flush_closed(port, cycle)) {
      if (!bad_crc) {
        cell.dropped = true;
        cell.reason = Drop::kFlush;
      }
      return;
    }

    // Admission against the dynamic threshold and the alternation bank
    const Ingress& state = ingress[port];
    const int queue = queue_index(cell);
    const int bank = state.buffered[queue] == 0 ? 0 : state.next_bank[queue];
    const uint64_t limit =
        (static_cast<uint64_t>(state.free[0] + state.free[1]) << 3) >> config.admit_shift[cell.cls];
    if (static_cast<uint64_t>(state.occ[cell.cls]) >= limit || state.free[bank] == 0) {
      if (!bad_crc) {
        cell.dropped = true;
        cell.reason = Drop::kAdmission;
      }
      return;
    }
    allocations.push_back(Allocation{index, bank});
  }

  static int queue_index(const Cell& cell) {
    return cell.multicast ? kQueues + cell.cls : cell.output * kClasses + cell.cls;
  }

  void end_cell(int port, int index, int64_t now) {
    Cell& cell = cells[index];
    if (cell.cancelled) {
      schedule(now + 1, Action{ActionKind::kFinalize, index, port});
      return;
    }
    if (!cell.framing && !cell.dropped) {
      cell.id = next_id++;
      cell.accepted = true;
      const int output = cell.multicast ? std::countr_zero(cell.dest_map) : cell.output;
      cell.removed = cell.multicast ? cell.dest_map & ~cell.fanout : 0;
      events.push_back(CellEvent{CellEvent::Kind::kAccepted, static_cast<uint64_t>(now), port,
                                 output, cell.cls, Drop::kCrc, cell.id, cell.multicast,
                                 cell.multicast ? cell.dest_map : 0, 0, cell.removed});

      // Count the copies removed from the fanout once the cell is in the buffer
      if (cell.removed != 0) {
        schedule(now + 1, Action{ActionKind::kCopyDrop, index, port, 0, std::popcount(cell.removed), 0, cell.cls});
      }
      const int64_t write_cycle = (now & 1) ? now + 1 : now + 2;
      cell.written = write_cycle;
      schedule(write_cycle + 1, Action{ActionKind::kLink, index, port});
      return;
    }
    schedule(now + 1, Action{ActionKind::kFinalize, index, port});
  }

  void ingress_beat(int port, const CycleIn::Port& in) {
    Ingress& state = ingress[port];
    if (state.discard || state.rest) {
      if (in.s_tlast) {
        state.discard = false;
        state.rest = false;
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
      cell.disabled = port_disable;
      cell.first_beat = cycle;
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

  // Discard at the input in cycle now: end the cell in progress whose beat 0 came seven cycles ago
  // or earlier, or a discard after a missing tlast, and discard the rest up to the next tlast
  // between cells. The beat of this cycle is already part of that rest.
  void discard_ingress(int port, int64_t now) {
    Ingress& state = ingress[port];
    if (state.discard) {
      state.discard = false;
      state.rest = true;
      return;
    }
    if (state.cell < 0 || cells[state.cell].first_beat > now - kDiscardAge) {
      return;
    }
    schedule(now + 1, Action{ActionKind::kDiscardEnd, state.cell, port});
    state.cell = -1;
    state.beat = 0;
    state.rest = true;
  }

  // A cell ended by a discard, in the cycle after: an allocated cell that passed its CRC check is
  // released and counted as a flush drop, one cancelled by a flush is not counted again, and any
  // other is counted as its header check decided
  void end_discarded(int port, int index) {
    Cell& cell = cells[index];
    Ingress& state = ingress[port];
    if (cell.cancelled) {
      state.held.erase(index);
      events.push_back(CellEvent{CellEvent::Kind::kDropped, static_cast<uint64_t>(cycle), port, cell.output,
                                 cell.cls, Drop::kFlush, 0, cell.multicast, cell.multicast ? cell.dest_map : 0,
                                 0, 0, true});
    } else if (cell.allocated && !(cell.dropped && cell.reason == Drop::kCrc)) {
      release_allocation(index);
      state.drops[kSlotFlush] += 1;
      stats[port][stat_index(kStatFlushDrop, cell.cls)] += 1;
      events.push_back(CellEvent{CellEvent::Kind::kDropped, static_cast<uint64_t>(cycle), port, cell.output,
                                 cell.cls, Drop::kDiscard, 0, cell.multicast, cell.multicast ? cell.dest_map : 0,
                                 0, 0, true});
    } else {
      count_drop(port, cell, cell.reason, true);
    }
    release_cell(index);
  }

  void count_drop(int port, Cell& cell, Drop reason, bool ended = false) {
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
      case Drop::kFlush:
      case Drop::kPoison:
      case Drop::kOutputFlush:
      case Drop::kDiscard:
        slot = kSlotFlush;
        stat = stat_index(kStatFlushDrop, cell.cls);
        break;
    }
    ingress[port].drops[slot] += 1;
    stats[port][stat] += 1;
    if (reason != Drop::kFlush && reason != Drop::kDiscard) {
      irq_status.set(kIrqIngressDrop, cycle);
    }
    events.push_back(CellEvent{CellEvent::Kind::kDropped, static_cast<uint64_t>(cycle), port,
                               cell.output, cell.cls, reason, 0, cell.multicast,
                               cell.multicast ? cell.dest_map : 0, 0, reason == Drop::kDest ? cell.removed : 0,
                               ended});
  }

  void apply_action(const Action& action) {
    switch (action.kind) {
      case ActionKind::kFinalize: {
        Cell& cell = cells[action.cell];
        Ingress& state = ingress[action.port];
        if (cell.cancelled) {
          // Counted through occ at the end of the flush and in no other counter
          state.held.erase(action.cell);
          events.push_back(CellEvent{CellEvent::Kind::kDropped, static_cast<uint64_t>(cycle), action.port,
                                     cell.output, cell.cls, Drop::kFlush, 0, cell.multicast,
                                     cell.multicast ? cell.dest_map : 0});
          release_cell(action.cell);
          break;
        }
        if (cell.framing) {
          release_allocation(action.cell);
          count_drop(action.port, cell, Drop::kFraming);
        } else {
          count_drop(action.port, cell, cell.reason);
        }
        release_cell(action.cell);
        break;
      }
      case ActionKind::kLink: {
        Cell& cell = cells[action.cell];
        if (flushing(cell.input, cycle)) {
          break;
        }
        cell.linked = true;
        cell.link_cycle = cycle;
        if (cell.fanout_fault) {
          // The bitmap is read once, when the cell enters its queue's window
          cell.fanout_fault = false;
          read_queue_word(cell.input, Memory::kFanout, n, cell.fanout_error, cycle);
        }
        cell.stamp = static_cast<int>((cycle / kSlotCycles) % kStampSlots);
        stats[cell.input][stat_index(kStatEnqueued, cell.cls)] += 1;
        if (cell.multicast) {
          auto& queue = mcast_queue[cell.input][cell.cls];
          if (queue.cells.empty()) {
            queue.residue = cell.fanout;
          }
          queue.cells.push_back(action.cell);
          break;
        }
        auto& queue = committed[cell.input][cell.output * kClasses + cell.cls];

        // Stored band from the occupancy before any issue of this cycle
        const int issued = queue.issue_cycle == cycle ? queue.issue_count : 0;
        const int before = static_cast<int>(queue.cells.size()) + issued;
        if (!config.wait_weight) {
          queue.sband = bandof(before + 1);
        } else if (before == 0) {
          queue.sband = wbandof(0);
        }
        if (queue.cells.empty()) {
          queue.h = cell.bank;
          queue.stamp = cell.stamp;
        }
        queue.cells.push_back(action.cell);
        queued[cell.input][cell.cls] |= 1u << cell.output;
        break;
      }
      case ActionKind::kPop:
        ingress[action.port].buffered[action.queue] -= action.count;
        if (action.transfer >= 0) {
          pop_links(action);
        }
        break;
      case ActionKind::kFree: {
        if (cancelled(action.transfer)) {
          break;
        }
        const Cell& cell = cells[action.cell];
        ingress[cell.input].free[cell.bank] += 1;
        ingress[cell.input].occ[cell.cls] -= 1;
        ingress[cell.input].held.erase(action.cell);
        break;
      }
      case ActionKind::kEgressQueue: {
        if (cancelled(action.transfer)) {
          break;
        }
        if (output_flushing(action.port, cycle)) {
          // Arrival in an output flush: dropped, counted at E+19, and its credit never returns
          egress[action.port].flush_drops[action.cls] += 1;
          lose_copy(action.port, action.cell);
          break;
        }
        const Transfer& transfer = transfers.at(action.transfer);
        const bool poisoned = std::find(transfer.poisoned.begin(), transfer.poisoned.end(), action.cell) !=
                              transfer.poisoned.end();
        const bool sink = (discarding >> action.port & 1) != 0;
        if (!poisoned && !sink) {
          egress[action.port].class_queue[action.cls].push_back(action.cell);
          break;
        }

        // Poisoned copy, or any copy at a discarding output: dropped where it would be queued, credit
        // back at the end of this cycle
        drop_copy(action.port, action.cell, action.bank, action.cls, sink ? Drop::kDiscard : Drop::kPoison);
        break;
      }
      case ActionKind::kRowRead:
        if (!cancelled(action.transfer)) {
          read_row(action);
        }
        break;
      case ActionKind::kCreditCancel:
        egress[action.port].used[action.bank][action.cls] -= 1;
        break;
      case ActionKind::kRelease:
        release_allocation(action.cell);
        break;
      case ActionKind::kStampLoad: {
        CommittedQueue& queue = committed[action.port][action.queue];
        if (!queue.cells.empty()) {
          queue.stamp = cells[queue.cells.front()].stamp;
        }
        break;
      }
      case ActionKind::kDiscardEnd:
        end_discarded(action.port, action.cell);
        break;
      case ActionKind::kOwedIssue:
        add_owed(action.port, action.outputs, -1);
        break;
      case ActionKind::kCopyDrop:
        ingress[action.port].disabled_drops += static_cast<uint32_t>(action.count);
        stats[action.port][stat_index(kStatDisabledCopy, action.cls)] += static_cast<uint64_t>(action.count);
        break;
      case ActionKind::kCreditReturn:
        if (!credit_covered(action.port, action.started, cycle)) {
          egress[action.port].used[action.bank][action.cls] -= 1;
        }
        stats[action.port][stat_index(kStatTransmitted, action.cls)] += 1;
        break;
    }
  }

  // A copy dropped at its egress buffer, its credit returned at the end of this cycle and counted as
  // a drop of the class chosen at issue
  void drop_copy(int port, int index, int bank, int cls, Drop reason) {
    Cell& cell = cells[index];
    egress[port].used[bank][cls] -= 1;
    egress[port].copy_error.erase(index);
    stats[port][stat_index(kStatOutputDrop, cls)] += 1;
    events.push_back(CellEvent{CellEvent::Kind::kLost, static_cast<uint64_t>(cycle), cell.input, port, cell.cls,
                               reason, cell.id, cell.multicast, 1u << port, 1u << port});
    if (--cell.copies == 0 && cell.all_issued) {
      release_cell(index);
    }
  }

  // Free the buffer cell of a cell that reaches no queue, once: its bank, occupancy and the queue's
  // next bank return to what they were before the allocation
  void release_allocation(int index) {
    Cell& cell = cells[index];
    if (!cell.allocated) {
      return;
    }
    Ingress& state = ingress[cell.input];
    const int queue = queue_index(cell);
    state.free[cell.bank] += 1;
    state.occ[cell.cls] -= 1;
    state.buffered[queue] -= 1;
    state.next_bank[queue] = static_cast<uint8_t>(cell.bank);
    state.held.erase(index);
    cell.allocated = false;
    if (cell.multicast) {
      add_owed(cell.input, cell.fanout, -1);
    }
  }

  void add_owed(int input, uint32_t outputs, int step) {
    for (; outputs != 0; outputs &= outputs - 1) {
      owed[input][std::countr_zero(outputs)] += step;
    }
  }

  bool cancelled(int handle) const {
    auto it = transfers.find(handle);
    return it != transfers.end() && it->second.cancelled;
  }

  // One queue word checked in cycle read, reported two cycles later
  void read_queue_word(int port, Memory memory, int data_bits, const WordError& error, int64_t read) {
    const uint32_t syndrome = secded::syndrome_of_flips(data_bits, error.flips);
    int bit = -1;
    const int kind = secded::classify(data_bits, syndrome, bit);
    if (kind == 0 || (kind == 2 && memory != Memory::kLink)) {
      return;  // the flush it starts is taken from the core, and counts and logs it
    }
    report_error(read + 2, read + 2 + kStatusSettle, memory, port, error, syndrome, kind == 2);
    if (kind == 2 && !flush_guarded(port, read + 2)) {
      predicted_flush[port] = read + 2;
    }
  }

  // Link entries read by a unicast pop at the end of y+1: the entry of each popped cell whose
  // sublist still holds a cell linked before this cycle
  void pop_links(const Action& action) {
    const Transfer& transfer = transfers.at(action.transfer);
    if (transfer.cancelled || action.queue >= kQueues) {
      return;
    }
    const auto& queue = committed[action.port][action.queue];
    for (int index : transfer.cells) {
      Cell& cell = cells[index];
      if (!cell.link_fault) {
        continue;
      }
      cell.link_fault = false;
      for (int next : queue.cells) {
        if (cells[next].bank == cell.bank && cells[next].link_cycle >= 0 && cells[next].link_cycle < cycle) {
          read_queue_word(action.port, Memory::kLink, kLinkDataBits, cell.link_error, cycle);
          break;
        }
      }
    }
  }

  // Row of an input cell read by a transfer in this cycle
  void read_row(const Action& action) {
    Cell& cell = cells[action.cell];
    if (!cell.row_fault[action.row]) {
      return;
    }
    const WordError& error = cell.row_error[action.row];
    const uint32_t syndrome = secded::syndrome_of_flips(kRowDataBits, error.flips);
    int bit = -1;
    const int kind = secded::classify(kRowDataBits, syndrome, bit);
    if (kind == 0) {
      return;
    }
    report_error(cycle + 2, cycle + 2 + kStatusSettle, Memory::kCell, cell.input, error, syndrome, kind == 2);
    if (kind == 2) {
      Transfer& transfer = transfers.at(action.transfer);
      if (std::find(transfer.poisoned.begin(), transfer.poisoned.end(), action.cell) == transfer.poisoned.end()) {
        transfer.poisoned.push_back(action.cell);
      }
    }
  }

  // Beats of an egress copy as read for transmission, with its tuser flag
  void read_copy(int port, int index, int64_t start, TxCell& tx) {
    const Cell& cell = cells[index];
    tx.beats = cell.beats;
    Egress& eg = egress[port];
    auto it = eg.copy_error.find(index);
    if (it == eg.copy_error.end()) {
      return;
    }
    for (int row = 0; row < 4; ++row) {
      const auto& [present, error] = it->second[row];
      if (!present) {
        continue;
      }
      const uint32_t syndrome = secded::syndrome_of_flips(kRowDataBits, error.flips);
      int bit = -1;
      const int kind = secded::classify(kRowDataBits, syndrome, bit);
      if (kind == 0) {
        continue;
      }

      // Data as delivered: the stored flips, less the bit the decoder inverts
      std::vector<int> data_flips;
      for (int flip : error.flips) {
        if (flip < kRowDataBits) {
          data_flips.push_back(flip);
        }
      }
      if (kind == 1 && bit >= 0) {
        data_flips.push_back(bit);
      }
      for (int flip : data_flips) {
        Beat& beat = tx.beats[2 * row + ((flip / 256) ^ (error.high_first ? 1 : 0))];
        beat[(flip % 256) / 8] ^= static_cast<uint8_t>(1u << (flip % 8));
      }
      const int64_t detect = start + 4 + 2 * row;
      report_error(detect, start + 10 + 2 * row, Memory::kEgressCell, port, error, syndrome, kind == 2);
      tx.error = tx.error || kind == 2;
    }
    eg.copy_error.erase(it);
  }

  // P of an output in this cycle: the registered downstream pause, 0 while the output discards
  uint8_t egress_pause(int port) const { return (discarding >> port & 1) ? 0 : egress[port].pause; }

  // Class an egress port starts in this cycle, -1 for none. A class is paused when P is high in
  // this cycle and the one before.
  int egress_choice(int port) {
    Egress& eg = egress[port];
    const uint8_t pause = egress_pause(port) & eg.pause_before;
    uint8_t candidates = 0;
    for (int c = 0; c < kClasses; ++c) {
      if (!eg.class_queue[c].empty() && !(pause >> c & 1)) {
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
              (params.stats_en ? 1u << 9 : 0) | (params.ecc_en ? 1u << 10 : 0) |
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
    if (address >= kRegIrqStatus && address <= kRegFlushOutputs) {
      uint32_t known = 0;
      value = error_register(address, known);
      return true;
    }
    if (address == kRegPlaneStatus) {
      value = static_cast<uint32_t>(config.plane_fence) | (plane_drained ? 1u << 8 : 0);
      return true;
    }
    if (address == kRegPortDisable) {
      value = port_disable;
      return true;
    }
    if (address == kRegPortDiscard) {
      value = port_discard;
      return true;
    }
    if (address == kRegPortInDrained) {
      value = in_drained;
      return true;
    }
    if (address == kRegPortOutDrained) {
      value = out_drained;
      return true;
    }
    if (address >= kRegDisabledDrop && address < kDropBase) {
      const int port = (address - kRegDisabledDrop) / kDisabledDropStride;
      if (port >= n) {
        return false;
      }
      value = ingress[port].disabled_drops;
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
    if (address >= kFencedBase && address < kFencedBase + kFencedStride * kMaxPorts) {
      const int port = (address - kFencedBase) / kFencedStride;
      if (port >= n) {
        return false;
      }
      value = fenced_beats[port][(address - kFencedBase) % kFencedStride / 4];
      return true;
    }
    if (stat_address(address)) {
      value = address == kRegStatPort ? stat_port : 0;
      return address == kRegStatPort || static_cast<int>(stat_port) < n;
    }
    return false;
  }

  // Window read at the end of its access: the low word clears the counter
  uint32_t stat_window_read(uint16_t address) {
    const int index = stat_window_index(address);
    const bool high = address % 8 == 4;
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
    return address == kRegCtrl || address == kRegPortDisable || address == kRegPortDiscard ||
           (params.stats_en && address == kRegStatPort) || (address >= kRegIrqStatus && address <= kRegErrLog) || address == kRegFlushOutputs ||
           (!(address & 3) && address >= kShadowBase && address < kShadowBase + 4 * kShadowRegs);
  }

  static uint32_t strobe_mask(uint8_t strobe) {
    uint32_t byte_mask = 0;
    for (int k = 0; k < 4; ++k) {
      if (strobe >> k & 1) {
        byte_mask |= 0xFFu << (8 * k);
      }
    }
    return byte_mask;
  }

  // A write that would fence both planes is refused
  bool apb_refused(uint16_t address, uint32_t data, uint8_t strobe) const {
    if (address != kShadowBase + 4 * kPlaneFence) {
      return false;
    }
    const uint32_t byte_mask = strobe_mask(strobe);
    return (((shadow[kPlaneFence] & ~byte_mask) | (data & byte_mask)) & 0x3) == 0x3;
  }

  void apb_write(uint16_t address, uint32_t data, uint8_t strobe) {
    const uint32_t byte_mask = strobe_mask(strobe);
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
    if (address == kRegPortDisable) {
      const uint32_t value = ((port_disable & ~byte_mask) | (data & byte_mask)) & port_mask;
      const uint32_t cleared = port_disable & ~value;
      const uint32_t set = value & ~port_disable;
      in_drained &= ~cleared;
      out_drained &= ~cleared;
      for (int p = 0; p < n; ++p) {
        if (cleared >> p & 1) {
          in_due[p] = -1;
          out_due[p] = -1;
        }
        if (set >> p & 1) {
          disable_write[p] = cycle;
        }
      }
      port_disable = value;
      return;
    }
    if (address == kRegPortDiscard) {
      port_discard = ((port_discard & ~byte_mask) | (data & byte_mask)) & port_mask;
      return;
    }
    const uint32_t written = data & byte_mask;
    if (address == kRegIrqStatus) {
      irq_status.clear(written & kIrqMask, cycle);
      return;
    }
    if (address == kRegIrqEnable) {
      irq_enable = ((irq_enable & ~byte_mask) | written) & kIrqMask;
      return;
    }
    if (address == kRegFlushPorts) {
      flush_ports.clear(written & port_mask, cycle);
      return;
    }
    if (address == kRegFlushOutputs) {
      flush_outputs.clear(written & port_mask, cycle);
      return;
    }
    if (address == kRegErrLog) {
      if (params.ecc_en && (written & 1)) {
        clear_log(cycle);
      }
      return;
    }
    const int index = (address - kShadowBase) / 4;
    const uint32_t value = (shadow[index] & ~byte_mask) | (data & byte_mask);
    shadow[index] = value & kShadowMask[index];
  }

  // Drain conditions that the state of this cycle decides, for the disabled ports: an input stopped
  // with an empty buffer, and an output for which no input holds a unicast cell or owes a copy and
  // which has nothing queued or being transmitted
  void drain_state(uint32_t& inputs, uint32_t& outputs) const {
    inputs = 0;
    outputs = 0;
    for (int p = 0; p < n; ++p) {
      if (!(port_disable >> p & 1)) {
        continue;
      }
      const Ingress& state = ingress[p];
      const bool empty = std::all_of(state.occ.begin(), state.occ.end(), [](int count) { return count == 0; });
      if (state.stopped && empty) {
        inputs |= 1u << p;
      }
    }
    for (int j = 0; j < n; ++j) {
      if (!(port_disable >> j & 1)) {
        continue;
      }
      bool held = false;
      for (int i = 0; i < n && !held; ++i) {
        held = owed[i][j] != 0;
        for (int c = 0; c < kClasses && !held; ++c) {
          held = ingress[i].buffered[j * kClasses + c] != 0;
        }
      }
      const Egress& eg = egress[j];
      for (int c = 0; c < kClasses && !held; ++c) {
        held = !eg.class_queue[c].empty();
      }
      if (!held && eg.tx.empty()) {
        outputs |= 1u << j;
      }
    }
  }

  // A disabled port whose conditions hold in cycle now, two cycles or more after its disabling
  // write, gets the bit set at the end of now+2, unless a write enables it first
  void arm_drained(int64_t now, uint32_t inputs, uint32_t outputs) {
    for (int p = 0; p < n; ++p) {
      if (!(port_disable >> p & 1) || now < disable_write[p] + 2) {
        continue;
      }
      if (!(in_drained >> p & 1) && in_due[p] < 0 && (inputs >> p & 1) &&
          now - last_issue_from[p] >= kTransferCycles) {
        in_due[p] = now + kDrainDelay;
      }
      if (!(out_drained >> p & 1) && out_due[p] < 0 && (outputs >> p & 1) &&
          now - last_issue_to[p] >= kTransferCycles) {
        out_due[p] = now + kDrainDelay;
      }
    }
  }

  // Drained bits due at this edge, and the ports whose second bit they set
  void set_drained(int64_t now) {
    drained_event = 0;
    for (int p = 0; p < n; ++p) {
      const uint32_t bit = 1u << p;
      bool fresh = false;
      if (in_due[p] == now) {
        in_due[p] = -1;
        in_drained |= bit;
        fresh = true;
      }
      if (out_due[p] == now) {
        out_due[p] = -1;
        out_drained |= bit;
        fresh = true;
      }
      if (fresh && (in_drained & out_drained & bit) != 0) {
        drained_event |= bit;
      }
    }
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
      reset_access = in.psel;
      return;
    }
    state_clear = false;

    const int64_t now = cycle;
    const int phase = static_cast<int>(now % kSlotCycles);
    const int64_t slot = now / kSlotCycles;
    const uint32_t discarding_now = discarding;

    // Drain conditions from the state this cycle starts with. The issue step of this cycle joins
    // them once it has run.
    uint32_t inputs_empty = 0;
    uint32_t outputs_empty = 0;
    drain_state(inputs_empty, outputs_empty);

    // Register the credit check, room for two and room for the pool turn's class from the counters
    // and reserves as they stand in this cycle, before the issue step takes credits. Room for the
    // pool turn checks the class of this cycle's K of each bank.
    for (int j = 0; j < n; ++j) {
      for (int bank = 0; bank < 2; ++bank) {
        for (int c = 0; c < kClasses; ++c) {
          credit_check_next[j][bank][c] = credit_rule(j, bank, c);
          room_for_two_next[j][bank][c] = credit_rule(j, bank, c, c);
          room_for_pool_next[j][bank][c] = credit_rule(j, bank, pool[j][bank].cls, c);
        }
      }
    }
    turn_events = {};

    // Flushes that start in this cycle, asked for or predicted from a link entry
    flush_start_now = 0;
    for (int p = 0; p < n; ++p) {
      const bool predicted = predicted_flush[p] == now;
      if ((flush_request[p] || predicted) && !flush_guarded(p, now)) {
        begin_flush(p, now, predicted);
      }
      flush_request[p] = false;
      if (predicted) {
        predicted_flush[p] = -1;
      }
    }
    out.flush_start = flush_start_now;
    output_flush_start_now = 0;
    for (int p = 0; p < n; ++p) {
      if (output_flush_request[p] && !output_flush_held(p, now)) {
        begin_output_flush(p, now);
      }
      output_flush_request[p] = false;
    }
    out.output_flush_start = output_flush_start_now;

    // Credit turn from the promoted bits before the issue step and the sweep change them, and from
    // the pause mask with the output flushes that start in this cycle
    next_turns(slot);

    // Present registered outputs
    out.irq = irq_q;
    out.irq_known = irq_known_q;
    out.irq_fatal = irq_fatal_q;
    out.irq_fatal_known = irq_fatal_known_q;
    for (int p = 0; p < n; ++p) {
      auto& port = out.port[p];
      port.s_tready = !(flush_closed(p, now) && now > ingress[p].flush) && !ingress[p].stopped;
      port.ingress_xoff = ingress[p].stopped ? static_cast<uint8_t>(0xF) : ingress[p].xoff;
      Egress& eg = egress[p];
      eg.presented = false;
      if (!eg.tx.empty()) {
        const TxCell& head = eg.tx.front();
        if (head.start + 5 + head.next_beat <= now) {
          eg.presented = true;
          port.m_tvalid = true;
          port.m_tdata = head.beats[head.next_beat];
          port.m_tlast = head.next_beat == kBeats - 1;
          port.m_tuser = port.m_tlast && head.error;
        }
      }
    }
    out.issue_valid = issue_valid;
    out.issue = issue;
    out.mcast = issue_mcast;

    // APB handshake, data latched in the setup phase. A window read waits its fixed wait
    // states first, and a held access waits with no effect.
    bool write_now = false;
    if (reset_access) {
      // End an access begun in reset at its first cycle with penable, undecoded and with no effect
      if (!in.psel) {
        reset_access = false;
      } else if (in.penable) {
        out.pready = true;
        out.prdata = 0;
        reset_access = false;
      }
    } else if (in.psel && !in.penable) {
      apb_read(in.paddr, read_latch);
      read_known_latch = 0xFFFFFFFFu;
      if (in.paddr >= kRegIrqStatus && in.paddr <= kRegFlushOutputs && !(in.paddr & 3)) {
        error_register(in.paddr, read_known_latch);
      }
      if (in.paddr >= kFencedBase && in.paddr < kFencedBase + kFencedStride * n && !(in.paddr & 3)) {
        const int port = (in.paddr - kFencedBase) / kFencedStride;
        const int plane = (in.paddr - kFencedBase) % kFencedStride / 4;
        if (now - fenced_arrival[port][plane] < kStatusSettle) {
          read_known_latch = 0;  // the last discarded beat may or may not be counted yet
        }
      }
      access_waits = 0;
    } else if (in.psel && in.penable) {
      uint32_t ignored;
      const bool mapped = apb_read(in.paddr, ignored);
      const bool window_read = mapped && !in.pwrite && params.stats_en && is_stat_window(in.paddr);
      if (window_read && access_waits < kStatWaitStates) {
        ++access_waits;
      } else if (!in.apb_hold) {
        out.pready = true;
        access_waits = 0;
        if (in.pwrite) {
          out.pslverr = !mapped || !apb_writable(in.paddr) || apb_refused(in.paddr, in.pwdata, in.pstrb);
          write_now = !out.pslverr;
        } else {
          out.pslverr = !mapped;
          if (window_read) {
            out.prdata = stat_window_read(in.paddr);
          } else {
            out.prdata = mapped ? read_latch : 0;
            out.prdata_known = mapped ? read_known_latch : 0xFFFFFFFFu;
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
      if (discarding >> p & 1) {
        discard_ingress(p, now);
      }
      if (in.port[p].s_tvalid && out.port[p].s_tready) {
        ingress_beat(p, in.port[p]);
      }
    }

    // Egress: start a cell on even cycles, then accept the presented beat
    for (int p = 0; p < n; ++p) {
      Egress& eg = egress[p];
      const bool sink = (discarding >> p & 1) != 0;
      if ((now & 1) == 0 && now - eg.last_start >= kSlotCycles && eg.outstanding <= kBeats &&
          !output_flushing(p, now) && !sink) {
        const int c = egress_choice(p);
        if (c >= 0) {
          TxCell tx{eg.class_queue[c].front(), now, 0};
          read_copy(p, tx.cell, now, tx);
          eg.tx.push_back(tx);
          eg.class_queue[c].pop_front();
          read_egress_link(p, tx.cell, c, now);
          eg.outstanding += kBeats;
          eg.last_start = now;
        }
      }

      // Drop the head of the highest class queue at phases 1, 5 and 7 of a discarding output
      if (sink && (phase == 1 || phase == 5 || phase == 7) && !output_flushing(p, now)) {
        for (int c = kClasses - 1; c >= 0; --c) {
          if (eg.class_queue[c].empty()) {
            continue;
          }
          const int index = eg.class_queue[c].front();
          eg.class_queue[c].pop_front();
          read_egress_link(p, index, c, now);
          drop_copy(p, index, cells[index].bank, c, Drop::kDiscard);
          break;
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
                                   cell.cls, -1, 0, head.start});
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
    if (phase < kClasses) {
      sweep_bands(slot, phase);
    }
    if (phase == 0) {
      moved.clear();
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

    arm_drained(now, inputs_empty, outputs_empty);

    // Discard forced beats on planes out of use in their window
    for (const auto& [output, plane] : forced) {
      discard_beat(output, plane, now);
    }
    forced.clear();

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
      state.held.insert(allocation.cell);
      if (cell.multicast) {
        add_owed(cell.input, cell.fanout, 1);
      }
      if (cell.dropped && cell.reason == Drop::kCrc) {
        schedule(now + 1, Action{ActionKind::kRelease, allocation.cell, cell.input});
      }
    }
    if (!issued) {
      issue = {};
      issue_mcast = {};
    }
    issue_valid = issued;
    if (drain_due == now) {
      plane_drained = true;
      drain_due = -1;
      drain_edge = true;
    }
    if (phase == kSlotCycles - 1 && commit_pending) {
      commit();
      commit_pending = false;
    }
    // Flush resets at the end of D and of D+7
    for (int p = 0; p < n; ++p) {
      if (ingress[p].flush == now) {
        reset_committed(p);
      }
      if (ingress[p].flush >= 0 && ingress[p].flush + kFlushCycles - 1 == now) {
        reset_buffer(p);
      }
      if (egress[p].flush >= 0 && egress[p].flush + kOutputFlushCycles - 1 == now) {
        reset_output(p);
      }
    }
    credit_check = credit_check_next;
    room_for_two = room_for_two_next;
    room_for_pool = room_for_pool_next;
    clock_turns(now);
    update_irq();

    // Set the drained status bit after the interrupt lines are registered, because irq_o rises a
    // cycle after the bit and not with it
    if (drain_edge) {
      irq_status.set_at(kIrqPlaneDrained, now);
      drain_edge = false;
    }
    // Stop flags from this cycle's PORT_DISABLE, set only between cells
    for (int p = 0; p < n; ++p) {
      Ingress& state = ingress[p];
      if (!(port_disable >> p & 1)) {
        state.stopped = false;
      } else if (state.beat == 0 && !state.discard) {
        state.stopped = true;
      }
    }
    // Set PORT_DRAINED a cycle after the second drained bit of a port still disabled in this cycle,
    // after the interrupt lines are registered, as the plane's drained edge is
    if ((drained_event & port_disable) != 0) {
      irq_status.set_at(kIrqPortDrained, now);
    }
    discarding = port_disable & port_discard;
    if (write_now) {
      apb_write(in.paddr, in.pwdata, in.pstrb);
    }
    set_drained(now);

    // Load the fence that holds after reset, 3 acting as none
    if (now == 0) {
      const uint32_t fence = in.plane_fence & 0x3;
      shadow[kPlaneFence] = fence == 0x3 ? 0 : fence;
      active[kPlaneFence] = shadow[kPlaneFence];
      apply_active();
    }
    for (int p = 0; p < n; ++p) {
      ingress[p].xoff = xoff[p];
      Egress& eg = egress[p];
      const uint8_t pause_now = (discarding_now >> p & 1) ? 0 : eg.pause;
      eg.pause_held = 0;
      for (int c = 0; c < kClasses; ++c) {
        eg.high_run[c] = (pause_now >> c & 1) ? static_cast<uint8_t>(std::min(eg.high_run[c] + 1, kSlotCycles)) : 0;
        eg.pause_held |= static_cast<uint8_t>((eg.high_run[c] >= kSlotCycles ? 1u : 0u) << c);
      }
      eg.pause_before = pause_now;
      eg.pause = in.port[p].egress_xoff & 0xF;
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

bool Model::inject_cell_error(uint64_t id, int row, const WordError& error) {
  Impl& m = *impl_;
  const int index = m.find_cell(id);
  if (!m.params.ecc_en || row < 0 || row > 3 || !m.stored(index) || m.cells[index].written >= m.cycle) {
    return false;
  }
  Cell& cell = m.cells[index];
  if (!cell.row_fault[row]) {
    cell.row_error[row] = WordError{};
  }
  cell.row_fault[row] = true;
  Impl::add_flips(cell.row_error[row], error);
  return true;
}

bool Model::inject_egress_error(uint64_t id, int output, int row, const WordError& error) {
  Impl& m = *impl_;
  const int index = m.find_cell(id);
  if (!m.params.ecc_en || index < 0 || output < 0 || output >= m.n || row < 0 || row > 3) {
    return false;
  }
  Egress& eg = m.egress[output];
  bool queued = false;
  for (const auto& queue : eg.class_queue) {
    queued = queued || std::find(queue.begin(), queue.end(), index) != queue.end();
  }
  if (!queued) {
    return false;
  }
  auto& rows = eg.copy_error[index];
  if (!rows[row].first) {
    rows[row].second = WordError{};
  }
  rows[row].first = true;
  Impl::add_flips(rows[row].second, error);
  return true;
}

bool Model::inject_link_error(uint64_t id, const WordError& error) {
  Impl& m = *impl_;
  const int index = m.find_cell(id);
  if (!m.params.ecc_en || index < 0) {
    return false;
  }
  Cell& cell = m.cells[index];
  if (cell.multicast || !cell.linked || m.flushing(cell.input, m.cycle)) {
    return false;
  }

  // The entry is written when the next cell of the sublist links, and read at the pop
  const auto& queue = m.committed[cell.input][cell.output * kClasses + cell.cls].cells;
  auto self = std::find(queue.begin(), queue.end(), index);
  if (self == queue.end()) {
    return false;
  }
  bool successor = false;
  for (auto it = std::next(self); it != queue.end(); ++it) {
    successor = successor || (m.cells[*it].bank == cell.bank && m.cells[*it].link_cycle < m.cycle);
  }
  if (!successor) {
    return false;
  }
  if (!cell.link_fault) {
    cell.link_error = WordError{};
  }
  cell.link_fault = true;
  Impl::add_flips(cell.link_error, error);
  return true;
}

bool Model::inject_fanout_error(uint64_t id, const WordError& error) {
  Impl& m = *impl_;
  const int index = m.find_cell(id);
  if (!m.params.ecc_en || !m.params.mcast_en || !m.stored(index) || !m.cells[index].multicast ||
      m.cells[index].linked) {
    return false;
  }
  Cell& cell = m.cells[index];
  if (!cell.fanout_fault) {
    cell.fanout_error = WordError{};
  }
  cell.fanout_fault = true;
  Impl::add_flips(cell.fanout_error, error);
  return true;
}

bool Model::inject_egress_link_error(uint64_t id, int output, const WordError& error) {
  Impl& m = *impl_;
  const int index = m.find_cell(id);
  if (!m.params.ecc_en || index < 0 || output < 0 || output >= m.n) {
    return false;
  }
  int bit = -1;
  const int data_bits = m.egress_link_bits();
  const int kind = secded::classify(data_bits, secded::syndrome_of_flips(data_bits, error.flips), bit);
  if (kind == 0) {
    return false;
  }

  // The entry names the next copy of the class queue, so one must be queued behind it
  Egress& eg = m.egress[output];
  bool successor = false;
  for (const auto& queue : eg.class_queue) {
    auto self = std::find(queue.begin(), queue.end(), index);
    successor = successor || (self != queue.end() && std::next(self) != queue.end());
  }
  if (!successor) {
    return false;
  }
  auto [it, fresh] = eg.link_error.try_emplace(index);
  Impl::add_flips(it->second, error);
  if (kind == 2) {
    m.output_queue_errors[output].push_back({Memory::kEgressLink, it->second});
  }
  return true;
}

void Model::begin_unplaced_errors(int port, Memory memory) {
  if (port >= 0 && port < impl_->n) {
    impl_->begin_unplaced(port, memory);
  }
}

void Model::end_unplaced_errors() { impl_->end_unplaced(); }

void Model::report_read(int port, Memory memory, const WordError& error) {
  Impl& m = *impl_;
  const bool egress = static_cast<int>(memory) >= static_cast<int>(Memory::kEgressCell);
  const int data_bits = memory == Memory::kFree ? std::max(1, static_cast<int>(std::bit_width(static_cast<unsigned>(m.bank_cells - 1))))
                        : memory == Memory::kEgressFree ? m.egress_free_bits()
                        : memory == Memory::kEgressLink ? m.egress_link_bits()
                                                        : kLinkDataBits;
  const uint32_t syndrome = secded::syndrome_of_flips(data_bits, error.flips);
  int bit = -1;
  const int kind = secded::classify(data_bits, syndrome, bit);
  if (port < 0 || port >= m.n || kind == 0 || (kind == 2 && !egress)) {
    return;
  }
  m.report_error(m.cycle, m.cycle + kStatusSettle, memory, port, error, syndrome, kind == 2);
}

bool Model::stat_exact(int port, int index) const {
  if (port < 0 || port >= impl_->n || index < 0 || index >= kStatCounters) {
    return true;
  }
  return !impl_->stat_inexact[port][index];
}

void Model::note_queue_error(int port, Memory memory, const WordError& error) {
  if (port < 0 || port >= impl_->n) {
    return;
  }
  if (memory == Memory::kEgressLink || memory == Memory::kEgressFree) {
    impl_->output_queue_errors[port].push_back({memory, error});
  } else {
    impl_->queue_errors[port].push_back({memory, error});
  }
}

bool Model::start_output_flush(int output) {
  Impl& m = *impl_;
  if (!m.params.ecc_en || output < 0 || output >= m.n || m.output_flush_held(output, m.cycle)) {
    return false;
  }
  m.output_flush_request[output] = true;
  return true;
}

int64_t Model::output_flush_due(int output) const {
  return output < 0 || output >= impl_->n ? -1 : impl_->egress[output].link_due;
}

bool Model::start_flush(int input) {
  Impl& m = *impl_;
  if (!m.params.ecc_en || input < 0 || input >= m.n || m.flush_guarded(input, m.cycle)) {
    return false;
  }
  m.flush_request[input] = true;
  return true;
}

bool Model::force_beat(int output, int plane) {
  Impl& m = *impl_;
  if (now() < 0 || output < 0 || output >= m.n || plane < 0 || plane > 1 || m.window_uses(m.cycle, plane)) {
    return false;
  }
  m.forced.emplace_back(output, plane);
  return true;
}

int Model::cell_bank(uint64_t id) const {
  const int index = impl_->find_cell(id);
  return impl_->stored(index) ? impl_->cells[index].bank : -1;
}

uint32_t Model::in_drained() const { return impl_->in_drained; }

uint32_t Model::out_drained() const { return impl_->out_drained; }

int Model::owed(int input, int output) const {
  if (input < 0 || input >= impl_->n || output < 0 || output >= impl_->n) {
    return 0;
  }
  return impl_->owed[input][output];
}

QueueState Model::queue_state(int input, int output, int cls) const {
  const auto& queue = impl_->committed[input][output * kClasses + cls];
  QueueState state;
  state.cocc = static_cast<int>(queue.cells.size());
  state.head_bank = queue.h;
  state.stamp = queue.stamp;
  state.promoted = queue.promoted;
  state.sband = queue.sband;
  state.band = impl_->band_of_queue(queue);
  state.band2 = impl_->second_band_of_queue(queue);
  return state;
}

Turn Model::turn(int output, int cls) const {
  if (output < 0 || output >= impl_->n || cls < 0 || cls >= kClasses) {
    return Turn{};
  }
  return impl_->turn[output][cls];
}

PoolTurn Model::pool_turn(int output, int bank) const {
  if (output < 0 || output >= impl_->n || bank < 0 || bank > 1) {
    return PoolTurn{};
  }
  return impl_->pool[output][bank];
}

TurnEvents Model::turn_events() const { return impl_->turn_events; }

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
