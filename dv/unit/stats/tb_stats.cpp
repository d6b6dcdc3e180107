// Statistics and control unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vemb_stats_tb_top.h"
#include "Vemb_stats_tb_top___024root.h"
#include "verilated.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace {

constexpr int kPorts = TB_PORTS;
constexpr bool kStats = TB_STATS_EN != 0;
constexpr bool kEcc = TB_ECC_EN != 0;
constexpr int kClasses = 4;
constexpr int kBanks = 2;
constexpr int kIndices = 32;
constexpr int kWaitStates = 6;

// Read and event race, from the interface specification, Reading a counter. An event this many
// cycles before the access phase is always in the value read, and one this many cycles after it
// never is.
constexpr int kIncludeDelayHeld = 4;
constexpr int kExcludeDelayHeld = 0;
constexpr int kIncludeDelaySummed = 16;
constexpr int kExcludeDelaySummed = 2;

// Interrupt status is set within this many cycles of its event
constexpr int kStatusDelay = 4;

// Register map, from the interface specification, Registers
constexpr uint16_t kIdAddr = 0x000;
constexpr uint16_t kCtrlAddr = 0x008;
constexpr uint16_t kBuildAddr = 0x004;
constexpr uint16_t kStatsPortAddr = 0x010;
constexpr uint16_t kIrqStatusAddr = 0x014;
constexpr uint16_t kIrqEnableAddr = 0x018;
constexpr uint16_t kFlushPortsAddr = 0x01C;
constexpr uint16_t kFlushOutputsAddr = 0x02C;
constexpr uint16_t kErrLogAddr = 0x020;
constexpr uint16_t kErrAddrAddr = 0x024;
constexpr uint16_t kErrSyndromeAddr = 0x028;
constexpr uint16_t kDropAddr = 0x400;
constexpr uint16_t kDropStride = 0x20;
constexpr uint16_t kDropFlushOffset = 0x1C;
constexpr uint16_t kAgeLimitAddr = 0x128;
constexpr uint16_t kEgressModeAddr = 0x12C;
constexpr uint16_t kQuantumAddr = 0x130;
constexpr uint16_t kActiveDelta = 0x100;
constexpr uint16_t kWindowAddr = 0x800;

// Counter indices
constexpr int kKindEnq = 0;
constexpr int kKindAdmit = 1;
constexpr int kKindDest = 2;
constexpr int kKindTx = 3;
constexpr int kKindFlush = 4;
constexpr int kKindOutputDrop = 5;
constexpr int kIndexCrc = 24;
constexpr int kIndexFraming = 25;
constexpr int kIndexInCorrected = 26;
constexpr int kIndexInCellError = 27;
constexpr int kIndexInQueueError = 28;
constexpr int kIndexOutCorrected = 29;
constexpr int kIndexOutCellError = 30;
constexpr int kIndexOutQueueError = 31;

// Drop kinds as the ingress port codes them
constexpr int kDropCrc = 0;
constexpr int kDropDest = 1;
constexpr int kDropFraming = 2;
constexpr int kDropAdmit = 3;
constexpr int kDropFlush = 4;

// Interrupt status bits
constexpr uint32_t kIrqCorrected = 1u << 0;
constexpr uint32_t kIrqPoisoned = 1u << 1;
constexpr uint32_t kIrqEgressUncorrectable = 1u << 2;
constexpr uint32_t kIrqIngressDrop = 1u << 3;
constexpr uint32_t kIrqFlush = 1u << 4;
constexpr uint32_t kIrqOutputFlush = 1u << 5;
constexpr uint32_t kIrqFatalMask = kIrqFlush | kIrqOutputFlush;

// Error reports of one port, in the order of the flat report input
constexpr int kReportInData = 0;
constexpr int kReportInQueue = 1;
constexpr int kReportOutData = 2;
constexpr int kReportOutQueue = 3;
constexpr int kReports = 4;
constexpr int kReportW = 36;
constexpr int kOccW = 11;

// One unit's error report: counts, and the error to log
struct Report {
  int corrected = 0;
  int uncorrectable = 0;
  bool log_valid = false;
  bool log_more = false;
  int mem = 0;
  bool log_uncorrectable = false;
  int bank = 0;
  int addr = 0;
  int syndrome = 0;

  // Packed as emb_pkg::ecc_report_t, first field most significant
  uint64_t pack() const {
    uint64_t word = static_cast<uint64_t>(corrected & 7);
    word = (word << 3) | static_cast<uint64_t>(uncorrectable & 7);
    word = (word << 1) | (log_valid ? 1 : 0);
    word = (word << 1) | (log_more ? 1 : 0);
    word = (word << 3) | static_cast<uint64_t>(mem & 7);
    word = (word << 1) | (log_uncorrectable ? 1 : 0);
    word = (word << 1) | static_cast<uint64_t>(bank & 1);
    word = (word << 12) | static_cast<uint64_t>(addr & 0xFFF);
    word = (word << 11) | static_cast<uint64_t>(syndrome & 0x7FF);
    return word;
  }
};

struct PortEvents {
  bool drop = false;
  int drop_kind = 0;
  int drop_cls = 0;
  bool enq = false;
  int enq_cls = 0;
  bool credit = false;
  int credit_cls = 0;
  bool flush = false;
  std::array<int, kClasses> flush_count{};
  std::array<bool, kBanks> poison{};
  std::array<int, kBanks> poison_cls{};
  std::array<Report, kReports> report{};
  bool flush_start = false;
  bool output_flush_start = false;
  bool output_flush = false;
  std::array<int, kClasses> output_flush_count{};
};

// Traffic mix of one phase of the test
struct Mix {
  double beat = 0.0;           // probability of an ingress beat in a cycle
  double short_cell = 0.0;     // cell ended early by tlast, often on beat 0
  double missing_tlast = 0.0;  // cell without tlast on beat 7
  double credit_gap = 0.0;     // probability of an idle cycle between credits
  bool credits = true;
  double flush = 0.0;          // probability of a flush count in a cycle, at least 9 apart
  double poison = 0.0;         // probability of a poison drop per bank and cycle
  double error = 0.0;          // probability of a non-zero error report per unit and cycle
  int error_max = 1;           // largest count in one report
  double output_flush = 0.0;   // probability of an output flush count in a cycle, at least 20 apart
};

// Ingress framing stand-in that produces events with the ingress port's timing
struct IngressGen {
  int beat = 0;
  bool discard = false;
  bool short_cell = false;
  int short_len = 0;
  bool missing = false;
};

