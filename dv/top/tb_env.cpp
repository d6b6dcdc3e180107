// Top-level test environment

#include "tb_env.h"

#include <algorithm>
#include <bit>
#include <cstdarg>
#include <numeric>
#include <sstream>

namespace tb {

namespace {

std::string hex_beat(const emb::Beat& beat) {
  static const char* digits = "0123456789abcdef";
  std::string text;
  for (int k = emb::kBeatBytes - 1; k >= 0; --k) {
    text += digits[beat[k] >> 4];
    text += digits[beat[k] & 15];
  }
  return text;
}

std::string mcast_text(const emb::McastXfer& entry) {
  char text[160];
  std::snprintf(text, sizeof text, "{valid %d cls %d head_bank %d plane %d last %d grant 0x%08x dest 0x%08x}",
                entry.valid, entry.cls, entry.head_bank, entry.plane, entry.last, entry.grant, entry.dest);
  return text;
}

bool stat_address(uint16_t addr) { return addr == reg::kStatPort || emb::is_stat_window(addr); }

std::string xfer_text(const emb::Xfer& xfer) {
  std::ostringstream text;
  text << "{matched " << xfer.matched << " output " << xfer.output << " cls " << xfer.cls << " count "
       << xfer.count << " head_bank " << xfer.head_bank << " plane " << xfer.plane << "}";
  return text.str();
}

}  // namespace

Cell make_multicast_cell(const CellDesc& desc, uint32_t bitmap, int num_ports) {
  CellDesc unicast = desc;
  unicast.kind = CellKind::kGood;
  Cell cell = make_cell(unicast, num_ports);
  cell[0] |= 1;
  for (int k = 0; k < 4; ++k) cell[4 + k] = static_cast<uint8_t>(bitmap >> (8 * k));
  uint32_t crc = crc32(cell.data(), 12);
  for (int k = 0; k < 4; ++k) cell[12 + k] = static_cast<uint8_t>(crc >> (8 * k));
  return cell;
}

Env::Env(const Options& opts)
    : options(opts),
      num_ports(opts.num_ports),
      model_(emb::ModelParams{opts.num_ports, 2 * kInputBankCells, 2 * kEgressBankCells, opts.mcast_en, opts.stats_en, opts.ecc_en}),
      rng_(mix64(opts.seed * 7919 + 17)) {
#ifdef EMB_WITH_RTL
  if (!opts.model_only) dut_ = std::make_unique<Dut>(opts.argc, opts.argv, num_ports);
  if (dut_ && opts.ecc_en && !dut_->has_flush_start()) {
    throw TestFailure(
        "observation point emb_cioq.flush_start or emb_cioq.output_flush_start is missing, so flushes cannot be "
        "checked");
  }
#endif
  flush_request_.assign(num_ports, false);
  output_flush_request_.assign(num_ports, false);
  input_error_planted_.assign(num_ports, false);
  output_error_planted_.assign(num_ports, false);
  flush_drops.attach(this, "flush_drops", num_ports, {0, 0, 0, 0});
  egress_xoff.attach(this, "egress_xoff", num_ports, 0);
  tready_force.attach(this, "tready_force", num_ports, -1);
  PortVector<uint64_t> per_output;
  per_output.attach(this, "issue_count output", num_ports, 0);
  issue_count.attach(this, "issue_count input", num_ports, per_output);
  ingress_.resize(num_ports);
  egress_.resize(num_ports);
  injected_errors.attach(this, "injected_errors", num_ports, {0, 0, 0});
  admission_drops.attach(this, "admission_drops", num_ports, {0, 0, 0, 0});
  disabled_dest_drops.attach(this, "disabled_dest_drops", num_ports, 0);
  copy_drops.attach(this, "copy_drops", num_ports, {0, 0, 0, 0});
  output_copies.attach(this, "output_copies", num_ports, OutputCopies{});
  ingress_hold.attach(this, "ingress_hold", num_ports, -1);
  ended_drops.attach(this, "ended_drops", num_ports, {0, 0, 0, 0});
  drained_seen.attach(this, "drained_seen", num_ports, DrainSeen{});
  last_issue_from_.assign(num_ports, -1);
  last_issue_to_.assign(num_ports, -1);
  last_beat7_.assign(num_ports, -1);
  last_discard_drop_.assign(num_ports, -1);
  size_t flows = static_cast<size_t>(num_ports) * num_ports * emb::kClasses;
  flow_seq_.assign(flows, 0);
  flow_delivered_.assign(flows, 0);
  flow_issued_.assign(flows, 0);
  flow_departed_.assign(flows, 0);
  mcast_seq_.assign(static_cast<size_t>(num_ports) * emb::kClasses, 0);
  mcast_delivered_.assign(flows, 0);
  mcast_issued_.assign(flows, 0);
  mcast_departed_.assign(flows, 0);
  stat_sum_.attach(this, "statistics port", num_ports, {});
}

void say(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("  ");
  std::vprintf(format, args);
  std::printf("\n");
  std::fflush(stdout);
  va_end(args);
}

void finish(Env& env, uint64_t bound) {
  env.drain(bound);
  say("drained: %zu cells delivered", env.deliveries.size());
  env.check_conservation();
  env.check_drop_counters();
  say("drop counters agree");
  if (env.options.stats_en) env.check_copy_drop_stats();
}

void port_out_of_range(const Env& env, const std::string& what, int port) {
  env.fail(what + " names port " + std::to_string(port) + ", outside the " + std::to_string(env.num_ports) +
           " ports of this build");
}

void Env::check_port(int port, const std::string& what) const {
  if (port < 0 || port >= num_ports) port_out_of_range(*this, what, port);
}

std::string Env::where() const {
  std::ostringstream text;
  text << "cycle " << cycle_ << " (simulation cycle " << total_cycles_ << ", reset " << (rst_n_ ? "high" : "low")
       << ") slot " << (cycle_ >= 0 ? cycle_ / 8 : -1) << " phase "
       << (cycle_ >= 0 ? cycle_ % 8 : -1) << ": ";
  return text.str();
}

void Env::fail(const std::string& message) const { throw TestFailure(where() + message); }

// One clock cycle of harness, core and model in lockstep
void Env::step() {
  if (!rst_n_) {
    high_cycles_ = 0;
    cycle_ = -1;
  } else {
    ++high_cycles_;
    cycle_ = high_cycles_ >= 3 ? high_cycles_ - 3 : -1;
  }

  emb::CycleIn in;
  in.rst_n = rst_n_;
  in.plane_fence = plane_fence_input;
  drive(in);

  emb::CycleOut model_out;
  const emb::CycleOut* dut_seen = nullptr;
#ifdef EMB_WITH_RTL
  emb::CycleOut dut_out;
  if (dut_) {
    dut_->evaluate(in, dut_out);
    dut_seen = &dut_out;
    if (!dut_->has_plane_valid() && (plane_fence_input != 0 || active_fence_ != 0 || !fence_changes.empty())) {
      fail("observation point emb_cioq.plane_valid is missing, so the beats of a fenced plane cannot be checked");
    }
    check_plane_valid(dut_->plane_valid());
  }
#endif
  hold_apb(in, dut_seen);

  // Flushes start in the core, or in the model alone when a model-only test asks
  uint32_t flush_bits = 0;
#ifdef EMB_WITH_RTL
  if (dut_seen && rst_n_ && cycle_ >= 0) {
    flush_bits = dut_seen->flush_start;
    check_flush_cause(flush_bits, input_error_planted_, "input");
  }
#endif
  for (int i = 0; i < num_ports; ++i) {
    if (flush_request_[i]) flush_bits |= 1u << i;
    flush_request_[i] = false;
    if ((flush_bits >> i & 1) && !model_.start_flush(i)) {
      fail("flush of input " + std::to_string(i) + " started during a flush of it, or in a build without SECDED");
    }
  }
  // Output flushes likewise, and one an uncorrectable egress link entry calls for must have come
  uint32_t output_bits = 0;
#ifdef EMB_WITH_RTL
  if (dut_seen && rst_n_ && cycle_ >= 0) {
    output_bits = dut_seen->output_flush_start;
    check_flush_cause(output_bits, output_error_planted_, "output");
  }
#endif
  for (int j = 0; j < num_ports; ++j) {
    const int64_t due = model_.output_flush_due(j);
    if (options.model_only && due >= 0 && due == cycle_) output_flush_request_[j] = true;
    if (output_flush_request_[j]) output_bits |= 1u << j;
    output_flush_request_[j] = false;
    if (due >= 0 && cycle_ > due && !(output_bits >> j & 1)) {
      fail("no flush of output " + std::to_string(j) + " by cycle " + std::to_string(due) +
           ", two cycles after the start of a copy whose link entry is uncorrectable");
    }
    if ((output_bits >> j & 1) && !model_.start_output_flush(j)) {
      fail("flush of output " + std::to_string(j) + " started during a flush of it, or in a build without SECDED");
    }
  }
  model_.cycle(in, model_out);
  for (int i = 0; i < num_ports; ++i) {
    if (model_out.flush_start >> i & 1) {
      flushes.emplace_back(i, cycle_);
      if (progress) std::printf("  flush of input %d starts in cycle %lld\n", i, static_cast<long long>(cycle_));
    }
    if (model_out.output_flush_start >> i & 1) {
      output_flushes.emplace_back(i, cycle_);
      if (progress) std::printf("  flush of output %d starts in cycle %lld\n", i, static_cast<long long>(cycle_));
    }
  }
  const emb::CycleOut* seen = &model_out;
#ifdef EMB_WITH_RTL
  // Only power_up_reset compares the first cycle, so that other tests get past power-up
  if (dut_ && (total_cycles_ > 0 || options.check_power_up)) {
    compare_in_ = in;
    compare(dut_out, model_out);
    seen = &dut_out;
  }
#endif

#if defined(EMB_WITH_RTL) && defined(EMB_COVERAGE)
  if (dut_) dut_->sample_turn(model_.turn_events());
#endif
  observe(in, *seen);
  take_model_events();
  if (on_cycle) on_cycle(*seen);
  if (on_cycle_extra) on_cycle_extra(*seen);
#ifdef EMB_WITH_RTL
  if (dut_) dut_->clock();
#endif
  ++total_cycles_;
  if (progress && cycle_ > 0 && cycle_ % 50000 == 0) {
    std::printf("  cycle %lld: %zu cells delivered, %zu outstanding\n", static_cast<long long>(cycle_),
                deliveries.size(), pending_count_);
    std::fflush(stdout);
  }
}

// Fail on a flush that the core starts at a port where no test planted a queue-memory error,
// because the model follows every flush of the core and would not catch it
void Env::check_flush_cause(uint32_t bits, const std::vector<bool>& planted, const char* kind) const {
  for (int p = 0; p < num_ports; ++p) {
    if ((bits >> p & 1) && !planted[p]) {
      fail(std::string("the core flushed ") + kind + " " + std::to_string(p) +
           ", where no queue-memory error was planted");
    }
  }
}

// The model gives window reads their six wait states itself. In the model-only build extra
// waits can be asked for on statistics accesses, to exercise the master's wait handling.
void Env::hold_apb(emb::CycleIn& in, const emb::CycleOut* dut_out) {
  if (dut_out || !(in.psel && in.penable) || !stat_address(in.paddr) || !rst_n_ || model_apb_wait_max <= 0) {
    model_wait_left_ = -1;
    return;
  }
  if (model_wait_left_ < 0) model_wait_left_ = static_cast<int>(wait_rng_() % (model_apb_wait_max + 1));
  in.apb_hold = model_wait_left_ > 0;
  if (model_wait_left_ > 0) --model_wait_left_;
}

void Env::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Env::run_until(const std::function<bool()>& done, uint64_t bound, const std::string& what) {
  for (uint64_t n = 0; n < bound; ++n) {
    if (done()) return;
    step();
  }
  if (!done()) fail("timed out after " + std::to_string(bound) + " cycles waiting for " + what);
}

void Env::run_to_phase(int phase) {
  while (cycle_ < 0 || (cycle_ + 1) % 8 != phase) step();
}

void Env::reset(int cycles) {
  // The core still presents and accepts in the cycle in which rst_ni falls
  if (progress) std::printf("  reset asserted in simulation cycle %llu\n", static_cast<unsigned long long>(total_cycles_));
  rst_n_ = false;
  step();
  on_reset();
  run(cycles - 1);
  rst_n_ = true;
  run(2);
}

bool Env::reset_with_write(uint16_t addr, uint32_t data, int cycles) {
  if (progress) std::printf("  reset asserted in simulation cycle %llu\n", static_cast<unsigned long long>(total_cycles_));
  rst_n_ = false;
  step();
  on_reset();
  run(cycles - 1);
  rst_n_ = true;
  step();
  apb_op_ = ApbOp{true, addr, data, 0xF};
  apb_stage_ = 1;
  apb_done_ = false;
  step();
  check(cycle_ == -1, "the write's setup phase is not in the last cycle of internal reset");
  run_until([this] { return apb_done_; }, 4, "the write set up in reset to complete");
  check(cycle_ == 0, "the write set up in the last cycle of internal reset did not end in cycle 0");
  return apb_error_;
}

void Env::on_reset() {
  stat_port_ = -1;

  // Keep queued cells that never reached the wire, forget everything in the core
  std::unordered_map<uint64_t, bool> keep;
  for (auto& driver : ingress_) {
    if (driver.beat > 0) {
      driver.queue.pop_front();
      driver.beat = -1;
      driver.presenting = false;
    }
    driver.ended = false;
    driver.terminated.clear();
    for (const auto& desc : driver.queue) keep[desc.id] = true;
  }
  for (auto it = expected.begin(); it != expected.end();) {
    if (!keep.count(it->first)) {
      it = expected.erase(it);
    } else {
      ++it;
    }
  }
  pending_count_ = expected.size();
  for (auto& monitor : egress_) monitor = EgressMonitor{};
  std::fill(flow_issued_.begin(), flow_issued_.end(), 0);
  std::fill(flow_departed_.begin(), flow_departed_.end(), 0);
  for (auto& counts : injected_errors) counts = {0, 0, 0};
  for (auto& counts : admission_drops) counts = {0, 0, 0, 0};
  for (auto& count : disabled_dest_drops) count = 0;
  for (auto& counts : copy_drops) counts = {0, 0, 0, 0};
  for (auto& copies : output_copies) copies = OutputCopies{};
  removed_copies.clear();
  disabled_drop_ids.clear();
  disable_now_ = 0;
  disable_prev_ = 0;
  discard_now_ = 0;
  port_history_.clear();
  apb_setup_cycle_ = -1;
  for (auto& seen : drained_seen) seen = DrainSeen{};
  std::fill(last_issue_from_.begin(), last_issue_from_.end(), -1);
  std::fill(last_issue_to_.begin(), last_issue_to_.end(), -1);
  std::fill(last_beat7_.begin(), last_beat7_.end(), -1);
  std::fill(last_discard_drop_.begin(), last_discard_drop_.end(), -1);
  ended_ids.clear();
  framing_ids_.clear();
  discarded_copies.clear();
  for (auto& counts : ended_drops) counts = {0, 0, 0, 0};
  std::fill(mcast_issued_.begin(), mcast_issued_.end(), 0);
  std::fill(mcast_departed_.begin(), mcast_departed_.end(), 0);
  for (auto& sums : stat_sum_) sums.fill(0);
  apb_op_.reset();
  apb_stage_ = 0;
  apb_wait_ = 0;
  posted_.clear();
  fence_pending_ = false;
  issue_fences_.clear();
  model_wait_left_ = -1;
  model_id_.clear();
  harness_id_.clear();
  corrupt_.clear();
  std::fill(flush_request_.begin(), flush_request_.end(), false);
  std::fill(output_flush_request_.begin(), output_flush_request_.end(), false);
  for (auto& counts : flush_drops) counts = {0, 0, 0, 0};
  unplaced_.clear();
}

uint64_t Env::send(int input, int output, int cls, CellKind kind, int beats) {
  check_port(input, "send input");
  check_port(output, "send output");
  CellDesc desc;
  desc.id = next_id_++;
  desc.input = input;
  desc.output = output;
  desc.cls = cls;
  desc.kind = kind;
  if (kind == CellKind::kShort) desc.short_beats = beats > 0 ? beats : 1 + static_cast<int>(rng_() % 7);
  if (kind == CellKind::kLong) desc.extra_beats = beats > 0 ? beats : 1 + static_cast<int>(rng_() % 4);
  if (kind == CellKind::kGood) {
    size_t flow = (static_cast<size_t>(input) * num_ports + output) * emb::kClasses + cls;
    desc.flow_seq = flow_seq_[flow]++;
    expected[desc.id] = Expected{desc, 0, false};
    ++pending_count_;
  }
  ingress_[input].queue.push_back(desc);
  return desc.id;
}

uint64_t Env::send_multicast(int input, uint32_t bitmap, int cls, CellKind kind) {
  check_port(input, "send_multicast input");
  if (num_ports < 32 && (bitmap >> num_ports) != 0) {
    check_port(31 - std::countl_zero(bitmap), "send_multicast bitmap");
  }
  CellDesc desc;
  desc.id = next_id_++;
  desc.input = input;
  desc.output = bitmap ? std::countr_zero(bitmap) : 0;
  desc.cls = cls;
  multicast_dest_[desc.id] = bitmap;

  // A multicast cell with a wrong CRC is a CRC drop in any build
  if (kind == CellKind::kCrc) {
    desc.kind = CellKind::kCrc;
    ingress_[input].queue.push_back(desc);
    return desc.id;
  }

  // Without multicast the cell is a destination error, expected nowhere
  if (!options.mcast_en) {
    desc.kind = CellKind::kMulticast;
    ingress_[input].queue.push_back(desc);
    return desc.id;
  }
  desc.kind = CellKind::kGood;
  desc.flow_seq = mcast_seq_[static_cast<size_t>(input) * emb::kClasses + cls]++;
  Expected record{desc, 0, false};
  record.dest_map = bitmap;
  record.bitmap = bitmap;
  expected[desc.id] = record;
  ++pending_count_;
  ingress_[input].queue.push_back(desc);
  return desc.id;
}

Cell Env::build_cell(const CellDesc& desc) const {
  auto it = multicast_dest_.find(desc.id);
  if (it != multicast_dest_.end()) {
    Cell cell = make_multicast_cell(desc, it->second, num_ports);
    if (desc.kind == CellKind::kCrc) cell[12] ^= 0x10;
    return cell;
  }
  return make_cell(desc, num_ports);
}

void Env::start_traffic(const TrafficConfig& config, uint64_t seed) { generator_.emplace(config, num_ports, seed); }

bool Env::ingress_idle() const {
  for (const auto& driver : ingress_) {
    if (!driver.queue.empty()) return false;
  }
  return true;
}

void Env::drain(uint64_t bound) {
  stop_traffic();
  run_until([this] { return pending_count_ == 0 && ingress_idle(); }, bound, "the core to drain");

  // Give a stray duplicate time to show up
  run(256);
  for (size_t flow = 0; flow < flow_issued_.size(); ++flow) {
    if (mcast_issued_[flow] != mcast_departed_[flow]) {
      std::ostringstream text;
      text << "multicast copies of (input " << flow / emb::kClasses / num_ports << ", output "
           << (flow / emb::kClasses) % num_ports << ", class " << flow % emb::kClasses << ") issued "
           << mcast_issued_[flow] << " but delivered " << mcast_departed_[flow];
      fail(text.str());
    }
    if (flow_issued_[flow] != flow_departed_[flow]) {
      int cls = static_cast<int>(flow % emb::kClasses);
      int output = static_cast<int>((flow / emb::kClasses) % num_ports);
      int input = static_cast<int>(flow / emb::kClasses / num_ports);
      std::ostringstream text;
      text << "flow (" << input << ", " << output << ", " << cls << ") issued " << flow_issued_[flow]
           << " cells but delivered " << flow_departed_[flow];
      fail(text.str());
    }
  }
}

// Drive every input of one cycle
void Env::drive(emb::CycleIn& in) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  // Generate this slot's arrivals
  if (generator_ && cycle_ >= 0 && cycle_ % 8 == 0) {
    for (int i = 0; i < num_ports; ++i) {
      int output = 0;
      int cls = 0;
      if (generator_->next(i, output, cls)) {
        uint64_t id = send(i, output, cls);
        ++generated;
        if (on_generate) on_generate(id);
      }
    }
  }

