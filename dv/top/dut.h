// Verilated core behind the model's cycle interface

#pragma once

#include <array>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <vector>

#include "Vemb_cioq.h"
#include "emb_model.h"
#include "verilated.h"
#include "verilated_syms.h"

#ifdef EMB_COVERAGE
#include "tb_coverage.h"
#endif

namespace tb {

template <typename T>
bool get_bit(const T& signal, int bit) {
  if constexpr (std::is_integral_v<T>) {
    return (signal >> bit) & 1;
  } else {
    return (signal[bit / 32] >> (bit % 32)) & 1;
  }
}

template <typename T>
void set_bit(T& signal, int bit, bool value) {
  if constexpr (std::is_integral_v<T>) {
    T mask = static_cast<T>(T{1} << bit);
    signal = value ? static_cast<T>(signal | mask) : static_cast<T>(signal & ~mask);
  } else {
    uint32_t mask = 1u << (bit % 32);
    signal[bit / 32] = value ? (signal[bit / 32] | mask) : (signal[bit / 32] & ~mask);
  }
}

template <typename T>
uint32_t get_field(const T& signal, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) value |= static_cast<uint32_t>(get_bit(signal, lsb + b)) << b;
  return value;
}

// Bits of a signal reached through its scope, stored least significant byte first. Only the
// bytes that hold the field are read, so a field at the top does not read past the signal.
inline uint32_t bytes_field(const uint8_t* data, int lsb, int width) {
  const int first = lsb / 8;
  const int count = (lsb % 8 + width + 7) / 8;
  uint64_t window = 0;
  for (int k = 0; k < count; ++k) window |= static_cast<uint64_t>(data[first + k]) << (8 * k);
  window >>= lsb % 8;
  return static_cast<uint32_t>(width >= 32 ? window : window & ((uint64_t{1} << width) - 1));
}

class Dut {
 public:
  Dut(int argc, char** argv, int num_ports) : num_ports_(num_ports) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    // Turn the core's assertions off to look past a failed one while triaging a run
    for (int k = 1; k < argc; ++k) {
      if (std::string(argv[k]) == "--assertions-off") context_->assertOn(false);
    }
    top_ = std::make_unique<Vemb_cioq>(context_.get());
    // Force a falling reset edge, because the random initial value of rst_ni may already be 0
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    // Observation points by scope, so that builds with and without module inlining agree
    const VerilatedScope* scope = context_->scopeFind("TOP.emb_cioq");
    auto point = [&](const char* name) -> const uint8_t* {
      const VerilatedVar* var = scope ? scope->varFind(name) : nullptr;
      return var ? static_cast<const uint8_t*>(var->datap()) : nullptr;
    };
    flush_start_ = point("flush_start");
    output_flush_start_ = point("output_flush_start");
    issue_valid_ = point("issue_valid");
    issue_xfer_ = point("issue_xfer");
    issue_mcast_ = point("issue_mcast");
    plane_valid_ = point("plane_valid");
    if (issue_valid_ == nullptr || issue_xfer_ == nullptr || issue_mcast_ == nullptr) {
      throw std::runtime_error("the core has no issue observation points");
    }