class Tb {
 public:
  explicit Tb(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    dut_ = std::make_unique<Vemb_stats_tb_top>(ctx_.get());
    credit_next_.assign(kPorts, 0);
    flush_next_.assign(kPorts, 0);
    output_flush_next_.assign(kPorts, 0);
    gen_.assign(kPorts, IngressGen{});
    clear_model();
  }

  ~Tb() {
    dut_->final();
#if VM_COVERAGE
    // Write the coverage data to EMB_COVERAGE_DIR, one file per bench
    static int bench_count = 0;
    const char* directory = std::getenv("EMB_COVERAGE_DIR");
    ctx_->coveragep()->write(std::string(directory ? directory : ".") + "/unit." + std::to_string(getpid()) + "." +
                              std::to_string(bench_count++) + ".dat");
#endif
  }

  int failures() const { return failures_; }
  int checks() const { return checks_; }

  void check(bool ok, const std::string& what) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 20) {
        std::printf("FAIL at cycle %lld: %s\n", static_cast<long long>(cycle_), what.c_str());
      }
    }
  }

  // Hold reset for a few cycles and count cycle 0 as the first one out of reset
  void reset(int cycles) {
    dut_->rst_ni = 0;
    idle_inputs();
    for (int i = 0; i < cycles; i++) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
    }
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 1;
    cycle_ = 0;
    scheduled_.clear();
    gen_.assign(kPorts, IngressGen{});
    for (int port = 0; port < kPorts; port++) credit_next_[port] = uniform(0, 7);
    flush_next_.assign(kPorts, 0);
    output_flush_next_.assign(kPorts, 0);
    clear_model();
  }

  void set_mix(const Mix& mix) { mix_ = mix; }

  // Advance one cycle with traffic
  void tick() {
    generate();
    std::vector<PortEvents> events(kPorts);
    auto found = scheduled_.find(cycle_);
    if (found != scheduled_.end()) {
      events = found->second;
      scheduled_.erase(found);
    }
    drive(events);
    dut_->eval();
    sample_apb();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    cycle_++;
  }

  // One APB access, returning data, error flag and wait states
  struct ApbResult {
    uint32_t data = 0;
    bool error = false;
    int waits = 0;
    int64_t access_cycle = 0;
  };

  ApbResult apb(bool write, uint16_t addr, uint32_t data = 0, uint8_t strobe = 0xF) {
    apb_ = ApbState{};
    apb_.active = true;
    apb_.write = write;
    apb_.addr = addr;
    apb_.data = data;
    apb_.strobe = strobe;
    int guard = 0;
    while (!apb_.done) {
      tick();
      if (++guard > 64) {
        check(false, "APB access never completed");
        break;
      }
    }
    apb_.active = false;
    return ApbResult{apb_.rdata, apb_.error, apb_.waits, apb_.access_cycle};
  }

  uint32_t read(uint16_t addr, bool expect_error = false) {
    ApbResult result = apb(false, addr);
    check(result.error == expect_error, "error flag of read at " + hex(addr));
    return result.data;
  }

  void write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF, bool expect_error = false) {
    ApbResult result = apb(true, addr, data, strobe);
    check(result.error == expect_error, "error flag of write at " + hex(addr));
    check(result.waits == 0, "no wait state on a write at " + hex(addr));
  }

  // Read one counter through the window and check it against the model
  void read_counter(int port, int index) {
    if (port != window_port_) {
      write(kStatsPortAddr, static_cast<uint32_t>(port));
      window_port_ = port;
    }
    ApbResult low = apb(false, static_cast<uint16_t>(kWindowAddr + 8 * index));
    ApbResult high = apb(false, static_cast<uint16_t>(kWindowAddr + 8 * index + 4));
    check(!low.error && !high.error, "window read error");
    check(low.waits == kWaitStates && high.waits == kWaitStates,
          "window read wait states " + std::to_string(low.waits) + " and " +
              std::to_string(high.waits));
    uint64_t value = (static_cast<uint64_t>(high.data & 0xFFFF) << 32) | low.data;
    check((high.data >> 16) == 0, "high word bits 31:16 read 0");
    const History& history = events_[port][index];
    bool held = held_event(index);
    int include = held ? kIncludeDelayHeld : kIncludeDelaySummed;
    int exclude = held ? kExcludeDelayHeld : kExcludeDelaySummed;
    uint64_t lower = count_until(history, low.access_cycle - include);
    uint64_t upper = count_until(history, low.access_cycle + exclude - 1);
    uint64_t total = read_sum_[port][index] + value;
    check(total >= lower && total <= upper,
          "port " + std::to_string(port) + " counter " + std::to_string(index) + ": read " +
              std::to_string(value) + " after " + std::to_string(read_sum_[port][index]) +
              ", expected a running total in [" + std::to_string(lower) + ", " +
              std::to_string(upper) + "]");
    read_sum_[port][index] = total;
  }

  // Idle the traffic and read every counter to its end
  void drain_and_compare() {
    set_mix(quiet_mix());
    for (int i = 0; i < 64; i++) tick();
    for (int port = 0; port < kPorts; port++) {
      for (int index = 0; index < kIndices; index++) {
        read_counter(port, index);
        uint64_t expected = count_until(events_[port][index], cycle_);
        check(read_sum_[port][index] == expected,
              "port " + std::to_string(port) + " counter " + std::to_string(index) + " total " +
                  std::to_string(read_sum_[port][index]) + ", events " +
                  std::to_string(expected));
      }
    }
  }

  uint64_t event_total() const {
    uint64_t total = 0;
    for (const auto& port : events_) {
      for (const auto& index : port) {
        for (const auto& entry : index) total += entry.second;
      }
    }
    return total;
  }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int64_t cycle() const { return cycle_; }
  uint32_t cfg_bits(int low, int width) const {
    uint32_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      int position = low + bit;
      value |= ((dut_->cfg_o[position / 32] >> (position % 32)) & 1u) << bit;
    }
    return value;
  }
  void forget_window_port() { window_port_ = -1; }

  // Counters of events taken one at a time, as against counters of summed events
  static bool held_event(int index) {
    return index < kKindFlush * kClasses || index == kIndexCrc;
  }

  // Write a counter of port 0 straight into its input lane. Counts near 2^32 and 2^48 take too
  // long to reach by events, so the high word and the wrap are tested this way. The row is the
  // counter index for indices below 12, which sit in the input lane.
  void preload(int index, uint64_t value) {
#if TB_STATS_EN
    auto* root = dut_->rootp;
    root->emb_stats_tb_top__DOT__g_stats__DOT__u_stats__DOT__g_file__BRA__0__KET____DOT__g_lane__BRA__0__KET____DOT__u_counters__DOT__g_flops__DOT__mem[index] = value;
    root->emb_stats_tb_top__DOT__g_stats__DOT__u_stats__DOT__g_file__BRA__0__KET____DOT__g_lane__BRA__0__KET____DOT__row_valid_q |=
        uint32_t{1} << index;
#else
    (void)index;
    (void)value;
#endif
  }

  void enqueue_at(int port, int cls, int64_t when) { schedule_enq(port, when, cls); }

  // Directed events for the interrupt and error log tests, counted like any other
  void report_at(int port, int which, const Report& report, int64_t when) {
    at(when)[port].report[which] = report;
    record_report(port, which, report, when);
  }

  void drop_at(int port, int kind, int cls, int64_t when) { schedule_drop(port, when, kind, cls); }

  void flush_start_at(int port, int64_t when) { at(when)[port].flush_start = true; }

  void output_flush_start_at(int port, int64_t when) { at(when)[port].output_flush_start = true; }

  void set_drop_flush_count(int port, uint32_t value) {
    set_wide(dut_->drop_flush_count_i, 32 * port, 32, value);
  }

  bool irq() const { return dut_->irq_o != 0; }
  bool irq_fatal() const { return dut_->irq_fatal_o != 0; }

  // A read request made straight at the statistics block in the first cycle out of reset
  void direct_read_at_reset_end() {
    check(cycle_ == 0, "direct read starts in the first cycle out of reset");
    Mix saved = mix_;
    set_mix(quiet_mix());
    dut_->direct_i = 1;
    dut_->direct_req_i = 1;
    dut_->direct_port_i = 0;
    dut_->direct_index_i = kIndexFraming;
    dut_->direct_high_i = 0;
    int waited = 0;
    bool acked = false;
    while (!acked && waited < 16) {
      dut_->eval();
      acked = dut_->direct_ack_o;
      if (acked) check(dut_->direct_rdata_o == 0, "counter reads 0 right after reset");
      tick();
      waited++;
    }
    check(acked, "a request in the first cycle out of reset is answered within 16 cycles");
    dut_->direct_req_i = 0;
    tick();
    dut_->direct_i = 0;
    set_mix(saved);
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%03X", value);
    return text;
  }

 private:
  struct ApbState {
    bool active = false;
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0;
    int stage = 0;           // 0 setup, 1 access
    bool done = false;
    uint32_t rdata = 0;
    bool error = false;
    int waits = 0;
    int64_t access_cycle = 0;
  };

  // Events of one counter: cycle and number of events, sorted by cycle
  using History = std::vector<std::pair<int64_t, uint64_t>>;

  static uint64_t count_until(const History& history, int64_t last_cycle) {
    uint64_t total = 0;
    for (const auto& entry : history) {
      if (entry.first > last_cycle) break;
      total += entry.second;
    }
    return total;
  }

  // The current mix with every event source off
  Mix quiet_mix() const {
    Mix quiet = mix_;
    quiet.beat = 0.0;
    quiet.credits = false;
    quiet.flush = 0.0;
    quiet.output_flush = 0.0;
    quiet.poison = 0.0;
    quiet.error = 0.0;
    return quiet;
  }

  void clear_model() {
    events_.assign(kPorts, std::vector<History>(kIndices));
    read_sum_.assign(kPorts, std::vector<uint64_t>(kIndices, 0));
    window_port_ = -1;
  }

  std::vector<PortEvents>& at(int64_t when) {
    auto& slot = scheduled_[when];
    if (slot.empty()) slot.resize(kPorts);
    return slot;
  }

  // Draw this cycle's beats and credits and schedule their events
  void generate() {
    for (int port = 0; port < kPorts; port++) {
      IngressGen& gen = gen_[port];
      if (chance(mix_.beat)) {
        if (gen.discard) {
          gen.discard = !chance(0.3);
        } else {
          if (gen.beat == 0) {
            gen.short_cell = chance(mix_.short_cell);
            gen.short_len = chance(0.5) ? 0 : uniform(0, 6);
            gen.missing = !gen.short_cell && chance(mix_.missing_tlast);
          }
          bool terminating = gen.short_cell ? gen.beat == gen.short_len : gen.beat == 7;
          if (terminating) {
            int cls = uniform(0, kClasses - 1);
            if (gen.short_cell || gen.missing) {
              schedule_drop(port, cycle_ + 1, kDropFraming, cls);
              gen.discard = gen.missing;
            } else {
              int outcome = uniform(0, 6);
              if (outcome <= 2) {
                // Linked at the end of W+1, W the first even cycle after the last beat
                int64_t written = cycle_ + ((cycle_ & 1) ? 1 : 2);
                schedule_enq(port, written + 1, cls);
              } else {
                int kind = outcome == 3   ? kDropCrc
                           : outcome == 4 ? kDropDest
                           : outcome == 5 ? kDropAdmit
                                          : kDropFlush;
                schedule_drop(port, cycle_ + 1, kind, cls);
              }
            }
            gen.beat = 0;
          } else {
            gen.beat++;
          }
        }
      }
      if (mix_.credits && cycle_ >= credit_next_[port]) {
        if (!chance(mix_.credit_gap)) {
          int cls = uniform(0, kClasses - 1);
          at(cycle_)[port].credit = true;
          at(cycle_)[port].credit_cls = cls;
          record(port, kKindTx * kClasses + cls, cycle_, 1);
          credit_next_[port] = cycle_ + 8;
        }
      }
      generate_errors(port);
    }
  }

  // Flush counts, poison drops and error reports of one port in this cycle
  void generate_errors(int port) {
    PortEvents& now = at(cycle_)[port];
    if (mix_.flush > 0.0 && cycle_ >= flush_next_[port] && chance(mix_.flush)) {
      now.flush = true;
      split_flush(port, 1024, kKindFlush, now.flush_count);
      flush_next_[port] = cycle_ + 9;
    }
    if (mix_.output_flush > 0.0 && cycle_ >= output_flush_next_[port] && chance(mix_.output_flush)) {
      now.output_flush = true;
      split_flush(port, 128, kKindOutputDrop, now.output_flush_count);
      output_flush_next_[port] = cycle_ + 20;
    }
    for (int bank = 0; bank < kBanks; bank++) {
      if (chance(mix_.poison)) {
        int cls = uniform(0, kClasses - 1);
        now.poison[bank] = true;
        now.poison_cls[bank] = cls;
        record(port, kKindOutputDrop * kClasses + cls, cycle_, 1);
      }
    }
    for (int which = 0; which < kReports; which++) {
      if (!chance(mix_.error)) continue;
      Report report;
      report.corrected = uniform(0, mix_.error_max);
      report.uncorrectable = uniform(0, mix_.error_max);
      int errors = report.corrected + report.uncorrectable;
      report.log_valid = errors > 0;
      report.log_more = errors > 1;
      report.mem = which == kReportInData ? 0 : which == kReportOutData ? 4 : uniform(1, 3);
      report.log_uncorrectable = report.uncorrectable > 0;
      report.bank = uniform(0, 1);
      report.addr = uniform(0, 0xFFF);
      report.syndrome = uniform(0, 0x7FF);
      now.report[which] = report;
      record_report(port, which, report, cycle_);
    }
  }

  // Split the cells of one flushed buffer over the classes and count them
  void split_flush(int port, int capacity, int kind, std::array<int, kClasses>& counts) {
    int left = chance(0.2) ? capacity : uniform(0, capacity);
    for (int cls = 0; cls < kClasses; cls++) {
      int count = cls == kClasses - 1 ? left : uniform(0, left);
      counts[cls] = count;
      left -= count;
      record(port, kind * kClasses + cls, cycle_, static_cast<uint64_t>(count));
    }
  }

  // Counters of one report: corrected words per side, uncorrectable words per memory group
  void record_report(int port, int which, const Report& report, int64_t when) {
    if (!kEcc) return;
    bool input = which == kReportInData || which == kReportInQueue;
    if (report.corrected > 0) {
      record(port, input ? kIndexInCorrected : kIndexOutCorrected, when,
             static_cast<uint64_t>(report.corrected));
    }
    if (report.uncorrectable > 0) {
      int index = which == kReportInData    ? kIndexInCellError
                  : which == kReportInQueue ? kIndexInQueueError
                  : which == kReportOutData ? kIndexOutCellError
                                            : kIndexOutQueueError;
      record(port, index, when, static_cast<uint64_t>(report.uncorrectable));
    }
  }

  void schedule_drop(int port, int64_t when, int kind, int cls) {
    PortEvents& slot = at(when)[port];
    slot.drop = true;
    slot.drop_kind = kind;
    slot.drop_cls = cls;
    int index = kind == kDropFraming ? kIndexFraming
                : kind == kDropCrc   ? kIndexCrc
                : kind == kDropDest  ? kKindDest * kClasses + cls
                : kind == kDropFlush ? kKindFlush * kClasses + cls
                                     : kKindAdmit * kClasses + cls;
    record(port, index, when, 1);
  }

  void schedule_enq(int port, int64_t when, int cls) {
    PortEvents& slot = at(when)[port];
    slot.enq = true;
    slot.enq_cls = cls;
    record(port, kKindEnq * kClasses + cls, when, 1);
  }

  // Keep each history sorted even though events are scheduled ahead
  void record(int port, int index, int64_t when, uint64_t amount) {
    if (amount == 0) return;
    auto& history = events_[port][index];
    auto place = std::upper_bound(history.begin(), history.end(), when,
                                  [](int64_t cycle, const auto& entry) { return cycle < entry.first; });
    history.insert(place, {when, amount});
  }

  void idle_inputs() {
    std::vector<PortEvents> none(kPorts);
    drive(none);
    dut_->direct_i = 0;
    dut_->direct_req_i = 0;
    dut_->direct_port_i = 0;
    dut_->direct_index_i = 0;
    dut_->direct_high_i = 0;
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    dut_->pwrite_i = 0;
    dut_->paddr_i = 0;
    dut_->pwdata_i = 0;
    dut_->pstrb_i = 0;
  }

  // Write a field of a port of any width
  template <typename T>
  static void set_wide(T& target, int lsb, int width, uint64_t value) {
    if constexpr (std::is_integral_v<T>) {
      for (int bit = 0; bit < width; bit++) {
        uint64_t mask = uint64_t{1} << (lsb + bit);
        if ((value >> bit) & 1) target |= static_cast<T>(mask);
        else target &= static_cast<T>(~mask);
      }
    } else {
      for (int bit = 0; bit < width; bit++) {
        int position = lsb + bit;
        uint32_t mask = uint32_t{1} << (position % 32);
        if ((value >> bit) & 1) target[position / 32] |= mask;
        else target[position / 32] &= ~mask;
      }
    }
  }

  void drive(const std::vector<PortEvents>& events) {
    for (int port = 0; port < kPorts; port++) {
      const PortEvents& e = events[port];
      set_wide(dut_->drop_valid_i, port, 1, e.drop);
      set_wide(dut_->drop_kind_i, 3 * port, 3, static_cast<uint64_t>(e.drop_kind));
      set_wide(dut_->drop_cls_i, 2 * port, 2, static_cast<uint64_t>(e.drop_cls));
      set_wide(dut_->enq_valid_i, port, 1, e.enq);
      set_wide(dut_->enq_cls_i, 2 * port, 2, static_cast<uint64_t>(e.enq_cls));
      set_wide(dut_->credit_valid_i, port, 1, e.credit);
      set_wide(dut_->credit_cls_i, 2 * port, 2, static_cast<uint64_t>(e.credit_cls));
      set_wide(dut_->flush_valid_i, port, 1, e.flush);
      for (int cls = 0; cls < kClasses; cls++) {
        set_wide(dut_->flush_count_i, (port * kClasses + cls) * kOccW, kOccW,
                 static_cast<uint64_t>(e.flush_count[cls]));
      }
      for (int bank = 0; bank < kBanks; bank++) {
        set_wide(dut_->poison_valid_i, 2 * port + bank, 1, e.poison[bank]);
        set_wide(dut_->poison_cls_i, 4 * port + 2 * bank, 2, static_cast<uint64_t>(e.poison_cls[bank]));
      }
      for (int which = 0; which < kReports; which++) {
        set_wide(dut_->report_i, (port * kReports + which) * kReportW, kReportW,
                 e.report[which].pack());
      }
      set_wide(dut_->flush_start_i, port, 1, e.flush_start);
      set_wide(dut_->out_flush_start_i, port, 1, e.output_flush_start);
      set_wide(dut_->output_flush_valid_i, port, 1, e.output_flush);
      for (int cls = 0; cls < kClasses; cls++) {
        set_wide(dut_->out_flush_count_i, (port * kClasses + cls) * kOccW, kOccW,
                 static_cast<uint64_t>(e.output_flush_count[cls]));
      }
    }
    if (!apb_.active || apb_.done) {
      dut_->psel_i = 0;
      dut_->penable_i = 0;
      return;
    }
    dut_->psel_i = 1;
    dut_->penable_i = apb_.stage == 1;
    dut_->pwrite_i = apb_.write;
    dut_->paddr_i = apb_.addr;
    dut_->pwdata_i = apb_.write ? apb_.data : 0;
    dut_->pstrb_i = apb_.write ? apb_.strobe : 0;
  }

  // Outputs of the current cycle, before its closing edge
  void sample_apb() {
    if (!apb_.active || apb_.done) return;
    if (apb_.stage == 0) {
      apb_.stage = 1;
      apb_.access_cycle = cycle_ + 1;
      return;
    }
    if (dut_->pready_o) {
      apb_.done = true;
      apb_.rdata = dut_->prdata_o;
      apb_.error = dut_->pslverr_o;
    } else {
      apb_.waits++;
      check(!dut_->pslverr_o, "pslverr only with pready");
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vemb_stats_tb_top> dut_;
  std::mt19937 rng_;
  int64_t cycle_ = 0;
  int failures_ = 0;
  int checks_ = 0;
  Mix mix_;
  ApbState apb_;
  std::vector<IngressGen> gen_;
  std::vector<int64_t> credit_next_;
  std::vector<int64_t> flush_next_;
  std::vector<int64_t> output_flush_next_;
  std::map<int64_t, std::vector<PortEvents>> scheduled_;
  std::vector<std::vector<History>> events_;
  std::vector<std::vector<uint64_t>> read_sum_;
  int window_port_ = -1;
};

// Age limit, egress mode and quantum registers: reset values, masks, strobes and limits on commit
void test_config(Tb& tb) {
  std::printf("stats: configuration registers\n");
  tb.check(tb.read(kIdAddr) == 0x454D0108u, "ID");
  tb.check(tb.read(kAgeLimitAddr) == 64, "AGE_LIMIT reset");
  tb.check(tb.read(kEgressModeAddr) == 0xF, "EGRESS_MODE reset");
  tb.check(tb.read(kQuantumAddr) == 0x01010101u, "QUANTUM reset");
  tb.check(tb.read(kAgeLimitAddr + kActiveDelta) == 64, "active AGE_LIMIT reset");
  tb.check(tb.read(kEgressModeAddr + kActiveDelta) == 0xF, "active EGRESS_MODE reset");
  tb.check(tb.read(kQuantumAddr + kActiveDelta) == 0x01010101u, "active QUANTUM reset");
  // From the least significant end: four wait thresholds, the weight, the plane fence (the
  // tied-off fence input loads 0), quantum, strict and age limit
  const uint32_t wait_reset[] = {0, 4, 16, 48};
  for (int k = 0; k < 4; k++) {
    tb.check(tb.cfg_bits(10 * k, 10) == wait_reset[k], "cfg_o wait threshold reset");
  }
  tb.check(tb.cfg_bits(40, 1) == 0 && tb.cfg_bits(41, 2) == 0, "cfg_o weight and fence reset");
  tb.check(tb.cfg_bits(43, 32) == 0x01010101u && tb.cfg_bits(75, 4) == 0xF &&
               tb.cfg_bits(79, 10) == 64,
           "cfg_o reset fields");

  tb.write(kAgeLimitAddr, 0xFFFFFFFFu);
  tb.check(tb.read(kAgeLimitAddr) == 0x3FF, "AGE_LIMIT field mask");
  tb.write(kAgeLimitAddr, 0);
  tb.write(kEgressModeAddr, 0xFFFFFFF5u);
  tb.write(kQuantumAddr, 0x05000300u);
  tb.write(kQuantumAddr, 0x0000AA00u, 0x2);
  tb.check(tb.read(kAgeLimitAddr) == 0, "AGE_LIMIT shadow keeps 0");
  tb.check(tb.read(kEgressModeAddr) == 0x5, "EGRESS_MODE shadow");
  tb.check(tb.read(kQuantumAddr) == 0x0500AA00u, "QUANTUM shadow with strobe");
  tb.check(tb.read(kQuantumAddr + kActiveDelta) == 0x01010101u, "active QUANTUM before commit");
  tb.write(kCtrlAddr, 1);
  for (int i = 0; i < 10; i++) tb.tick();
  tb.check(tb.read(kCtrlAddr) == 0, "commit applied");
  tb.check(tb.read(kAgeLimitAddr + kActiveDelta) == 1, "active AGE_LIMIT 0 acts as 1");
  tb.check(tb.read(kEgressModeAddr + kActiveDelta) == 0x5, "active EGRESS_MODE");
  tb.check(tb.read(kQuantumAddr + kActiveDelta) == 0x0501AA01u, "active QUANTUM 0 acts as 1");
  tb.write(kAgeLimitAddr + kActiveDelta, 5, 0xF, true);
}

// Window access rules without traffic
void test_window_rules(Tb& tb) {
  std::printf("stats: window access rules\n");
  if (!kStats) {
    Tb::ApbResult result = tb.apb(false, kStatsPortAddr);
    tb.check(result.error && result.waits == 0, "STATS_PORT unmapped without statistics");
    result = tb.apb(true, kStatsPortAddr, 1);
    tb.check(result.error && result.waits == 0, "STATS_PORT write unmapped without statistics");
    for (int index : {0, 13, 25, 31}) {
      result = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * index));
      tb.check(result.error && result.waits == 0 && result.data == 0, "window unmapped");
    }
    return;
  }
  tb.check(tb.read(kStatsPortAddr) == 0, "STATS_PORT reset");
  tb.write(kStatsPortAddr, 0xFFFFFFE0u | static_cast<uint32_t>(kPorts - 1));
  tb.check(tb.read(kStatsPortAddr) == static_cast<uint32_t>(kPorts - 1), "STATS_PORT mask");
  tb.forget_window_port();
  Tb::ApbResult result = tb.apb(true, kWindowAddr, 1);
  tb.check(result.error && result.waits == 0, "window write is an error");
  result = tb.apb(false, kWindowAddr + 2);
  tb.check(result.error && result.waits == 0, "unaligned window read is an error");
  for (int port = kPorts; port < 32; port++) {
    tb.write(kStatsPortAddr, static_cast<uint32_t>(port));
    result = tb.apb(false, kWindowAddr + 8 * 3);
    tb.check(result.error && result.waits == 0 && result.data == 0,
             "window read of an absent port is an error");
  }
  tb.write(kStatsPortAddr, 0);
  tb.forget_window_port();
}

