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
  bool mcast_en = true;  // multicast cells are destination drops when false
  bool stats_en = true;
  bool ecc_en = true;    // SECDED on every memory of the cell and queue paths
};

// Protected memories, numbered as the error log gives them
enum class Memory { kCell, kLink, kFree, kFanout, kEgressCell, kEgressLink, kEgressFree, kFencedPlane };

// SECDED code of the interface specification, Code. A word of n data bits is stored as {P, C, D}.
namespace secded {
int hamming_bits(int data_bits);                      // r
int stored_bits(int data_bits);                       // n + r + 1
uint32_t column(int data_bit);                        // v[k]
uint32_t syndrome_of_flips(int data_bits, const std::vector<int>& flips);  // {e, s}
// Check bits {P, C} (P in bit r) of a data word given as 32-bit chunks, least significant first
uint32_t encode(const uint32_t* data, int data_bits);
// Result of a read: 0 none, 1 corrected, 2 uncorrectable; corrected data bit or -1
int classify(int data_bits, uint32_t syndrome, int& corrected_bit);
}  // namespace secded

// An error planted in one stored word: the flipped bits of {P, C, D} and where the word sits, as
// the error log names it. Data bit b of a cell row holds bit b % 256 of beat 2r + b / 256, or of
// beat 2r + 1 - b / 256 when high_first is set.
struct WordError {
  std::vector<int> flips;
  int bank = 0;
  uint32_t address = 0;
  bool high_first = false;
};

// Statistics counter index: 4 * kind + class, then the two classless counters
enum StatKind {
  kStatEnqueued = 0,
  kStatAdmissionDrop = 1,
  kStatDestinationDrop = 2,
  kStatTransmitted = 3,
  kStatFlushDrop = 4,
  kStatOutputDrop = 5,  // poisoned copies and output flush drops
  kStatDisabledCopy = 8  // copies removed from a multicast fanout by PORT_DISABLE
};
constexpr int kStatCrcDrop = 24;
constexpr int kStatFramingDrop = 25;
constexpr int kStatInputCorrected = 26;
constexpr int kStatInputPoisoned = 27;
constexpr int kStatInputQueueError = 28;
constexpr int kStatOutputCorrected = 29;
constexpr int kStatOutputUncorrectable = 30;
constexpr int kStatOutputQueueError = 31;
constexpr int kStatFirstWindow = 32;  // counters of the window at 0x800, the rest at 0xA00
constexpr int kStatCounters = 36;
constexpr int stat_index(StatKind kind, int cls) { return 4 * static_cast<int>(kind) + cls; }

// ID register: identifier in bits 31:16, major version in 15:8, minor version in 7:0
constexpr uint32_t kIdIdentifier = 0x454D;
constexpr uint32_t kIdMajor = 1;
constexpr uint32_t kIdMinor = 8;
constexpr uint32_t kIdValue = kIdIdentifier << 16 | kIdMajor << 8 | kIdMinor;

// Statistics windows: STATS_PORT selects the port, counter k has its low word at 0x800 + 8*k
// (0xA00 + 8*(k-32) from counter 32 on) and the held high bits at +4
constexpr uint16_t kRegStatPort = 0x010;
constexpr uint16_t kRegStatWindow = 0x800;
constexpr uint16_t kRegStatUpperWindow = 0xA00;
constexpr int kStatWaitStates = 6;
constexpr uint16_t stat_low_address(int index) {
  return static_cast<uint16_t>(index < kStatFirstWindow ? kRegStatWindow + 8 * index
                                                        : kRegStatUpperWindow + 8 * (index - kStatFirstWindow));
}
constexpr bool is_stat_window(uint16_t address) {
  return (address >= kRegStatWindow && address < kRegStatWindow + 8 * kStatFirstWindow) ||
         (address >= kRegStatUpperWindow && address < kRegStatUpperWindow + 8 * (kStatCounters - kStatFirstWindow));
}
// Counter index of a window address
constexpr int stat_window_index(uint16_t address) {
  return address >= kRegStatUpperWindow ? kStatFirstWindow + (address - kRegStatUpperWindow) / 8
                                        : (address - kRegStatWindow) / 8;
}

