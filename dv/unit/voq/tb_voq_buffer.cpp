// VOQ buffer unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vemb_voq_buffer.h"
#include "Vemb_voq_buffer___024root.h"
#include "verilated.h"
#include "verilated_syms.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace {

constexpr int kPorts = TB_NUM_PORTS;
constexpr int kCells = TB_VOQ_CELLS;
constexpr int kBankCells = kCells / 2;
constexpr int kClasses = 4;
constexpr int kUnicastQueues = kPorts * kClasses;
constexpr int kQueues = kUnicastQueues + kClasses;  // multicast queues follow, one per class
constexpr int kRowWords = 16;
constexpr int kWindow = 3;        // multicast cells shown per class
constexpr int kWindowEntryBits = 34;
constexpr int kStampMask = 1023;  // arrival stamps are the slot modulo 1024
constexpr int kSlotStart = 65536 - 900;  // slot number of cycle 0, so that it wraps early
constexpr int kCfgWeight = 41;    // wait thresholds and weight sit at the bottom, unused here
constexpr int kCfgBase = kCfgWeight + 48;  // plane fence, quantum, strict and age limit sit below xon
constexpr int kCellWidth = [] {
  int width = 0;
  while ((1 << width) < kBankCells) width++;
  return width;
}();
constexpr bool kEcc = TB_ECC_EN != 0;
constexpr int kFlushCycles = 8;
constexpr int kRowBits = 512;
constexpr int kLinkBits = kCellWidth + 10;  // next cell and arrival stamp

// SECDED check bits for a data width: Hamming bits and overall parity
constexpr int check_bits(int data_bits) {
  int hamming = 1;
  while ((1 << hamming) < data_bits + hamming + 1) hamming++;
  return hamming + 1;
}

constexpr int code_bits(int data_bits) { return kEcc ? data_bits + check_bits(data_bits) : data_bits; }

constexpr int kRowCodeBits = code_bits(kRowBits);
constexpr int kLinkCodeBits = code_bits(kLinkBits);
constexpr int kFanoutCodeBits = code_bits(kPorts);

using Bits = std::vector<uint8_t>;

// Column of data bit k: the (k+1)-th integer from 3 up that is not a power of two
int column_of(int k) {
  int column = 2;
  for (int index = 0; index <= k; index++) {
    column++;
    while ((column & (column - 1)) == 0) column++;
  }
  return column;
}

// Stored word {P, C, D} of a data word, written from the code definition
Bits secded_encode(const Bits& data) {
  int n = static_cast<int>(data.size());
  int hamming = check_bits(n) - 1;
  Bits code = data;
  std::vector<uint8_t> check(hamming, 0);
  for (int k = 0; k < n; k++) {
    int column = column_of(k);
    for (int j = 0; j < hamming; j++) {
      if ((column >> j) & 1) check[j] ^= data[k];
    }
  }
  uint8_t parity = 0;
  for (uint8_t bit : data) parity ^= bit;
  for (int j = 0; j < hamming; j++) {
    code.push_back(check[j]);
    parity ^= check[j];
  }
  code.push_back(parity);
  return code;
}

// Syndrome {e, s} of a stored word
uint32_t secded_syndrome(const Bits& code, int data_bits) {
  int hamming = check_bits(data_bits) - 1;
  Bits data(code.begin(), code.begin() + data_bits);
  Bits fresh = secded_encode(data);
  uint32_t syndrome = 0;
  for (int j = 0; j < hamming; j++) {
    if (fresh[data_bits + j] != code[data_bits + j]) syndrome |= 1u << j;
  }
  uint8_t overall = 0;
  for (uint8_t bit : code) overall ^= bit;
  return syndrome | (static_cast<uint32_t>(overall) << hamming);
}

Bits bits_of(uint64_t value, int count) {
  Bits bits(count);
  for (int index = 0; index < count; index++) bits[index] = (value >> index) & 1u;
  return bits;
}

uint64_t value_of(const Bits& bits) {
  uint64_t value = 0;
  for (size_t index = 0; index < bits.size(); index++) {
    value |= static_cast<uint64_t>(bits[index] & 1u) << index;
  }
  return value;
}

using Row = std::array<uint32_t, kRowWords>;

// A cell as the testbench drives it
struct Cell {
  int id = 0;
  int output = 0;
  int cls = 0;
  int queue = 0;
  bool mcast = false;
  uint32_t dest = 0;           // multicast bitmap
  int copies_left = 0;         // multicast pops still to come
  int stamp = 0;               // arrival stamp, slot of the enqueue notice
  bool header_drop = false;    // never requests allocation
  int term_beat = 7;           // terminating beat
  bool framing = false;        // ends with a framing error
  std::vector<int64_t> beat_cycle;
  std::array<Row, 4> rows{};
  bool allocated = false;
  bool cancelled = false;      // in reception when a flush started
  int bank = 0;
  int addr = 0;
  int64_t link_cycle = 0;      // cycle in which it is linked
};

// Traffic mix of one scenario
struct Scenario {
  std::string name;
  uint64_t cycles = 0;
  int hot_queues = 0;          // 0: every queue, otherwise the first N queues
  double gap = 0.0;            // probability of an idle cycle before a beat
  double framing = 0.0;
  double header_drop = 0.0;
  double issue = 0.0;          // probability of a pop in a slot
  double pair = 0.5;           // probability of asking for two cells
  double cell_gap = 0.0;       // probability of idle time between cells
  double mcast = 0.0;          // probability of a multicast cell
  int mcast_classes = kClasses;  // multicast cells use classes below this
  int max_copies = 3;          // multicast pops per cell, drawn from 1 to this
  int admit_shift = 3;
  int xoff_level = 0;
  int xon_level = 0;
  uint64_t reset_at = 0;       // cycle of a reset in mid-traffic, 0 for none
  double link_single = 0.0;    // probability of a single-bit error in a popped link entry
  uint64_t link_double_at = 0; // step from which the next usable link entry gets two errors
  uint64_t free_flip_at = 0;   // step at which every stored free-list word of bank 0 gets one
  double fanout_single = 0.0;  // probability of a single-bit error in a bitmap entering the window
};

// Independent model of admission, banks, queues and occupancy
struct Model {
  struct Queue {
    int next_bank = 0;
    int pending = 0;
    std::deque<Cell*> linked;
  };

  std::array<int, kClasses> occ{};
  std::array<int, 2> free_cells{};
  std::array<std::vector<bool>, 2> owned;
  std::array<Queue, kQueues> queue;
  std::array<bool, kClasses> xoff{};

  void reset() {
    occ.fill(0);
    free_cells = {kBankCells, kBankCells};
    for (auto& bank : owned) bank.assign(kBankCells, false);
    for (auto& entry : queue) entry = Queue{};
    xoff.fill(false);
  }

  int bank_for(int q) const {
    const Queue& entry = queue[q];
    return (entry.linked.empty() && entry.pending == 0) ? 0 : entry.next_bank;
  }

  bool admits(int q, int cls, int shift) const {
    long limit = (static_cast<long>(free_cells[0] + free_cells[1]) << 3) >> shift;
    return occ[cls] < limit && free_cells[bank_for(q)] > 0;
  }
};