// Run until the given cycle
void tick_to(Tb& tb, int64_t cycle) {
  while (tb.cycle() < cycle) tb.tick();
}

// An event in a cycle close ahead, then IRQ_STATUS read in the last cycle it may take to show
uint32_t status_after(Tb& tb, const std::function<void(int64_t)>& event) {
  int64_t when = tb.cycle() + 2;
  event(when);
  tick_to(tb, when + kStatusDelay);
  return tb.read(kIrqStatusAddr);
}

// Clear every status bit, FLUSH_PORTS and the error log, and let the gathered errors land
void clear_error_state(Tb& tb) {
  for (int i = 0; i < 8; i++) tb.tick();
  tb.write(kIrqStatusAddr, 0xFF);
  tb.write(kFlushPortsAddr, 0xFFFFFFFFu);
  tb.write(kFlushOutputsAddr, 0xFFFFFFFFu);
  tb.write(kErrLogAddr, 1);
  tb.check(tb.read(kIrqStatusAddr) == 0, "IRQ_STATUS clears");
  tb.check(tb.read(kFlushPortsAddr) == 0, "FLUSH_PORTS clears");
  tb.check(tb.read(kFlushOutputsAddr) == 0, "FLUSH_OUTPUTS clears");
  tb.check(tb.read(kErrLogAddr) == 0, "ERR_LOG clears");
}