// Run-time port disable, its discard, the drained status and the copy drops counted per input
constexpr uint16_t kRegPortDisable = 0x040;
constexpr uint16_t kRegPortDiscard = 0x044;
constexpr uint16_t kRegPortInDrained = 0x048;
constexpr uint16_t kRegPortOutDrained = 0x04C;
constexpr int kIrqPortDrained = 8;  // IRQ_STATUS and IRQ_ENABLE bit
constexpr uint16_t kRegDisabledDrop = 0x380;
constexpr uint16_t kDisabledDropStride = 0x4;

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
  uint8_t plane_fence = 0;  // plane_fence_i, read at the end of cycle 0
  // Extra wait states a harness asks for beyond those the model gives itself. The model then
  // holds pready low with no side effect and completes the access in a later cycle.
  bool apb_hold = false;
};

// One entry of the issued matching, as in the issue_xfer observation point
struct Xfer {
  bool matched = false;
  int output = 0;
  int cls = 0;
  int count = 0;
  int head_bank = 0;
  int plane = 0;  // plane of the first cell in bit 0, of the second in bit 1
  bool operator==(const Xfer&) const = default;
};

// One entry of the issued multicast transfers, as in the issue_mcast observation point
struct McastXfer {
  bool valid = false;
  int cls = 0;
  int head_bank = 0;
  int plane = 0;
  bool last = false;
  uint32_t grant = 0;
  uint32_t dest = 0;
  bool operator==(const McastXfer&) const = default;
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
  uint32_t prdata_known = 0xFFFFFFFFu;  // bits of prdata the model is sure of (interrupt and log reads)
  bool pready = false;
  bool pslverr = false;
  bool irq = false;
  bool irq_fatal = false;
  bool irq_known = true;        // false while a status bit it depends on may or may not be set yet
  bool irq_fatal_known = true;
  bool issue_valid = false;
  std::array<Xfer, kMaxPorts> issue{};
  std::array<McastXfer, kMaxPorts> mcast{};
  uint32_t flush_start = 0;  // inputs whose flush starts in this cycle, as emb_cioq.flush_start
  uint32_t output_flush_start = 0;  // outputs whose flush starts in this cycle, as emb_cioq.output_flush_start
};

// Committed state of one unicast queue, with its bands under the active weight
struct QueueState {
  int cocc = 0;
  int head_bank = 0;
  int stamp = 0;
  bool promoted = false;
  int sband = 0;
  int band = 0;
  int band2 = 0;
};

// Credit turn O[j][c] of one output and class: the owning input and the valid flag. cls repeats the
// class of the turn, so that a turn names its queue on its own.
struct Turn {
  int input = 0;
  int cls = 0;
  bool valid = false;
  bool operator==(const Turn&) const = default;
};

// Pool turn K[j][e] of one output and egress bank: the class whose owner waits there, and the valid flag
struct PoolTurn {
  int cls = 0;
  bool valid = false;
  bool operator==(const PoolTurn&) const = default;
};

// Credit turn events of one cycle
struct TurnEvents {
  int passed = 0;              // credit turns passed from one owner to another input
  int passed_after_flush = 0;  // of those, from an owner whose input was flushed
  int passed_held = 0;         // of those, from a promoted owner whose input multicast holds
  int left_paused = 0;         // credit turns left by a promoted owner whose class is paused at the output
  int pool_passed = 0;         // pool turns passed from one class to another
  int withheld = 0;            // unicast queues kept from a credit that CT allows, by either turn
  int withheld_head_bank = 0;  // of those, by the credit turn of their class in the owner's head bank
  int withheld_other_class = 0;  // of those, by the pool turn of another class
  int owner_last_credit = 0;   // credits an owner took where its class had room for one only
  int mcast_last_credit = 0;   // multicast copies that took a credit a turn kept from unicast queues
  int other_bank_take = 0;     // takes by a non-owner of the turn's class in the bank away from the owner's
                               // head, with room for one only
  int other_class_no_owner_credit = 0;  // unicast takes of another class allowed by CT of the pool turn's class
                                        // low alone
};

