// Embrun-CIOQ reference model

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

namespace emb {

constexpr int kMaxPorts = 32;
constexpr int kClasses = 4;
constexpr int kBeatBytes = 32;
constexpr int kCellBytes = 256;

using Beat = std::array<uint8_t, kBeatBytes>;

struct ModelParams {
  int num_ports = 32;
  int voq_cells = 1024;
  int egress_cells = 128;
};

// Inputs the testbench drives during one cycle
struct CycleIn {
  bool rst_n = true;
  struct Port {
    bool s_tvalid = false;
    Beat s_tdata{};
    bool s_tlast = false;
    bool m_tready = true;
    uint8_t egress_xoff = 0;  // one bit per class
  };
  std::array<Port, kMaxPorts> port{};
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0xF;
};

// One entry of the issued matching, as in the issue_xfer observation point
struct Xfer {
  bool matched = false;
  int output = 0;
  int cls = 0;
  int count = 0;
  int head_bank = 0;
  bool operator==(const Xfer&) const = default;
};

// Outputs the core presents during the same cycle
struct CycleOut {
  struct Port {
    bool s_tready = false;
    bool m_tvalid = false;
    Beat m_tdata{};
    bool m_tlast = false;
    bool m_tuser = false;
    uint8_t ingress_xoff = 0;
  };
  std::array<Port, kMaxPorts> port{};
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
  bool irq_fatal = false;
  bool issue_valid = false;
  std::array<Xfer, kMaxPorts> issue{};
};

// Drop reasons, in counting order
enum class Drop { kFraming, kCrc, kDest, kAdmission };

// A cell's life as the model sees it
struct CellEvent {
  enum class Kind { kAccepted, kDropped, kDeparted } kind;
  uint64_t cycle = 0;         // last beat accepted, drop counted, or first egress beat
  int input = 0;
  int output = 0;
  int cls = 0;
  Drop drop = Drop::kCrc;     // for kDropped
  uint64_t id = 0;            // order of acceptance over the whole run
};

class Model {
 public:
  explicit Model(const ModelParams& params);
  ~Model();

  // Outputs for the current cycle given this cycle's inputs, then the clock edge
  void cycle(const CycleIn& in, CycleOut& out);

  // Events since the last call, oldest first
  std::vector<CellEvent> take_events();

  // Cycles since reset ended; -1 while in reset
  int64_t now() const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

// Ideal output-queued switch fed with the same arrivals
struct Arrival {
  uint64_t last_beat_cycle = 0;  // beat 7 accepted
  int input = 0;
  int output = 0;
  uint64_t zero_load_latency = 0;  // the core's zero-load latency for that arrival cycle
};

// Departure cycles of the ideal switch, in arrival order
std::vector<uint64_t> ideal_oq_departures(const std::vector<Arrival>& arrivals, int num_ports);

// Zero-load latency, last beat to first egress beat, for a last beat in cycle t
uint64_t zero_load_latency(uint64_t t);

// One matching engine with its own pointer sets and previous matching
struct EngineRequests {
  std::array<std::array<uint8_t, kMaxPorts>, kMaxPorts> req{};   // [input][output]
  std::array<std::array<uint8_t, kMaxPorts>, kMaxPorts> req2{};  // [input][output]
};

class MatchEngine {
 public:
  static constexpr int kBands = 5;
  static constexpr int kMaxIterations = 8;
  static constexpr int kOtherLead = 4;

  explicit MatchEngine(int num_ports);

  // Runs one slot and returns the matched output of each input, -1 for none. Pairs that the
  // other engine's run, one slot older, has matched by then use the second band.
  std::array<int, kMaxPorts> run(const EngineRequests& requests, int thresh_count, int band_cap,
                                 int total_cap, const MatchEngine* other = nullptr);

  // Matching of the last run after its first k iterations, 0 to 8
  const std::array<int, kMaxPorts>& matched_after(int k) const { return history_[k]; }

  void reset();
  int grant_pointer(int band, int output) const { return grant_[band - 1][output]; }
  int accept_pointer(int band, int input) const { return accept_[band - 1][input]; }
  int iterations() const { return iterations_; }

 private:
  int num_ports_;
  int iterations_ = 0;
  std::array<std::array<int, kMaxPorts>, kBands> grant_{};
  std::array<std::array<int, kMaxPorts>, kBands> accept_{};
  std::array<int, kMaxPorts> previous_{};
  std::array<std::array<int, kMaxPorts>, kMaxIterations + 1> history_{};
};

// Header CRC as the ingress checks it (zlib crc32 of bytes 0 to 11)
uint32_t header_crc(const uint8_t* bytes, int length);

}  // namespace emb