Report error_report(int mem, bool uncorrectable, int bank, int addr, int syndrome) {
  Report report;
  report.corrected = uncorrectable ? 0 : 1;
  report.uncorrectable = uncorrectable ? 1 : 0;
  report.log_valid = true;
  report.mem = mem;
  report.log_uncorrectable = uncorrectable;
  report.bank = bank;
  report.addr = addr;
  report.syndrome = syndrome;
  return report;
}

uint32_t log_word(const Report& report, int port, bool overflow) {
  return 1u | (overflow ? 2u : 0u) | (report.log_uncorrectable ? 4u : 0u) |
         (static_cast<uint32_t>(report.mem) << 4) | (static_cast<uint32_t>(port) << 8) |
         (static_cast<uint32_t>(report.bank) << 16);
}

// Interrupt status, enables, lines and FLUSH_PORTS
void test_interrupts(Tb& tb) {
  std::printf("stats: interrupt status, enables and lines\n");
  Mix quiet;
  quiet.credits = false;
  tb.set_mix(quiet);
  tb.check(((tb.read(kBuildAddr) >> 10) & 1) == (kEcc ? 1u : 0u), "BUILD.ECC_EN");
  tb.check(tb.read(kIrqStatusAddr) == 0, "IRQ_STATUS reset");
  tb.check(tb.read(kIrqEnableAddr) == 0x30, "IRQ_ENABLE reset");
  tb.check(tb.read(kFlushPortsAddr) == 0, "FLUSH_PORTS reset");
  tb.check(tb.read(kFlushOutputsAddr) == 0, "FLUSH_OUTPUTS reset");
  tb.check(!tb.irq() && !tb.irq_fatal(), "interrupt lines low after reset");
  int last = kPorts - 1;

  // Every ingress drop kind but a flush drop sets INGRESS_DROP
  for (int kind : {kDropCrc, kDropDest, kDropFraming, kDropAdmit, kDropFlush}) {
    uint32_t status = status_after(tb, [&](int64_t when) { tb.drop_at(last, kind, 2, when); });
    uint32_t expected = kind == kDropFlush ? 0 : kIrqIngressDrop;
    tb.check(status == expected, "drop kind " + std::to_string(kind) + " sets IRQ_STATUS " +
                                     Tb::hex(status) + ", expected " + Tb::hex(expected));
    tb.write(kIrqStatusAddr, 0xFF);
  }

  // Memory errors, each report on its own
  struct ErrorCase {
    int which;
    bool uncorrectable;
    uint32_t expected;
  };
  const ErrorCase cases[] = {
      {kReportInData, false, kIrqCorrected},        {kReportInQueue, false, kIrqCorrected},
      {kReportOutData, false, kIrqCorrected},       {kReportOutQueue, false, kIrqCorrected},
      {kReportInData, true, kIrqPoisoned},          {kReportInQueue, true, 0},
      {kReportOutData, true, kIrqEgressUncorrectable}, {kReportOutQueue, true, 0},
  };
  for (const ErrorCase& error : cases) {
    Report report = error_report(error.which == kReportInData ? 0 : error.which == kReportOutData ? 4 : 5,
                                 error.uncorrectable, 0, 7, 3);
    uint32_t status =
        status_after(tb, [&](int64_t when) { tb.report_at(0, error.which, report, when); });
    uint32_t expected = kEcc ? error.expected : 0;
    tb.check(status == expected, "report " + std::to_string(error.which) + (error.uncorrectable ? " uncorrectable" : " corrected") +
                                     " sets IRQ_STATUS " + Tb::hex(status) + ", expected " + Tb::hex(expected));
    clear_error_state(tb);
  }

  // A flush sets FLUSH and its port in FLUSH_PORTS
  uint32_t status = status_after(tb, [&](int64_t when) {
    tb.flush_start_at(0, when);
    tb.flush_start_at(last, when);
  });
  uint32_t ports = tb.read(kFlushPortsAddr);
  uint32_t both = 1u | (1u << last);
  tb.check(status == (kEcc ? kIrqFlush : 0), "flush sets IRQ_STATUS.FLUSH");
  tb.check(ports == (kEcc ? both : 0), "flush sets FLUSH_PORTS " + Tb::hex(ports));
  if (kEcc) {
    for (int i = 0; i < 2; i++) tb.tick();
    tb.check(tb.irq_fatal() && !tb.irq(), "FLUSH raises irq_fatal_o with the reset enables");
    tb.write(kFlushPortsAddr, 0xFFFFFFFEu, 0x1);
    uint32_t kept = 1u | (last >= 8 ? 1u << last : 0u);
    tb.check(tb.read(kFlushPortsAddr) == kept, "FLUSH_PORTS write strobes select bytes");
    tb.write(kIrqEnableAddr, 0x0F);
    for (int i = 0; i < 2; i++) tb.tick();
    tb.check(!tb.irq_fatal(), "irq_fatal_o falls when FLUSH is disabled");
    tb.write(kIrqEnableAddr, 0x30);
  }
  clear_error_state(tb);

  // An output flush sets OUTPUT_FLUSH and its output in FLUSH_OUTPUTS
  status = status_after(tb, [&](int64_t when) {
    tb.output_flush_start_at(0, when);
    tb.output_flush_start_at(last, when);
  });
  uint32_t outputs = tb.read(kFlushOutputsAddr);
  tb.check(status == (kEcc ? kIrqOutputFlush : 0), "output flush sets IRQ_STATUS.OUTPUT_FLUSH " +
                                                       Tb::hex(status));
  tb.check(outputs == (kEcc ? both : 0), "output flush sets FLUSH_OUTPUTS " + Tb::hex(outputs));
  tb.check(tb.read(kFlushPortsAddr) == 0, "output flush leaves FLUSH_PORTS alone");
  if (kEcc) {
    for (int i = 0; i < 2; i++) tb.tick();
    tb.check(tb.irq_fatal() && !tb.irq(), "OUTPUT_FLUSH raises irq_fatal_o with the reset enables");
    tb.write(kFlushOutputsAddr, 0xFFFFFFFEu, 0x1);
    uint32_t kept = 1u | (last >= 8 ? 1u << last : 0u);
    tb.check(tb.read(kFlushOutputsAddr) == kept, "FLUSH_OUTPUTS write strobes select bytes");
    tb.write(kIrqEnableAddr, 0x1F);
    for (int i = 0; i < 2; i++) tb.tick();
    tb.check(!tb.irq_fatal(), "irq_fatal_o falls when OUTPUT_FLUSH is disabled");
    tb.write(kIrqEnableAddr, 0x30);
  }
  clear_error_state(tb);
  for (int i = 0; i < 2; i++) tb.tick();
  tb.check(!tb.irq() && !tb.irq_fatal(), "interrupt lines low with no status");

  // A non-fatal bit raises irq_o only when enabled
  status_after(tb, [&](int64_t when) { tb.drop_at(0, kDropCrc, 0, when); });
  tb.check(!tb.irq(), "INGRESS_DROP disabled at reset");
  tb.write(kIrqEnableAddr, 0xFFFFFF08u, 0x1);
  tb.check(tb.read(kIrqEnableAddr) == 0x08, "IRQ_ENABLE field mask");
  for (int i = 0; i < 2; i++) tb.tick();
  tb.check(tb.irq() && !tb.irq_fatal(), "enabled INGRESS_DROP raises irq_o");
  tb.write(kIrqStatusAddr, 0x08);
  for (int i = 0; i < 2; i++) tb.tick();
  tb.check(!tb.irq(), "irq_o falls after the clear");

  // An event after the clear write keeps its bit, one well before it does not
  int64_t start = tb.cycle();
  tb.drop_at(0, kDropCrc, 0, start + 2);
  tb.write(kIrqStatusAddr, 0x08);
  for (int i = 0; i < 8; i++) tb.tick();
  tb.check(tb.read(kIrqStatusAddr) == kIrqIngressDrop, "event after the clear write stays set");
  start = tb.cycle();
  tb.drop_at(0, kDropCrc, 0, start);
  for (int i = 0; i < kStatusDelay; i++) tb.tick();
  tb.write(kIrqStatusAddr, 0x08);
  tb.check(tb.read(kIrqStatusAddr) == 0, "event 5 cycles before the clear is cleared");
  tb.write(kIrqEnableAddr, 0x30);
  clear_error_state(tb);
}

