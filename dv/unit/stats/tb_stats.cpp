// Statistics and control unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vemb_stats_tb_top.h"
#include "Vemb_stats_tb_top___024root.h"
#include "verilated.h"

namespace {

constexpr int kPorts = TB_PORTS;
constexpr bool kStats = TB_STATS_EN != 0;
constexpr int kClasses = 4;
constexpr int kIndices = 32;
constexpr int kWaitStates = 6;
constexpr int kIncludeDelay = 6;         // events this old are always in the value read
constexpr int kIncludeDelayFraming = 16;
constexpr int kExcludeDelay = 4;         // events this late are always left in the counter

// Register map, from the interface specification
constexpr uint16_t kIdAddr = 0x000;
constexpr uint16_t kCtrlAddr = 0x008;
constexpr uint16_t kStatsPortAddr = 0x010;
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
constexpr int kIndexCrc = 24;
constexpr int kIndexFraming = 25;

// Drop kinds as the ingress port codes them
constexpr int kDropCrc = 0;
constexpr int kDropDest = 1;
constexpr int kDropFraming = 2;
constexpr int kDropAdmit = 3;

struct PortEvents {
  bool drop = false;
  int drop_kind = 0;
  int drop_cls = 0;
  bool enq = false;
  int enq_cls = 0;
  bool credit = false;
  int credit_cls = 0;
};

// Traffic mix of one phase of the test
struct Mix {
  double beat = 0.0;           // probability of an ingress beat in a cycle
  double short_cell = 0.0;     // cell ended early by tlast, often on beat 0
  double missing_tlast = 0.0;  // cell without tlast on beat 7
  double credit_gap = 0.0;     // probability of an idle cycle between credits
  bool credits = true;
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
    gen_.assign(kPorts, IngressGen{});
    clear_model();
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

  // Hold reset for a few cycles; cycle 0 is the first one out of reset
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
    const std::vector<int64_t>& history = events_[port][index];
    int delay = index == kIndexFraming ? kIncludeDelayFraming : kIncludeDelay;
    uint64_t lower = count_until(history, low.access_cycle - delay);
    uint64_t upper = count_until(history, low.access_cycle + kExcludeDelay - 1);
    uint64_t total = read_sum_[port][index] + value;
    check(total >= lower && total <= upper,
          "port " + std::to_string(port) + " counter " + std::to_string(index) + ": read " +
              std::to_string(value) + " after " + std::to_string(read_sum_[port][index]) +
              ", expected a running total in [" + std::to_string(lower) + ", " +
              std::to_string(upper) + "]");
    read_sum_[port][index] = total;
    if (!stored(index)) check(value == 0, "reserved counter reads 0");
  }