struct Read {
  int64_t cycle;
  int bank;
  int row;
  bool last;
  Cell* cell;
};

// A window entry as the testbench decodes it
struct WindowEntry {
  bool valid = false;
  int bank = 0;
  uint32_t dest = 0;
  bool operator==(const WindowEntry& other) const {
    return valid == other.valid && (!valid || (bank == other.bank && dest == other.dest));
  }
};

// Head stamp expected after a unicast pop
struct StampExpect {
  bool active = false;
  bool seen = false;
  int64_t first = 0;
  int64_t last = 0;
  int output = 0;
  int cls = 0;
  int stamp = 0;
};

// Counts reported per scenario
struct Stats {
  uint64_t allocs = 0;
  uint64_t drops = 0;
  uint64_t pops = 0;
  uint64_t pairs = 0;
  uint64_t hazards = 0;
  uint64_t mcast_links = 0;
  uint64_t mcast_pops = 0;
  uint64_t mcast_last = 0;
  uint64_t mcast_refills = 0;
  uint64_t mcast_link_at_pop = 0;
  uint64_t stamps = 0;
  uint64_t window_checks = 0;
  uint64_t reports = 0;
  uint64_t corrected_link = 0;
  uint64_t corrected_free = 0;
  uint64_t corrected_fanout = 0;
  uint64_t flushes = 0;
};

// A check the buffer must report, in the cycle given
struct ReportExpect {
  int64_t cycle;
  bool uncorrectable;
  int mem;
  int bank;
  int addr;
  uint32_t syndrome;
};

struct RowWrite {
  int64_t cycle;
  int row;
  Cell* cell;
};

// The ingress port's register of the cell in reception, loaded when its allocation is granted
struct CellRegister {
  int bank = 0;
  int addr = 0;
  bool mcast = false;
  int output = 0;
  int cls = 0;
};