  for (int p = 0; p < num_ports; ++p) {
    IngressDriver& driver = ingress_[p];
    auto& port = in.port[p];

    // Choose a beat or a gap
    if (!driver.presenting && !driver.queue.empty()) {
      if (ingress_hold[p] >= 0 && std::max(driver.beat, 0) >= ingress_hold[p]) {
        // The upstream device stops before this beat
      } else if (driver.gap > 0) {
        --driver.gap;
      } else if (gap_probability > 0 && unit(rng_) < gap_probability) {
        driver.gap = static_cast<int>(rng_() % gap_max);
      } else {
        if (driver.beat < 0) {
          driver.cell = build_cell(driver.queue.front());
          driver.beat = 0;
        }
        driver.presenting = true;
      }
    }
    if (driver.presenting) {
      const CellDesc& desc = driver.queue.front();
      int beat = driver.beat;
      port.s_tvalid = true;
      if (beat < 8) {
        std::copy_n(driver.cell.begin() + beat * emb::kBeatBytes, emb::kBeatBytes, port.s_tdata.begin());
      } else {
        for (int k = 0; k < emb::kBeatBytes; ++k) port.s_tdata[k] = static_cast<uint8_t>(mix64(desc.id + beat * 64 + k));
      }
      port.s_tlast = beat == wire_beats(desc) - 1;
    }

    // Egress ready and pause
    EgressMonitor& monitor = egress_[p];
    if (tready_force[p] >= 0) {
      port.m_tready = tready_force[p] != 0;
    } else if (monitor.stall > 0) {
      --monitor.stall;
      port.m_tready = false;
    } else if (backpressure > 0 && unit(rng_) < backpressure) {
      monitor.stall = static_cast<int>(rng_() % stall_max);
      port.m_tready = false;
    } else {
      port.m_tready = true;
    }
    port.egress_xoff = egress_xoff[p];
  }