// Error log: first error, overflow, clear, and errors that meet the clear
void test_error_log(Tb& tb) {
  std::printf("stats: error log\n");
  int port = std::min(5, kPorts - 1);
  int other = kPorts - 1 == port ? 0 : kPorts - 1;
  Report first = error_report(5, true, 1, 0x123, 0x45);
  Report second = error_report(2, false, 0, 0x0FE, 0x7FF);
  clear_error_state(tb);

  tb.report_at(port, kReportOutQueue, first, tb.cycle() + 2);
  for (int i = 0; i < 8; i++) tb.tick();
  uint32_t expected = kEcc ? log_word(first, port, false) : 0;
  tb.check(tb.read(kErrLogAddr) == expected, "ERR_LOG holds the first error");
  tb.check(tb.read(kErrAddrAddr) == (kEcc ? 0x123u : 0u), "ERR_ADDR");
  tb.check(tb.read(kErrSyndromeAddr) == (kEcc ? 0x45u : 0u), "ERR_SYNDROME");
  tb.write(kErrLogAddr, 0);
  tb.check(tb.read(kErrLogAddr) == expected, "writing 0 to VALID keeps the log");
  tb.write(kErrAddrAddr, 0, 0xF, true);

  tb.report_at(other, kReportInQueue, second, tb.cycle() + 2);
  for (int i = 0; i < 8; i++) tb.tick();
  expected = kEcc ? log_word(first, port, true) : 0;
  tb.check(tb.read(kErrLogAddr) == expected, "a later error sets OVERFLOW and keeps the first");
  tb.check(tb.read(kErrAddrAddr) == (kEcc ? 0x123u : 0u), "ERR_ADDR keeps the first error");

  tb.write(kErrLogAddr, 1);
  tb.check(tb.read(kErrLogAddr) == 0 && tb.read(kErrAddrAddr) == 0 &&
               tb.read(kErrSyndromeAddr) == 0,
           "a clear empties the whole log");

  // Errors in one cycle: the lowest memory number is logged, then the lowest port, with OVERFLOW
  struct Found {
    int port;
    int which;
    Report report;
  };
  const Report cell = error_report(0, true, 1, 0x0A1, 0x101);
  const Report free_list = error_report(3, false, 1, 0x0B2, 0x202);
  const Report egress = error_report(4, false, 0, 0x0C3, 0x303);
  const std::vector<std::vector<Found>> meetings = {
      {{port, kReportOutQueue, first}, {other, kReportInQueue, second}},
      {{0, kReportOutData, egress}, {1, kReportInData, cell}},
      {{0, kReportInQueue, free_list}, {kPorts - 1, kReportInQueue, second}},
      {{kPorts - 1, kReportInData, cell}, {0, kReportOutQueue, first}, {1, kReportInData, cell}},
  };
  for (const auto& meeting : meetings) {
    int64_t when = tb.cycle() + 2;
    const Found* lowest = nullptr;
    for (const Found& error : meeting) {
      tb.report_at(error.port, error.which, error.report, when);
      if (lowest == nullptr || error.report.mem < lowest->report.mem ||
          (error.report.mem == lowest->report.mem && error.port < lowest->port)) {
        lowest = &error;
      }
    }
    for (int i = 0; i < 8; i++) tb.tick();
    uint32_t word = tb.read(kErrLogAddr);
    uint32_t expected = kEcc ? log_word(lowest->report, lowest->port, true) : 0u;
    tb.check(word == expected, "errors at once log " + Tb::hex(expected) + ", read " +
                                   Tb::hex(word));
    uint32_t address = tb.read(kErrAddrAddr);
    tb.check(address == (kEcc ? static_cast<uint32_t>(lowest->report.addr) : 0u),
             "ERR_ADDR of the logged error, read " + Tb::hex(address));
    tb.write(kErrLogAddr, 1);
  }

  // Several errors in one report
  Report several = second;
  several.corrected = 2;
  several.log_more = true;
  tb.report_at(other, kReportOutData, several, tb.cycle() + 2);
  for (int i = 0; i < 8; i++) tb.tick();
  tb.check(tb.read(kErrLogAddr) == (kEcc ? log_word(several, other, true) : 0u),
           "a report of several errors sets OVERFLOW");

  // An error found in the cycle of the clear is logged after it
  int64_t setup = tb.cycle();
  tb.report_at(port, kReportOutQueue, first, setup + 1);
  tb.write(kErrLogAddr, 1);
  for (int i = 0; i < 8; i++) tb.tick();
  tb.check(tb.read(kErrLogAddr) == (kEcc ? log_word(first, port, false) : 0u),
           "an error in the clear cycle is logged after the clear");

  // An error found in the cycle before the clear is cleared with the log
  setup = tb.cycle();
  tb.report_at(other, kReportInData, second, setup);
  tb.write(kErrLogAddr, 1);
  for (int i = 0; i < 8; i++) tb.tick();
  tb.check(tb.read(kErrLogAddr) == 0, "an error before the clear cycle is cleared");
  clear_error_state(tb);
}