class Testbench {
 public:
  explicit Testbench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->errorLimit(1 << 30);
    dut_ = std::make_unique<Vemb_voq_buffer>(context_.get());
  }

  void run(bool stop_on_fail, const std::vector<Scenario>& scenarios) {
    stop_on_fail_ = stop_on_fail;
    do_reset();
    for (const Scenario& scenario : scenarios) {
      run_scenario(scenario);
      if (stop_on_fail_ && failed_ > 0) break;
    }
    dut_->final();
#if VM_COVERAGE
    // Write the coverage data to EMB_COVERAGE_DIR, one file per bench
    static int bench_count = 0;
    const char* directory = std::getenv("EMB_COVERAGE_DIR");
    context_->coveragep()->write(std::string(directory ? directory : ".") + "/unit." + std::to_string(getpid()) + "." +
                              std::to_string(bench_count++) + ".dat");
#endif
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  // Random helpers
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }
  int pick(int count) { return std::uniform_int_distribution<int>(0, count - 1)(rng_); }

  void check(bool ok, const char* what, int detail_a = 0, int detail_b = 0) {
    if (ok) {
      passed_++;
      return;
    }
    failed_++;
    if (failed_ <= 20) {
      std::printf("  FAIL cycle %llu: %s (%d, %d)\n", static_cast<unsigned long long>(cycle_),
                  what, detail_a, detail_b);
    }
  }

  template <std::size_t N>
  void set_bits(VlWide<N>& wide, int low, int width, uint32_t value) {
    for (int bit = 0; bit < width; bit++) {
      int position = low + bit;
      uint32_t mask = 1u << (position % 32);
      if ((value >> bit) & 1u) {
        wide[position / 32] |= mask;
      } else {
        wide[position / 32] &= ~mask;
      }
    }
  }

  // Fields of cfg_t from the least significant end: wait thresholds and weight, plane fence (0),
  // quantum, strict and age limit below kCfgBase, then xon, xoff, credit reserves, admission
  // shifts, caps, thresholds and count
  void apply_config(const Scenario& scenario) {
    VlWide<7> cfg;
    for (int word = 0; word < 7; word++) cfg[word] = 0;
    set_bits(cfg, kCfgWeight + 2, 32, 0x01010101u);
    set_bits(cfg, kCfgWeight + 34, 4, 0xF);
    set_bits(cfg, kCfgWeight + 38, 10, 64);
    set_bits(cfg, kCfgBase + 0, 11, scenario.xon_level);
    set_bits(cfg, kCfgBase + 11, 11, scenario.xoff_level);
    for (int cls = 0; cls < kClasses; cls++) {
      set_bits(cfg, kCfgBase + 22 + 7 * cls, 7, 8);
      set_bits(cfg, kCfgBase + 50 + 4 * cls, 4, scenario.admit_shift);
    }
    set_bits(cfg, kCfgBase + 66, 4, 8);
    set_bits(cfg, kCfgBase + 70, 4, 4);
    set_bits(cfg, kCfgBase + 118, 3, 2);
    dut_->cfg_i = cfg;
    admit_shift_ = scenario.admit_shift;
    xoff_level_ = scenario.xoff_level;
    xon_level_ = scenario.xon_level;
  }

  void clear_inputs() {
    dut_->alloc_req_i = 0;
    dut_->alloc_mcast_i = 0;
    dut_->alloc_dest_i = 0;
    dut_->alloc_output_i = 0;
    dut_->alloc_cls_i = 0;
    dut_->release_i = 0;
    dut_->release_mcast_i = 0;
    dut_->release_bank_i = 0;
    dut_->release_addr_i = 0;
    dut_->release_output_i = 0;
    dut_->release_cls_i = 0;
    dut_->row_valid_i = 0;
    dut_->row_bank_i = 0;
    dut_->row_addr_i = 0;
    dut_->row_index_i = 0;
    dut_->row_last_i = 0;
    dut_->row_mcast_i = 0;
    dut_->row_output_i = 0;
    dut_->row_cls_i = 0;
    dut_->row_valid_next_i = 0;
    dut_->row_alloc_next_i = 0;
    dut_->row_index_next_i = 0;
    dut_->row_load_i = 0;
    for (int word = 0; word < kRowWords; word++) dut_->row_data_next_i[word] = 0;
    dut_->pop_valid_i = 0;
    dut_->pop_mcast_i = 0;
    dut_->pop_last_i = 0;
    dut_->pop_output_i = 0;
    dut_->pop_cls_i = 0;
    dut_->pop_count_i = 0;
    dut_->pop_head_bank_i = 0;
    dut_->rd_valid_i = 0;
    dut_->rd_valid_next_i = 0;
    dut_->rd_addr_i = 0;
    dut_->rd_index_i = 0;
    dut_->rd_last_i = 0;
    dut_->rd_cls_i = 0;
  }

  // Hold reset for two cycles and count the cycle after as cycle 0
  void do_reset() {
    clear_inputs();
    dut_->slot_i = 0;
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->eval();
    for (int edge = 0; edge < 2; edge++) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
    cycle_ = 0;
    seq_addr_.fill(0);
    seq_row_.fill(0);
    model_.reset();
    cells_.clear();
    current_ = nullptr;
    next_cell_start_ = 0;
    row_writes_.clear();
    cell_register_ = CellRegister{};
    reads_.clear();
    data_checks_.clear();
    releases_.clear();
    links_.clear();
    stamp_expect_ = StampExpect{};
    planned_pop_ = -1;
    window_settle_.fill(-1);
    report_expect_.clear();
    flush_d_ = -1;
    free_flip_active_ = false;
    // Give the first cell its beat 0 in the last reset cycle, so its
    // allocation request falls in cycle 0
    next_cell_start_ = -1;
    if (scenario_ != nullptr) current_ = new_cell(*scenario_);
  }

  // Build the beat schedule of the next cell
  Cell* new_cell(const Scenario& scenario) {
    auto cell = std::make_unique<Cell>();
    cell->id = next_id_++;
    if (chance(scenario.mcast)) {
      cell->mcast = true;
      cell->cls = pick(scenario.mcast_classes);
      cell->queue = kUnicastQueues + cell->cls;
      cell->output = 0;
      while (cell->dest == 0) cell->dest = static_cast<uint32_t>(pick(1 << kPorts));
      cell->copies_left = 1 + pick(scenario.max_copies);
    } else {
      int queue = scenario.hot_queues > 0 ? pick(scenario.hot_queues) : pick(kUnicastQueues);
      cell->queue = queue;
      cell->output = queue / kClasses;
      cell->cls = queue % kClasses;
    }
    for (auto& row : cell->rows) {
      for (auto& word : row) word = static_cast<uint32_t>(rng_());
    }
    cell->header_drop = chance(scenario.header_drop);
    int beats = 8;
    if (!cell->header_drop && chance(scenario.framing)) {
      cell->framing = true;
      int kind = pick(8);
      if (kind == 7) {
        // tlast missing on beat 7, beats run on to a later tlast
        cell->term_beat = 7;
        beats = 8 + 1 + pick(4);
      } else {
        // tlast early, on beats 0 to 6
        cell->term_beat = kind;
        beats = kind + 1;
      }
    }
    int64_t at = next_cell_start_;
    if (chance(scenario.cell_gap)) at += 1 + pick(12);
    for (int beat = 0; beat < beats; beat++) {
      if (beat > 0) at++;
      while (chance(scenario.gap)) at++;
      cell->beat_cycle.push_back(at);
    }
    next_cell_start_ = cell->beat_cycle.back() + 1;
    cells_.push_back(std::move(cell));
    return cells_.back().get();
  }

  // Rows whose two beats precede the terminating beat are written
  void schedule_rows(Cell* cell) {
    for (int row = 0; row < 4; row++) {
      int second = 2 * row + 1;
      bool complete = cell->framing ? (second < cell->term_beat) : true;
      if (!complete) break;
      int64_t after = cell->beat_cycle[second];
      int64_t write = (after % 2 == 0) ? after + 2 : after + 1;
      row_writes_.push_back({write, row, cell});
    }
    if (cell->framing) {
      releases_.push_back({cell->beat_cycle[cell->term_beat] + 1, 0, 0, false, cell});
    }
  }

  void run_scenario(const Scenario& scenario) {
    std::printf("scenario %s: %llu cycles\n", scenario.name.c_str(),
                static_cast<unsigned long long>(scenario.cycles));
    int failed_before = failed_;
    int passed_before = passed_;
    scenario_ = &scenario;
    apply_config(scenario);
    Stats stats;
    xoff_changes_ = 0;
    free_flip_active_ = false;
    link_double_done_ = false;
    for (uint64_t step = 0; step < scenario.cycles; step++) {
      if (scenario.reset_at != 0 && step == scenario.reset_at) {
        std::printf("  reset in mid-traffic at step %llu\n", static_cast<unsigned long long>(step));
        do_reset();
        apply_config(scenario);
      }
      step_ = step;
      one_cycle(scenario, stats);

      // Stop at the first failure when asked, which is enough to kill a planted fault
      if (stop_on_fail_ && failed_ > 0) {
        std::printf("  stopped at the first failure, step %llu\n", static_cast<unsigned long long>(step));
        break;
      }
    }
    auto count = [](uint64_t value) { return static_cast<unsigned long long>(value); };
    std::printf("  %llu allocated, %llu dropped, %llu pops (%llu pairs), %llu pops with a link\n",
                count(stats.allocs), count(stats.drops), count(stats.pops), count(stats.pairs),
                count(stats.hazards));
    std::printf("  multicast: %llu linked, %llu pops, %llu last, %llu refills, "
                "%llu links beside a last pop\n",
                count(stats.mcast_links), count(stats.mcast_pops), count(stats.mcast_last),
                count(stats.mcast_refills), count(stats.mcast_link_at_pop));
    std::printf("  %llu head stamps, %llu window entries compared\n", count(stats.stamps),
                count(stats.window_checks));
    std::printf("  %llu pause changes\n", static_cast<unsigned long long>(xoff_changes_));
    std::printf("  %llu queue memory reports: %llu corrected link words, %llu corrected free-list "
                "words, %llu corrected bitmaps, %llu flushes\n",
                count(stats.reports), count(stats.corrected_link), count(stats.corrected_free),
                count(stats.corrected_fanout), count(stats.flushes));
    if (kEcc && scenario.link_single > 0.0) {
      check(stats.corrected_link > 0, "single-bit link errors were injected and reported");
    }
    if (kEcc && scenario.link_double_at != 0) {
      check(stats.flushes == 1, "one flush after a double-bit link error",
            static_cast<int>(stats.flushes));
    }
    if (kEcc && scenario.free_flip_at != 0) {
      check(stats.corrected_free > 0, "corrected free-list words reported");
    }
    if (kEcc && scenario.fanout_single > 0.0) {
      check(stats.corrected_fanout > 0, "single-bit bitmap errors were injected and reported");
    }
    std::printf("  %d checks passed, %d failed\n", passed_ - passed_before, failed_ - failed_before);
  }

  int slot_of(int64_t cycle) const {
    return static_cast<int>((cycle / 8 + kSlotStart) & 0xFFFF);
  }

  WindowEntry window_entry(int cls, int entry) const {
    int low = (cls * kWindow + entry) * kWindowEntryBits;
    auto bit = [&](int position) {
      return (dut_->mcast_window_o[position / 32] >> (position % 32)) & 1u;
    };
    WindowEntry result;
    result.valid = bit(low + 33) != 0;
    result.bank = static_cast<int>(bit(low + 32));
    for (int port = 0; port < 32; port++) result.dest |= bit(low + port) << port;
    return result;
  }

  // Cancel the cell in reception and the head stamp of the pop that found the error
  void start_flush(int64_t first) {
    flush_d_ = first;
    for (auto& cell : cells_) {
      if (cell->allocated && cell->beat_cycle[cell->term_beat] >= first) cell->cancelled = true;
    }
    stamp_expect_ = StampExpect{};
  }

  // Link memory of a bank, through its RAM model
  auto& link_memory(int bank) {
    auto* root = dut_->rootp;
    return bank ? root->emb_voq_buffer__DOT__u_queues__DOT__g_pop__BRA__1__KET____DOT__u_link__DOT__g_flops__DOT__mem
                : root->emb_voq_buffer__DOT__u_queues__DOT__g_pop__BRA__0__KET____DOT__u_link__DOT__g_flops__DOT__mem;
  }

  // Flip bits of the link entry that a pop reads now and expect its report
  void inject_link(int bank, int addr, int flips) {
    uint64_t word = link_memory(bank)[addr];
    int first = pick(kLinkCodeBits);
    int second = first;
    while (flips == 2 && second == first) second = pick(kLinkCodeBits);
    word ^= 1ull << first;
    if (flips == 2) word ^= 1ull << second;
    link_memory(bank)[addr] = static_cast<uint32_t>(word);
    uint32_t syndrome = secded_syndrome(bits_of(word, kLinkCodeBits), kLinkBits);
    report_expect_.push_back({cycle_ + 2, flips == 2, 1, bank, addr, syndrome});
  }

  // Flip one bit of the bitmap that a linking cell reads now and expect its report
  // in the cycle after its link, when the bitmap enters the window
  void inject_fanout(const Cell& cell) {
#if TB_MCAST_EN
    auto* root = dut_->rootp;
    auto& mem = cell.bank ? root->emb_voq_buffer__DOT__g_mcast__DOT__g_bank__BRA__1__KET____DOT__u_fanout__DOT__g_flops__DOT__mem
                          : root->emb_voq_buffer__DOT__g_mcast__DOT__g_bank__BRA__0__KET____DOT__u_fanout__DOT__g_flops__DOT__mem;
    uint64_t word = mem[cell.addr] ^ (1ull << pick(kFanoutCodeBits));
    mem[cell.addr] = static_cast<uint8_t>(word);
    uint32_t syndrome = secded_syndrome(bits_of(word, kFanoutCodeBits), kPorts);
    report_expect_.push_back({cycle_ + 2, false, 3, cell.bank, cell.addr, syndrome});
#else
    (void)cell;
#endif
  }

  // One bit of every stored free-list word of bank 0. The array is found by its scope, because
  // Verilator keeps the free list as a class of its own rather than inlining it.
  void flip_free_list() {
    const VerilatedScope* scope =
        context_->scopeFind("TOP.emb_voq_buffer.u_banks.g_bank[0].u_free.u_list.g_flops");
    const VerilatedVar* var = scope ? scope->varFind("mem") : nullptr;
    const bool found = var != nullptr && var->udims() == 1 && var->elements(1) == kBankCells;
    check(found, "free-list array of bank 0 found", var ? var->elements(1) : -1, kBankCells);
    if (!found) return;
    auto* data = static_cast<uint8_t*>(var->datap());
    for (int addr = 0; addr < kBankCells; addr++) data[static_cast<size_t>(addr) * var->entSize()] ^= 1u;
  }

  bool rd_data_bit(int position) const {
    return (dut_->rd_data_o[position / 32] >> (position % 32)) & 1u;
  }

  // Compare the queue memory report with the checks this cycle should make
  void check_report(Stats& stats) {
    uint64_t report = dut_->queue_report_o;
    int syndrome = static_cast<int>(report & 0x7FF);
    int addr = static_cast<int>((report >> 11) & 0xFFF);
    int bank = static_cast<int>((report >> 23) & 1);
    bool log_uncorrectable = (report >> 24) & 1;
    int mem = static_cast<int>((report >> 25) & 7);
    bool log_more = (report >> 28) & 1;
    bool log_valid = (report >> 29) & 1;
    int uncorrectable = static_cast<int>((report >> 30) & 7);
    int corrected = static_cast<int>((report >> 33) & 7);

    std::vector<ReportExpect> now;
    for (const ReportExpect& expect : report_expect_) {
      if (expect.cycle == cycle_) now.push_back(expect);
    }
    std::erase_if(report_expect_, [&](const ReportExpect& expect) { return expect.cycle <= cycle_; });
    if (report != 0) stats.reports++;

    if (now.empty() && free_flip_active_) {
      check(uncorrectable == 0 && (corrected == 0 || (log_valid && mem == 2 && bank == 0 &&
                                                      !log_uncorrectable && syndrome == 0x13)),
            "free-list report", mem, corrected);
      stats.corrected_free += corrected;
      return;
    }
    int expect_corrected = 0;
    int expect_uncorrectable = 0;
    for (const ReportExpect& expect : now) {
      (expect.uncorrectable ? expect_uncorrectable : expect_corrected)++;
    }
    check(corrected == expect_corrected && uncorrectable == expect_uncorrectable, "report counts",
          corrected * 8 + uncorrectable, expect_corrected * 8 + expect_uncorrectable);
    check(log_valid == !now.empty() && log_more == (now.size() > 1), "report log flags", log_valid,
          log_more);
    if (now.size() == 1) {
      const ReportExpect& expect = now.front();
      check(mem == expect.mem && bank == expect.bank && addr == expect.addr &&
                log_uncorrectable == expect.uncorrectable,
            "report log entry", mem * 1000 + bank * 100 + addr,
            expect.mem * 1000 + expect.bank * 100 + expect.addr);
      check(static_cast<uint32_t>(syndrome) == expect.syndrome, "report syndrome", syndrome,
            static_cast<int>(expect.syndrome));
    }
    if (now.empty()) check(report == 0, "no report without a check");
    for (const ReportExpect& expect : now) {
      if (!expect.uncorrectable && expect.mem == 1) stats.corrected_link++;
      if (!expect.uncorrectable && expect.mem == 3) stats.corrected_fanout++;
    }
  }

  // Flush outputs, and the cells it counts from the model
  void check_flush(bool in_flush) {
    check(dut_->flush_o == (in_flush ? 1 : 0), "flush", dut_->flush_o, in_flush);
    bool start = flush_d_ >= 0 && cycle_ == flush_d_;
    check(dut_->flush_start_o == (start ? 1 : 0), "flush start", dut_->flush_start_o, start);
    uint64_t count = dut_->flush_count_o;
    bool last = flush_d_ >= 0 && cycle_ == flush_d_ + kFlushCycles - 1;
    check(((count >> 44) & 1) == (last ? 1u : 0u), "flush count valid", static_cast<int>(count >> 44),
          last);
    if (last) {
      for (int cls = 0; cls < kClasses; cls++) {
        int got = static_cast<int>((count >> (11 * cls)) & 0x7FF);
        check(got == model_.occ[cls], "flush count of a class", got, model_.occ[cls]);
      }
    }
  }

  // Inputs that the ingress port and the dequeue sequencer send a cycle ahead: the rows and
  // reads of the next cycle, the row register's next state, and the read registers, which
  // hold a read's cell and row from before its first read on
  void drive_next_state(const Cell* alloc_cell) {
    for (const RowWrite& write : row_writes_) {
      if (write.cycle != cycle_ + 1 || write.cell->cancelled) continue;
      dut_->row_valid_next_i = 1;
      dut_->row_index_next_i = write.row;
    }

    // Row 0 written in the next cycle, if the allocation of this cycle is granted
    if (alloc_cell != nullptr && cycle_ % 2 == 1 && alloc_cell->beat_cycle.size() > 1 &&
        alloc_cell->beat_cycle[1] == cycle_ && (!alloc_cell->framing || alloc_cell->term_beat > 1) &&
        !(flush_d_ >= 0 && alloc_cell->beat_cycle[alloc_cell->term_beat] >= flush_d_)) {
      dut_->row_alloc_next_i = 1;
      dut_->row_index_next_i = 0;
    }

    // The row register loads on the second beat of every row, written or not
    for (auto it = cells_.rbegin(); it != cells_.rend() && it - cells_.rbegin() < 3; ++it) {
      const Cell* cell = it->get();
      int last_beat = std::min(cell->term_beat, 7);
      for (int beat = 1; beat <= last_beat; beat += 2) {
        if (cell->beat_cycle[beat] != cycle_) continue;
        dut_->row_load_i = 1;
        for (int word = 0; word < kRowWords; word++) dut_->row_data_next_i[word] = cell->rows[beat / 2][word];
      }
    }

    uint32_t rd_valid_next = 0;
    for (const Read& read : reads_) {
      if (read.cycle != cycle_ + 1) continue;
      rd_valid_next |= 1u << read.bank;
    }
    dut_->rd_valid_next_i = rd_valid_next;
  }

  void one_cycle(const Scenario& scenario, Stats& stats) {
    clear_inputs();
    int phase = static_cast<int>(cycle_ % 8);
    dut_->phase_i = phase;
    dut_->slot_i = slot_of(cycle_);

    // Flush cycles D to D+7, and no allocation up to D+8
    bool in_flush = flush_d_ >= 0 && cycle_ >= flush_d_ && cycle_ < flush_d_ + kFlushCycles;
    bool alloc_blocked = flush_d_ >= 0 && cycle_ >= flush_d_ && cycle_ <= flush_d_ + kFlushCycles;
    if (kEcc && scenario.free_flip_at != 0 && step_ == scenario.free_flip_at) {
      std::printf("  flipping one bit of every free-list word of bank 0 at step %llu\n",
                  static_cast<unsigned long long>(step_));
      flip_free_list();
      free_flip_active_ = true;
    }

    // Start the next cell once the previous one has ended
    if (current_ == nullptr || current_->beat_cycle.back() < cycle_) {
      if (next_cell_start_ <= cycle_) next_cell_start_ = cycle_;
      current_ = new_cell(scenario);
    }

    // Allocation request in the cycle after beat 0
    Cell* alloc_cell = nullptr;
    for (auto it = cells_.rbegin(); it != cells_.rend() && it - cells_.rbegin() < 3; ++it) {
      Cell* cell = it->get();
      if (!cell->header_drop && cell->term_beat > 0 && cell->beat_cycle[0] + 1 == cycle_) {
        alloc_cell = cell;
      }
    }
    if (alloc_cell != nullptr && alloc_blocked) {
      // The ingress port checks no cell for admission in a flush
      stats.drops++;
      alloc_cell = nullptr;
    }
    if (alloc_cell != nullptr) {
      dut_->alloc_req_i = 1;
      dut_->alloc_mcast_i = alloc_cell->mcast;
      dut_->alloc_dest_i = alloc_cell->dest;
      dut_->alloc_output_i = alloc_cell->output;
      dut_->alloc_cls_i = alloc_cell->cls;
    }

    // Release after a framing error
    Cell* release = nullptr;
    for (const Read& entry : releases_) {
      if (entry.cycle == cycle_ && entry.cell->allocated && !entry.cell->cancelled) {
        release = entry.cell;
      }
    }
    if (release != nullptr) {
      Cell* cell = release;
      dut_->release_i = 1;
      dut_->release_mcast_i = cell->mcast;
      dut_->release_bank_i = cell->bank;
      dut_->release_addr_i = cell->addr;
      dut_->release_output_i = cell->output;
      dut_->release_cls_i = cell->cls;
    }

    // Row write, from the cell register that the ingress port holds in every cycle
    dut_->row_bank_i = cell_register_.bank;
    dut_->row_addr_i = cell_register_.addr;
    dut_->row_mcast_i = cell_register_.mcast;
    dut_->row_output_i = cell_register_.output;
    dut_->row_cls_i = cell_register_.cls;
    Cell* link_cell = nullptr;
    for (const RowWrite& write : row_writes_) {
      if (write.cycle != cycle_) continue;
      Cell* cell = write.cell;
      if (cell->cancelled) continue;
      bool last = (write.row == 3);
      check(cell->bank == cell_register_.bank && cell->addr == cell_register_.addr,
            "testbench row of the cell in the cell register", cell->id);
      dut_->row_valid_i = 1;
      dut_->row_index_i = write.row;
      dut_->row_last_i = last;
      if (last) link_cell = cell;
    }

    // Errors in the bitmap of a multicast cell that will enter the window when it links.
    // With at most one cell in its queue now, and one more linking this cycle, the window
    // has room for it.
    if (kEcc && scenario.fanout_single > 0.0 && link_cell != nullptr && link_cell->mcast &&
        flush_d_ < 0 && model_.queue[link_cell->queue].linked.size() + 1 < kWindow &&
        chance(scenario.fanout_single)) {
      inject_fanout(*link_cell);
    }

    // Choose the pop of phase 1 in phase 0, where the engine names the matched
    // output. Cells linked by the end of cycle p-2 can be popped in cycle p.
    dut_->match_output_i = pick(kPorts);
    if (phase == 0) {
      planned_pop_ = -1;
      if (!in_flush && chance(scenario.issue)) {
        std::vector<int> ready;
        std::vector<int> ready_hot;
        for (int queue = 0; queue < kQueues; queue++) {
          const auto& linked = model_.queue[queue].linked;
          if (!linked.empty() && linked.front()->link_cycle + 2 <= cycle_ + 1) {
            ready.push_back(queue);
            bool hot = queue < scenario.hot_queues || queue >= kUnicastQueues;
            if (scenario.hot_queues > 0 && hot) ready_hot.push_back(queue);
          }
        }
        if (!ready_hot.empty()) ready = ready_hot;
        if (!ready.empty()) planned_pop_ = ready[pick(static_cast<int>(ready.size()))];
      }
      if (planned_pop_ >= 0 && planned_pop_ < kUnicastQueues) {
        dut_->match_output_i = model_.queue[planned_pop_].linked.front()->output;
      }
    }

    // Pop in phase 1 of a slot
    int pop_queue = -1;
    int pop_count = 0;
    std::array<const Cell*, 2> start_cell{nullptr, nullptr};
    bool pop_mcast = false;
    bool pop_last = false;
    if (phase == 1 && !in_flush && planned_pop_ >= 0) {
      {
        pop_queue = planned_pop_;
        planned_pop_ = -1;
        const auto& linked = model_.queue[pop_queue].linked;
        int available = 0;
        while (available < 2 && available < static_cast<int>(linked.size()) &&
               linked[available]->link_cycle + 2 <= cycle_) {
          available++;
        }
        Cell* head = linked.front();
        pop_mcast = head->mcast;
        pop_count = (!pop_mcast && available == 2 && chance(scenario.pair)) ? 2 : 1;
        pop_last = pop_mcast && head->copies_left == 1;
        dut_->pop_valid_i = 1;
        dut_->pop_mcast_i = pop_mcast;
        dut_->pop_last_i = pop_last;
        dut_->pop_output_i = head->output;
        dut_->pop_cls_i = head->cls;
        dut_->pop_count_i = pop_count;
        dut_->pop_head_bank_i = head->bank;

        // The sequencer starts the transfer of each popped cell in the pop cycle
        for (int index = 0; index < pop_count; index++) {
          start_cell[linked[index]->bank] = linked[index];
        }

        // The next head's stamp follows a unicast pop that leaves cells behind
        int remaining = static_cast<int>(linked.size()) - pop_count;
        if (!pop_mcast && remaining > 0) {
          check(!stamp_expect_.active || stamp_expect_.seen, "head stamp before next pop");
          Cell* next = linked[pop_count];
          stamp_expect_ = StampExpect{.active = true,
                                      .first = cycle_ + 1,
                                      .last = cycle_ + 6,
                                      .output = next->output,
                                      .cls = next->cls,
                                      .stamp = next->stamp};
        }
        if (pop_last && linked.size() > static_cast<size_t>(kWindow)) stats.mcast_refills++;

        // Errors in the link entries this pop reads, where the entry names a next cell
        if (kEcc && !pop_mcast && flush_d_ < 0) {
          bool double_due = scenario.link_double_at != 0 && !link_double_done_ &&
                            step_ >= scenario.link_double_at;
          for (int index = 0; index < pop_count; index++) {
            Cell* cell = linked[index];
            if (linked.size() <= static_cast<size_t>(index) + 2) continue;
            if (double_due && index == 0) {
              std::printf("  double-bit error in the link entry of cell %d at cycle %lld\n",
                          cell->id, static_cast<long long>(cycle_));
              inject_link(cell->bank, cell->addr, 2);
              link_double_done_ = true;
              start_flush(cycle_ + 2);
              stats.flushes++;
              break;
            }
            if (chance(scenario.link_single)) inject_link(cell->bank, cell->addr, 1);
          }
        }
      }
    }

    // Row reads for earlier pops
    std::array<Read, 2> read_now{};
    std::array<bool, 2> read_here{false, false};
    for (const Read& read : reads_) {
      if (read.cycle != cycle_) continue;
      check(!read_here[read.bank], "testbench read collision", read.bank);
      read_now[read.bank] = read;
      read_here[read.bank] = true;
    }
    // The read address and row are the sequencer's registers, held between reads
    uint32_t rd_valid = 0;
    uint64_t rd_addr = 0;
    uint32_t rd_index = 0;
    uint32_t rd_last = 0;
    uint32_t rd_cls = 0;
    for (int bank = 0; bank < 2; bank++) {
      rd_addr |= static_cast<uint64_t>(seq_addr_[bank]) << (bank * kCellWidth);
      rd_index |= static_cast<uint32_t>(seq_row_[bank]) << (bank * 2);
      if (!read_here[bank]) continue;
      const Read* read = &read_now[bank];
      check(seq_addr_[bank] == read->cell->addr && seq_row_[bank] == read->row,
            "testbench read follows its start", bank, read->row);
      rd_valid |= 1u << bank;
      rd_last |= (read->last ? 1u : 0u) << bank;
      rd_cls |= static_cast<uint32_t>(read->cell->cls) << (bank * 2);
    }
    dut_->rd_valid_i = rd_valid;
    dut_->rd_addr_i = rd_addr;
    dut_->rd_index_i = rd_index;
    dut_->rd_last_i = rd_last;
    dut_->rd_cls_i = rd_cls;
    drive_next_state(alloc_cell);

    dut_->clk_i = 0;
    dut_->eval();

    // Admission, bank and address
    bool admitted = false;
    int alloc_bank = 0;
    if (alloc_cell != nullptr) {
      if (cycle_ == 0) std::printf("  allocation request in cycle 0 after reset\n");
      bool expect_ok = model_.admits(alloc_cell->queue, alloc_cell->cls, admit_shift_);
      int expect_bank = model_.bank_for(alloc_cell->queue);
      admitted = dut_->alloc_ok_o;
      check(admitted == expect_ok, "admission decision", admitted, expect_ok);
      if (admitted && expect_ok) {
        alloc_bank = dut_->alloc_bank_o;
        int addr = dut_->alloc_addr_o;
        check(alloc_bank == expect_bank, "allocation bank", alloc_bank, expect_bank);
        check(addr < kBankCells && !model_.owned[alloc_bank][addr], "allocated cell is free",
              alloc_bank, addr);
        alloc_cell->allocated = true;
        alloc_cell->cancelled =
            flush_d_ >= 0 && alloc_cell->beat_cycle[alloc_cell->term_beat] >= flush_d_;
        alloc_cell->bank = alloc_bank;
        alloc_cell->addr = addr;
        schedule_rows(alloc_cell);
      } else {
        admitted = false;
        stats.drops++;
      }
    }

    // Pop addresses
    if (pop_queue >= 0) {
      const auto& linked = model_.queue[pop_queue].linked;
      uint64_t pop_addr = dut_->pop_addr_o;
      for (int index = 0; index < pop_count; index++) {
        Cell* cell = linked[index];
        int got = static_cast<int>((pop_addr >> (cell->bank * kCellWidth)) & (kBankCells - 1));
        check(got == cell->addr, "pop address", got, cell->addr);
        if (index == 1) check(cell->bank != linked[0]->bank, "model pair in two banks");
      }
    }

    // Registered outputs: read data, enqueue notice, pause
    for (auto it = data_checks_.begin(); it != data_checks_.end();) {
      if (it->cycle != cycle_) {
        ++it;
        continue;
      }
      Bits data(kRowBits);
      for (int position = 0; position < kRowBits; position++) {
        data[position] = (it->cell->rows[it->row][position / 32] >> (position % 32)) & 1u;
      }
      Bits code = kEcc ? secded_encode(data) : data;
      bool same = true;
      for (int position = 0; position < kRowCodeBits; position++) {
        same = same && rd_data_bit(it->bank * kRowCodeBits + position) == (code[position] != 0);
      }
      check(same, "read code word", it->cell->id, it->row);
      it = data_checks_.erase(it);
    }
    // A cell that would link in a flush is never seen
    while (in_flush && !links_.empty() && links_.front()->link_cycle == cycle_) links_.pop_front();
    int enq = dut_->enq_o;
    bool expect_enq = !links_.empty() && links_.front()->link_cycle == cycle_;
    check(((enq >> 9) & 1) == (expect_enq ? 1 : 0), "enqueue notice valid", enq, expect_enq);
    if (expect_enq) {
      Cell* cell = links_.front();
      int expect = (1 << 9) | ((cell->mcast ? 1 : 0) << 8) | (cell->output << 3) |
                   (cell->cls << 1) | cell->bank;
      check(enq == expect, "enqueue notice fields", enq, expect);
    }

    // Head stamp: one in the allowed cycles after a unicast pop, none elsewhere
    uint32_t head_stamp = dut_->head_stamp_o;
    if ((head_stamp >> 17) & 1u) {
      bool expected = stamp_expect_.active && !stamp_expect_.seen &&
                      cycle_ >= stamp_expect_.first && cycle_ <= stamp_expect_.last;
      check(expected, "head stamp expected", static_cast<int>(head_stamp));
      if (expected) {
        int output = static_cast<int>((head_stamp >> 12) & 31u);
        int cls = static_cast<int>((head_stamp >> 10) & 3u);
        int stamp = static_cast<int>(head_stamp & kStampMask);
        check(output == stamp_expect_.output && cls == stamp_expect_.cls, "head stamp queue",
              output * kClasses + cls, stamp_expect_.output * kClasses + stamp_expect_.cls);
        check(stamp == stamp_expect_.stamp, "head stamp value", stamp, stamp_expect_.stamp);
        stamp_expect_.seen = true;
        stats.stamps++;
      }
    }
    if (stamp_expect_.active && cycle_ == stamp_expect_.last) {
      check(stamp_expect_.seen, "head stamp sent", stamp_expect_.output, stamp_expect_.cls);
      stamp_expect_.active = false;
    }

    // Multicast window: the oldest linked cells, except while a pop settles
    for (int cls = 0; cls < kClasses; cls++) {
      if (window_settle_[cls] >= cycle_) continue;
      const auto& linked = model_.queue[kUnicastQueues + cls].linked;
      for (int entry = 0; entry < kWindow; entry++) {
        WindowEntry expect;
        if (TB_MCAST_EN && entry < static_cast<int>(linked.size())) {
          expect = {true, linked[entry]->bank, linked[entry]->dest};
        }
        WindowEntry got = window_entry(cls, entry);
        check(got == expect, "multicast window entry", cls * kWindow + entry,
              expect.valid ? linked[entry]->id : -1);
        stats.window_checks++;
      }
    }
    check_report(stats);
    check_flush(in_flush);
    int xoff = dut_->ingress_xoff_o;
    for (int cls = 0; cls < kClasses; cls++) {
      check(((xoff >> cls) & 1) == (model_.xoff[cls] ? 1 : 0), "ingress pause", cls,
            model_.occ[cls]);
    }

    // Clock edge
    int errors_before = context_->errorCount();
    dut_->clk_i = 1;
    dut_->eval();
    check(context_->errorCount() == errors_before, "RTL assertions quiet");

    // Model update at the end of the cycle, pause first from the old occupancy
    for (int cls = 0; cls < kClasses; cls++) {
      bool before = model_.xoff[cls];
      if (model_.occ[cls] >= xoff_level_) {
        model_.xoff[cls] = true;
      } else if (model_.occ[cls] < xon_level_) {
        model_.xoff[cls] = false;
      }
      if (model_.xoff[cls] != before) xoff_changes_++;
    }
    if (admitted) {
      Model::Queue& queue = model_.queue[alloc_cell->queue];
      cell_register_ = CellRegister{.bank = alloc_bank,
                                    .addr = alloc_cell->addr,
                                    .mcast = alloc_cell->mcast,
                                    .output = alloc_cell->output,
                                    .cls = alloc_cell->cls};
      stats.allocs++;
      model_.owned[alloc_bank][alloc_cell->addr] = true;
      model_.free_cells[alloc_bank]--;
      model_.occ[alloc_cell->cls]++;
      queue.next_bank = 1 - alloc_bank;
      queue.pending++;
    }
    if (release != nullptr) {
      Cell* cell = release;
      Model::Queue& queue = model_.queue[cell->queue];
      model_.owned[cell->bank][cell->addr] = false;
      model_.free_cells[cell->bank]++;
      model_.occ[cell->cls]--;
      queue.next_bank = cell->bank;
      queue.pending--;
    }
    Cell* enq_cell = nullptr;
    if (expect_enq) {
      Cell* cell = links_.front();
      enq_cell = cell;
      links_.pop_front();
      Model::Queue& queue = model_.queue[cell->queue];
      queue.pending--;
      queue.linked.push_back(cell);
      cell->stamp = slot_of(cycle_) & kStampMask;
      if (cell->mcast) {
        stats.mcast_links++;
        if (pop_last && pop_queue == cell->queue) stats.mcast_link_at_pop++;
      }
    }
    if (link_cell != nullptr) {
      link_cell->link_cycle = cycle_ + 1;
      links_.push_back(link_cell);
    }
    if (pop_queue >= 0) {
      auto& linked = model_.queue[pop_queue].linked;
      if (enq_cell != nullptr && enq_cell->queue == pop_queue &&
          linked.size() <= static_cast<size_t>(pop_count) + 1) {
        stats.hazards++;
      }
      if (pop_mcast) {
        // A copy reads the head cell, and the last one also takes it off the queue and frees it
        Cell* cell = linked.front();
        cell->copies_left--;
        for (int row = 0; row < 4; row++) {
          reads_.push_back({cycle_ + 2 + 2 * row, cell->bank, row, pop_last && row == 3, cell});
        }
        if (pop_last) {
          linked.pop_front();
          window_settle_[cell->cls] = cycle_ + 4;
          stats.mcast_last++;
        }
        stats.mcast_pops++;
      } else {
        for (int index = 0; index < pop_count; index++) {
          Cell* cell = linked.front();
          linked.pop_front();
          for (int row = 0; row < 4; row++) {
            reads_.push_back({cycle_ + 2 + 2 * row, cell->bank, row, row == 3, cell});
          }
        }
        stats.pops++;
        if (pop_count == 2) stats.pairs++;
      }
    }
    for (int bank = 0; bank < 2; bank++) {
      if (!read_here[bank]) continue;
      const Read* read = &read_now[bank];
      data_checks_.push_back({cycle_ + 1, bank, read->row, false, read->cell});
      if (read->last) {
        Cell* cell = read->cell;
        model_.owned[bank][cell->addr] = false;
        model_.free_cells[bank]++;
        model_.occ[cell->cls]--;
      }
    }

    // The flush returns the buffer to its reset state at the end of D+7
    if (flush_d_ >= 0 && cycle_ == flush_d_ + kFlushCycles - 1) {
      check(reads_.empty(), "no read after the flush count");
      std::array<bool, kClasses> xoff_kept = model_.xoff;
      model_.reset();
      model_.xoff = xoff_kept;
      links_.clear();
      stamp_expect_ = StampExpect{};
      window_settle_.fill(-1);
    }
    if (flush_d_ >= 0 && cycle_ == flush_d_ + kFlushCycles) flush_d_ = -1;

    // Drop finished schedule entries
    std::erase_if(row_writes_, [&](const RowWrite& write) { return write.cycle <= cycle_; });
    std::erase_if(reads_, [&](const Read& read) { return read.cycle <= cycle_; });
    std::erase_if(releases_, [&](const Read& entry) { return entry.cycle <= cycle_; });

    // The sequencer's registers: a start loads the cell and row 0, a read steps the row
    for (int bank = 0; bank < 2; bank++) {
      if (start_cell[bank] != nullptr) {
        seq_addr_[bank] = start_cell[bank]->addr;
        seq_row_[bank] = 0;
      } else if (read_here[bank]) {
        seq_row_[bank] = (seq_row_[bank] + 1) & 3;
      }
    }

    cycle_++;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_voq_buffer> dut_;
  Model model_;
  std::deque<std::unique_ptr<Cell>> cells_;
  Cell* current_ = nullptr;
  const Scenario* scenario_ = nullptr;
  int64_t next_cell_start_ = 0;
  std::vector<RowWrite> row_writes_;
  CellRegister cell_register_;
  std::vector<Read> reads_;
  std::vector<Read> data_checks_;
  std::vector<Read> releases_;
  std::deque<Cell*> links_;
  StampExpect stamp_expect_;
  int planned_pop_ = -1;
  std::vector<ReportExpect> report_expect_;
  uint64_t step_ = 0;
  int64_t flush_d_ = -1;           // first cycle of the flush the testbench caused
  bool free_flip_active_ = false;  // free-list words of bank 0 carry a corrected error
  bool link_double_done_ = false;
  std::array<int64_t, kClasses> window_settle_{};  // last cycle a popped window may lag
  int64_t cycle_ = 0;
  std::array<int, 2> seq_addr_{};  // the dequeue sequencer's read address per bank
  std::array<int, 2> seq_row_{};   // and its row
  int next_id_ = 0;
  int admit_shift_ = 3;
  int xoff_level_ = 0;
  int xon_level_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  bool stop_on_fail_ = false;
  uint64_t xoff_changes_ = 0;
};