  // Posted writes start when the master is free
  churn_fence();
  if (!apb_op_ && !posted_.empty() && rst_n_ && cycle_ >= 0) {
    apb_op_ = posted_.front();
    posted_.pop_front();
    apb_stage_ = 1;
  }

  // APB phases
  if (apb_op_ && apb_stage_ > 0) {
    in.psel = true;
    in.penable = apb_stage_ == 2;
    in.pwrite = apb_op_->write;
    in.paddr = apb_op_->addr;
    in.pwdata = apb_op_->data;
    in.pstrb = apb_op_->strobe;
    if (apb_read_churn && !apb_op_->write) {
      in.pwdata = static_cast<uint32_t>(mix64(static_cast<uint64_t>(total_cycles_)));
      in.pstrb = static_cast<uint8_t>(total_cycles_ & 0xF);
      ++read_churned_cycles;
    }
  }
}

void Env::compare(const emb::CycleOut& dut, const emb::CycleOut& model) {
  auto mismatch = [this](const std::string& signal, const std::string& expected_text, const std::string& seen_text) {
    fail("MISMATCH signal " + signal + " expected " + expected_text + " seen " + seen_text);
  };
  auto bit = [&](const std::string& signal, bool expected_value, bool seen_value) {
    if (expected_value != seen_value) mismatch(signal, std::to_string(expected_value), std::to_string(seen_value));
  };

  for (int p = 0; p < num_ports; ++p) {
    const auto& e = model.port[p];
    const auto& s = dut.port[p];

    // Skip a matching port before any message text is built
    const bool beat_matches =
        !e.m_tvalid || (e.m_tdata == s.m_tdata && e.m_tlast == s.m_tlast && e.m_tuser == s.m_tuser);
    if (e.s_tready == s.s_tready && e.m_tvalid == s.m_tvalid && beat_matches && e.ingress_xoff == s.ingress_xoff) {
      continue;
    }
    std::string index = "[" + std::to_string(p) + "]";
    bit("s_axis_tready_o" + index, e.s_tready, s.s_tready);
    bit("m_axis_tvalid_o" + index, e.m_tvalid, s.m_tvalid);
    if (e.m_tvalid) {
      if (e.m_tdata != s.m_tdata) mismatch("m_axis_tdata_o" + index, hex_beat(e.m_tdata), hex_beat(s.m_tdata));
      bit("m_axis_tlast_o" + index, e.m_tlast, s.m_tlast);
      bit("m_axis_tuser_o" + index, e.m_tuser, s.m_tuser);
    }
    if (e.ingress_xoff != s.ingress_xoff) {
      mismatch("ingress_xoff_o" + index, std::to_string(e.ingress_xoff), std::to_string(s.ingress_xoff));
    }
  }
  if (compare_in_.psel && compare_in_.penable) {
    bit("pready_o", model.pready, dut.pready);
    bit("pslverr_o", model.pslverr, dut.pslverr);
    // Window reads may take or leave events of the last few cycles, so their sums are checked
    // instead
    const bool window_read = !compare_in_.pwrite && emb::is_stat_window(compare_in_.paddr);
    if (model.pready && !window_read && ((model.prdata ^ dut.prdata) & model.prdata_known) != 0) {
      char expected_text[16];
      char seen_text[16];
      std::snprintf(expected_text, sizeof expected_text, "0x%08x", model.prdata);
      std::snprintf(seen_text, sizeof seen_text, "0x%08x", dut.prdata);
      mismatch("prdata_o", expected_text, seen_text);
    }
  }
  if (model.irq_known) bit("irq_o", model.irq, dut.irq);
  if (model.irq_fatal_known) bit("irq_fatal_o", model.irq_fatal, dut.irq_fatal);
  const uint32_t extra_flush = model.flush_start & ~dut.flush_start;
  if (extra_flush != 0) {
    mismatch("flush_start", "a flush of input " + std::to_string(std::countr_zero(extra_flush)) +
             " predicted from its link entry", "none");
  }
  bit("issue_valid", model.issue_valid, dut.issue_valid);
  if (model.issue_valid) {
    for (int i = 0; i < num_ports; ++i) {
      if (!(model.issue[i] == dut.issue[i])) {
        mismatch("issue_xfer[" + std::to_string(i) + "]", xfer_text(model.issue[i]), xfer_text(dut.issue[i]));
      }
      if (!(model.mcast[i] == dut.mcast[i])) {
        mismatch("issue_mcast[" + std::to_string(i) + "]", mcast_text(model.mcast[i]), mcast_text(dut.mcast[i]));
      }
    }
  }
}

// Update drivers, monitors and the scoreboard from what the core presented
void Env::observe(const emb::CycleIn& in, const emb::CycleOut& out) {
  track_fence(in, out);
  if (rst_n_ && cycle_ >= 0) {
    port_history_.push_back(PortRecord{cycle_, disable_now_, discard_now_});
    if (port_history_.size() > 64) port_history_.pop_front();
  }
  for (int p = 0; p < num_ports; ++p) {
    IngressDriver& driver = ingress_[p];
    const auto& port_in = in.port[p];
    const auto& port_out = out.port[p];

    // Ingress handshake. A beat 0 needs the input's bit clear in the cycle before, or the input
    // would have stopped at the cell boundary that precedes it.
    if (port_in.s_tvalid && port_out.s_tready) {
      const CellDesc desc = driver.queue.front();
      int beat = driver.beat;
      if (beat == 0) {
        driver.beat0 = cycle_;
        if (rst_n_ && (disable_prev_ >> p & 1)) {
          fail("input " + std::to_string(p) + " accepted beat 0 of cell " + std::to_string(desc.id) +
               " though PORT_DISABLE had its bit set in the cycle before");
        }
        auto record = expected.find(desc.id);
        if (record != expected.end()) {
          record->second.disabled = disable_now_;
          record->second.first_beat_cycle = cycle_;
        }
      }
      bool terminating = desc.kind == CellKind::kLong ? beat == 7 : port_in.s_tlast;
      if (terminating && !driver.ended) {
        driver.terminated.push_back(desc.id);
        if (desc.kind == CellKind::kGood) expected[desc.id].last_beat_cycle = static_cast<uint64_t>(cycle_);
        if (desc.kind == CellKind::kCrc) ++injected_errors[p][0];
        if (desc.kind == CellKind::kDest || desc.kind == CellKind::kMulticast) ++injected_errors[p][1];
        if (desc.kind == CellKind::kShort || desc.kind == CellKind::kLong) {
          ++injected_errors[p][2];
          framing_ids_[desc.id] = true;
        }
      }
      driver.presenting = false;
      if (port_in.s_tlast) {
        multicast_dest_.erase(desc.id);
        driver.queue.pop_front();
        driver.beat = -1;
        driver.ended = false;
      } else {
        ++driver.beat;
      }
    }

    // Egress handshake, with AXI stability checked independently of the model
    EgressMonitor& monitor = egress_[p];
    if (rst_n_ && monitor.held_valid) {
      if (!port_out.m_tvalid || port_out.m_tdata != monitor.held_data || port_out.m_tlast != monitor.held_last) {
        fail("egress port " + std::to_string(p) + " changed or dropped a beat before it was accepted");
      }
    }
    monitor.held_valid = port_out.m_tvalid && !port_in.m_tready;
    monitor.held_data = port_out.m_tdata;
    monitor.held_last = port_out.m_tlast;
    if (port_out.m_tvalid && port_in.m_tready) {
      if (monitor.beat == 0) monitor.first_beat_cycle = static_cast<uint64_t>(cycle_);
      std::copy(port_out.m_tdata.begin(), port_out.m_tdata.end(), monitor.cell.begin() + monitor.beat * emb::kBeatBytes);
      if (port_out.m_tuser && monitor.beat != 7) {
        fail("egress port " + std::to_string(p) + " tuser on beat " + std::to_string(monitor.beat));
      }
      if (monitor.beat == 7) monitor.tuser = port_out.m_tuser;
      if (port_out.m_tlast != (monitor.beat == 7)) {
        fail("egress port " + std::to_string(p) + " tlast " + std::to_string(port_out.m_tlast) + " on beat " +
             std::to_string(monitor.beat));
      }
      if (++monitor.beat == 8) {
        monitor.beat = 0;
        last_beat7_[p] = cycle_;
        check_after_drained(p, false, cycle_, "accepted beat 7 of a cell");
        deliver(p, monitor.cell, monitor.first_beat_cycle, monitor.tuser);
      }
    }
  }

  // Follow PORT_DISABLE: a write completing in this cycle holds from the next
  disable_prev_ = disable_now_;
  // An access set up in internal reset is not decoded
  const bool decoded = apb_setup_cycle_ >= 0;
  if (apb_stage_ == 2 && in.psel && in.penable && in.pwrite && out.pready && !out.pslverr && decoded &&
      in.paddr == reg::kPortDisable) {
    uint32_t byte_mask = 0;
    for (int k = 0; k < 4; ++k) byte_mask |= (in.pstrb >> k & 1) ? 0xFFu << (8 * k) : 0;
    const uint32_t ports = num_ports >= 32 ? 0xFFFFFFFFu : (1u << num_ports) - 1;
    disable_now_ = ((disable_now_ & ~byte_mask) | (in.pwdata & byte_mask)) & ports;
    // A port enabled again starts a new drain when it is next disabled
    for (int p = 0; p < num_ports; ++p) {
      if (!(disable_now_ >> p & 1)) drained_seen[p] = DrainSeen{};
    }
  }
  if (apb_stage_ == 2 && in.psel && in.penable && in.pwrite && out.pready && !out.pslverr && decoded &&
      in.paddr == reg::kPortDiscard) {
    uint32_t byte_mask = 0;
    for (int k = 0; k < 4; ++k) byte_mask |= (in.pstrb >> k & 1) ? 0xFFu << (8 * k) : 0;
    const uint32_t ports = num_ports >= 32 ? 0xFFFFFFFFu : (1u << num_ports) - 1;
    discard_now_ = ((discard_now_ & ~byte_mask) | (in.pwdata & byte_mask)) & ports;
  }
  if (apb_stage_ == 2 && in.psel && in.penable && !in.pwrite && out.pready && !out.pslverr && rst_n_ &&
      (in.paddr == reg::kPortInDrained || in.paddr == reg::kPortOutDrained)) {
    check_drained_read(in.paddr, apb_setup_cycle_, out.prdata);
  }

  // APB completion
  if (apb_stage_ == 2 && in.psel && in.penable && out.pready) {
    apb_rdata_ = out.prdata;
    apb_error_ = out.pslverr;
    apb_done_ = true;
    apb_stage_ = 0;
    apb_wait_ = 0;
    apb_op_.reset();
  } else if (apb_stage_ == 2) {
    if (++apb_wait_ > kApbWaitBound) {
      fail("pready_o low for more than " + std::to_string(kApbWaitBound) + " cycles of an access to " +
           std::to_string(in.paddr));
    }
  } else if (apb_stage_ == 1) {
    apb_stage_ = 2;
    apb_setup_cycle_ = cycle_;
  }

  // Issued matching
  bool issue_due = cycle_ >= 17 && cycle_ % 8 == 1;
  if (out.issue_valid != issue_due) fail("issue_valid is " + std::to_string(out.issue_valid) + " out of its phase rule");
  if (out.issue_valid) check_issue(out);

  // Watchdog on cells inside the core
  if (watchdog_cycles > 0 && cycle_ > 0 && cycle_ % 1024 == 0) {
    for (const auto& [id, record] : expected) {
      if (record.dropped || record.last_beat_cycle == 0) continue;
      if (static_cast<uint64_t>(cycle_) - record.last_beat_cycle > watchdog_cycles) {
        std::ostringstream text;
        text << "watchdog: cell " << id << " (" << record.desc.input << " -> " << record.desc.output << " class "
             << record.desc.cls << ", last beat cycle " << record.last_beat_cycle << ") not delivered within "
             << watchdog_cycles << " cycles";
        fail(text.str());
      }
    }
  }
}