// Drop reasons, in counting order. kDiscard is a cell that PORT_DISCARD cancels at its input or
// drops at its output.
enum class Drop { kFraming, kCrc, kDest, kAdmission, kFlush, kPoison, kOutputFlush, kDiscard };

// A cell's life as the model sees it
struct CellEvent {
  // kLost: copies of an accepted cell that will never leave (flushed or poisoned), dest_map
  // holding the outputs lost and issued_lost those of them that an issue step had sent
  enum class Kind { kAccepted, kDropped, kDeparted, kLost } kind;
  uint64_t cycle = 0;         // last beat accepted, drop counted, first egress beat, or loss
  int input = 0;
  int output = 0;
  int cls = 0;
  Drop drop = Drop::kCrc;     // for kDropped
  uint64_t id = 0;            // order of acceptance over the whole run
  bool multicast = false;
  uint32_t dest_map = 0;      // multicast destinations, with output set to the lowest one
  uint32_t issued_lost = 0;
  // Outputs that PORT_DISABLE took away: from the fanout of an accepted multicast cell, or every
  // output of a cell dropped for that reason as a destination drop
  uint32_t removed = 0;
  // kDropped of a cell that a discard ended before its terminating beat was taken as one. Its later
  // beats, up to the next tlast, belong to no cell.
  bool ended = false;
};

class Model {
 public:
  explicit Model(const ModelParams& params);
  ~Model();

  // Outputs for the current cycle given this cycle's inputs, then the clock edge
  void cycle(const CycleIn& in, CycleOut& out);

  // Events since the last call, oldest first
  std::vector<CellEvent> take_events();

  // Cycles since reset ended, or -1 while in reset
  int64_t now() const;

  // Total of one statistics counter since reset, never cleared by reads
  uint64_t stat_count(int port, int index) const;

  // Error injection, called between cycles. id is the CellEvent id of an accepted cell. Each call
  // returns false, and changes nothing, when the word is not where the call needs it:
  //   cell row    the cell is in its input bank (from its last row written until freed)
  //   egress row  the copy is queued at that output and not started
  //   link entry  the unicast cell is linked and not popped, and the next cell of its queue in
  //               the same bank is already linked, so the entry is written
  //   fanout      the multicast cell is allocated and not yet linked
  //   egress link the copy is queued at that output with the next copy of its class queue behind
  //               it. The entry is read when the copy is started, and an uncorrectable one must
  //               start a flush of the output by two cycles later (see output_flush_due)
  // The model decides when each word is read and reports every read as the specification says.
  bool inject_cell_error(uint64_t id, int row, const WordError& error);
  bool inject_egress_error(uint64_t id, int output, int row, const WordError& error);
  bool inject_link_error(uint64_t id, const WordError& error);
  bool inject_fanout_error(uint64_t id, const WordError& error);
  bool inject_egress_link_error(uint64_t id, int output, const WordError& error);
  // Where an uncorrectable queue word of a port sits, for the log of its next flush: an input flush
  // for the input memories, an output flush for the egress link memory and free lists. The address
  // of a free-list word is not predicted, because the list order is free.
  void note_queue_error(int port, Memory memory, const WordError& error);