std::vector<Scenario> build_scenarios() {
  // Pause levels scale with the buffer
  int xoff = kCells / 6;
  int xon = kCells / 10;
  double mcast = TB_MCAST_EN ? 0.2 : 0.0;
  std::vector<Scenario> list;

  Scenario mixed{.name = "mixed", .cycles = 60000, .hot_queues = 0, .gap = 0.15, .framing = 0.05,
                 .header_drop = 0.03, .issue = 0.9, .pair = 0.5, .cell_gap = 0.1, .mcast = mcast,
                 .admit_shift = 3, .xoff_level = xoff, .xon_level = xon};
  list.push_back(mixed);

  if (TB_MCAST_EN) {
    Scenario line{.name = "one multicast queue at line rate", .cycles = 30000, .hot_queues = 1,
                  .gap = 0.0, .framing = 0.0, .header_drop = 0.0, .issue = 1.0, .pair = 0.5,
                  .cell_gap = 0.05, .mcast = 1.0, .mcast_classes = 1, .max_copies = 2,
                  .admit_shift = 3, .xoff_level = xoff, .xon_level = xon};
    list.push_back(line);

    Scenario short_queue = line;
    short_queue.name = "short multicast queues beside unicast, links beside pops";
    short_queue.mcast = 0.5;
    short_queue.mcast_classes = 2;
    short_queue.max_copies = 1;
    short_queue.gap = 0.05;
    short_queue.framing = 0.05;
    list.push_back(short_queue);
  }

  Scenario hot{.name = "one queue at line rate", .cycles = 40000, .hot_queues = 1, .gap = 0.0,
               .framing = 0.0, .header_drop = 0.0, .issue = 1.0, .pair = 0.3, .cell_gap = 0.05,
               .admit_shift = 3, .xoff_level = xoff, .xon_level = xon};
  list.push_back(hot);

  Scenario pairs = hot;
  pairs.name = "one queue, pairs with links behind the head";
  pairs.issue = 0.6;
  pairs.pair = 1.0;
  pairs.gap = 0.02;
  list.push_back(pairs);

  Scenario single = hot;
  single.name = "one queue, single pops, jittered";
  single.gap = 0.1;
  single.pair = 0.0;
  single.issue = 0.9;
  list.push_back(single);

  Scenario framing = hot;
  framing.name = "one queue with framing errors";
  framing.framing = 0.3;
  framing.gap = 0.05;
  framing.hot_queues = 2;
  list.push_back(framing);

  Scenario fill{.name = "fill to full banks", .cycles = static_cast<uint64_t>(kCells) * 14,
                .hot_queues = 3, .gap = 0.0, .framing = 0.02, .header_drop = 0.0, .issue = 0.0,
                .pair = 0.5, .cell_gap = 0.0, .mcast = mcast, .admit_shift = 0,
                .xoff_level = xoff, .xon_level = xon};
  list.push_back(fill);

  Scenario drain = fill;
  drain.name = "drain";
  drain.issue = 1.0;
  drain.pair = 0.9;
  drain.cycles = static_cast<uint64_t>(kCells) * 8;
  list.push_back(drain);

  Scenario threshold = mixed;
  threshold.name = "class thresholds";
  threshold.issue = 0.35;
  threshold.gap = 0.0;
  threshold.cell_gap = 0.0;
  threshold.admit_shift = 2;
  threshold.cycles = static_cast<uint64_t>(kCells) * 20;
  list.push_back(threshold);

  Scenario tight = threshold;
  tight.name = "tight thresholds";
  tight.admit_shift = 5;
  tight.issue = 0.2;
  list.push_back(tight);

  Scenario reset = mixed;
  reset.name = "reset in mid-traffic";
  reset.issue = 0.5;
  reset.cycles = 30000;
  reset.reset_at = 12345;
  list.push_back(reset);

  Scenario after = mixed;
  after.name = "mixed after reset";
  after.cycles = 30000;
  list.push_back(after);

  if (TB_ECC_EN) {
    Scenario link_single = pairs;
    link_single.name = "single-bit errors in popped link entries";
    link_single.cycles = 20000;
    link_single.link_single = 0.2;
    list.push_back(link_single);

    Scenario free_single = mixed;
    free_single.name = "single-bit errors in stored free-list words";
    free_single.cycles = 20000;
    free_single.free_flip_at = 4000;
    list.push_back(free_single);

    Scenario link_double = mixed;
    link_double.name = "double-bit link error flushes the input";
    link_double.cycles = 20000;
    link_double.issue = 0.6;
    link_double.link_single = 0.02;
    link_double.link_double_at = 8000;
    list.push_back(link_double);

    Scenario flush_hot = hot;
    flush_hot.name = "flush with one queue at line rate and framing errors";
    flush_hot.cycles = 12000;
    flush_hot.framing = 0.1;
    flush_hot.gap = 0.05;
    flush_hot.issue = 0.5;
    flush_hot.pair = 0.5;
    flush_hot.link_double_at = 3000;
    list.push_back(flush_hot);

    Scenario recover = mixed;
    recover.name = "mixed after a flush";
    recover.cycles = 20000;
    list.push_back(recover);

    if (TB_MCAST_EN) {
      Scenario fanout_single{.name = "single-bit errors in bitmaps entering the window", .cycles = 10000,
                             .hot_queues = 1, .gap = 0.05, .framing = 0.0, .header_drop = 0.0,
                             .issue = 1.0, .pair = 0.5, .cell_gap = 0.05, .mcast = 0.5, .mcast_classes = 2,
                             .max_copies = 1, .admit_shift = 3, .xoff_level = xoff, .xon_level = xon,
                             .fanout_single = 0.5};
      list.push_back(fanout_single);
    }
  }
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> args(argv + 1, argv + argc);
  std::printf("VOQ buffer unit test: %d ports, %d cells, multicast %s\n", kPorts, kCells,
              TB_MCAST_EN ? "on" : "off");
  bool stop_on_fail = std::find(args.begin(), args.end(), "--stop-on-fail") != args.end();
  int passed = 0;
  int failed = 0;
  for (uint64_t seed : {1ull, 2ull}) {
    std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
    Testbench bench(seed);
    bench.run(stop_on_fail, build_scenarios());
    passed += bench.passed();
    failed += bench.failed();
    if (failed > 0 && stop_on_fail) break;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