void Env::check_issue(const emb::CycleOut& out) {
  ++issue_pulses;
  std::vector<int> taken(num_ports, -1);
  const int fence = issue_fence(cycle_ - 1);
  const int in_use = fence == 0 ? -1 : 2 - fence;
  if (fence != 0) ++fenced_issues;
  for (int i = 0; i < num_ports; ++i) {
    const emb::Xfer& xfer = out.issue[i];
    auto entry = [&] { return "issue_xfer[" + std::to_string(i) + "] " + xfer_text(xfer); };
    if (!xfer.matched) {
      if (!(xfer.output == 0 && xfer.cls == 0 && xfer.count == 0 && xfer.head_bank == 0 && xfer.plane == 0)) {
        fail(entry() + " is unmatched with nonzero fields");
      }
      continue;
    }
    if (xfer.output >= num_ports) fail(entry() + " names an output beyond the build");
    if (taken[xfer.output] >= 0) fail(entry() + " shares its output with input " + std::to_string(taken[xfer.output]));
    taken[xfer.output] = i;
    if (xfer.count > 2) fail(entry() + " moves more than two cells");
    if (xfer.count == 0) {
      if (!(xfer.cls == 0 && xfer.head_bank == 0 && xfer.plane == 0)) {
        fail(entry() + " moves nothing but has class, bank or plane set");
      }
      ++zero_count_matches;
      continue;
    }

    // Planes as the fence of the issue cycle gives them
    if (fence != 0 && xfer.count > 1) {
      fail(entry() + " moves two cells while plane " + std::to_string(fence - 1) + " is fenced");
    }
    const int first_plane = fence == 0 ? xfer.head_bank : in_use;
    const int second_plane = xfer.count == 2 ? 1 - xfer.head_bank : 0;
    if (xfer.plane != (first_plane | second_plane << 1)) {
      fail(entry() + " names planes that differ from those of the issue's fence " + std::to_string(fence));
    }
    size_t flow = (static_cast<size_t>(i) * num_ports + xfer.output) * emb::kClasses + xfer.cls;
    flow_issued_[flow] += xfer.count;
    issue_count[i][xfer.output] += xfer.count;
    last_issue_from_[i] = cycle_ - 1;
    last_issue_to_[xfer.output] = cycle_ - 1;
    check_after_drained(i, true, cycle_ - 1, "issued a cell of the input");
    check_after_drained(xfer.output, false, cycle_ - 1, "issued a cell to the output");
  }

  // Multicast grants take ports the unicast matching leaves alone, and copies stay in the grant
  const uint32_t ports = num_ports >= 32 ? 0xFFFFFFFFu : (1u << num_ports) - 1;
  uint32_t granted = 0;
  for (int i = 0; i < num_ports; ++i) {
    const emb::McastXfer& entry = out.mcast[i];
    auto text = [&] { return "issue_mcast[" + std::to_string(i) + "] " + mcast_text(entry); };
    if (!entry.valid) {
      if (!(entry == emb::McastXfer{})) fail(text() + " is not valid but has fields set");
      continue;
    }
    if (!options.mcast_en) fail(text() + " is valid in a build without multicast");
    if (!(entry.grant != 0 && (entry.grant & ~ports) == 0)) fail(text() + " has no grant or one beyond the build");
    if ((entry.grant & granted) != 0) fail(text() + " shares a granted output with another input");
    if (out.issue[i].matched) fail(text() + " is also matched by unicast");
    for (int j = 0; j < num_ports; ++j) {
      if ((entry.grant >> j & 1) && taken[j] >= 0) {
        fail(text() + " was granted output " + std::to_string(j) + ", which unicast also took");
      }
    }
    if ((entry.dest & ~entry.grant) != 0) fail(text() + " sends a copy outside its grant");
    granted |= entry.grant;
    if (entry.dest == 0) {
      if (!(!entry.last && entry.head_bank == 0 && entry.plane == 0)) {
        fail(text() + " sends nothing but has last, head_bank or plane set");
      }
      ++mcast_grants_empty;
      continue;
    }
    if (entry.plane != (fence == 0 ? entry.head_bank : in_use)) {
      fail(text() + " names a plane that differs from that of the issue's fence " + std::to_string(fence));
    }
    last_issue_from_[i] = cycle_ - 1;
    check_after_drained(i, true, cycle_ - 1, "issued a multicast copy of the input");
    for (int j = 0; j < num_ports; ++j) {
      if (!(entry.dest >> j & 1)) continue;
      ++mcast_issued_[(static_cast<size_t>(i) * num_ports + j) * emb::kClasses + entry.cls];
      ++mcast_copies_issued;
      last_issue_to_[j] = cycle_ - 1;
      check_after_drained(j, false, cycle_ - 1, "issued a multicast copy to the output");
    }
  }
}