  // Corrected words planted in a free list (memory kFree or kEgressFree): which allocation reads
  // them is not specified. From begin to end, and until the events settle, the error log and
  // IRQ_STATUS.CORRECTED are unknown, and the port's corrected-word counter stays inexact (the
  // test checks it). A later write of 1 to ERR_LOG.VALID or to the status bit makes them known.
  void begin_unplaced_errors(int port, Memory memory);
  void end_unplaced_errors();
  bool stat_exact(int port, int index) const;
  // One read of a planted word, reported in the next cycle() call's cycle, for a harness that runs
  // without the core and stands in for it
  void report_read(int port, Memory memory, const WordError& error);

  // A flush of the input starts in the next cycle() call (cycle D). False from D to D+9 of a flush
  // of it, because errors found then start no new flush
  bool start_flush(int input);

  // A flush of the output starts in the next cycle() call (cycle E). False from E to E+19 of a
  // flush of it
  bool start_output_flush(int output);

  // Latest cycle E of a flush of the output that an uncorrectable egress link entry, read for the
  // start of a copy, calls for, -1 for none. The specification lets the word be read any time
  // before that start, so a core may flush sooner.
  int64_t output_flush_due(int output) const;

  // A valid beat is forced onto plane p at output j's egress in the next cycle() call. Returns
  // whether the plane is out of use in that cycle's arrival window, so that the beat is discarded
  // and counted. The result for a plane in use is not predicted, and the test must not ask for it.
  bool force_beat(int output, int plane);

  // Bank of an accepted cell in its input buffer, -1 when not stored
  int cell_bank(uint64_t id) const;

  // State of queue (input, output, class) as the next cycle() call starts with it
  QueueState queue_state(int input, int output, int cls) const;

  // Credit turn of an output and class and pool turn of an output and bank as the next cycle() call
  // starts with them, and the turn events of the last cycle() call
  Turn turn(int output, int cls) const;
  PoolTurn pool_turn(int output, int bank) const;
  TurnEvents turn_events() const;

  // PORT_IN_DRAINED, PORT_OUT_DRAINED and the owed multicast copies of input to output, as the next
  // cycle() call starts with them
  uint32_t in_drained() const;
  uint32_t out_drained() const;
  int owed(int input, int output) const;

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
  // other engine's run, one slot older, has matched by then use the second band. Ports taken by
  // the multicast step are matched from the start. Iteration 0 reads the pointers as they were
  // before the moves kept from the previous run, later iterations read them with those moves.
  // The first top-band iteration searches from the diagonal (the run's slot modulo the port
  // count) instead: output j from input j - diagonal and input i from output i + diagonal.
  std::array<int, kMaxPorts> run(const EngineRequests& requests, int diagonal, int thresh_count,
                                 int band_cap, int total_cap, const MatchEngine* other = nullptr,
                                 uint32_t taken_inputs = 0, uint32_t taken_outputs = 0);

  // Apply the pointer moves of the last run for pairs that the issue did not find drained
  void keep_moves(const std::array<int, kMaxPorts>& keep);

  // Matching of the last run after its first k iterations, 0 to 8
  const std::array<int, kMaxPorts>& matched_after(int k) const { return history_[k]; }

  void reset();
  int grant_pointer(int band, int output) const { return grant_[band - 1][output]; }
  int accept_pointer(int band, int input) const { return accept_[band - 1][input]; }
  int iterations() const { return iterations_; }

 private:
  int num_ports_;
  int iterations_ = 0;
  struct Move {
    int band;
    int input;
    int output;
  };
  using PointerSet = std::array<std::array<int, kMaxPorts>, kBands>;
  PointerSet grant_{};
  PointerSet accept_{};
  PointerSet grant_first_{};  // seen by the first iteration of the next run
  PointerSet accept_first_{};
  std::vector<Move> moves_;
  std::array<int, kMaxPorts> previous_{};
  std::array<std::array<int, kMaxPorts>, kMaxIterations + 1> history_{};
};

// Header CRC as the ingress checks it (zlib crc32 of bytes 0 to 11)
uint32_t header_crc(const uint8_t* bytes, int length);

}  // namespace emb