// Flush drop counters beside the others in the drop block
void test_drop_flush(Tb& tb) {
  std::printf("stats: flush drop counters\n");
  for (int port = 0; port < kPorts; port++) {
    tb.set_drop_flush_count(port, 0xA5A50000u + static_cast<uint32_t>(port));
  }
  for (int port = 0; port < kPorts; port++) {
    uint16_t addr = static_cast<uint16_t>(kDropAddr + kDropStride * port + kDropFlushOffset);
    uint32_t value = tb.read(addr);
    tb.check(value == 0xA5A50000u + static_cast<uint32_t>(port),
             "DROP + 0x1C of port " + std::to_string(port) + " reads " + Tb::hex(value));
  }
  if (kPorts < 32) {
    tb.read(static_cast<uint16_t>(kDropAddr + kDropStride * kPorts + kDropFlushOffset), true);
  }
}

// Random traffic with reads of random counters in flight
void run_traffic(Tb& tb, const char* name, const Mix& mix, int reads, bool hot_counters) {
  std::printf("stats: %s, %d reads\n", name, reads);
  tb.set_mix(mix);
  for (int i = 0; i < 50; i++) tb.tick();
  for (int r = 0; r < reads; r++) {
    int port = tb.uniform(0, kPorts - 1);
    static const int kSummed[] = {kIndexFraming, 16, 17, 18, 19, 20, 21, 22, 23,
                                  26, 27, 28, 29, 30, 31};
    int index = hot_counters ? (tb.chance(0.5) ? kSummed[tb.uniform(0, 14)] : tb.uniform(0, 15))
                             : tb.uniform(0, kIndices - 1);
    tb.read_counter(port, index);
    int idle = tb.uniform(0, 6);
    for (int i = 0; i < idle; i++) tb.tick();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tb tb(20240611u + kPorts);
  tb.reset(4);

  test_config(tb);
  test_window_rules(tb);
  test_interrupts(tb);
  test_error_log(tb);
  test_drop_flush(tb);

  if (kStats) {
    Mix busy{0.9, 0.2, 0.05, 0.3, true, 0.02, 0.05, 0.1, 2};
    Mix worst{1.0, 0.5, 0.1, 0.0, true, 1.0, 1.0, 1.0, 7};
    Mix framing_storm{1.0, 1.0, 0.0, 0.0, true, 0.0, 0.0, 0.0, 1};
    busy.output_flush = 0.01;
    worst.output_flush = 1.0;
    run_traffic(tb, "random traffic", busy, 400, false);
    run_traffic(tb, "every port receiving, dropping and sending at full rate", worst, 400, true);
    run_traffic(tb, "framing error on every beat", framing_storm, 200, true);
    std::printf("stats: draining and reading every counter\n");
    tb.drain_and_compare();
    std::printf("stats: %llu events counted before the reset\n",
                static_cast<unsigned long long>(tb.event_total()));

    // Reset in mid-traffic, then read in the first cycle out of reset
    std::printf("stats: reset under traffic\n");
    run_traffic(tb, "traffic before the reset", worst, 40, true);
    tb.reset(3);
    tb.set_mix(worst);
    tb.direct_read_at_reset_end();
    tb.reset(3);
    Tb::ApbResult first = tb.apb(false, kStatsPortAddr);
    tb.check(first.access_cycle == 1 && !first.error && first.data == 0,
             "STATS_PORT reads 0 from the first cycle out of reset");
    run_traffic(tb, "traffic after the reset", worst, 100, true);
    tb.drain_and_compare();

    // High word and wrap, from counters written into the bank while the traffic is quiet
    std::printf("stats: high word and wrap at 2^48\n");
    tb.forget_window_port();
    tb.write(kStatsPortAddr, 0);
    tb.preload(2, (uint64_t{1} << 48) - 2);
    for (int k = 0; k < 3; k++) tb.enqueue_at(0, 2, tb.cycle() + 4 + 8 * k);
    for (int i = 0; i < 64; i++) tb.tick();
    Tb::ApbResult low = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 2));
    Tb::ApbResult high = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 2 + 4));
    tb.check(low.data == 1 && high.data == 0, "counter at 2^48 - 2 plus 3 events wraps to 1");
    tb.preload(5, 0x123456789ABCull);
    for (int i = 0; i < 16; i++) tb.tick();
    low = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 5));
    high = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 5 + 4));
    tb.check(low.data == 0x56789ABCu && high.data == 0x1234u, "high word latched by the low read");
    low = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 5));
    high = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 5 + 4));
    tb.check(low.data == 0 && high.data == 0, "a read clears all 48 bits");
  }

  std::printf("%d passed, %d failed\n", tb.checks() - tb.failures(), tb.failures());
  return tb.failures() == 0 ? 0 : 1;
}