void Env::deliver(int port, const Cell& delivered, uint64_t first_beat_cycle, bool tuser) {
  // Undo the data bits planted in an uncorrectable egress row, which leave as stored
  Cell cell = delivered;
  bool expect_tuser = false;
  for (auto it = corrupt_.lower_bound({port, 0}); it != corrupt_.end() && it->first.first == port; ++it) {
    Cell trial = delivered;
    for (int bit : it->second) trial[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    if (cell_id(trial) == it->first.second && expected.count(it->first.second)) {
      cell = trial;
      expect_tuser = true;
      corrupt_.erase(it);
      break;
    }
  }
  if (tuser != expect_tuser) {
    fail("egress port " + std::to_string(port) + " delivered cell " + std::to_string(cell_id(cell)) + " with tuser " +
         std::to_string(tuser) + ", harness planted " + (expect_tuser ? "an uncorrectable" : "no uncorrectable") +
         " egress row");
  }
  if (tuser) ++tuser_cells;
  uint64_t id = cell_id(cell);
  auto it = expected.find(id);
  if (it == expected.end()) {
    fail("egress port " + std::to_string(port) + " delivered cell id " + std::to_string(id) +
         " that was never accepted or was already delivered");
  }
  if (it->second.dest_map != 0) {
    deliver_multicast(port, cell, first_beat_cycle, it->second);
    return;
  }
  const Expected& record = it->second;
  const CellDesc& desc = record.desc;
  std::string name = "cell " + std::to_string(id) + " (" + std::to_string(desc.input) + " -> " +
                     std::to_string(desc.output) + " class " + std::to_string(desc.cls) + ")";
  check(!record.dropped, name + " was delivered but counted as an admission drop");
  check(port == desc.output, name + " left on port " + std::to_string(port));
  Cell sent = make_cell(desc, num_ports);
  for (int k = 0; k < emb::kCellBytes; ++k) {
    if (sent[k] != cell[k]) {
      char text[96];
      std::snprintf(text, sizeof text, " differs at byte %d: sent 0x%02x, delivered 0x%02x", k, sent[k], cell[k]);
      fail(name + text);
    }
  }
  size_t flow = (static_cast<size_t>(desc.input) * num_ports + desc.output) * emb::kClasses + desc.cls;
  if (desc.flow_seq < flow_delivered_[flow]) {
    fail(name + " with flow sequence " + std::to_string(desc.flow_seq) + " overtaken by sequence " +
         std::to_string(flow_delivered_[flow] - 1));
  }
  flow_delivered_[flow] = desc.flow_seq + 1;
  ++flow_departed_[flow];
  if (flow_departed_[flow] > flow_issued_[flow]) fail(name + " delivered before any transfer of its flow was issued");
  check(first_beat_cycle > record.last_beat_cycle, name + " left before its last beat arrived");
  deliveries.push_back(Delivery{id, desc.input, desc.output, record.last_beat_cycle, first_beat_cycle});
  ++output_copies[port].delivered;
  expected.erase(it);
  --pending_count_;
}

void Env::deliver_multicast(int port, const Cell& cell, uint64_t first_beat_cycle, Expected& record) {
  const CellDesc& desc = record.desc;
  const uint64_t id = desc.id;
  char head[96];
  std::snprintf(head, sizeof head, "multicast cell %llu (input %d, bitmap 0x%08x, class %d)",
                static_cast<unsigned long long>(id), desc.input, record.dest_map, desc.cls);
  const std::string name = head;
  check(!record.dropped, name + " was delivered but counted as an admission drop");
  check((record.dest_map >> port & 1) != 0, name + " left on port " + std::to_string(port) + ", not in its bitmap");
  check((record.delivered >> port & 1) == 0, name + " left twice on port " + std::to_string(port));
  Cell sent = make_multicast_cell(desc, record.bitmap, num_ports);
  for (int k = 0; k < emb::kCellBytes; ++k) {
    if (sent[k] != cell[k]) {
      char text[96];
      std::snprintf(text, sizeof text, " differs at byte %d on port %d: sent 0x%02x, delivered 0x%02x", k, port,
                    sent[k], cell[k]);
      fail(name + text);
    }
  }
  size_t flow = (static_cast<size_t>(desc.input) * num_ports + port) * emb::kClasses + desc.cls;
  if (desc.flow_seq < mcast_delivered_[flow]) {
    fail(name + " with sequence " + std::to_string(desc.flow_seq) + " overtaken on port " + std::to_string(port) +
         " by sequence " + std::to_string(mcast_delivered_[flow] - 1));
  }
  mcast_delivered_[flow] = desc.flow_seq + 1;
  if (++mcast_departed_[flow] > mcast_issued_[flow]) fail(name + " delivered on port " + std::to_string(port) + " before its copy was issued");
  check(first_beat_cycle > record.last_beat_cycle, name + " left before its last beat arrived");
  deliveries.push_back(Delivery{id, desc.input, port, record.last_beat_cycle, first_beat_cycle, true});
  ++output_copies[port].delivered;
  record.delivered |= 1u << port;
  if (record.delivered == record.dest_map) {
    expected.erase(id);
    --pending_count_;
  }
}

// Pair each of the model's verdicts with the cell the harness terminated
void Env::take_model_events() {
  for (const emb::CellEvent& event : model_.take_events()) {
    if (event.kind == emb::CellEvent::Kind::kDeparted) continue;
    if (event.kind == emb::CellEvent::Kind::kLost) {
      lose(event);
      continue;
    }
    if (event.input < 0 || event.input >= num_ports) fail("model event names input " + std::to_string(event.input));
    const uint64_t id = pair_verdict(event);
    auto it = expected.find(id);
    bool good = it != expected.end();
    std::string name = "cell " + std::to_string(id) + " on input " + std::to_string(event.input);
    if (good) count_copies(it->second, 0, &OutputCopies::offered);
    if (event.kind == emb::CellEvent::Kind::kDropped && event.drop == emb::Drop::kDiscard) {
      end_cell(event, id, good);
      continue;
    }
    framing_ids_.erase(id);
    if (event.kind == emb::CellEvent::Kind::kAccepted) {
      check(good, "model accepted " + name + ", which carries an injected error");
      Expected& record = it->second;
      check(event.multicast == (record.dest_map != 0) && event.dest_map == record.dest_map,
            "model accepted " + name + " with a different type or bitmap");
      check(event.output == record.desc.output && event.cls == record.desc.cls,
            "model accepted " + name + " for a different queue");

      // Outputs disabled in the cycle of beat 0 leave the fanout, each a copy drop
      const uint32_t destinations = record.dest_map != 0 ? record.dest_map : 1u << record.desc.output;
      const uint32_t removed = destinations & record.disabled;
      if (event.removed != removed || (record.dest_map == 0 && removed != 0)) {
        char text[160];
        std::snprintf(text, sizeof text, " with outputs 0x%08x removed, PORT_DISABLE was 0x%08x at its beat 0",
                      event.removed, record.disabled);
        fail("model accepted " + name + text);
      }
      if (removed != 0) {
        record.dest_map &= ~removed;
        removed_copies[id] = removed;
        copy_drops[event.input][record.desc.cls] += static_cast<uint64_t>(std::popcount(removed));
        count_copies(record, removed, &OutputCopies::removed);
      }
      check(event.cycle == record.last_beat_cycle,
            "model accepted " + name + " at cycle " + std::to_string(event.cycle) + ", harness saw its last beat at " +
                std::to_string(record.last_beat_cycle));
      model_id_[id] = event.id;
      harness_id_[event.id] = id;
      if (record.dest_map == 0) {
        arrivals.push_back(emb::Arrival{record.last_beat_cycle, event.input, event.output,
                                        emb::zero_load_latency(record.last_beat_cycle)});
        arrival_ids.push_back(id);
      }
      continue;
    }
    if (event.drop == emb::Drop::kAdmission) {
      check(good, "model counted " + name + " as an admission drop, but it carries an injected error");
      Expected& record = it->second;
      check(event.cls == record.desc.cls, "model counted " + name + " as an admission drop of another class");
      record.dropped = true;
      ++admission_drops[event.input][record.desc.cls];
      count_copies(record, 0, &OutputCopies::admission);
      --pending_count_;
      continue;
    }
    if (event.drop == emb::Drop::kDest && good) {
      // A well-formed cell is a destination drop only when every output it names was disabled
      const Expected& record = it->second;
      const uint32_t destinations = record.dest_map != 0 ? record.dest_map : 1u << record.desc.output;
      if ((destinations & ~record.disabled) != 0 || event.removed != destinations) {
        char text[160];
        std::snprintf(text, sizeof text, " (outputs 0x%08x) as a destination drop, PORT_DISABLE was 0x%08x at its beat 0",
                      destinations, record.disabled);
        fail("model dropped well-formed " + name + text);
      }
      ++disabled_dest_drops[event.input];
      disabled_drop_ids[id] = true;
      count_copies(record, 0, &OutputCopies::disabled);
      expected.erase(it);
      --pending_count_;
      continue;
    }
    if (event.drop == emb::Drop::kFlush) {
      // Checked in a flush or cancelled in reception: never delivered
      if (good) {
        count_copies(it->second, 0, &OutputCopies::flushed);
        expected.erase(it);
        --pending_count_;
        ++flush_drops[event.input][event.cls];
        input_flush_lost[id] = true;
      }
      continue;
    }
    check(!good, "model dropped well-formed " + name);
  }
}

// The cell that a verdict of the model is about: the oldest one whose terminating beat was
// accepted, or else the cell in progress, which a discard ends before its tlast
uint64_t Env::pair_verdict(const emb::CellEvent& event) {
  IngressDriver& driver = ingress_[event.input];
  if (!driver.terminated.empty()) {
    const uint64_t id = driver.terminated.front();
    driver.terminated.pop_front();
    return id;
  }
  const std::string input = std::to_string(event.input);
  if (driver.queue.empty() || driver.ended || driver.beat < 1 || driver.beat > 7) {
    fail("model reported a cell on input " + input + " that the harness did not send (kind " +
         std::to_string(static_cast<int>(event.kind)) + ", drop " + std::to_string(static_cast<int>(event.drop)) + ")");
  }
  const CellDesc& desc = driver.queue.front();
  const std::string name = "cell " + std::to_string(desc.id) + " on input " + input;
  if (event.kind != emb::CellEvent::Kind::kDropped) fail("model accepted " + name + " before its terminating beat");
  if (!event.ended) fail("model dropped " + name + " before its terminating beat, but not as a cell a discard ended");
  if (!(discarding(event.cycle - 1) >> event.input & 1)) {
    fail("model counted " + name + " in cycle " + std::to_string(event.cycle) + " before its terminating beat, but input " +
         input + " does not discard in cycle " + std::to_string(event.cycle - 1));
  }
  check_end_cycle(event.input, driver.beat0, static_cast<int64_t>(event.cycle) - 1, name);

  // Its beats up to tlast belong to no cell, and an injected error is counted now
  driver.ended = true;
  ended_ids[desc.id] = true;
  if (desc.kind == CellKind::kCrc) ++injected_errors[event.input][0];
  if (desc.kind == CellKind::kDest || desc.kind == CellKind::kMulticast) ++injected_errors[event.input][1];
  if (progress) {
    std::printf("  cell %llu ended at beat %d of input %d, counted in cycle %llu\n", static_cast<unsigned long long>(desc.id),
                driver.beat, event.input, static_cast<unsigned long long>(event.cycle));
  }
  return desc.id;
}

// A cell that a discard cancelled: a flush drop of its class, counted in cycle n+1 when the input
// discards in cycle n
void Env::end_cell(const emb::CellEvent& event, uint64_t id, bool good) {
  const std::string name = "cell " + std::to_string(id) + " on input " + std::to_string(event.input);
  if (!(discarding(event.cycle - 1) >> event.input & 1)) {
    fail("model cancelled " + name + " by a discard counted in cycle " + std::to_string(event.cycle) +
         ", but the input does not discard in cycle " + std::to_string(event.cycle - 1));
  }
  if (!ended_ids.count(id)) {
    // Ended by the discard in the cycle of its terminating beat, whose counts are taken back
    ended_ids[id] = true;
    auto framing = framing_ids_.find(id);
    if (framing != framing_ids_.end()) {
      --injected_errors[event.input][2];
      framing_ids_.erase(framing);
    }
  }
  if (!good) return;
  Expected& record = expected.at(id);
  check_end_cycle(event.input, record.first_beat_cycle, static_cast<int64_t>(event.cycle) - 1, name);
  check(event.cls == record.desc.cls, "model cancelled " + name + " as a drop of another class");
  count_copies(record, 0, &OutputCopies::ended);
  ++ended_drops[event.input][record.desc.cls];
  expected.erase(id);
  --pending_count_;
}

// A discard ends a cell in the first cycle n in which its input discards and beat 0 is 7 or more
// cycles old
void Env::check_end_cycle(int input, int64_t beat0, int64_t n, const std::string& name) const {
  const bool earlier = n - 1 >= beat0 + 7 && (discarding(n - 1) >> input & 1);
  if (beat0 < 0 || n < beat0 + 7 || earlier) {
    fail(name + " ended in cycle " + std::to_string(n) + ", its beat 0 accepted in cycle " + std::to_string(beat0) +
         (earlier ? ", but the input already discarded in the cycle before" : ", fewer than 7 cycles before"));
  }
}

uint32_t Env::disabled_at(int64_t cycle) const {
  if (cycle < 0) return 0;
  for (auto it = port_history_.rbegin(); it != port_history_.rend(); ++it) {
    if (it->cycle == cycle) return it->disable;
  }
  fail("no record of PORT_DISABLE in cycle " + std::to_string(cycle));
}

uint32_t Env::discarding(int64_t cycle) const {
  if (cycle <= 0) return 0;
  for (auto it = port_history_.rbegin(); it != port_history_.rend(); ++it) {
    if (it->cycle == cycle - 1) return it->disable & it->discard;
  }
  fail("no record of PORT_DISABLE and PORT_DISCARD in cycle " + std::to_string(cycle - 1));
}

void Env::set_port_discard(uint32_t value) {
  check(!apb_write(reg::kPortDiscard, value), "PORT_DISCARD write failed");
  if (progress) {
    std::printf("  PORT_DISCARD 0x%08x from cycle %lld\n", discard_now_, static_cast<long long>(cycle_ + 1));
  }
}

// A read of a drained register set up in cycle setup
void Env::check_drained_read(uint16_t addr, int64_t setup, uint32_t value) {
  const bool input = addr == reg::kPortInDrained;
  const char* name = input ? "PORT_IN_DRAINED" : "PORT_OUT_DRAINED";
  const uint32_t disabled = disabled_at(setup);
  if ((value & ~disabled) != 0) {
    char text[160];
    std::snprintf(text, sizeof text, "%s reads 0x%08x in cycle %lld, when PORT_DISABLE is 0x%08x", name, value,
                  static_cast<long long>(setup), disabled);
    fail(text);
  }
  for (int p = 0; p < num_ports; ++p) {
    int64_t& seen = input ? drained_seen[p].in : drained_seen[p].out;
    const bool bit = value >> p & 1;
    const std::string where = std::string(name) + "[" + std::to_string(p) + "] ";
    if (seen >= 0 && !bit) {
      fail(where + "read 1 in cycle " + std::to_string(seen) + " and 0 in cycle " + std::to_string(setup) +
           ", with the port disabled throughout");
    }
    if (!bit || seen >= 0) continue;
    seen = setup;
    auto late = [&](int64_t last, int64_t bound, const char* what) {
      if (last >= bound) {
        fail(where + "reads 1 in cycle " + std::to_string(setup) + ", but " + what + " in cycle " +
             std::to_string(last));
      }
    };
    if (input) {
      late(last_issue_from_[p], setup - 22, "an issue step sent a cell of the input");
    } else {
      late(last_issue_to_[p], setup - 22, "an issue step sent a cell to the output");
      late(last_beat7_[p], setup - 3, "the output had beat 7 of a cell accepted");
      late(last_discard_drop_[p], setup - 3, "the output dropped a copy");
    }
  }
}

// An event that a drained bit already read as 1 rules out while the port stays disabled
void Env::check_after_drained(int port, bool input, int64_t cycle, const char* what) {
  const int64_t seen = input ? drained_seen[port].in : drained_seen[port].out;
  if (seen < 0) return;
  fail(std::string(input ? "input " : "output ") + std::to_string(port) + " " + what + " in cycle " +
       std::to_string(cycle) + ", after " + (input ? "PORT_IN_DRAINED" : "PORT_OUT_DRAINED") + " read 1 in cycle " +
       std::to_string(seen));
}

// Copies of an accepted cell that the model says will never leave
void Env::lose(const emb::CellEvent& event) {
  auto found = harness_id_.find(event.id);
  if (found == harness_id_.end()) fail("model lost cell " + std::to_string(event.id) + " that the harness never saw accepted");
  const uint64_t id = found->second;
  auto it = expected.find(id);
  if (it == expected.end()) fail("model lost cell " + std::to_string(id) + ", which already left");
  Expected& record = it->second;
  const CellDesc& desc = record.desc;
  const bool discard = event.drop == emb::Drop::kDiscard;
  if (event.drop == emb::Drop::kOutputFlush) {
    output_flush_lost[id] |= event.dest_map;
  } else if (event.drop == emb::Drop::kFlush) {
    input_flush_lost[id] = true;
  } else if (discard) {
    const uint32_t sinks = discarding(static_cast<int64_t>(event.cycle));
    if ((event.dest_map & ~sinks) != 0) {
      char text[160];
      std::snprintf(text, sizeof text, "model dropped copies of cell %llu at outputs 0x%08x in cycle %llu, where 0x%08x discard",
                    static_cast<unsigned long long>(id), event.dest_map, static_cast<unsigned long long>(event.cycle), sinks);
      fail(text);
    }
    discarded_copies[id] |= event.dest_map;
  }
  for (int j = 0; j < num_ports; ++j) {
    if (!(event.dest_map >> j & 1)) continue;
    if (discard) {
      ++discarded_cells;
      ++output_copies[j].discarded;
      last_discard_drop_[j] = static_cast<int64_t>(event.cycle);
      check_after_drained(j, false, static_cast<int64_t>(event.cycle), "dropped a copy");
    } else {
      ++lost_cells;
      ++output_copies[j].lost;
    }
    const size_t flow = (static_cast<size_t>(desc.input) * num_ports + j) * emb::kClasses + desc.cls;
    if (event.issued_lost >> j & 1) {
      if (record.dest_map != 0) {
        ++mcast_departed_[flow];
      } else {
        ++flow_departed_[flow];
      }
    }
  }
  if (record.dest_map != 0) {
    record.dest_map &= ~event.dest_map;
    if ((record.delivered & ~record.dest_map) != 0) fail("model lost a copy of cell " + std::to_string(id) + " already delivered");
    if (record.delivered != record.dest_map && record.dest_map != 0) return;
  }
  expected.erase(it);
  --pending_count_;
}

// Follow the fence as the specification's copy rule gives it, from the writes the master completes
void Env::track_fence(const emb::CycleIn& in, const emb::CycleOut& out) {
  if (!rst_n_ || cycle_ < 0) {
    fence_pending_ = false;
    issue_fences_.clear();
    return;
  }

  // Load plane_fence_i at the end of cycle 0, 3 acting as none
  if (cycle_ == 0) {
    const int loaded = plane_fence_input & 3;
    shadow_fence_ = loaded == 3 ? 0 : loaded;
    active_fence_ = shadow_fence_;
  }

  // Note the fence that this cycle's issue step reads
  if (cycle_ >= 16 && cycle_ % 8 == 0) {
    issue_fences_.emplace_back(cycle_, active_fence_);
    if (issue_fences_.size() > 4) issue_fences_.pop_front();
  }

  // Copy at the end of the first phase-7 cycle after the commit write, before this cycle's write
  if (cycle_ % 8 == 7 && fence_pending_ && fence_commit_cycle_ < cycle_) {
    if (shadow_fence_ != active_fence_) fence_changes.push_back(FenceChange{cycle_, active_fence_, shadow_fence_});
    active_fence_ = shadow_fence_;
    fence_pending_ = false;
  }

  // Writes that complete in this cycle, set up out of reset
  if (apb_stage_ == 2 && in.psel && in.penable && in.pwrite && out.pready && !out.pslverr && (in.pstrb & 1) &&
      apb_setup_cycle_ >= 0) {
    if (in.paddr == reg::kPlaneFence) {
      if ((in.pwdata & 3) == 3) fail("a write of 3 to PLANE_FENCE completed without pslverr_o");
      shadow_fence_ = static_cast<int>(in.pwdata & 3);
    }
    if (in.paddr == reg::kCtrl && (in.pwdata & 1)) {
      fence_pending_ = true;
      fence_commit_cycle_ = cycle_;
    }
  }
}

int Env::issue_fence(int64_t issue_cycle) const {
  for (const auto& [cycle, fence] : issue_fences_) {
    if (cycle == issue_cycle) return fence;
  }
  fail("no record of the fence of the issue step of cycle " + std::to_string(issue_cycle));
}

// A beat is driven into a plane only when an issue step of the 16 cycles before left it in use.
// The window is wider than any transfer needs, so that the check does not depend on the
// pipeline depth of the dequeue sequencer.
void Env::check_plane_valid(uint64_t bits) {
  plane_valid_now = bits;
  if (bits == 0 || !rst_n_) return;
  for (int p = 0; p < 2; ++p) {
    bool used = false;
    for (const auto& [cycle, fence] : issue_fences_) {
      if (cycle >= cycle_ - 16 && cycle < cycle_ && fence != p + 1) used = true;
    }
    for (int i = 0; i < num_ports; ++i) {
      if (!(bits >> (2 * i + p) & 1)) continue;
      ++plane_beats[p];
      if (!used) {
        fail("input " + std::to_string(i) + " drives a valid beat into plane " + std::to_string(p) +
             ", which no issue step of the 16 cycles before left in use (active fence " +
             std::to_string(active_fence_) + ")");
      }
    }
  }
}

bool Env::force_beat(const BeatForce& beat) {
  check_port(beat.output, "force_beat output");
  if (beat.plane < 0 || beat.plane > 1) fail("force_beat names plane " + std::to_string(beat.plane));
  if (!model_.force_beat(beat.output, beat.plane)) return false;
  ++forced_beats;
#ifdef EMB_WITH_RTL
  if (dut_) {
    if (!dut_->can_force()) fail("emb_cioq.egress_beat is not forceable in this build (dv/top/forceable.vlt)");
    Dut::ForcedBeat forced;
    forced.output = beat.output;
    forced.plane = beat.plane;
    forced.sop = beat.sop;
    forced.first = beat.first;
    forced.poison = beat.poison;
    forced.bank = beat.bank;
    forced.cls = beat.cls;
    forced.data = beat.data;
    dut_->force_next(forced);
  }
#endif
  return true;
}

void Env::post_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  if (addr == reg::kStatPort) stat_port_ = -1;
  posted_.push_back(ApbOp{true, addr, data, strobe});
}