    // Force controls of the crossbar's output, made by dv/top/forceable.vlt. A netlist build has
    // neither them nor plane_valid, and the harness fails a test that needs them.
    const VerilatedVar* force_enable = scope ? scope->varFind("egress_beat__VforceEn") : nullptr;
    const VerilatedVar* force_value = scope ? scope->varFind("egress_beat__VforceVal") : nullptr;
    if (force_enable != nullptr && force_value != nullptr) {
      force_enable_ = static_cast<uint8_t*>(force_enable->datap());
      force_value_ = static_cast<uint8_t*>(force_value->datap());
      force_bytes_ = (2 * num_ports_ * kEgressBeatBits + 7) / 8;
    }
#ifdef EMB_COVERAGE
    add_port_toggles();
    turn_points_.add(context_.get());
    coverage_file_ = coverage_file(argc, argv);
#endif
  }

  // A public array below the top (scope path as in the RTL hierarchy), one entry per word
  struct Array {
    uint8_t* data = nullptr;
    int entry_bytes = 0;
    int entries = 0;
  };
  Array find_array(const std::string& path, const char* name = "mem") const {
    Array array;
    const VerilatedScope* scope = context_->scopeFind(("TOP.emb_cioq." + path).c_str());
    const VerilatedVar* var = scope ? scope->varFind(name) : nullptr;
    if (var == nullptr || var->udims() != 1) return array;
    array.data = static_cast<uint8_t*>(var->datap());
    array.entry_bytes = static_cast<int>(var->entSize());
    array.entries = var->elements(1);
    return array;
  }

  // One beat forced onto the crossbar's output for plane p at output j in the next cycle only
  struct ForcedBeat {
    int output = 0;
    int plane = 0;
    bool sop = false;
    bool first = false;
    bool poison = false;
    int bank = 0;
    int cls = 0;
    emb::Beat data{};
  };
  void force_next(const ForcedBeat& beat) { forced_.push_back(beat); }
  bool can_force() const { return force_enable_ != nullptr; }
  bool has_plane_valid() const { return plane_valid_ != nullptr; }

  // Inputs that drove a valid beat into each plane in the last evaluated cycle, bit 2*i+p
  uint64_t plane_valid() const { return plane_valid_bits_; }

  bool has_flush_start() const { return flush_start_ != nullptr && output_flush_start_ != nullptr; }

#ifdef EMB_COVERAGE
  // Count the credit turn events of the cycle that the model and the core have just agreed on
  void sample_turn(const emb::TurnEvents& events) { turn_points_.sample(events); }
