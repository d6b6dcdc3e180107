// Top-level test environment

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "emb_model.h"
#include "traffic.h"

#ifdef EMB_WITH_RTL
#include "dut.h"
#endif

namespace tb {

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Register map
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kBuild = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kSlot = 0x00C;
constexpr uint16_t kThreshCount = 0x100;
constexpr uint16_t kThresh0 = 0x104;
constexpr uint16_t kCaps = 0x114;
constexpr uint16_t kAdmitShift = 0x118;
constexpr uint16_t kCreditReserve = 0x11C;
constexpr uint16_t kXoffLevel = 0x120;
constexpr uint16_t kXonLevel = 0x124;
constexpr uint16_t kActive = 0x100;  // offset from a shadow register to its active copy
constexpr uint16_t kDrop = 0x400;
constexpr uint16_t kDropStride = 0x20;
}  // namespace reg

struct Options {
  std::string test;
  uint64_t seed = 1;
  int num_ports = 32;
  bool model_only = false;
  bool verbose = false;
  bool check_power_up = false;
  int slots = -1;
  int warmup = -1;
  double load = -1;
  double gap = -1;
  double backpressure = -1;
  std::string targets_out;
  int argc = 0;
  char** argv = nullptr;
};

// Record of a well-formed cell the core should deliver
struct Expected {
  CellDesc desc;
  uint64_t last_beat_cycle = 0;
  bool dropped = false;
};

struct Delivery {
  uint64_t id;
  int input;
  int output;
  uint64_t last_beat_cycle;
  uint64_t first_beat_cycle;
};

class Env {
 public:
  explicit Env(const Options& options);

  // Cycle control
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t bound, const std::string& what);
  void reset(int cycles = 4);
  void run_to_phase(int phase);

  // Stimulus
  uint64_t send(int input, int output, int cls, CellKind kind = CellKind::kGood, int beats = 0);
  void start_traffic(const TrafficConfig& config, uint64_t seed);
  void stop_traffic() { generator_.reset(); }
  bool ingress_idle() const;
  void drain(uint64_t bound);

  // Register access, blocking while traffic keeps running
  uint32_t apb_read(uint16_t addr, bool* error = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  void commit();
  void check_drop_counters();

  // Checks
  void fail(const std::string& message);
  void check(bool condition, const std::string& message) {
    if (!condition) fail(message);
  }
  size_t outstanding() const { return pending_count_; }
  int64_t cycle() const { return cycle_; }

  Options options;
  int num_ports;

  // Knobs the tests set directly
  double gap_probability = 0.0;
  int gap_max = 4;
  double backpressure = 0.0;
  int stall_max = 6;
  std::vector<uint8_t> egress_xoff;
  std::vector<int> tready_force;  // -1 random, 0 low, 1 high
  uint64_t watchdog_cycles = 20000;
  bool progress = true;

  // Observations
  std::vector<Delivery> deliveries;
  std::vector<std::vector<uint64_t>> issue_count;  // [input][output] cells issued
  uint64_t issue_pulses = 0;
  uint64_t zero_count_matches = 0;
  std::function<void(const emb::CycleOut&)> on_cycle;
  std::map<uint64_t, Expected> expected;  // by id
  std::vector<emb::Arrival> arrivals;
  std::vector<uint64_t> arrival_ids;
  uint64_t generated = 0;
  std::function<void(uint64_t id)> on_generate;
  std::vector<std::array<uint64_t, 3>> injected_errors;  // [port] crc, dest, framing
  std::vector<std::array<uint64_t, emb::kClasses>> admission_drops;

 private:
  struct IngressDriver {
    std::deque<CellDesc> queue;
    Cell cell{};
    int beat = -1;  // beat of queue.front() on the wire, -1 when none started
    int gap = 0;
    bool presenting = false;
    std::deque<uint64_t> terminated;  // ids awaiting the model's verdict, oldest first
  };

  struct EgressMonitor {
    Cell cell{};
    int beat = 0;
    uint64_t first_beat_cycle = 0;
    int stall = 0;
    bool held_valid = false;
    emb::Beat held_data{};
    bool held_last = false;
  };

  void drive(emb::CycleIn& in);
  void compare(const emb::CycleOut& dut, const emb::CycleOut& model);
  void observe(const emb::CycleIn& in, const emb::CycleOut& out);
  void deliver(int port, const Cell& cell, uint64_t first_beat_cycle);
  void check_issue(const emb::CycleOut& out);
  void take_model_events();
  void on_reset();
  std::string where() const;

  emb::Model model_;
  emb::CycleIn compare_in_;
#ifdef EMB_WITH_RTL
  std::unique_ptr<Dut> dut_;
#endif
  std::mt19937_64 rng_;
  std::optional<Generator> generator_;
  std::vector<IngressDriver> ingress_;
  std::vector<EgressMonitor> egress_;
  bool rst_n_ = false;
  int high_cycles_ = 0;
  int64_t cycle_ = -1;
  uint64_t total_cycles_ = 0;
  uint64_t next_id_ = 1;
  size_t pending_count_ = 0;
  std::vector<uint64_t> flow_seq_;       // next sequence number per flow
  std::vector<uint64_t> flow_delivered_;  // last delivered sequence per flow, plus one
  std::vector<uint64_t> flow_issued_;
  std::vector<uint64_t> flow_departed_;

  // APB master state
  struct ApbOp {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xF;
  };
  std::optional<ApbOp> apb_op_;
  int apb_stage_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
};

}  // namespace tb