// Post a fence change and its commit at phase 0 of a chosen slot
void Env::churn_fence() {
  if (fence_churn_period <= 0 || !rst_n_ || cycle_ < 16 || cycle_ % 8 != 0) return;
  if (fence_pending_ || !posted_.empty()) return;
  uint32_t value = 0;
  if (fence_churn_random) {
    if (churn_rng_() % static_cast<uint64_t>(fence_churn_period) != 0) return;
    value = static_cast<uint32_t>(churn_rng_() % 4);
  } else {
    if ((cycle_ / 8) % fence_churn_period != 0) return;
    static const uint32_t order[3] = {1, 2, 0};
    value = order[churn_step_++ % 3];
  }
  post_write(reg::kPlaneFence, value);
  post_write(reg::kCtrl, 1);
}

uint32_t Env::apb_read(uint16_t addr, bool* error) { return apb_read_strobed(addr, 0, 0, error); }

uint32_t Env::apb_read_strobed(uint16_t addr, uint8_t strobe, uint32_t data, bool* error) {
  run_until([this] { return !apb_op_ && posted_.empty(); }, 64, "the APB master");
  apb_op_ = ApbOp{false, addr, data, strobe};
  apb_stage_ = 1;
  apb_done_ = false;
  run_until([this] { return apb_done_; }, 16 + kApbWaitBound, "an APB read to complete");
  if (error) *error = apb_error_;
  return apb_rdata_;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  run_until([this] { return !apb_op_ && posted_.empty(); }, 64, "the APB master");
  if (addr == reg::kStatPort) stat_port_ = -1;
  apb_op_ = ApbOp{true, addr, data, strobe};
  apb_stage_ = 1;
  apb_done_ = false;
  run_until([this] { return apb_done_; }, 16 + kApbWaitBound, "an APB write to complete");
  return apb_error_;
}

void Env::commit() {
  check(!apb_write(reg::kCtrl, 1), "commit write failed");
  run_until([this] { return apb_read(reg::kCtrl) == 0; }, 64, "the commit to apply");
}