#endif

  ~Dut() {
    top_->final();
#ifdef EMB_COVERAGE
    context_->coveragep()->write(coverage_file_);
#endif
  }

  // Apply this cycle's inputs and read the outputs before the clock edge
  void evaluate(const emb::CycleIn& in, emb::CycleOut& out) {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    for (int p = 0; p < num_ports_; ++p) {
      const auto& port = in.port[p];
      set_bit(top_->s_axis_tvalid_i, p, port.s_tvalid);
      set_bit(top_->s_axis_tlast_i, p, port.s_tlast);
      set_bit(top_->m_axis_tready_i, p, port.m_tready);
      for (int c = 0; c < emb::kClasses; ++c) {
        set_bit(top_->egress_xoff_i, p * emb::kClasses + c, (port.egress_xoff >> c) & 1);
      }
      for (int w = 0; w < 8; ++w) {
        uint32_t word = 0;
        for (int b = 0; b < 4; ++b) word |= static_cast<uint32_t>(port.s_tdata[4 * w + b]) << (8 * b);
        top_->s_axis_tdata_i[p * 8 + w] = word;
      }
    }
    top_->psel_i = in.psel;
    top_->penable_i = in.penable;
    top_->pwrite_i = in.pwrite;
    top_->paddr_i = in.paddr;
    top_->pwdata_i = in.pwdata;
    top_->pstrb_i = in.pstrb;
    // Vary pprot_i, which the core ignores, with the address so that it is stable in an access
    top_->pprot_i = static_cast<uint8_t>((in.paddr >> 2) & 7);
    top_->plane_fence_i = in.plane_fence & 3;
    apply_forces();
    top_->eval();

    for (int p = 0; p < num_ports_; ++p) {
      auto& port = out.port[p];
      port.s_tready = get_bit(top_->s_axis_tready_o, p);
      port.m_tvalid = get_bit(top_->m_axis_tvalid_o, p);
      port.m_tlast = get_bit(top_->m_axis_tlast_o, p);
      port.m_tuser = get_bit(top_->m_axis_tuser_o, p);
      port.ingress_xoff = static_cast<uint8_t>(get_field(top_->ingress_xoff_o, p * emb::kClasses, emb::kClasses));
      for (int w = 0; w < 8; ++w) {
        uint32_t word = top_->m_axis_tdata_o[p * 8 + w];
        for (int b = 0; b < 4; ++b) port.m_tdata[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
      }
    }
    out.prdata = top_->prdata_o;
    out.pready = top_->pready_o;
    out.pslverr = top_->pslverr_o;
    out.irq = top_->irq_o;
    out.irq_fatal = top_->irq_fatal_o;
#ifdef EMB_COVERAGE
    toggles_.sample();
#endif

    // Read the observation points
    out.issue_valid = *issue_valid_ & 1;
    for (int i = 0; i < num_ports_; ++i) {
      uint32_t entry = bytes_field(issue_xfer_, kXferBits * i, kXferBits);
      emb::Xfer& xfer = out.issue[i];
      xfer.matched = (entry >> 12) & 1;
      xfer.output = (entry >> 7) & 0x1F;
      xfer.cls = (entry >> 5) & 3;
      xfer.count = (entry >> 3) & 3;
      xfer.head_bank = (entry >> 2) & 1;
      xfer.plane = entry & 3;
    }
    plane_valid_bits_ = 0;
    for (int i = 0; plane_valid_ && i < num_ports_; ++i) {
      plane_valid_bits_ |= static_cast<uint64_t>(bytes_field(plane_valid_, 2 * i, 2)) << (2 * i);
    }

    out.flush_start = 0;
    const size_t flush_bytes = num_ports_ > 16 ? 4 : num_ports_ > 8 ? 2 : 1;
    if (flush_start_) std::memcpy(&out.flush_start, flush_start_, flush_bytes);
    out.output_flush_start = 0;
    if (output_flush_start_) std::memcpy(&out.output_flush_start, output_flush_start_, flush_bytes);

    // Multicast entries are 70 bits wide, so they are read only in an issue cycle
    out.mcast = {};
    if (out.issue_valid) {
      for (int i = 0; i < num_ports_; ++i) {
        const int base = kMcastBits * i;
        emb::McastXfer& entry = out.mcast[i];
        entry.dest = bytes_field(issue_mcast_, base, 32);
        entry.grant = bytes_field(issue_mcast_, base + 32, 32);
        entry.last = bytes_field(issue_mcast_, base + 64, 1);
        entry.plane = static_cast<int>(bytes_field(issue_mcast_, base + 65, 1));
        entry.head_bank = static_cast<int>(bytes_field(issue_mcast_, base + 66, 1));
        entry.cls = static_cast<int>(bytes_field(issue_mcast_, base + 67, 2));
        entry.valid = bytes_field(issue_mcast_, base + 69, 1);
      }
    }
  }

  // Close the cycle with a rising clock edge. The next evaluate() lowers the clock together with
  // the new inputs, because no logic of the core uses the falling edge.
  void clock() {
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(2);
  }

 private:
  static constexpr int kXferBits = 13;
  static constexpr int kMcastBits = 70;
  static constexpr int kEgressBeatBits = 263;

  static void put_bits(uint8_t* data, int lsb, int width, const uint8_t* bits) {
    for (int b = 0; b < width; ++b) {
      const int k = lsb + b;
      const bool value = (bits[b / 8] >> (b % 8)) & 1;
      data[k / 8] = static_cast<uint8_t>(value ? data[k / 8] | (1u << (k % 8)) : data[k / 8] & ~(1u << (k % 8)));
    }
  }

  // Release last cycle's forces and apply this cycle's, each on one whole egress_beat_t entry
  void apply_forces() {
    if (!forcing_ && forced_.empty()) return;
    if (!can_force()) throw std::runtime_error("emb_cioq.egress_beat is not forceable in this build");
    std::memset(force_enable_, 0, force_bytes_);
    for (const ForcedBeat& beat : forced_) {
      std::array<uint8_t, (kEgressBeatBits + 7) / 8> entry{};
      std::memcpy(entry.data(), beat.data.data(), emb::kBeatBytes);
      entry[32] = static_cast<uint8_t>((beat.cls & 3) | (beat.bank & 1) << 2 | beat.poison << 3 | beat.first << 4 |
                                       beat.sop << 5 | 1u << 6);
      std::array<uint8_t, (kEgressBeatBits + 7) / 8> ones{};
      ones.fill(0xFF);
      const int lsb = kEgressBeatBits * (2 * beat.output + beat.plane);
      put_bits(force_value_, lsb, kEgressBeatBits, entry.data());
      put_bits(force_enable_, lsb, kEgressBeatBits, ones.data());
    }
    forcing_ = !forced_.empty();
    forced_.clear();
  }

#ifdef EMB_COVERAGE
  // Register toggle points for every port bit but the clock
  void add_port_toggles() {
    VerilatedContext* context = context_.get();
    const int ports = num_ports_;
    toggles_.add(context, "rst_ni", top_->rst_ni, 1);
    toggles_.add(context, "s_axis_tvalid_i", top_->s_axis_tvalid_i, ports);
    toggles_.add(context, "s_axis_tready_o", top_->s_axis_tready_o, ports);
    toggles_.add(context, "s_axis_tdata_i", top_->s_axis_tdata_i, ports * 256);
    toggles_.add(context, "s_axis_tlast_i", top_->s_axis_tlast_i, ports);
    toggles_.add(context, "ingress_xoff_o", top_->ingress_xoff_o, ports * emb::kClasses);
    toggles_.add(context, "m_axis_tvalid_o", top_->m_axis_tvalid_o, ports);
    toggles_.add(context, "m_axis_tready_i", top_->m_axis_tready_i, ports);
    toggles_.add(context, "m_axis_tdata_o", top_->m_axis_tdata_o, ports * 256);
    toggles_.add(context, "m_axis_tlast_o", top_->m_axis_tlast_o, ports);
    toggles_.add(context, "m_axis_tuser_o", top_->m_axis_tuser_o, ports);
    toggles_.add(context, "egress_xoff_i", top_->egress_xoff_i, ports * emb::kClasses);
    toggles_.add(context, "plane_fence_i", top_->plane_fence_i, 2);
    toggles_.add(context, "psel_i", top_->psel_i, 1);
    toggles_.add(context, "penable_i", top_->penable_i, 1);
    toggles_.add(context, "pwrite_i", top_->pwrite_i, 1);
    toggles_.add(context, "paddr_i", top_->paddr_i, 12);
    toggles_.add(context, "pwdata_i", top_->pwdata_i, 32);
    toggles_.add(context, "pstrb_i", top_->pstrb_i, 4);
    toggles_.add(context, "pprot_i", top_->pprot_i, 3);
    toggles_.add(context, "prdata_o", top_->prdata_o, 32);
    toggles_.add(context, "pready_o", top_->pready_o, 1);
    toggles_.add(context, "pslverr_o", top_->pslverr_o, 1);
    toggles_.add(context, "irq_o", top_->irq_o, 1);
    toggles_.add(context, "irq_fatal_o", top_->irq_fatal_o, 1);
  }

  // Name the data file after the test and seed, in EMB_COVERAGE_DIR when it is set
  static std::string coverage_file(int argc, char** argv) {
    std::string test = "test";
    std::string seed = "1";
    for (int k = 1; k + 1 < argc; ++k) {
      if (std::string(argv[k]) == "--test") test = argv[k + 1];
      if (std::string(argv[k]) == "--seed") seed = argv[k + 1];
    }
    const char* directory = std::getenv("EMB_COVERAGE_DIR");
    return std::string(directory ? directory : ".") + "/" + test + "." + seed + ".dat";
  }

  PortToggles toggles_;
  TurnPoints turn_points_;
  std::string coverage_file_;
#endif
  int num_ports_;
  const uint8_t* flush_start_ = nullptr;
  const uint8_t* output_flush_start_ = nullptr;
  const uint8_t* issue_valid_ = nullptr;
  const uint8_t* issue_xfer_ = nullptr;
  const uint8_t* issue_mcast_ = nullptr;
  const uint8_t* plane_valid_ = nullptr;
  uint64_t plane_valid_bits_ = 0;
  uint8_t* force_enable_ = nullptr;
  uint8_t* force_value_ = nullptr;
  size_t force_bytes_ = 0;
  std::vector<ForcedBeat> forced_;
  bool forcing_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vemb_cioq> top_;
};

}  // namespace tb