  // Idle the traffic and read every counter to its end
  void drain_and_compare() {
    Mix quiet = mix_;
    quiet.beat = 0.0;
    quiet.credits = false;
    set_mix(quiet);
    for (int i = 0; i < 64; i++) tick();
    for (int port = 0; port < kPorts; port++) {
      for (int index = 0; index < kIndices; index++) {
        read_counter(port, index);
        uint64_t expected = events_[port][index].size();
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
      for (const auto& index : port) total += index.size();
    }
    return total;
  }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int64_t cycle() const { return cycle_; }
  uint64_t cfg_low() const { return dut_->cfg_o[0] | (static_cast<uint64_t>(dut_->cfg_o[1]) << 32); }
  void forget_window_port() { window_port_ = -1; }

  static bool stored(int index) { return index < 16 || index == kIndexCrc || index == kIndexFraming; }

  // Write a counter of port 0 or 1 straight into the first counter bank. Counts near 2^32 and
  // 2^48 take too long to reach by events, so the high word and the wrap are tested this way.
  void preload(int port, int index, uint64_t value) {
#if TB_STATS_EN
    auto* root = dut_->rootp;
    int slot = index == kIndexCrc ? 16 : index == kIndexFraming ? 17 : index;
    int row = slot * 2 + (port & 1);
    root->emb_stats_tb_top__DOT__g_stats__DOT__u_stats__DOT__g_bank__BRA__0__KET____DOT__u_counters__DOT__g_flops__DOT__mem[row] = value;
    root->emb_stats_tb_top__DOT__g_stats__DOT__u_stats__DOT__g_bank__BRA__0__KET____DOT__row_valid_q |=
        uint64_t{1} << row;
#else
    (void)port;
    (void)index;
    (void)value;
#endif
  }

  void enqueue_at(int port, int cls, int64_t when) { schedule_enq(port, when, cls); }

  // A read request made straight at the statistics block in the first cycle out of reset
  void direct_read_at_reset_end() {
    check(cycle_ == 0, "direct read starts in the first cycle out of reset");
    Mix saved = mix_;
    Mix quiet = mix_;
    quiet.beat = 0.0;
    quiet.credits = false;
    set_mix(quiet);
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

  static uint64_t count_until(const std::vector<int64_t>& history, int64_t last_cycle) {
    return static_cast<uint64_t>(
        std::upper_bound(history.begin(), history.end(), last_cycle) - history.begin());
  }

  void clear_model() {
    events_.assign(kPorts, std::vector<std::vector<int64_t>>(kIndices));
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
              int outcome = uniform(0, 5);
              if (outcome <= 2) {
                // Linked at the end of W+1, W the first even cycle after the last beat
                int64_t written = cycle_ + ((cycle_ & 1) ? 1 : 2);
                schedule_enq(port, written + 1, cls);
              } else {
                schedule_drop(port, cycle_ + 1, outcome == 3 ? kDropCrc : outcome == 4 ? kDropDest : kDropAdmit,
                              cls);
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
          events_[port][kKindTx * kClasses + cls].push_back(cycle_);
          credit_next_[port] = cycle_ + 8;
        }
      }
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
                                     : kKindAdmit * kClasses + cls;
    record(port, index, when);
  }

  void schedule_enq(int port, int64_t when, int cls) {
    PortEvents& slot = at(when)[port];
    slot.enq = true;
    slot.enq_cls = cls;
    record(port, kKindEnq * kClasses + cls, when);
  }

  // Keep each history sorted even though events are scheduled ahead
  void record(int port, int index, int64_t when) {
    auto& history = events_[port][index];
    history.insert(std::upper_bound(history.begin(), history.end(), when), when);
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

  template <typename T>
  static void set_bits(T& target, int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; bit++) {
      int position = lsb + bit;
      uint64_t mask = uint64_t{1} << position;
      if constexpr (std::is_integral_v<T>) {
        if ((value >> bit) & 1) target |= static_cast<T>(mask);
        else target &= static_cast<T>(~mask);
      }
    }
  }

  template <typename T>
  static void set_wide(T& target, int lsb, int width, uint64_t value) {
    if constexpr (std::is_integral_v<T>) {
      set_bits(target, lsb, width, value);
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
      set_wide(dut_->drop_kind_i, 2 * port, 2, static_cast<uint64_t>(e.drop_kind));
      set_wide(dut_->drop_cls_i, 2 * port, 2, static_cast<uint64_t>(e.drop_cls));
      set_wide(dut_->enq_valid_i, port, 1, e.enq);
      set_wide(dut_->enq_cls_i, 2 * port, 2, static_cast<uint64_t>(e.enq_cls));
      set_wide(dut_->credit_valid_i, port, 1, e.credit);
      set_wide(dut_->credit_cls_i, 2 * port, 2, static_cast<uint64_t>(e.credit_cls));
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
  std::map<int64_t, std::vector<PortEvents>> scheduled_;
  std::vector<std::vector<std::vector<int64_t>>> events_;
  std::vector<std::vector<uint64_t>> read_sum_;
  int window_port_ = -1;
};

// New configuration registers: reset values, masks, strobes and limits on commit
void test_config(Tb& tb) {
  std::printf("stats: configuration registers\n");
  tb.check(tb.read(kIdAddr) == 0x454D4201u, "ID");
  tb.check(tb.read(kAgeLimitAddr) == 64, "AGE_LIMIT reset");
  tb.check(tb.read(kEgressModeAddr) == 0xF, "EGRESS_MODE reset");
  tb.check(tb.read(kQuantumAddr) == 0x01010101u, "QUANTUM reset");
  tb.check(tb.read(kAgeLimitAddr + kActiveDelta) == 64, "active AGE_LIMIT reset");
  tb.check(tb.read(kEgressModeAddr + kActiveDelta) == 0xF, "active EGRESS_MODE reset");
  tb.check(tb.read(kQuantumAddr + kActiveDelta) == 0x01010101u, "active QUANTUM reset");
  tb.check((tb.cfg_low() & 0x3FFFFFFFFFFFull) ==
               ((uint64_t{64} << 36) | (uint64_t{0xF} << 32) | 0x01010101u),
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

// Random traffic with reads of random counters in flight
void run_traffic(Tb& tb, const char* name, const Mix& mix, int reads, bool hot_counters) {
  std::printf("stats: %s, %d reads\n", name, reads);
  tb.set_mix(mix);
  for (int i = 0; i < 50; i++) tb.tick();
  for (int r = 0; r < reads; r++) {
    int port = tb.uniform(0, kPorts - 1);
    int index = hot_counters ? (tb.chance(0.5) ? kIndexFraming : tb.uniform(0, 15))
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

  if (kStats) {
    Mix busy{0.9, 0.2, 0.05, 0.3, true};
    Mix worst{1.0, 0.5, 0.1, 0.0, true};
    Mix framing_storm{1.0, 1.0, 0.0, 0.0, true};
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
    tb.write(kStatsPortAddr, 1);
    tb.preload(1, 2, (uint64_t{1} << 48) - 2);
    for (int k = 0; k < 3; k++) tb.enqueue_at(1, 2, tb.cycle() + 4 + 8 * k);
    for (int i = 0; i < 64; i++) tb.tick();
    Tb::ApbResult low = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 2));
    Tb::ApbResult high = tb.apb(false, static_cast<uint16_t>(kWindowAddr + 8 * 2 + 4));
    tb.check(low.data == 1 && high.data == 0, "counter at 2^48 - 2 plus 3 events wraps to 1");
    tb.write(kStatsPortAddr, 0);
    tb.preload(0, 5, 0x123456789ABCull);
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