// Read every drop counter and compare with what was injected and what the model dropped
void Env::check_drop_counters() {
  static const char* names[3] = {"CRC", "destination", "framing"};
  for (int p = 0; p < num_ports; ++p) {
    uint16_t base = static_cast<uint16_t>(reg::kDrop + reg::kDropStride * p);
    for (int k = 0; k < 3; ++k) {
      bool error = false;
      uint32_t value = apb_read(static_cast<uint16_t>(base + 4 * k), &error);
      check(!error, "DROP register read failed");
      const uint64_t want = injected_errors[p][k] + (k == 1 ? disabled_dest_drops[p] : 0);
      if (value != want) {
        fail(std::string("port ") + std::to_string(p) + " " + names[k] + " drop counter reads " +
             std::to_string(value) + ", harness injected " + std::to_string(injected_errors[p][k]) +
             (k == 1 ? " and saw " + std::to_string(disabled_dest_drops[p]) + " cells for disabled outputs" : ""));
      }
    }
    bool error = false;
    const uint32_t copies = apb_read(static_cast<uint16_t>(reg::kDisabledDrop + reg::kDisabledDropStride * p), &error);
    check(!error, "DISABLED_DROP register read failed");
    const uint64_t removed = std::accumulate(copy_drops[p].begin(), copy_drops[p].end(), 0ull);
    if (copies != removed) {
      fail("input " + std::to_string(p) + " DISABLED_DROP reads " + std::to_string(copies) + ", harness saw " +
           std::to_string(removed) + " copies removed for disabled outputs");
    }
    for (int c = 0; c < emb::kClasses; ++c) {
      bool error = false;
      uint32_t value = apb_read(static_cast<uint16_t>(base + 0xC + 4 * c), &error);
      check(!error, "DROP register read failed");
      if (value != admission_drops[p][c]) {
        fail("port " + std::to_string(p) + " class " + std::to_string(c) + " admission drop counter reads " +
             std::to_string(value) + ", cells missing at the egress " + std::to_string(admission_drops[p][c]));
      }
    }
  }
}

void Env::set_port_disable(uint32_t value) {
  check(!apb_write(reg::kPortDisable, value), "PORT_DISABLE write failed");
  if (progress) {
    std::printf("  PORT_DISABLE 0x%08x from cycle %lld\n", disable_now_, static_cast<long long>(cycle_ + 1));
  }
}

// Add the outputs of a cell, or the given ones, to one field of the output tally
void Env::count_copies(const Expected& record, uint32_t dest, uint64_t OutputCopies::*field) {
  if (dest == 0) dest = record.bitmap != 0 ? record.bitmap : 1u << record.desc.output;
  for (int j = 0; j < num_ports; ++j) {
    if (dest >> j & 1) ++(output_copies[j].*field);
  }
}

// Every copy offered to an output is delivered or counted once, after a drain
void Env::check_conservation() {
  check(pending_count_ == 0, "conservation checked with cells still in the core");
  uint64_t removed = 0;
  uint64_t disabled = 0;
  uint64_t ended = 0;
  uint64_t discarded = 0;
  for (int j = 0; j < num_ports; ++j) {
    const OutputCopies& c = output_copies[j];
    const uint64_t accounted =
        c.delivered + c.removed + c.disabled + c.admission + c.flushed + c.lost + c.ended + c.discarded;
    if (c.offered != accounted) {
      char text[320];
      std::snprintf(text, sizeof text,
                    "output %d was offered %llu copies but delivered %llu, removed %llu, dropped %llu for a disabled "
                    "output, %llu at admission, %llu in an input flush, %llu in cells ended by a discard, %llu at "
                    "the discarding output, and lost %llu",
                    j, static_cast<unsigned long long>(c.offered), static_cast<unsigned long long>(c.delivered),
                    static_cast<unsigned long long>(c.removed), static_cast<unsigned long long>(c.disabled),
                    static_cast<unsigned long long>(c.admission), static_cast<unsigned long long>(c.flushed),
                    static_cast<unsigned long long>(c.ended), static_cast<unsigned long long>(c.discarded),
                    static_cast<unsigned long long>(c.lost));
      fail(text);
    }
    removed += c.removed;
    disabled += c.disabled;
    ended += c.ended;
    discarded += c.discarded;
  }
  uint64_t counted = 0;
  for (const auto& counts : copy_drops) counted += std::accumulate(counts.begin(), counts.end(), 0ull);
  check(counted == removed, "copy drops per input differ from the removed copies per output");
  if (removed != 0 || disabled != 0) {
    say("copies balance at every output, %llu removed from fanouts and %llu dropped for disabled outputs",
        static_cast<unsigned long long>(removed), static_cast<unsigned long long>(disabled));
  }
  if (ended != 0 || discarded != 0) {
    say("copies balance with %llu in cells ended by a discard at their input and %llu dropped at discarding outputs",
        static_cast<unsigned long long>(ended), static_cast<unsigned long long>(discarded));
  }
}

void Env::check_copy_drop_stats() {
  uint64_t total = 0;
  for (int p = 0; p < num_ports; ++p) {
    select_stat_port(p);
    for (int c = 0; c < emb::kClasses; ++c) {
      const int index = emb::stat_index(emb::kStatDisabledCopy, c);
      read_selected_stat(p, index);
      const uint64_t sum = stat_sum(p, index);
      total += sum;
      if (sum != copy_drops[p][c] || sum != model_.stat_count(p, index)) {
        fail("input " + std::to_string(p) + " statistics counter " + std::to_string(index) + " reads a total of " +
             std::to_string(sum) + ", harness saw " + std::to_string(copy_drops[p][c]) + " copies removed, model " +
             std::to_string(model_.stat_count(p, index)));
      }
    }
  }
  say("copy drop counters 32 to 35 agree, %llu in all", static_cast<unsigned long long>(total));
}

// Error injection

std::string Env::input_path(int input, const std::string& unit, int bank) const {
  const std::string voq = "g_input[" + std::to_string(input) + "].u_voq.";
  const std::string b = std::to_string(bank);
  if (unit == "cells") return voq + "u_banks.g_bank[" + b + "].u_cells.g_flops";
  if (unit == "link") return voq + "u_queues.g_pop[" + b + "].u_link.g_flops";
  if (unit == "free") return voq + "u_banks.g_bank[" + b + "].u_free.u_list.g_flops";
  return voq + "g_mcast.g_bank[" + b + "].u_fanout.g_flops";
}

// Cell number whose row 0 in a bank array holds the first two beats of cell id, -1 if none
int Env::scan_row0(const std::string& path, uint64_t id) {
#ifdef EMB_WITH_RTL
  auto it = expected.find(id);
  if (it == expected.end()) fail("cell " + std::to_string(id) + " is not in the core");
  const Cell bytes = it->second.dest_map != 0 ? make_multicast_cell(it->second.desc, it->second.bitmap, num_ports)
                                              : make_cell(it->second.desc, num_ports);
  const Dut::Array array = dut_->find_array(path);
  if (!array.data) fail("RAM array " + path + ".mem not found");
  // Row r holds beat 2r in data bits 255:0 and beat 2r+1 in bits 511:256
  int found = -1;
  for (int entry = 0; entry < array.entries; entry += 4) {
    const uint8_t* word = array.data + static_cast<size_t>(entry) * array.entry_bytes;
    const bool match = std::equal(bytes.begin(), bytes.begin() + 64, word);
    const bool swapped = std::equal(bytes.begin(), bytes.begin() + 32, word + 32) &&
                         std::equal(bytes.begin() + 32, bytes.begin() + 64, word);
    if (swapped && !match) fail("cell " + std::to_string(id) + " is stored in " + path + " with the beats of row 0 swapped");
    if (!match) continue;
    if (found >= 0) fail("cell " + std::to_string(id) + " found twice in " + path);
    found = entry / 4;
  }
  return found;
#else
  (void)path;
  (void)id;
  return -1;
#endif
}

// Flip bits of one stored word after checking its code against the specification's
void Env::flip_word(const std::string& path, uint32_t address, int data_bits, const std::vector<int>& flips,
                    const char* name) {
#ifdef EMB_WITH_RTL
  const Dut::Array array = dut_->find_array(path, name);
  if (!array.data) fail("RAM array " + path + "." + name + " not found");
  if (static_cast<int>(address) >= array.entries) fail("address " + std::to_string(address) + " beyond " + path);
  uint8_t* word = array.data + static_cast<size_t>(address) * array.entry_bytes;
  const int stored = emb::secded::stored_bits(data_bits);
  if (stored > array.entry_bytes * 8) fail(path + " entries are narrower than the code word");
  auto bit_of = [&](int k) { return (word[k / 8] >> (k % 8)) & 1u; };
  if (!flipped_[{path, address}]) {
    std::vector<uint32_t> data((data_bits + 31) / 32, 0);
    for (int k = 0; k < data_bits; ++k) data[k / 32] |= bit_of(k) << (k % 32);
    uint32_t check = 0;
    for (int k = data_bits; k < stored; ++k) check |= bit_of(k) << (k - data_bits);
    const uint32_t expected_check = emb::secded::encode(data.data(), data_bits);
    if (check != expected_check) {
      char text[160];
      std::snprintf(text, sizeof text, "%s word %u stores check bits 0x%x, the specification's code gives 0x%x",
                    path.c_str(), address, check, expected_check);
      fail(text);
    }
  }
  flipped_[{path, address}] = true;
  for (int bit : flips) {
    if (bit < 0 || bit >= stored) fail("flip of bit " + std::to_string(bit) + " outside the stored word of " + path);
    word[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  }
#else
  (void)path;
  (void)address;
  (void)data_bits;
  (void)flips;
  (void)name;
#endif
}

// Data bits of one stored word whose code checks, -1 without the core
int64_t Env::peek_word(const std::string& path, uint32_t address, int data_bits, const char* name) {
#ifdef EMB_WITH_RTL
  if (!dut_) return -1;
  const Dut::Array array = dut_->find_array(path, name);
  if (!array.data) fail("RAM array " + path + "." + name + " not found");
  if (static_cast<int>(address) >= array.entries) fail("address " + std::to_string(address) + " beyond " + path);
  const uint8_t* word = array.data + static_cast<size_t>(address) * array.entry_bytes;
  auto bit_of = [&](int k) { return (word[k / 8] >> (k % 8)) & 1u; };
  uint32_t data = 0;
  for (int k = 0; k < data_bits; ++k) data |= bit_of(k) << k;
  uint32_t check = 0;
  for (int k = data_bits; k < emb::secded::stored_bits(data_bits); ++k) check |= bit_of(k) << (k - data_bits);
  if (check != emb::secded::encode(&data, data_bits)) {
    fail(path + "." + name + " word " + std::to_string(address) + " does not hold a code word");
  }
  return data;
#else
  (void)path;
  (void)address;
  (void)data_bits;
  (void)name;
  return -1;
#endif
}

bool Env::find_cell(uint64_t id, int* bank, int* cell) {
  auto it = model_id_.find(id);
  const int model_bank = it == model_id_.end() ? -1 : model_.cell_bank(it->second);
  if (bank) *bank = model_bank;
  if (cell) *cell = -1;
  if (model_bank < 0) return false;
  if (cell) *cell = 0;  // the model-only build has no RAM, so every cell is cell 0
#ifdef EMB_WITH_RTL
  if (dut_) {
    const int number = scan_row0(input_path(expected.at(id).desc.input, "cells", model_bank), id);
    if (number < 0) fail("cell " + std::to_string(id) + " is not in input bank " + std::to_string(model_bank));
    if (cell) *cell = number;
  }
#endif
  return true;
}

bool Env::inject_cell_error(uint64_t id, int row, const std::vector<int>& flips) {
  int bank = -1;
  int number = -1;
  if (!find_cell(id, &bank, &number)) return false;
  emb::WordError error{flips, bank, static_cast<uint32_t>(4 * std::max(number, 0) + row), false};
  if (!model_.inject_cell_error(model_id_.at(id), row, error)) return false;
#ifdef EMB_WITH_RTL
  if (dut_) flip_word(input_path(expected.at(id).desc.input, "cells", bank), error.address, 512, flips);
#endif
  return true;
}

bool Env::inject_egress_error(uint64_t id, int output, int row, const std::vector<int>& flips) {
  check_port(output, "inject_egress_error output");
  auto it = model_id_.find(id);
  if (it == model_id_.end()) return false;
  int bank = 0;
  int number = 0;
#ifdef EMB_WITH_RTL
  std::string path;
  if (dut_) {
    number = -1;
    for (int plane = 0; plane < 2 && number < 0; ++plane) {
      path = "g_output[" + std::to_string(output) + "].u_egress_buffer.g_plane[" + std::to_string(plane) +
             "].u_bank.g_flops";
      number = scan_row0(path, id);
      bank = plane;
    }
    if (number < 0) return false;
  }
#endif
  emb::WordError error{flips, bank, static_cast<uint32_t>(4 * number + row), false};
  if (!model_.inject_egress_error(it->second, output, row, error)) return false;
#ifdef EMB_WITH_RTL
  if (dut_) flip_word(path, error.address, 512, flips);
#endif

  // Remember the data bits an uncorrectable row will deliver as stored
  int kept = 0;
  if (emb::secded::classify(512, emb::secded::syndrome_of_flips(512, flips), kept) == 2) {
    auto& bits = corrupt_[{output, id}];
    for (int bit : flips) {
      if (bit >= 512) continue;
      const int beat = 2 * row + bit / 256;
      const int cell_bit = beat * 256 + bit % 256;
      auto found = std::find(bits.begin(), bits.end(), cell_bit);
      if (found == bits.end()) {
        bits.push_back(cell_bit);
      } else {
        bits.erase(found);
      }
    }
  }
  return true;
}

bool Env::inject_link_error(uint64_t id, const std::vector<int>& flips) {
  int bank = -1;
  int number = -1;
  if (!find_cell(id, &bank, &number)) return false;
  emb::WordError error{flips, bank, static_cast<uint32_t>(std::max(number, 0)), false};
  if (!model_.inject_link_error(model_id_.at(id), error)) return false;
  input_error_planted_[expected.at(id).desc.input] = true;
#ifdef EMB_WITH_RTL
  if (dut_) flip_word(input_path(expected.at(id).desc.input, "link", bank), error.address, 19, flips);
#endif
  return true;
}

bool Env::inject_fanout_error(uint64_t id, const std::vector<int>& flips) {
  int bank = -1;
  int number = -1;
  if (!find_cell(id, &bank, &number)) return false;
  emb::WordError error{flips, bank, static_cast<uint32_t>(std::max(number, 0)), false};
  if (!model_.inject_fanout_error(model_id_.at(id), error)) return false;
  const int input = expected.at(id).desc.input;
  input_error_planted_[input] = true;
  model_.note_queue_error(input, emb::Memory::kFanout, error);
#ifdef EMB_WITH_RTL
  if (dut_) flip_word(input_path(input, "fanout", bank), error.address, num_ports, flips);
#endif
  return true;
}

// A corrected free-list flip: the model stops predicting the log and the counter from here on
bool Env::open_unplaced(int port, emb::Memory memory, const emb::WordError& error) {
  for (auto& entry : unplaced_) {
    if (entry.port == port && entry.memory == memory) {
      entry.error = error;
      return true;
    }
  }
  unplaced_.push_back(Unplaced{port, memory, error});
  if (!options.model_only) model_.begin_unplaced_errors(port, memory);
  return true;
}

bool Env::inject_free_error(int input, int bank, int position, const std::vector<int>& flips) {
  check_port(input, "inject_free_error input");
  if (!options.ecc_en || bank < 0 || bank > 1 || position < 0 || position >= kInputBankCells) {
    return false;
  }
  emb::WordError error{flips, bank, static_cast<uint32_t>(position), false};
  int bit = -1;
  const int data_bits = std::bit_width(static_cast<unsigned>(kInputBankCells - 1));
  const int kind = emb::secded::classify(data_bits, emb::secded::syndrome_of_flips(data_bits, flips), bit);
  if (kind == 0) return false;
  input_error_planted_[input] = true;
  if (kind == 1) {
    open_unplaced(input, emb::Memory::kFree, error);
  } else {
    model_.note_queue_error(input, emb::Memory::kFree, error);
  }
#ifdef EMB_WITH_RTL
  if (dut_) flip_word(input_path(input, "free", bank), error.address, data_bits, flips);
#endif
  return true;
}

std::string Env::egress_path(int output) const { return "g_output[" + std::to_string(output) + "].u_egress_buffer"; }

bool Env::inject_egress_free_error(int output, int bank, int position, const std::vector<int>& flips) {
  check_port(output, "inject_egress_free_error output");
  if (!options.ecc_en || bank < 0 || bank > 1 || position < 0 || position >= kEgressBankCells) {
    return false;
  }
  const int data_bits = std::bit_width(static_cast<unsigned>(kEgressBankCells - 1));
  int bit = -1;
  const int kind = emb::secded::classify(data_bits, emb::secded::syndrome_of_flips(data_bits, flips), bit);
  if (kind == 0) return false;
  emb::WordError error{flips, bank, static_cast<uint32_t>(position), false};
  output_error_planted_[output] = true;
  if (kind == 1) {
    open_unplaced(output, emb::Memory::kEgressFree, error);
  } else {
    model_.note_queue_error(output, emb::Memory::kEgressFree, error);
  }
#ifdef EMB_WITH_RTL
  if (dut_) {
    flip_word(egress_path(output) + ".g_plane[" + std::to_string(bank) + "].u_free_list", error.address, data_bits,
              flips, "mem_q");
  }
#endif
  return true;
}

void Env::settle_unplaced_errors() {
  for (const auto& entry : unplaced_) {
    if (options.model_only) {
      model_.report_read(entry.port, entry.memory, entry.error);
    } else {
      model_.end_unplaced_errors();
    }
  }
  unplaced_.clear();
}

// Egress bank and cell number of the copy of id queued at output
bool Env::egress_location(uint64_t id, int output, int* bank, int* cell) {
  *bank = 0;
  *cell = 0;
  check_port(output, "egress_location output");
  if (!model_id_.count(id)) return false;
#ifdef EMB_WITH_RTL
  if (dut_) {
    for (int plane = 0; plane < 2; ++plane) {
      const int number = scan_row0(egress_path(output) + ".g_plane[" + std::to_string(plane) + "].u_bank.g_flops", id);
      if (number >= 0) {
        *bank = plane;
        *cell = number;
        return true;
      }
    }
    return false;
  }
#endif
  return true;
}

int Env::egress_link_entry(int output, int bank, int cell) {
  check_port(output, "egress_link_entry output");
  const int data_bits = 1 + std::bit_width(static_cast<unsigned>(kEgressBankCells - 1));
  return static_cast<int>(peek_word(egress_path(output), static_cast<uint32_t>(kEgressBankCells * bank + cell),
                                    data_bits, "next_q"));
}

bool Env::inject_egress_link_error(uint64_t id, int output, const std::vector<int>& flips) {
  int bank = 0;
  int cell = 0;
  if (!egress_location(id, output, &bank, &cell)) return false;
  emb::WordError error{flips, bank, static_cast<uint32_t>(cell), false};
  if (!model_.inject_egress_link_error(model_id_.at(id), output, error)) return false;
  output_error_planted_[output] = true;
#ifdef EMB_WITH_RTL
  if (dut_) {
    const int data_bits = 1 + std::bit_width(static_cast<unsigned>(kEgressBankCells - 1));
    flip_word(egress_path(output), static_cast<uint32_t>(kEgressBankCells * bank + cell), data_bits, flips, "next_q");
  }
#endif
  return true;
}

void Env::start_output_flush(int output) {
#ifdef EMB_WITH_RTL
  if (dut_) fail("start_output_flush is for the model-only build; the core starts its own flushes");
#endif
  check_port(output, "start_output_flush output");
  output_flush_request_[output] = true;
}

void Env::start_flush(int input) {
#ifdef EMB_WITH_RTL
  if (dut_) fail("start_flush is for the model-only build; the core starts its own flushes");
#endif
  check_port(input, "start_flush input");
  flush_request_[input] = true;
}

// Read one statistics counter through the window and add it to the running sum
uint64_t Env::read_stat(int port, int index) {
  select_stat_port(port);
  return read_selected_stat(port, index);
}

void Env::select_stat_port(int port) {
  check_port(port, "select_stat_port port");
  check(!apb_write(reg::kStatPort, static_cast<uint32_t>(port)), "STAT_PORT write failed");
  stat_port_ = port;
}

uint64_t Env::read_selected_stat(int port, int index) {
  check_port(port, "read_selected_stat port");
  if (port != stat_port_) fail("statistics of port " + std::to_string(port) + " read without selecting the port");
  bool error = false;
  const uint16_t low_address = emb::stat_low_address(index);
  uint32_t low = apb_read(low_address, &error);
  check(!error, "statistics low word read failed");
  uint32_t high = apb_read(static_cast<uint16_t>(low_address + 4), &error);
  check(!error, "statistics high word read failed");
  check((high >> 16) == 0, "statistics high word has bits above 47");
  uint64_t value = low | static_cast<uint64_t>(high) << 32;
  stat_sum_[port][index] += value;
  return value;
}

// Read every statistics counter and compare the sums of all reads with the model's totals
void Env::check_stat_counters() {
  for (int p = 0; p < num_ports; ++p) {
    select_stat_port(p);
    for (int index = 0; index < emb::kStatCounters; ++index) {
      read_selected_stat(p, index);
      uint64_t total = model_.stat_count(p, index);
      if (!model_.stat_exact(p, index)) {
        // Free-list reads the model cannot place, which the test has counted itself
        if (stat_sum_[p][index] < total) {
          fail("port " + std::to_string(p) + " statistics counter " + std::to_string(index) + " reads a total of " +
               std::to_string(stat_sum_[p][index]) + ", below the " + std::to_string(total) + " the model counted");
        }
        continue;
      }
      if (stat_sum_[p][index] != total) {
        fail("port " + std::to_string(p) + " statistics counter " + std::to_string(index) + " reads a total of " +
             std::to_string(stat_sum_[p][index]) + ", model counted " + std::to_string(total));
      }
    }
  }
}

}  // namespace tb
