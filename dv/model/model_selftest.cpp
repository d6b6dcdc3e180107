// Reference model self-test

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "emb_model.h"

using namespace emb;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
    std::printf("  pass: %s\n", name.c_str());
  } else {
    ++failed;
    std::printf("  FAIL: %s\n", name.c_str());
  }
}

using Cell = std::array<Beat, 8>;

// Build a well-formed cell with a correct header CRC
Cell make_cell(int cls, int dest, uint32_t tag, bool multicast = false) {
  Cell cell{};
  cell[0][0] = static_cast<uint8_t>((cls << 1) | (multicast ? 1 : 0));
  cell[0][1] = static_cast<uint8_t>(dest);
  cell[0][2] = static_cast<uint8_t>(tag);
  cell[0][3] = static_cast<uint8_t>(tag >> 8);
  cell[0][8] = static_cast<uint8_t>(tag >> 16);
  const uint32_t crc = header_crc(cell[0].data(), 12);
  for (int k = 0; k < 4; ++k) {
    cell[0][12 + k] = static_cast<uint8_t>(crc >> (8 * k));
  }
  for (int beat = 1; beat < 8; ++beat) {
    for (int k = 0; k < kBeatBytes; ++k) {
      cell[beat][k] = static_cast<uint8_t>(tag * 7 + beat * 31 + k);
    }
  }
  return cell;
}

// Build a multicast cell with a destination bitmap
Cell make_mcast(int cls, uint32_t bitmap, uint32_t tag) {
  Cell cell = make_cell(cls, 0, tag, true);
  for (int k = 0; k < 4; ++k) {
    cell[0][4 + k] = static_cast<uint8_t>(bitmap >> (8 * k));
  }
  const uint32_t crc = header_crc(cell[0].data(), 12);
  for (int k = 0; k < 4; ++k) {
    cell[0][12 + k] = static_cast<uint8_t>(crc >> (8 * k));
  }
  return cell;
}

struct ApbOp {
  int64_t setup;
  bool write;
  uint16_t address;
  uint32_t data;
  uint8_t strobe = 0xF;
  uint32_t rdata = 0;
  uint32_t known = 0;
  bool error = false;
  bool ready = false;
  int64_t done = -1;
};

struct Bench {
  Model model;
  CycleIn in{};
  std::map<int64_t, CycleOut> history;
  std::vector<CellEvent> events;
  std::array<std::map<int64_t, std::pair<Beat, bool>>, kMaxPorts> beats;
  std::vector<ApbOp> apb;
  std::function<void(int64_t, CycleIn&)> hook;
  std::map<int64_t, std::pair<uint32_t, uint32_t>> drained;  // PORT_IN_DRAINED, PORT_OUT_DRAINED per cycle

  explicit Bench(int ports = 32) : model(make_params(ports)) {}
  explicit Bench(const ModelParams& params) : model(params) {}

  static ModelParams make_params(int ports) {
    ModelParams params;
    params.num_ports = ports;
    return params;
  }

  // Hold reset for one cycle, then run up to cycle 0
  void reset() {
    CycleOut out;
    in.rst_n = false;
    model.cycle(in, out);
    in.rst_n = true;
    while (model.now() < 0) {
      model.cycle(in, out);
    }
  }

  void send(int port, const Cell& cell, int64_t start, int last_beat = 7, bool last = true) {
    for (int k = 0; k <= last_beat; ++k) {
      beats[port][start + k] = {cell[k], k == last_beat && last};
    }
  }

  int apb_op(int64_t setup, bool write, uint16_t address, uint32_t data = 0, uint8_t strobe = 0xF) {
    apb.push_back(ApbOp{setup, write, address, data, strobe});
    return static_cast<int>(apb.size()) - 1;
  }

  void run_until(int64_t last) {
    while (model.now() >= 0 && model.now() <= last) {
      const int64_t now = model.now();
      for (int p = 0; p < kMaxPorts; ++p) {
        auto it = beats[p].find(now);
        in.port[p].s_tvalid = it != beats[p].end();
        if (it != beats[p].end()) {
          in.port[p].s_tdata = it->second.first;
          in.port[p].s_tlast = it->second.second;
        }
        in.port[p].m_tready = true;
      }
      in.psel = false;
      in.penable = false;
      ApbOp* access = nullptr;
      for (auto& op : apb) {
        if (op.setup == now || (op.setup < now && !op.ready)) {
          in.psel = true;
          in.penable = op.setup < now;
          in.pwrite = op.write;
          in.paddr = op.address;
          in.pwdata = op.data;
          in.pstrb = op.strobe;
          if (in.penable) {
            access = &op;
          }
        }
      }
      if (hook) {
        hook(now, in);
      }
      drained[now] = {model.in_drained(), model.out_drained()};
      CycleOut out;
      model.cycle(in, out);
      if (access && out.pready) {
        access->rdata = out.prdata;
        access->known = out.prdata_known;
        access->error = out.pslverr;
        access->ready = true;
        access->done = now;
      }
      history[now] = out;
      for (auto& event : model.take_events()) {
        events.push_back(event);
      }
    }
  }

  const CellEvent* find_event(CellEvent::Kind kind, uint64_t id) const {
    for (const auto& event : events) {
      if (event.kind == kind && event.id == id) {
        return &event;
      }
    }
    return nullptr;
  }

  int count(CellEvent::Kind kind) const {
    int total = 0;
    for (const auto& event : events) {
      total += event.kind == kind;
    }
    return total;
  }

  // First cycle from start on with egress tvalid high on a port, -1 if none
  int64_t first_valid(int port, int64_t start) const {
    for (auto it = history.lower_bound(start); it != history.end(); ++it) {
      if (it->second.port[port].m_tvalid) {
        return it->first;
      }
    }
    return -1;
  }

  bool mcast_is(int64_t cycle, int input, McastXfer expected) const {
    auto it = history.find(cycle);
    return it != history.end() && it->second.issue_valid && it->second.mcast[input] == expected;
  }

  // Departure cycles on one port, in order
  std::vector<uint64_t> departures(int port) const {
    std::vector<uint64_t> cycles;
    for (const auto& event : events) {
      if (event.kind == CellEvent::Kind::kDeparted && event.output == port) {
        cycles.push_back(event.cycle);
      }
    }
    return cycles;
  }

  // Cycle at whose end a drained bit of a port is first set, -1 if never
  int64_t drained_edge(int port, bool output) const {
    for (auto it = drained.begin(); it != drained.end(); ++it) {
      const uint32_t bits = output ? it->second.second : it->second.first;
      if (bits >> port & 1) {
        return it == drained.begin() ? -1 : it->first - 1;
      }
    }
    return -1;
  }

  // Events of one kind and drop reason, in order
  std::vector<const CellEvent*> events_of(CellEvent::Kind kind, Drop drop) const {
    std::vector<const CellEvent*> found;
    for (const auto& event : events) {
      if (event.kind == kind && event.drop == drop) {
        found.push_back(&event);
      }
    }
    return found;
  }

  bool issue_is(int64_t cycle, int input, Xfer expected) const {
    auto it = history.find(cycle);
    return it != history.end() && it->second.issue_valid && it->second.issue[input] == expected;
  }

  // Every beat of a cell leaves in consecutive cycles from start
  bool egress_matches(int port, int64_t start, const Cell& cell) const {
    for (int k = 0; k < 8; ++k) {
      auto it = history.find(start + k);
      if (it == history.end()) {
        return false;
      }
      const auto& out = it->second.port[port];
      if (!out.m_tvalid || out.m_tdata != cell[k] || out.m_tlast != (k == 7)) {
        return false;
      }
    }
    return true;
  }
};

// Issued transfer in two-plane operation, where each cell crosses the plane of its bank
Xfer xfer(int output, int cls, int count, int head_bank) {
  const int plane = count == 0 ? 0 : head_bank | (count == 2 ? (1 - head_bank) << 1 : 0);
  return Xfer{true, output, cls, count, head_bank, plane};
}

// Issued transfer with a plane fenced, its one cell on the plane in use
Xfer fenced_xfer(int output, int cls, int count, int head_bank, int plane) {
  return Xfer{true, output, cls, count, head_bank, count == 0 ? 0 : plane};
}

McastXfer mcast(int cls, uint32_t grant, uint32_t dest, int head_bank, bool last) {
  return McastXfer{true, cls, head_bank, head_bank, last, grant, dest};
}

// Reset release takes two cycles through the synchronizer
void test_reset() {
  std::printf("reset release\n");
  Model model(ModelParams{});
  CycleIn in;
  CycleOut out;
  in.rst_n = false;
  in.psel = true;
  in.penable = true;
  model.cycle(in, out);
  in.rst_n = true;
  model.cycle(in, out);
  check(!out.port[0].s_tready && !out.pready, "in reset in the first high cycle");
  model.cycle(in, out);
  check(!out.port[0].s_tready && !out.pready, "in reset in the second high cycle");
  check(model.now() == 0, "cycle 0 follows two high cycles");
  model.cycle(in, out);
  check(out.port[0].s_tready && out.pready, "tready and pready high in cycle 0");
}

// APB inputs of one cycle
struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
};

// Run a reset (rst_ni low in cycle -3, internal reset in -3 to -1) and cycles 0 to last with the
// APB inputs given per cycle, and return the outputs from cycle 0 on
std::map<int64_t, CycleOut> run_across_reset(const std::map<int64_t, ApbIn>& apb, int64_t last) {
  Model model(Bench::make_params(8));
  std::map<int64_t, CycleOut> outs;
  for (int64_t now = -3; now <= last; ++now) {
    CycleIn in;
    in.rst_n = now != -3;
    for (auto& port : in.port) {
      port.m_tready = true;
    }
    const auto it = apb.find(now);
    if (it != apb.end()) {
      in.psel = it->second.psel;
      in.penable = it->second.penable;
      in.pwrite = it->second.pwrite;
      in.paddr = it->second.paddr;
      in.pwdata = it->second.pwdata;
    }
    CycleOut out;
    model.cycle(in, out);
    if (now >= 0) {
      outs[now] = out;
    }
  }
  return outs;
}

// An access whose setup phase is in internal reset ends at its first cycle from 0 with penable
// high, undecoded. Each run writes 0xFF with its setup in cycle -1 (or -2, held through reset) and
// reads the register back with setup in 4, and the last runs check that accesses from cycle 0 on
// are decoded.
void test_apb_across_reset() {
  std::printf("APB access begun in reset\n");
  const auto write = [](uint16_t address, uint32_t data, bool enable) { return ApbIn{true, enable, true, address, data}; };
  const auto read = [](uint16_t address, bool enable) { return ApbIn{true, enable, false, address, 0}; };
  const auto ended = [](const std::map<int64_t, CycleOut>& outs, int64_t cycle) {
    const CycleOut& out = outs.at(cycle);
    return out.pready && !out.pslverr && out.prdata == 0;
  };

  for (const uint16_t address : {kRegPortDiscard, kRegPortDisable}) {
    const auto outs =
        run_across_reset({{-1, write(address, 0xFF, false)}, {0, write(address, 0xFF, true)}, {4, read(address, false)},
                          {5, read(address, true)}},
                         40);
    const std::string tag = address == kRegPortDisable ? "PORT_DISABLE: " : "PORT_DISCARD: ";
    check(ended(outs, 0), tag + "the write ends in cycle 0 with pready high, pslverr low and prdata 0");
    check(outs.at(5).pready && outs.at(5).prdata == 0, tag + "the register keeps its reset value 0");
    bool ready = true;
    for (int64_t now = 0; now <= 40; ++now) {
      for (int p = 0; p < 8; ++p) {
        ready = ready && outs.at(now).port[p].s_tready && outs.at(now).port[p].ingress_xoff == 0;
      }
    }
    check(ready, tag + "every port takes beats with no pause");
  }

  // THRESH0 with its setup in -2 and its access phase held through -1
  const auto held = run_across_reset({{-2, write(0x104, 0x7, false)},
                                      {-1, write(0x104, 0x7, true)},
                                      {0, write(0x104, 0x7, true)},
                                      {4, read(0x104, false)},
                                      {5, read(0x104, true)}},
                                     8);
  check(!held.at(0).pslverr && ended(held, 0) && held.at(5).pready && held.at(5).prdata == 1,
        "a shadow write begun in reset ends in cycle 0 and THRESH0 keeps its reset value 1");

  // A read of ID begun in reset returns 0, one begun in cycle 4 the identifier
  const auto id = run_across_reset({{-1, read(0x000, false)}, {0, read(0x000, true)}, {4, read(0x000, false)}, {5, read(0x000, true)}}, 8);
  check(ended(id, 0) && id.at(5).pready && id.at(5).prdata == kIdValue, "an ID read begun in reset returns 0");

  // penable still low in cycle 0: the access ends in cycle 1, its first cycle with penable high
  const auto late = run_across_reset({{-1, write(kRegPortDisable, 0xFF, false)},
                                      {0, write(kRegPortDisable, 0xFF, false)},
                                      {1, write(kRegPortDisable, 0xFF, true)},
                                      {4, read(kRegPortDisable, false)},
                                      {5, read(kRegPortDisable, true)}},
                                     8);
  check(!late.at(0).pready && ended(late, 1) && late.at(5).prdata == 0 && late.at(8).port[0].s_tready,
        "an access begun in reset with penable low in cycle 0 ends in cycle 1 with no effect");

  // Setup in cycle 0 with psel low in reset: decoded, and the bit stops the idle input from a+2
  const auto decoded = run_across_reset({{0, write(kRegPortDisable, 0x01, false)},
                                         {1, write(kRegPortDisable, 0x01, true)},
                                         {4, read(kRegPortDisable, false)},
                                         {5, read(kRegPortDisable, true)}},
                                        8);
  check(decoded.at(1).pready && decoded.at(5).prdata == 0x01 && decoded.at(2).port[0].s_tready && !decoded.at(3).port[0].s_tready,
        "a write with its setup in cycle 0 is decoded");

  // psel dropped in the last reset cycle: nothing is pending, and a setup in cycle 0 is decoded
  const auto dropped = run_across_reset({{-2, write(kRegPortDisable, 0xFF, false)},
                                         {0, write(kRegPortDisable, 0x02, false)},
                                         {1, write(kRegPortDisable, 0x02, true)},
                                         {4, read(kRegPortDisable, false)},
                                         {5, read(kRegPortDisable, true)}},
                                        8);
  check(!dropped.at(0).pready && dropped.at(1).pready && dropped.at(5).prdata == 0x02,
        "an access left in reset is not pending in cycle 0");
}

// One cell at every arrival phase: first beat 46 to 53 cycles after the last
void test_phases() {
  std::printf("zero-load latency at each phase\n");
  const int expected[8] = {49, 48, 47, 46, 53, 52, 51, 50};
  for (int phase = 0; phase < 8; ++phase) {
    Bench bench;
    bench.reset();
    const int64_t last = 16 + phase;
    const Cell cell = make_cell(2, 5, 100 + phase);
    bench.send(3, cell, last - 7);
    bench.run_until(last + 80);
    const int64_t departure = last + expected[phase];
    const CellEvent* accepted = bench.find_event(CellEvent::Kind::kAccepted, 0);
    const CellEvent* departed = bench.find_event(CellEvent::Kind::kDeparted, 0);
    const std::string tag = "phase " + std::to_string(phase) + ": ";
    check(accepted && accepted->cycle == static_cast<uint64_t>(last) && accepted->input == 3 &&
              accepted->output == 5 && accepted->cls == 2,
          tag + "accepted at the last beat");
    check(departed && departed->cycle == static_cast<uint64_t>(departure),
          tag + "departs at last beat + " + std::to_string(expected[phase]));
    check(bench.first_valid(5, 0) == departure && bench.egress_matches(5, departure, cell),
          tag + "egress beats unchanged and back to back");
    check(bench.issue_is(departure - 24, 3, xfer(5, 2, 1, 0)), tag + "issue observed in phase 1");
    check(zero_load_latency(static_cast<uint64_t>(last)) ==
              static_cast<uint64_t>(expected[phase]),
          tag + "zero_load_latency");
  }

  // Cell whose first beat is in cycle 0
  Bench bench;
  bench.reset();
  bench.send(0, make_cell(0, 1, 7), 0);
  bench.run_until(70);
  const CellEvent* departed = bench.find_event(CellEvent::Kind::kDeparted, 0);
  check(departed && departed->cycle == 57, "beat accepted in cycle 0, departs in cycle 57");
}

// Two cells to one queue: a pair, and neither engine matches the drained queue again
void test_pair() {
  std::printf("pair from one queue\n");
  Bench bench;
  bench.reset();
  const Cell first = make_cell(0, 1, 1);
  const Cell second = make_cell(0, 1, 2);
  bench.send(0, first, 16);
  bench.send(0, second, 24);
  bench.run_until(100);
  check(bench.issue_is(41, 0, Xfer{}), "no match issued in slot 5");
  check(bench.issue_is(49, 0, xfer(1, 0, 2, 0)), "pair issued in slot 6 from bank 0");
  check(bench.issue_is(57, 0, Xfer{}), "engine B skips the pair engine A matched, by its second band");
  check(bench.issue_is(65, 0, Xfer{}), "engine A skips its previous pair by its second band");
  const CellEvent* a = bench.find_event(CellEvent::Kind::kDeparted, 0);
  const CellEvent* b = bench.find_event(CellEvent::Kind::kDeparted, 1);
  check(a && a->cycle == 73, "first-of-pair departs in cycle 73");
  check(b && b->cycle == 81, "second cell departs in cycle 81");
  check(bench.egress_matches(1, 73, first) && bench.egress_matches(1, 81, second),
        "pair leaves in order");
}

// CRC and destination errors and their counters
void test_header_errors() {
  std::printf("header errors\n");
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  check(header_crc(check_string, 9) == 0xCBF43926u, "header CRC gives the CRC-32 check value of 123456789");

  Bench bench;
  bench.reset();
  Cell bad_crc = make_cell(1, 4, 3);
  bad_crc[0][9] ^= 0x10;
  bench.send(2, bad_crc, 16);
  const int before = bench.apb_op(24, false, 0x400 + 0x20 * 2);
  const int after = bench.apb_op(26, false, 0x400 + 0x20 * 2);

  bench.send(1, make_cell(0, 40, 4), 16);
  bench.send(1, make_cell(0, 3, 5, true), 24);
  Cell both = make_cell(0, 33, 6);
  both[0][12] ^= 1;
  bench.send(1, both, 32);
  const int crc1 = bench.apb_op(50, false, 0x400 + 0x20 * 1);
  const int dest1 = bench.apb_op(52, false, 0x400 + 0x20 * 1 + 4);
  bench.run_until(120);

  bool crc_event = false;
  int dest_events = 0;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kDropped && event.input == 2) {
      crc_event = event.drop == Drop::kCrc && event.cycle == 24;
    }
    if (event.kind == CellEvent::Kind::kDropped && event.input == 1 && event.drop == Drop::kDest) {
      ++dest_events;
    }
  }
  check(crc_event, "CRC drop counted at the end of the cycle after beat 7");
  check(bench.apb[before].rdata == 0 && bench.apb[after].rdata == 1,
        "CRC counter reads 0 then 1");
  check(dest_events == 2, "bad destination and multicast counted as destination drops");
  check(bench.apb[crc1].rdata == 1 && bench.apb[dest1].rdata == 2,
        "CRC is counted ahead of destination");
  check(bench.count(CellEvent::Kind::kAccepted) == 0 && bench.count(CellEvent::Kind::kDeparted) == 0,
        "no dropped cell is accepted or departs");
}

// Early and missing tlast, and the bank restored after a release
void test_framing() {
  std::printf("framing errors\n");
  Bench bench;
  bench.reset();
  bench.send(4, make_cell(1, 6, 10), 16, 3);
  const Cell good1 = make_cell(1, 6, 11);
  bench.send(4, good1, 20);
  bench.send(4, make_cell(1, 6, 12), 28, 7, false);
  const Cell junk = make_cell(3, 3, 13);
  bench.send(4, junk, 36, 2);
  const Cell good2 = make_cell(1, 6, 14);
  bench.send(4, good2, 39);
  const int framing = bench.apb_op(100, false, 0x400 + 0x20 * 4 + 8);
  bench.run_until(130);

  std::vector<uint64_t> drop_cycles;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kDropped && event.drop == Drop::kFraming) {
      drop_cycles.push_back(event.cycle);
    }
  }
  check(drop_cycles == std::vector<uint64_t>{20, 36}, "framing drops counted in cycles 20 and 36");
  check(bench.apb[framing].rdata == 2, "framing counter reads 2");
  check(bench.count(CellEvent::Kind::kAccepted) == 2, "only the two good cells are accepted");
  check(bench.issue_is(49, 4, xfer(6, 1, 1, 0)), "first good cell issued from bank 0");
  check(bench.issue_is(57, 4, Xfer{}) && bench.issue_is(65, 4, Xfer{}),
        "engines B and A skip the queue engine A matched, by the second band");
  check(bench.issue_is(73, 4, xfer(6, 1, 1, 1)), "second good cell keeps bank 1 after the release");
  check(bench.egress_matches(6, 73, good1) && bench.egress_matches(6, 97, good2),
        "good cells depart in cycles 73 and 97");
}

// Admission against a large shift, and the counter per class
void test_admission() {
  std::printf("admission\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x118, 0x333D);
  bench.apb_op(2, true, 0x008, 1);
  const int pending = bench.apb_op(4, false, 0x008);
  const int active = bench.apb_op(8, false, 0x218);
  const Cell a = make_cell(0, 7, 20);
  const Cell c = make_cell(0, 7, 22);
  bench.send(5, a, 16);
  bench.send(5, make_cell(0, 7, 21), 24);
  bench.send(5, c, 58);
  const int counter = bench.apb_op(120, false, 0x400 + 0x20 * 5 + 0x0C);
  bench.run_until(130);

  check(bench.apb[pending].rdata == 1, "commit pending reads 1");
  check(bench.apb[active].rdata == 0x333D, "active admission shift after the copy");
  bool dropped = false;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kDropped) {
      dropped = event.drop == Drop::kAdmission && event.cycle == 32 && event.cls == 0;
    }
  }
  check(dropped, "second cell dropped by admission, counted in cycle 32");
  check(bench.apb[counter].rdata == 1, "class 0 admission counter reads 1");
  const CellEvent* first = bench.find_event(CellEvent::Kind::kDeparted, 0);
  const CellEvent* third = bench.find_event(CellEvent::Kind::kDeparted, 1);
  check(first && first->cycle == 73, "first cell departs in cycle 73");
  check(third && third->cycle == 113, "cell after the free is admitted and departs in cycle 113");
}

// Matching engine on small hand-worked request matrices
void test_engine() {
  std::printf("matching engine\n");
  MatchEngine engine(4);
  EngineRequests requests;
  requests.req[0][0] = requests.req[0][1] = 1;
  requests.req[1][0] = 1;
  requests.req[2][0] = requests.req[2][2] = 1;
  requests.req2 = requests.req;
  std::array<int, kMaxPorts> served{};
  served.fill(1);

  auto match = engine.run(requests, 0, 2, 4, 8);
  check(match[0] == 0 && match[1] == -1 && match[2] == 2 && match[3] == -1,
        "first run matches (0,0) and (2,2)");
  check(engine.iterations() == 1, "first run takes one iteration");
  check(engine.grant_pointer(1, 0) == 0 && engine.accept_pointer(1, 0) == 0,
        "moves are only recorded by the run");
  engine.keep_moves(served);
  check(engine.grant_pointer(1, 0) == 1 && engine.accept_pointer(1, 0) == 1 &&
            engine.grant_pointer(1, 2) == 3 && engine.accept_pointer(1, 2) == 3 &&
            engine.grant_pointer(1, 1) == 0 && engine.grant_pointer(2, 0) == 0,
        "kept band 1 moves put the pointers one past the served pairs");

  // Iteration 1 reads the kept moves, iteration 0 did not
  EngineRequests later = requests;
  later.req[3][3] = 2;
  later.req2 = later.req;
  match = engine.run(later, 0, 2, 4, 8);
  check(match[0] == 1 && match[1] == 0 && match[2] == 2 && match[3] == 3 && engine.iterations() == 2,
        "band 1 phase in iteration 1 follows the kept moves");

  MatchEngine repeat(4);
  repeat.run(requests, 0, 2, 4, 8);
  repeat.keep_moves(served);
  match = repeat.run(requests, 0, 2, 4, 8);
  check(match[0] == 0 && match[1] == -1 && match[2] == 2,
        "iteration 0 of the next run still reads the old pointers");

  // Moves of pairs that moved nothing are dropped
  MatchEngine unserved(4);
  unserved.run(requests, 0, 2, 4, 8);
  std::array<int, kMaxPorts> partial{};
  partial[2] = 1;
  unserved.keep_moves(partial);
  check(unserved.grant_pointer(1, 0) == 0 && unserved.accept_pointer(1, 0) == 0 &&
            unserved.grant_pointer(1, 2) == 3 && unserved.accept_pointer(1, 2) == 3,
        "only the pair with a count of at least 1 moves its pointers");

  EngineRequests drained = requests;
  for (auto& row : drained.req2) {
    row.fill(0);
  }
  match = engine.run(drained, 0, 2, 4, 8);
  check(match[0] == -1 && match[1] == -1 && match[2] == 0 && match[3] == -1,
        "pairs of the previous matching use the second band");

  // Second-iteration accepts record no move
  MatchEngine second(4);
  EngineRequests late;
  late.req[0][0] = late.req[0][1] = 1;
  late.req[1][1] = 1;
  late.req2 = late.req;
  match = second.run(late, 0, 2, 4, 8);
  check(match[0] == 0 && match[1] == 1 && second.iterations() == 2,
        "second iteration matches (1,1)");
  second.keep_moves(served);
  check(second.grant_pointer(1, 0) == 1 && second.accept_pointer(1, 0) == 1 &&
            second.grant_pointer(1, 1) == 0 && second.accept_pointer(1, 1) == 0,
        "pointers move on first-iteration accepts only");

  // Band cap of one leaves the rest unmatched
  MatchEngine capped(4);
  EngineRequests full;
  for (auto& row : full.req) {
    row.fill(1);
  }
  full.req2 = full.req;
  match = capped.run(full, 0, 1, 1, 8);
  check(match[0] == 0 && match[1] == -1 && match[2] == -1 && match[3] == -1,
        "band cap of one stops after one iteration");
  capped.keep_moves(served);
  match = capped.run(full, 0, 1, 1, 8);
  check(match[0] == 0 && match[1] == -1, "capped second run reads only the old pointers");
  capped.keep_moves(served);
  match = capped.run(full, 0, 1, 1, 8);
  check(match[0] == 1 && match[1] == 0 && match[2] == -1 && match[3] == -1,
        "third run reads the moves kept from the first");

  // Higher band first
  MatchEngine banded(4);
  EngineRequests bands;
  bands.req[0][1] = 2;
  bands.req[0][0] = 1;
  bands.req[1][1] = 1;
  bands.req2 = bands.req;
  match = banded.run(bands, 0, 2, 4, 8);
  check(match[0] == 1 && match[1] == -1, "band 2 phase runs before band 1");
  banded.keep_moves(served);
  check(banded.grant_pointer(2, 1) == 1 && banded.accept_pointer(2, 0) == 2 &&
            banded.grant_pointer(1, 0) == 0 && banded.accept_pointer(1, 0) == 0,
        "only band 2 pointers move");

  // Ports taken by the multicast step take no iteration
  MatchEngine taken(4);
  match = taken.run(full, 0, 1, 4, 8, nullptr, 0x1, 0x2);
  check(match[0] == -1 && match[1] == 0 && match[2] == 2 && match[3] == 3 &&
            taken.iterations() == 3,
        "multicast ports are left out of the unicast run");
}

// First top-band iteration searched from the rotating diagonal
void test_engine_diagonal() {
  std::printf("matching engine, top-band diagonal\n");
  std::array<int, kMaxPorts> served{};
  served.fill(1);

  // Diagonal 1 at 4 ports: output j searches from input j - 1, input i from output i + 1
  EngineRequests promoted;
  promoted.req[0][2] = promoted.req[1][2] = promoted.req[1][0] = promoted.req[3][1] = 5;
  promoted.req2 = promoted.req;
  MatchEngine stored(4);
  auto match = stored.run(promoted, 0, 2, 4, 8);
  check(match[0] == 2 && match[1] == 0 && match[2] == -1 && match[3] == 1,
        "diagonal 0 matches (0,2), (1,0) and (3,1), as the reset pointers would");
  MatchEngine diagonal(4);
  match = diagonal.run(promoted, 1, 2, 4, 8);
  check(match[0] == -1 && match[1] == 2 && match[2] == -1 && match[3] == 1 && diagonal.iterations() == 1,
        "diagonal 1 grants input 1 at output 2, and input 1 accepts output 2 before output 0");
  diagonal.keep_moves(served);
  check(diagonal.grant_pointer(5, 2) == 2 && diagonal.accept_pointer(5, 1) == 3 &&
            diagonal.grant_pointer(5, 1) == 0 && diagonal.accept_pointer(5, 3) == 2 &&
            diagonal.grant_pointer(5, 0) == 0 && diagonal.accept_pointer(5, 0) == 0,
        "diagonal accepts record the usual top-band moves");

  // Later iterations of the top-band phase search from the stored pointers
  MatchEngine later(4);
  EngineRequests first;
  first.req[1][1] = 5;
  first.req2 = first.req;
  later.run(first, 0, 2, 4, 8);
  later.keep_moves(served);
  check(later.grant_pointer(5, 1) == 2, "pair (1,1) moves the top grant pointer of output 1 to 2");
  EngineRequests second;
  second.req[0][2] = second.req[0][1] = second.req[1][1] = second.req[2][1] = 5;
  second.req2 = second.req;
  match = later.run(second, 2, 2, 4, 8);
  check(match[0] == 2 && match[1] == -1 && match[2] == 1 && later.iterations() == 2,
        "diagonal 2 matches (0,2), then iteration 1 grants input 2 from the kept pointer of output 1");
  later.keep_moves(served);
  check(later.grant_pointer(5, 2) == 1 && later.accept_pointer(5, 0) == 3 && later.grant_pointer(5, 1) == 2,
        "only the first-iteration accept moves the pointers");

  // A diagonal pair held by the engine's previous matching uses its second band
  MatchEngine held(4);
  EngineRequests lone;
  lone.req[1][1] = 5;
  held.run(lone, 0, 2, 4, 8);
  held.keep_moves(served);
  EngineRequests again;
  again.req[1][1] = again.req[2][1] = again.req2[2][1] = 5;
  match = held.run(again, 0, 2, 4, 8);
  check(match[1] == -1 && match[2] == 1, "diagonal pair (1,1) of the previous matching with req2 0 is passed over");
  again.req2[1][1] = 5;
  held.run(lone, 0, 2, 4, 8);
  match = held.run(again, 0, 2, 4, 8);
  check(match[1] == 1 && match[2] == -1, "the same pair with another promoted class (req2 5) is matched");

  // The same through the other engine's run, one slot older
  MatchEngine older(4);
  MatchEngine younger(4);
  older.run(lone, 3, 2, 4, 8);
  EngineRequests other = again;
  other.req2[1][1] = 0;
  match = younger.run(other, 0, 2, 4, 8, &older);
  check(match[1] == -1 && match[2] == 1, "diagonal pair held by the other engine's run is passed over");

  // Two ports: each diagonal is a full matching
  MatchEngine two(2);
  EngineRequests all;
  for (int i = 0; i < 2; ++i) {
    all.req[i][0] = all.req[i][1] = 5;
  }
  all.req2 = all.req;
  match = two.run(all, 1, 1, 4, 8);
  check(match[0] == 1 && match[1] == 0, "diagonal 1 at 2 ports matches (0,1) and (1,0)");
  two.keep_moves(served);
  match = two.run(all, 0, 1, 4, 8);
  check(match[0] == 0 && match[1] == 1, "diagonal 0 at 2 ports matches (0,0) and (1,1)");
  match = two.run(all, 3, 1, 4, 8);
  check(match[0] == 1 && match[1] == 0, "the diagonal is taken modulo the port count");

  // Threshold bands keep their stored pointers in the first iteration
  MatchEngine banded(4);
  EngineRequests low;
  low.req[0][2] = low.req[1][2] = 2;
  low.req2 = low.req;
  match = banded.run(low, 1, 2, 4, 8);
  check(match[0] == 2 && match[1] == -1, "a band 2 phase ignores the diagonal");
}

// The engine of slot S runs diagonal S mod NUM_PORTS
void test_diagonal_slots() {
  std::printf("top-band diagonal by slot\n");

  // Lone class 0 cells of inputs 1 and 2 to output 9, promoted for the engine of slot 7
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x104, 2);
  bench.apb_op(2, true, 0x108, 4);
  bench.apb_op(4, true, 0x128, 3);
  bench.apb_op(6, true, 0x008, 1);
  bench.send(1, make_cell(0, 9, 93), 16);
  bench.send(2, make_cell(0, 9, 94), 16);
  bench.run_until(110);
  check(bench.issue_is(65, 1, Xfer{}) && bench.issue_is(65, 2, Xfer{}), "nothing issued before promotion");
  check(bench.issue_is(73, 2, xfer(9, 0, 1, 0)) && bench.issue_is(73, 1, Xfer{}),
        "engine of slot 7 searches output 9 from input 2 and issues it in slot 9");
  check(bench.issue_is(81, 1, xfer(9, 0, 1, 0)) && bench.issue_is(81, 2, Xfer{}),
        "engine of slot 8 passes (2,9) on its second band and issues input 1 in slot 10");
  check(bench.issue_is(89, 1, Xfer{}) && bench.issue_is(89, 2, Xfer{}), "both pairs held in slot 9, nothing in slot 11");

  // At 4 ports: (2,3) matched off its diagonal in slot 7, then held on it in slot 9
  Bench small(4);
  small.reset();
  small.apb_op(0, true, 0x104, 2);
  small.apb_op(2, true, 0x108, 4);
  small.apb_op(4, true, 0x128, 3);
  small.apb_op(6, true, 0x008, 1);
  small.send(2, make_cell(0, 3, 95), 16);
  small.send(3, make_cell(0, 3, 96), 16);
  small.run_until(110);
  check(small.issue_is(73, 2, xfer(3, 0, 1, 0)) && small.issue_is(73, 3, Xfer{}),
        "slot 7, diagonal 3: output 3 searches from input 0 and grants input 2");
  check(small.issue_is(81, 3, xfer(3, 0, 1, 0)), "slot 8, diagonal 0: (3,3) matched");
  check(small.issue_is(89, 2, Xfer{}) && small.issue_is(89, 3, Xfer{}),
        "slot 9, diagonal 1: (2,3) held by the engine's previous matching is not matched");
}

// Threshold commit written in phase 7 takes effect one slot later
void test_commit() {
  std::printf("threshold commit timing\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x104, 2);
  bench.apb_op(2, true, 0x008, 1);
  bench.send(6, make_cell(3, 0, 30), 8);
  bench.apb_op(26, true, 0x104, 1);
  bench.apb_op(30, true, 0x008, 1);
  const int pending = bench.apb_op(34, false, 0x008);
  const int old_value = bench.apb_op(39, false, 0x204);
  const int new_value = bench.apb_op(41, false, 0x204);
  const int cleared = bench.apb_op(43, false, 0x008);
  const int shadow = bench.apb_op(45, false, 0x104);
  bench.run_until(100);

  check(bench.apb[pending].rdata == 1, "commit written in phase 7 is still pending");
  check(bench.apb[old_value].rdata == 2 && bench.apb[new_value].rdata == 1,
        "active threshold changes at the end of cycle 39");
  check(bench.apb[cleared].rdata == 0 && bench.apb[shadow].rdata == 1,
        "pending clears, shadow reads back");
  check(bench.issue_is(57, 6, Xfer{}), "engine of slot 5 uses the old threshold");
  check(bench.issue_is(65, 6, xfer(0, 3, 1, 0)), "engine of slot 6 uses the new threshold");
  const CellEvent* departed = bench.find_event(CellEvent::Kind::kDeparted, 0);
  check(departed && departed->cycle == 89, "cell departs in cycle 89");
}

// Egress backpressure holds a beat, and reset cuts the cell off
void test_backpressure() {
  std::printf("egress backpressure\n");
  Bench bench;
  bench.reset();
  const Cell cell = make_cell(0, 3, 40);
  bench.send(7, cell, 16);
  bench.hook = [](int64_t now, CycleIn& in) {
    if (now >= 75 && now <= 77) {
      in.port[3].m_tready = false;
    }
  };
  bench.run_until(90);
  bool held = true;
  for (int64_t cycle = 75; cycle <= 78; ++cycle) {
    const auto& out = bench.history[cycle].port[3];
    held = held && out.m_tvalid && out.m_tdata == cell[2] && !out.m_tlast;
  }
  check(held, "beat 2 held from cycle 75 to 78");
  bool rest = true;
  for (int k = 3; k < 8; ++k) {
    const auto& out = bench.history[76 + k].port[3];
    rest = rest && out.m_tvalid && out.m_tdata == cell[k] && out.m_tlast == (k == 7);
  }
  check(rest, "beats 3 to 7 follow in cycles 79 to 83");
  check(!bench.history[84].port[3].m_tvalid, "tvalid low after beat 7");

  Bench late;
  late.reset();
  late.send(7, cell, 16);
  late.hook = [](int64_t now, CycleIn& in) {
    if (now == 73 || now == 74) {
      in.port[3].m_tready = false;
    }
  };
  late.run_until(90);
  const CellEvent* departed = late.find_event(CellEvent::Kind::kDeparted, 0);
  check(departed && departed->cycle == 75, "departure counted when beat 0 is accepted");

  // Reset in mid-transmission
  Bench cut;
  cut.reset();
  cut.send(7, cell, 16);
  cut.hook = [](int64_t now, CycleIn& in) { in.rst_n = now != 75; };
  cut.run_until(80);
  CycleOut out;
  CycleIn idle;
  cut.model.cycle(idle, out);
  check(cut.history[74].port[3].m_tvalid && !cut.history[75].port[3].m_tvalid &&
            !out.port[3].m_tvalid && cut.model.now() == -1,
        "tvalid falls in the cycle in which rst_n falls");
}

// Credits: class 0 fills its reserve and the pool, then class 1 gets only its reserve
void test_credits() {
  std::printf("egress credits\n");
  Bench bench;
  bench.reset();
  for (int k = 0; k < 100; ++k) {
    bench.send(0, make_cell(0, 9, 200 + k), 16 + 8 * k);
  }
  for (int k = 0; k < 20; ++k) {
    bench.send(1, make_cell(1, 9, 400 + k), 900 + 8 * k);
  }
  bench.hook = [](int64_t, CycleIn& in) { in.port[9].m_tready = false; };
  bench.run_until(1300);
  std::array<int, 2> moved{};
  for (const auto& [cycle, out] : bench.history) {
    if (!out.issue_valid) {
      continue;
    }
    for (int input = 0; input < 2; ++input) {
      moved[input] += out.issue[input].count;
    }
  }
  std::printf("    moved %d and %d cells\n", moved[0], moved[1]);
  check(moved[0] == 80, "class 0 takes its reserve and the pool, 40 per bank");
  check(moved[1] == 16, "class 1 still gets its reserve of 8 per bank");
}

// Ingress pause follows class occupancy
void test_ingress_pause() {
  std::printf("ingress pause\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x120, 1);
  bench.apb_op(2, true, 0x124, 1);
  bench.apb_op(4, true, 0x008, 1);
  bench.send(0, make_cell(1, 2, 50), 16);
  bench.run_until(70);
  bool shape = true;
  for (int64_t cycle = 10; cycle <= 70; ++cycle) {
    const bool high = cycle >= 19 && cycle <= 58;
    shape = shape && bench.history[cycle].port[0].ingress_xoff == (high ? 0x2 : 0x0);
  }
  check(shape, "class 1 pause high from cycle 19 to 58");

  // A cell with a bad CRC is allocated at the end of t0+1 = 17 and released at the end of 18, so
  // occ counts it in cycle 18 only and the pause is high in cycle 19 only. The same cell with a
  // bad destination as well is never allocated.
  Bench crc;
  crc.reset();
  crc.apb_op(0, true, 0x120, 1);
  crc.apb_op(2, true, 0x124, 1);
  crc.apb_op(4, true, 0x008, 1);
  Cell bad = make_cell(1, 2, 51);
  bad[0][12] ^= 1;
  crc.send(0, bad, 16);
  Cell worse = make_cell(1, 40, 52);
  worse[0][12] ^= 1;
  crc.send(1, worse, 16);
  const int crc_count = crc.apb_op(40, false, 0x400);
  crc.run_until(50);
  bool once = true;
  for (int64_t cycle = 10; cycle <= 50; ++cycle) {
    once = once && crc.history[cycle].port[0].ingress_xoff == (cycle == 19 ? 0x2 : 0x0) &&
           crc.history[cycle].port[1].ingress_xoff == 0;
  }
  check(once, "a bad-CRC cell that would be admitted raises the pause for one cycle, one with a bad destination never");
  check(crc.apb[crc_count].rdata == 1 && crc.count(CellEvent::Kind::kAccepted) == 0,
        "the bad-CRC cell is counted once as a CRC drop");
}

// One cell at input 0 for output 1, linked at the end of cycle 25, is requested first by the
// snapshot of slot 4 (cycle 30) and issued in cycle 48. PD in cycle n needs P high in cycles n-8
// to n-1, which hold the samples of egress_xoff_i at the ends of cycles n-9 to n-2.
void test_scheduler_pause() {
  std::printf("scheduler pause mask\n");

  // Check the window edge: eight samples high ending at the end of 28 reach PD in cycle 30, seven do not
  struct Window {
    int64_t first;
    int64_t last;
    bool held;
    const char* what;
  };
  const Window windows[] = {
      {21, 28, true, "eight samples make PD high in cycle 30, so slot 5 is the first to request"},
      {22, 28, false, "seven samples never reach PD, slot 4 requests"},
      {21, 27, false, "seven samples never reach PD, slot 4 requests"},
      {20, 27, false, "eight samples hold PD in cycle 29 only, slot 4 requests"},
  };
  for (const Window& window : windows) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(0, 1, 60), 16);
    bench.hook = [window](int64_t now, CycleIn& in) {
      in.port[1].egress_xoff = now >= window.first && now <= window.last ? 0x1 : 0;
    };
    bench.run_until(70);
    const std::string tag = "pause sampled high at the ends of " + std::to_string(window.first) + " to " +
                            std::to_string(window.last) + ": ";
    const bool issued = window.held ? bench.issue_is(49, 0, Xfer{}) && bench.issue_is(57, 0, xfer(1, 0, 1, 0))
                                    : bench.issue_is(49, 0, xfer(1, 0, 1, 0));
    check(issued, tag + window.what);
  }

  // Check the release: a pause held from cycle 0 leaves PD in the cycle after P falls
  for (int64_t last_high : {27, 28}) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(0, 1, 61), 16);
    bench.hook = [last_high](int64_t now, CycleIn& in) { in.port[1].egress_xoff = now <= last_high ? 0x1 : 0; };
    bench.run_until(70);
    const std::string tag = "pause last sampled high at the end of " + std::to_string(last_high) + ": ";
    if (last_high == 27) {
      check(bench.issue_is(49, 0, xfer(1, 0, 1, 0)), tag + "PD falls in cycle 30, the snapshot of slot 4 sees it");
    } else {
      check(bench.issue_is(49, 0, Xfer{}) && bench.issue_is(57, 0, xfer(1, 0, 1, 0)),
            tag + "PD falls in cycle 31, so slot 5 is the first to request");
    }
  }

  // Check that the issue reads the snapshot's pause: a pause raised from the end of 21 is held in
  // cycle 30, one raised from the end of 22 only from 31, and the issue in 48 then still moves the cell
  for (int64_t first_high : {21, 22, 31}) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(0, 1, 62), 16);
    bench.hook = [first_high](int64_t now, CycleIn& in) { in.port[1].egress_xoff = now >= first_high ? 0x1 : 0; };
    bench.run_until(120);
    const std::string tag = "pause first sampled high at the end of " + std::to_string(first_high) + ": ";
    if (first_high == 21) {
      check(bench.issue_is(49, 0, Xfer{}) && bench.issue_is(57, 0, Xfer{}) && bench.issue_is(113, 0, Xfer{}),
            tag + "held at the snapshot of slot 4 and later, never requested");
    } else {
      check(bench.issue_is(49, 0, xfer(1, 0, 1, 0)), tag + "raised after the snapshot of slot 4, the issue in 48 moves the cell");
      check(bench.departures(1).empty(), tag + "the egress, reading P, holds the cell at the output");
    }
  }

  // Check the flush fence at the issue: E = 48 fences the issue of slot 4's matching, E = 49 does not
  for (int64_t flush : {48, 49}) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(0, 1, 63), 16);
    bench.run_until(flush - 1);
    bench.model.start_output_flush(1);
    bench.run_until(100);
    const std::string tag = "output flush from E = " + std::to_string(flush) + ": ";
    if (flush == 48) {
      check(bench.issue_is(49, 0, Xfer{true, 1, 0, 0, 0, 0}) && bench.issue_is(89, 0, xfer(1, 0, 1, 0)),
            tag + "the issue in E gives the matched pair nothing, the snapshot in 70 is the first after E+19");
    } else {
      check(bench.issue_is(49, 0, xfer(1, 0, 1, 0)), tag + "the issue in E-1 moves the cell");
    }
  }

  // Check the multicast issue: a cell of input 2 for outputs 1 and 3, linked at the end of 25, with
  // output 3 paused as above or flushed at the issue
  struct McastCase {
    int64_t first_high;  // first cycle with output 3 paused, -1 for none
    int64_t flush;       // first cycle of a flush of output 3, -1 for none
    uint32_t grant;
    uint32_t dest;
    const char* what;
  };
  const McastCase mcast_cases[] = {
      {21, -1, 0x02, 0x02, "output 3 held at the step of slot 4 is not offered, its copy stays in the residue"},
      {22, -1, 0x0A, 0x0A, "output 3 raised after the step of slot 4 still gets its copy in 48"},
      {-1, 48, 0x0A, 0x02, "output 3 flushed from E = 48 gets nothing from the issue in E"},
      {-1, 49, 0x0A, 0x0A, "output 3 flushed from E = 49 gets its copy from the issue in E-1"},
  };
  for (const McastCase& one : mcast_cases) {
    Bench bench;
    bench.reset();
    bench.send(2, make_mcast(1, 0x0A, 64), 16);
    bench.hook = [one](int64_t now, CycleIn& in) {
      in.port[3].egress_xoff = one.first_high >= 0 && now >= one.first_high ? 0x2 : 0;
    };
    if (one.flush >= 0) {
      bench.run_until(one.flush - 1);
      bench.model.start_output_flush(3);
    }
    bench.run_until(70);
    check(bench.mcast_is(49, 2, mcast(1, one.grant, one.dest, 0, one.dest == 0x0A)), one.what);
  }

  // Check the egress start: the cell, queued at the end of 67, starts in 68 unless P is high in
  // both 67 and 68, which hold the samples at the ends of 66 and 67
  struct StartCase {
    uint32_t high;  // bit k: egress_xoff_i high in cycle 64 + k
    uint64_t departure;
    const char* what;
  };
  const StartCase start_cases[] = {
      {0x4, 73, "sampled high at the end of 66 only, P high in 67 only: the cell starts in 68"},
      {0x8, 73, "sampled high at the end of 67 only, P high in 68 only: the cell starts in 68"},
      {0xC, 75, "sampled high at the ends of 66 and 67: paused in 68, started in 70"},
      {0x1C, 75, "sampled high at the ends of 66 to 68: paused in 68, P low in 69 lets it start in 70"},
      {0x3C, 77, "sampled high at the ends of 66 to 69: paused in 68 and 70, started in 72"},
  };
  for (const StartCase& one : start_cases) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(2, 1, 65), 16);
    bench.hook = [one](int64_t now, CycleIn& in) {
      in.port[1].egress_xoff = now >= 64 && now < 96 && (one.high >> (now - 64) & 1) ? 0x4 : 0;
    };
    bench.run_until(100);
    check(bench.issue_is(49, 0, xfer(1, 2, 1, 0)) && bench.departures(1) == std::vector<uint64_t>{one.departure},
          one.what);
  }

  // Check a pause high in every odd cycle: P is high in every even cycle and low in every odd one,
  // so PD never rises and the egress never sees two high samples in a row
  Bench alternate;
  alternate.reset();
  for (int k = 0; k < 4; ++k) {
    alternate.send(k, make_cell(1, 5, 66 + k), 16);
  }
  alternate.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now % 2 ? 0x2 : 0; };
  alternate.run_until(140);
  check(alternate.departures(5) == std::vector<uint64_t>{73, 81, 89, 97},
        "pause in every odd cycle: four cells leave one per slot from the zero-load latency");
}

// Register map basics
void test_registers() {
  std::printf("registers\n");
  Bench bench;
  bench.reset();
  const int id = bench.apb_op(0, false, 0x000);
  const int build = bench.apb_op(2, false, 0x004);
  const int unmapped = bench.apb_op(4, false, 0x034);
  const int read_only = bench.apb_op(6, true, 0x000, 0);
  const int strobe = bench.apb_op(8, true, 0x114, 0x0000FFFF, 0x2);
  const int caps = bench.apb_op(10, false, 0x114);
  const int slot = bench.apb_op(20, false, 0x00C);
  const int beyond = bench.apb_op(22, false, 0x400 + 0x20 * 31 + 0x20 - 4);
  const int gap = bench.apb_op(24, false, 0x400 + 0x1C);
  bench.run_until(30);
  check(bench.apb[id].rdata == 0x454D0108 && bench.apb[id].ready && !bench.apb[id].error, "ID");
  check(bench.apb[build].rdata == 0x01000720, "BUILD");
  check(bench.apb[unmapped].error && bench.apb[read_only].error, "unmapped and read-only errors");
  check(!bench.apb[strobe].error && bench.apb[caps].rdata == 0x0F04, "byte strobe on CAPS");
  check(bench.apb[slot].rdata == 2, "SLOT in the setup phase");
  check(!bench.apb[beyond].error && bench.apb[beyond].rdata == 0, "last DROP register of port 31 is mapped");
  check(!bench.apb[gap].error && bench.apb[gap].rdata == 0, "flush drop counter at DROP + 0x1C");
}

// One multicast cell to two outputs on an idle core
void test_mcast_basic() {
  std::printf("multicast cell\n");
  Bench bench;
  bench.reset();
  const Cell cell = make_mcast(1, 0x28, 60);
  bench.send(2, cell, 16);
  bench.run_until(90);
  const CellEvent* accepted = bench.find_event(CellEvent::Kind::kAccepted, 0);
  check(accepted && accepted->multicast && accepted->dest_map == 0x28 && accepted->cycle == 23,
        "accepted with its bitmap");
  check(bench.mcast_is(41, 2, McastXfer{}), "step of slot 3 sees no linked cell");
  check(bench.mcast_is(49, 2, mcast(1, 0x28, 0x28, 0, true)),
        "step of slot 4 grants both outputs, both copies issued in cycle 48");
  check(bench.issue_is(49, 2, Xfer{}), "no unicast match for the multicast input");
  check(bench.departures(3) == std::vector<uint64_t>{73} &&
            bench.departures(5) == std::vector<uint64_t>{73},
        "both copies leave in cycle 73");
  check(bench.egress_matches(3, 73, cell) && bench.egress_matches(5, 73, cell),
        "copies are the cell as received");
  check(bench.mcast_is(57, 2, McastXfer{}), "the outstanding grant empties the speculative residue");
  check(bench.model.stat_count(2, stat_index(kStatEnqueued, 1)) == 1 &&
            bench.model.stat_count(3, stat_index(kStatTransmitted, 1)) == 1 &&
            bench.model.stat_count(5, stat_index(kStatTransmitted, 1)) == 1 &&
            bench.model.stat_count(2, stat_index(kStatTransmitted, 1)) == 0,
        "enqueued once at the input, transmitted once per copy");

  // Destination checks, and a build without multicast
  Bench checks(8);
  checks.reset();
  checks.send(0, make_mcast(2, 0x100, 61), 16);
  checks.send(1, make_mcast(2, 0, 62), 16);
  checks.send(2, make_mcast(2, 0x81, 63), 16);
  checks.run_until(90);
  check(checks.model.stat_count(0, stat_index(kStatDestinationDrop, 2)) == 1 &&
            checks.model.stat_count(1, stat_index(kStatDestinationDrop, 2)) == 1 &&
            checks.count(CellEvent::Kind::kAccepted) == 1,
        "bitmap bit at NUM_PORTS and empty bitmap are destination drops");
  check(checks.departures(0).size() == 1 && checks.departures(7).size() == 1,
        "bitmap of the first and last port at 8 ports");

  ModelParams off;
  off.mcast_en = false;
  Bench disabled(off);
  disabled.reset();
  disabled.send(2, cell, 16);
  const int build = disabled.apb_op(40, false, 0x004);
  disabled.run_until(90);
  check(disabled.count(CellEvent::Kind::kAccepted) == 0 &&
            disabled.model.stat_count(2, stat_index(kStatDestinationDrop, 1)) == 1 &&
            disabled.mcast_is(49, 2, McastXfer{}),
        "without MCAST_EN a multicast cell is a destination drop");
  check(disabled.apb[build].rdata == 0x01000620, "BUILD without MCAST_EN");
}

// A paused output stays in the residue, and the cell is freed after its last copy
void test_mcast_residue() {
  std::printf("multicast residue\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x120, 1);
  bench.apb_op(2, true, 0x124, 1);
  bench.apb_op(4, true, 0x008, 1);
  bench.send(2, make_mcast(1, 0x28, 70), 16);
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now < 50 ? 0x2 : 0; };
  bench.run_until(110);
  check(bench.mcast_is(49, 2, mcast(1, 0x08, 0x08, 0, false)),
        "paused output 5 is not offered, copy to 3 is not the last");
  check(bench.mcast_is(57, 2, McastXfer{}) && bench.mcast_is(65, 2, McastXfer{}),
        "steps of slots 5 and 6 see output 5 paused");
  check(bench.mcast_is(73, 2, mcast(1, 0x20, 0x20, 0, true)), "residue sent to output 5 in cycle 72");
  check(bench.departures(3) == std::vector<uint64_t>{73} &&
            bench.departures(5) == std::vector<uint64_t>{97},
        "copies leave in cycles 73 and 97");
  check(bench.history[82].port[2].ingress_xoff == 0x2 && bench.history[83].port[2].ingress_xoff == 0,
        "input cell freed at the end of cycle 81, after the last copy");
}

// The speculative head moves past a cell whose residue an outstanding grant empties
void test_mcast_speculative() {
  std::printf("multicast speculative head\n");
  Bench bench;
  bench.reset();
  const Cell first = make_mcast(0, 0x08, 80);
  const Cell second = make_mcast(0, 0x08, 81);
  bench.send(2, first, 16);
  bench.send(2, second, 24);
  bench.send(1, make_cell(0, 3, 82), 16);
  bench.run_until(100);
  check(bench.mcast_is(49, 2, mcast(0, 0x08, 0x08, 0, true)), "first cell from bank 0");
  check(bench.mcast_is(57, 2, mcast(0, 0x08, 0x08, 1, true)),
        "second cell granted while the first was outstanding, from bank 1");
  check(bench.issue_is(49, 1, Xfer{}), "multicast takes output 3 from the unicast run of slot 4");
  check(bench.issue_is(57, 1, Xfer{}) && bench.issue_is(65, 1, xfer(3, 0, 1, 0)),
        "unicast cell matched once output 3 is free");
  check(bench.departures(3) == std::vector<uint64_t>{73, 81, 89}, "port 3 sends three cells");
  check(bench.egress_matches(3, 73, first) && bench.egress_matches(3, 81, second),
        "multicast cells leave in order");
}

// A lone cell below the lowest threshold is served through age promotion
void test_age_promotion() {
  std::printf("age promotion\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x104, 2);
  bench.apb_op(2, true, 0x108, 4);
  bench.apb_op(4, true, 0x128, 3);
  bench.apb_op(6, true, 0x008, 1);
  bench.send(0, make_cell(0, 1, 90), 16);
  bench.run_until(110);
  check(bench.issue_is(65, 0, Xfer{}), "band 0 queue not requested before promotion");
  check(bench.issue_is(73, 0, xfer(1, 0, 1, 0)), "promoted at the end of cycle 48, issued in slot 9");
  check(bench.departures(1) == std::vector<uint64_t>{97}, "departs in cycle 97");

  // Two promoted classes tie by the round robin from class 0, not by class number
  Bench tie;
  tie.reset();
  tie.apb_op(0, true, 0x104, 2);
  tie.apb_op(2, true, 0x108, 4);
  tie.apb_op(4, true, 0x128, 3);
  tie.apb_op(6, true, 0x008, 1);
  tie.send(0, make_cell(0, 1, 91), 16);
  tie.send(0, make_cell(2, 1, 92), 24);
  tie.hook = [](int64_t now, CycleIn& in) { in.port[1].egress_xoff = now < 100 ? 0xF : 0; };
  tie.run_until(140);
  check(tie.issue_is(113, 0, Xfer{}), "nothing issued while paused");
  check(tie.issue_is(121, 0, xfer(1, 0, 1, 0)), "class 0 wins the promoted tie");
  check(tie.issue_is(129, 0, xfer(1, 2, 1, 0)), "class 2 follows on the second band");
}

// Deficit round robin among classes at a stopped egress port
void test_egress_drr() {
  std::printf("egress deficit round robin\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x12C, 0);
  bench.apb_op(2, true, 0x130, 0x0102);
  bench.apb_op(4, true, 0x008, 1);
  for (int input = 0; input < 8; ++input) {
    bench.send(input, make_cell(input < 4 ? 0 : 1, 5, 100 + input), 16);
  }
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].m_tready = now >= 400; };
  bench.run_until(520);
  std::vector<int> classes;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kDeparted && event.output == 5) {
      classes.push_back(event.cls);
    }
  }
  check(classes == std::vector<int>{0, 0, 1, 0, 0, 1, 1, 1}, "class order with quanta 2 and 1");
}

// Statistics window: select, low then high, six wait states, clear on read
void test_stats_window() {
  std::printf("statistics window\n");
  Bench bench;
  bench.reset();
  bench.send(4, make_cell(1, 6, 10), 16, 3);
  bench.send(4, make_cell(1, 6, 12), 20, 7, false);
  bench.send(4, make_cell(1, 6, 14), 28, 0);
  Cell bad_crc = make_cell(1, 6, 13);
  bad_crc[0][9] ^= 1;
  bench.send(4, bad_crc, 36);
  bench.apb_op(60, true, kRegStatPort, 4);
  const int low = bench.apb_op(62, false, stat_low_address(kStatFramingDrop));
  const int high = bench.apb_op(70, false, stat_low_address(kStatFramingDrop) + 4);
  const int again = bench.apb_op(78, false, stat_low_address(kStatFramingDrop));
  const int held = bench.apb_op(86, false, stat_low_address(kStatCrcDrop));
  const int after = bench.apb_op(98, false, stat_low_address(kStatCrcDrop));
  const int write = bench.apb_op(106, true, stat_low_address(kStatCrcDrop), 5);
  bench.hook = [](int64_t now, CycleIn& in) { in.apb_hold = now == 93 || now == 94; };
  bench.run_until(120);
  check(bench.apb[low].done == 69 && bench.apb[low].rdata == 2 && !bench.apb[low].error,
        "low word completes after six wait states and reads 2 framing drops");
  check(bench.apb[high].rdata == 0 && bench.apb[again].rdata == 0, "high word 0, and the low read cleared");
  check(bench.apb[held].done == 95 && bench.apb[held].rdata == 1 && bench.apb[after].rdata == 0,
        "a read held two more cycles completes once and clears once");
  check(bench.apb[write].error && bench.apb[write].done == 107, "a window write fails at once");
  check(bench.model.stat_count(4, kStatFramingDrop) == 2 && bench.model.stat_count(4, kStatCrcDrop) == 1,
        "model totals are not cleared by reads");

  // Change the write data and strobes of a window read in every cycle of its access phase
  Bench wild;
  wild.reset();
  wild.send(4, bad_crc, 16);
  wild.apb_op(40, true, kRegStatPort, 4);
  const int noisy = wild.apb_op(42, false, stat_low_address(kStatCrcDrop), 0xFFFFFFFF, 0xF);
  const int quiet = wild.apb_op(52, false, kRegStatPort);
  wild.hook = [](int64_t now, CycleIn& in) {
    if (now >= 43 && now <= 49) {
      in.pwdata = 0x9E3779B9u * static_cast<uint32_t>(now);
      in.pstrb = static_cast<uint8_t>(now & 0xF);
    }
  };
  wild.run_until(60);
  check(wild.apb[noisy].done == 49 && wild.apb[noisy].rdata == 1 && !wild.apb[noisy].error &&
            wild.apb[quiet].rdata == 4,
        "a window read whose pwdata and pstrb change in every access cycle reads 1 CRC drop and writes nothing");

  Bench small(8);
  small.reset();
  small.apb_op(0, true, kRegStatPort, 8);
  const int beyond = small.apb_op(2, false, stat_low_address(kStatCrcDrop));
  small.run_until(10);
  check(small.apb[beyond].error && small.apb[beyond].done == 3,
        "a read with STATS_PORT at NUM_PORTS fails at once");

  // Zero in the shadow set becomes 1 in the active copy
  Bench zero;
  zero.reset();
  zero.apb_op(0, true, 0x128, 0);
  zero.apb_op(2, true, 0x130, 0x00050007);
  zero.apb_op(4, true, 0x008, 1);
  const int age = zero.apb_op(10, false, 0x228);
  const int quantum = zero.apb_op(12, false, 0x230);
  zero.run_until(20);
  check(zero.apb[age].rdata == 1 && zero.apb[quantum].rdata == 0x01050107, "AGE_LIMIT and QUANTUM 0 copy as 1");
}

// Ideal output-queued departures
void test_ideal() {
  std::printf("ideal output-queued switch\n");
  std::vector<Arrival> arrivals = {
      {10, 1, 0, 50}, {10, 0, 0, 50}, {12, 2, 0, 50}, {100, 3, 1, 46}, {40, 0, 0, 0}};
  const auto departures = ideal_oq_departures(arrivals, 4);
  check(departures == std::vector<uint64_t>{68, 60, 76, 146, 89},
        "first come first served, ties by input, one cell per slot");
}


// Cell events of one kind and drop reason, by id
int lost_count(const Bench& bench, uint64_t id, Drop reason, uint64_t cycle) {
  int total = 0;
  for (const auto& event : bench.events) {
    total += event.kind == CellEvent::Kind::kLost && event.id == id && event.drop == reason && event.cycle == cycle;
  }
  return total;
}

// Syndromes below are worked by hand from the code: 512 data bits take r = 10 Hamming bits, data
// bit 10 has column 15, data bit 3 column 7 and data bit 300 column 310.

// Two corrected rows of one cell: delivered intact, both counted, the first logged
void test_ecc_corrected() {
  std::printf("corrected rows, IRQ_STATUS and ERR_LOG\n");
  Bench bench;
  bench.reset();
  const Cell cell = make_cell(2, 5, 300);
  bench.send(3, cell, 9);
  bench.run_until(30);
  check(bench.model.inject_cell_error(0, 0, WordError{{10}, 0, 28}) &&
            bench.model.inject_cell_error(0, 2, WordError{{512 + 3}, 0, 30}),
        "rows 0 and 2 of the stored cell take a planted bit");
  const int status = bench.apb_op(80, false, 0x014);
  const int log = bench.apb_op(82, false, 0x020);
  const int address = bench.apb_op(84, false, 0x024);
  const int syndrome = bench.apb_op(86, false, 0x028);
  bench.apb_op(88, true, 0x014, 0);
  const int kept = bench.apb_op(90, false, 0x014);
  bench.apb_op(92, true, 0x014, 1);
  const int cleared = bench.apb_op(94, false, 0x014);
  bench.apb_op(96, true, 0x020, 0);
  const int log_kept = bench.apb_op(98, false, 0x020);
  bench.apb_op(100, true, 0x020, 1);
  const int log_cleared = bench.apb_op(102, false, 0x020);
  const int address_cleared = bench.apb_op(104, false, 0x024);
  bench.run_until(110);
  check(bench.egress_matches(5, 65, cell), "the cell leaves at its zero-load time, bit for bit as received");
  check(bench.model.stat_count(3, kStatInputCorrected) == 2 && bench.model.stat_count(3, kStatInputPoisoned) == 0,
        "counter 26 counts both rows");
  check(bench.apb[status].rdata == 0x1, "IRQ_STATUS.CORRECTED set");
  check(bench.apb[log].rdata == 0x303, "ERR_LOG: valid, overflow, corrected, memory 0, port 3, bank 0");
  check(bench.apb[address].rdata == 28 && bench.apb[syndrome].rdata == 0x40F,
        "ERR_ADDR and ERR_SYNDROME of row 0, read first");
  check(bench.apb[kept].rdata == 0x1 && bench.apb[cleared].rdata == 0, "IRQ_STATUS kept by 0, cleared by 1");
  check(bench.apb[log_kept].rdata == 0x303 && bench.apb[log_cleared].rdata == 0 &&
            bench.apb[address_cleared].rdata == 0,
        "ERR_LOG kept by a write of 0, cleared with OVERFLOW by a write of 1");
  check(!bench.history[100].irq && !bench.history[100].irq_fatal, "no interrupt line with CORRECTED masked");
}

// Poisoned unicast cell: dropped at y+19 with its credit, counted per class at the output
void test_ecc_poison() {
  std::printf("poisoned cells\n");
  Bench bench;
  bench.reset();

  // Give class 2 one credit per egress bank and no shared pool
  bench.apb_op(0, true, 0x11C, 0x15011515);
  bench.apb_op(2, true, 0x008, 1);
  bench.send(3, make_cell(2, 5, 310), 9);
  bench.send(4, make_cell(2, 5, 311), 29);
  const int log = bench.apb_op(100, false, 0x020);
  const int syndrome = bench.apb_op(102, false, 0x028);
  const int status = bench.apb_op(104, false, 0x014);
  bench.run_until(30);
  check(bench.model.inject_cell_error(0, 2, WordError{{3, 300}, 0, 30}), "row 2 takes two planted bits");
  bench.run_until(130);
  check(bench.issue_is(41, 3, xfer(5, 2, 1, 0)), "the poisoned cell is issued in cycle 40");
  check(bench.find_event(CellEvent::Kind::kDeparted, 0) == nullptr && lost_count(bench, 0, Drop::kPoison, 59) == 1,
        "dropped in cycle y+19 = 59, never delivered");
  check(bench.issue_is(73, 4, Xfer{}) && bench.issue_is(81, 4, xfer(5, 2, 1, 0)),
        "its credit, returned at the end of 59, first reaches the snapshot of slot 8");
  check(bench.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 1 &&
            bench.model.stat_count(3, kStatInputPoisoned) == 1 &&
            bench.model.stat_count(5, stat_index(kStatTransmitted, 2)) == 1,
        "poison drop of class 2 at output 5, one uncorrectable row at input 3");
  check(bench.apb[log].rdata == 0x305 && bench.apb[syndrome].rdata == 0x131 && bench.apb[status].rdata == 0x2,
        "logged uncorrectable in memory 0, syndrome {0, 7 ^ 310}, POISONED set");

  // A multicast cell poisoned in its only slot loses both copies
  Bench multi;
  multi.reset();
  multi.send(2, make_mcast(1, 0x60, 320), 9);
  multi.run_until(30);
  check(multi.model.inject_cell_error(0, 1, WordError{{3, 300}, 0, 1}), "multicast row 1 takes two planted bits");
  multi.run_until(100);
  check(multi.mcast_is(41, 2, mcast(1, 0x60, 0x60, 0, true)), "both copies issued in cycle 40");
  check(multi.departures(5).empty() && multi.departures(6).empty(), "neither copy is delivered");
  check(multi.model.stat_count(5, stat_index(kStatOutputDrop, 1)) == 1 &&
            multi.model.stat_count(6, stat_index(kStatOutputDrop, 1)) == 1 &&
            multi.model.stat_count(2, kStatInputPoisoned) == 1,
        "a poison drop at each output, one row read once");
}

// Uncorrectable egress row: sent as stored, tuser on beat 7 only
void test_ecc_tuser() {
  std::printf("egress tuser\n");
  Bench bench;
  bench.reset();
  const Cell cell = make_cell(2, 5, 330);
  bench.send(3, cell, 9);
  const int log = bench.apb_op(90, false, 0x020);
  bench.run_until(59);
  check(bench.model.inject_egress_error(0, 5, 3, WordError{{3, 300}, 0, 11}), "row 3 of the queued copy takes two bits");
  bench.run_until(100);
  Cell sent = cell;
  sent[6][0] ^= 0x08;
  sent[7][5] ^= 0x10;
  bool tuser = true;
  for (int k = 0; k < 8; ++k) {
    tuser = tuser && bench.history[65 + k].port[5].m_tuser == (k == 7);
  }
  check(bench.egress_matches(5, 65, sent), "the cell leaves in full with the row as stored");
  check(tuser, "tuser high on beat 7 and low on the others");
  check(bench.model.stat_count(5, kStatOutputUncorrectable) == 1 && bench.model.stat_count(5, stat_index(kStatTransmitted, 2)) == 1,
        "counter 30 and the transmit counter at output 5");
  check(bench.apb[log].rdata == 0x545, "logged uncorrectable in memory 4 at port 5");
}

// Flush of input 3 starting at D = y + offset of a transfer issued in cycle y = 40
void flush_case(int offset) {
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x11C, 0x15011515);
  bench.apb_op(2, true, 0x008, 1);
  bench.send(3, make_cell(2, 5, 340), 9);
  bench.send(4, make_cell(2, 5, 341), 29);
  const int64_t flush = 40 + offset;
  const int ports = bench.apb_op(120, false, 0x01C);
  const int status = bench.apb_op(122, false, 0x014);
  const int dropped = bench.apb_op(124, false, 0x400 + 0x20 * 3 + 0x1C);
  bench.run_until(flush - 1);
  const bool started = bench.model.start_flush(3);
  bench.run_until(140);
  const std::string tag = "D = y+" + std::to_string(offset) + ": ";
  check(started && bench.history[flush].flush_start == 1u << 3, tag + "flush_start names input 3 in cycle D");
  bool ready = bench.history[flush].port[3].s_tready && bench.history[flush + 9].port[3].s_tready;
  for (int64_t c = flush + 1; c <= flush + 8; ++c) {
    ready = ready && !bench.history[c].port[3].s_tready;
  }
  check(ready, tag + "tready low in D+1 to D+8 only");
  const bool lost = offset < 3;
  if (offset == 0) {
    check(bench.issue_is(41, 3, Xfer{}), tag + "the issue step in cycle D gives input 3 nothing");
  } else {
    check(bench.issue_is(41, 3, xfer(5, 2, 1, 0)), tag + "the transfer is issued before the flush");
  }
  if (lost) {
    check(bench.find_event(CellEvent::Kind::kDeparted, 0) == nullptr && lost_count(bench, 0, Drop::kFlush, flush + 7) == 1,
          tag + "the cell is not sent and is lost at D+7");
    check(bench.issue_is(65, 4, xfer(5, 2, 1, 0)), tag + "the credit is free for the snapshot of slot 6");
  } else {
    const CellEvent* departed = bench.find_event(CellEvent::Kind::kDeparted, 0);
    check(departed && departed->cycle == 65, tag + "the transfer runs to completion");
    check(bench.issue_is(89, 4, Xfer{}) && bench.issue_is(97, 4, xfer(5, 2, 1, 0)),
          tag + "the credit returns after transmission, for the snapshot of slot 10");
  }
  check(bench.model.stat_count(3, stat_index(kStatFlushDrop, 2)) == (lost ? 1u : 0u) &&
            bench.apb[dropped].rdata == (lost ? 1u : 0u),
        tag + "flush drops from occ of D+7");
  check(bench.apb[ports].rdata == 0x8 && bench.apb[status].rdata == 0x10, tag + "FLUSH_PORTS bit 3 and IRQ_STATUS.FLUSH");
  check(bench.history[flush + 6].irq_fatal && bench.history[flush + 6].irq_fatal_known,
        tag + "irq_fatal_o high with FLUSH enabled at reset");
}

void test_flush() {
  std::printf("input flush\n");
  for (int offset = 0; offset <= 3; ++offset) {
    flush_case(offset);
  }

  // A cell received before D whose enqueue notice falls in the flush (W+1 = 21 = D) is never linked
  Bench late;
  late.reset();
  late.send(3, make_cell(1, 6, 350), 11);
  late.run_until(20);
  late.model.start_flush(3);
  late.run_until(100);
  check(late.count(CellEvent::Kind::kDeparted) == 0 && late.model.stat_count(3, stat_index(kStatEnqueued, 1)) == 0 &&
            late.model.stat_count(3, stat_index(kStatFlushDrop, 1)) == 1,
        "a cell linked in a flush cycle is not enqueued and is a flush drop");

  // A bad-CRC cell allocated at the end of t0+1 = 17 is released at the end of D = 18, not cancelled
  Bench crc;
  crc.reset();
  Cell bad = make_cell(1, 6, 351);
  bad[0][12] ^= 1;
  for (int k = 0; k < 8; ++k) {
    crc.beats[3][k < 3 ? 16 + k : 24 + k] = {bad[k], k == 7};  // beats 3 to 7 after tready returns in D+9
  }
  const int crc_count = crc.apb_op(60, false, 0x400 + 0x20 * 3);
  const int flush_count = crc.apb_op(62, false, 0x400 + 0x20 * 3 + 0x1C);
  crc.run_until(17);
  crc.model.start_flush(3);
  crc.run_until(70);
  check(crc.apb[crc_count].rdata == 1 && crc.apb[flush_count].rdata == 0 &&
            crc.model.stat_count(3, stat_index(kStatFlushDrop, 1)) == 0,
        "a bad-CRC cell released in cycle D is a CRC drop and no flush drop");

  // Errors from D to D+9 start no new flush
  Bench again;
  again.reset();
  again.run_until(19);
  const bool first = again.model.start_flush(3);
  again.run_until(28);
  const bool at_nine = again.model.start_flush(3);
  again.run_until(29);
  const bool at_ten = again.model.start_flush(3);
  again.run_until(40);
  check(first && !at_nine && at_ten && again.history[30].flush_start == 1u << 3,
        "a second flush starts at D+10 and not at D+9");
}

// Output flush of output 5 from cycle E. Class 2 has one credit per egress bank and no pool, so
// the snapshot that first sees the credit again shows when the output's credits came back.
void credit_one(Bench& bench) {
  bench.reset();
  bench.apb_op(0, true, 0x11C, 0x15011515);
  bench.apb_op(2, true, 0x008, 1);
}

void test_output_flush() {
  std::printf("output flush\n");

  // The fence covers exactly E to E+19 for the issue step and the snapshot. One cell at input 0
  // for output 1 is first requested by the snapshot of slot 4 (cycle 30) and issued in cycle 48.
  struct FenceCase {
    int64_t flush;
    int64_t issued;  // cycle in which issue_valid shows the cell moving
    bool matched_in_48;
    const char* what;
  };
  const FenceCase fence_cases[] = {
      {10, 49, true, "E = 10: the snapshot in E+20 = 30 is past the fence"},
      {11, 57, false, "E = 11: the snapshot in E+19 = 30 is fenced, slot 5 requests"},
      {30, 73, false, "E = 30: the snapshot in E is fenced, the first one after E+19 is in 54"},
      {48, 89, true, "E = 48: the issue in E matches the pair with g = 0, the snapshot in 70 is the first after E+19"},
      {49, 49, true, "E = 49: the issue in E-1 still moves the cell"},
  };
  for (const FenceCase& fence : fence_cases) {
    Bench bench;
    bench.reset();
    bench.send(0, make_cell(0, 1, 350), 16);
    bench.run_until(fence.flush - 1);
    bench.model.start_output_flush(1);
    bench.run_until(100);
    bool first = true;
    for (int64_t cycle = 17; cycle < fence.issued; cycle += 8) {
      const bool in_48 = cycle == 49 && fence.matched_in_48;
      first = first && bench.issue_is(cycle, 0, in_48 ? Xfer{true, 1, 0, 0, 0} : Xfer{});
    }
    check(bench.history[fence.flush].output_flush_start == 1u << 1 && first &&
              bench.issue_is(fence.issued, 0, xfer(1, 0, 1, 0)),
          fence.what);
  }

  // A cell in flight at E is dropped when it arrives and its credit never returns
  Bench flight;
  credit_one(flight);
  flight.send(3, make_cell(2, 5, 360), 9);
  flight.send(4, make_cell(2, 5, 361), 29);
  const int outputs = flight.apb_op(120, false, 0x02C);
  const int status = flight.apb_op(122, false, 0x014);
  flight.run_until(49);
  check(flight.model.start_output_flush(5), "output 5 flush requested for E = 50");
  flight.run_until(140);
  check(flight.history[50].output_flush_start == 1u << 5 && flight.history[51].output_flush_start == 0,
        "output_flush_start names output 5 in cycle E only");
  check(flight.issue_is(41, 3, xfer(5, 2, 1, 0)), "the cell of input 3 is issued in cycle 40");
  check(flight.find_event(CellEvent::Kind::kDeparted, 0) == nullptr && lost_count(flight, 0, Drop::kOutputFlush, 59) == 1,
        "it is dropped at y+19 = 59, never sent");
  check(flight.issue_is(73, 4, Xfer{}) && flight.issue_is(81, 4, Xfer{}) && flight.issue_is(89, 4, Xfer{}) &&
            flight.issue_is(97, 4, xfer(5, 2, 1, 0)),
        "credits full again at the end of E+19 = 69, past the horizon of slot 9 (cycle 68), first seen by "
        "the snapshot of slot 10");
  check(flight.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 1 &&
            flight.model.stat_count(5, kStatOutputQueueError) == 1 &&
            flight.model.stat_count(5, stat_index(kStatTransmitted, 2)) == 1,
        "one output drop of class 2, one queue word counted, the later cell transmitted");
  check(flight.apb[outputs].rdata == 0x20 && flight.apb[status].rdata == 0x20, "FLUSH_OUTPUTS bit 5 and OUTPUT_FLUSH");
  check(flight.history[56].irq_fatal && flight.history[56].irq_fatal_known, "irq_fatal_o high with OUTPUT_FLUSH enabled");

  // A poisoned cell that arrives in the flush is dropped there like any other, and counted once,
  // at E+19 = 69 and not at y+19 = 59
  Bench poisoned;
  credit_one(poisoned);
  poisoned.send(3, make_cell(2, 5, 366), 9);
  poisoned.run_until(30);
  check(poisoned.model.inject_cell_error(0, 2, WordError{{3, 300}, 0, 30}), "row 2 of the cell takes two planted bits");
  poisoned.run_until(49);
  poisoned.model.start_output_flush(5);
  poisoned.run_until(65);
  const uint64_t at_65 = poisoned.model.stat_count(5, stat_index(kStatOutputDrop, 2));
  poisoned.run_until(100);
  check(at_65 == 0 && poisoned.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 1 &&
            lost_count(poisoned, 0, Drop::kOutputFlush, 59) == 1 && lost_count(poisoned, 0, Drop::kPoison, 59) == 0 &&
            poisoned.model.stat_count(3, kStatInputPoisoned) == 1,
        "a poisoned cell arriving in the flush is an output flush drop counted at E+19, its row still counted");

  // A cell started in cycle 60, before E = 68, is sent in full, but stalled until cycle 96 its
  // beat 7 leaves after E+19, so a returned credit would be one too many. A class 1 cell queued in
  // 67 is never started and is dropped at E+19.
  Bench held;
  credit_one(held);
  const Cell first = make_cell(2, 5, 362);
  held.send(3, first, 9);
  held.send(6, make_cell(1, 5, 363), 17);
  held.send(4, make_cell(2, 5, 364), 29);
  held.send(7, make_cell(2, 5, 365), 90);
  held.hook = [](int64_t now, CycleIn& in) {
    if (now >= 65 && now <= 95) {
      in.port[5].m_tready = false;
    }
  };
  held.run_until(67);
  held.model.start_output_flush(5);
  held.run_until(220);
  check(held.egress_matches(5, 96, first), "the cell started in cycle 60 leaves in full from cycle 96");
  check(held.issue_is(49, 6, xfer(5, 1, 1, 0)) && lost_count(held, 1, Drop::kOutputFlush, 87) == 1 &&
            held.find_event(CellEvent::Kind::kDeparted, 1) == nullptr,
        "the class 1 cell queued in cycle 67 is never started and is dropped at E+19 = 87");
  check(held.issue_is(105, 4, Xfer{}) && held.issue_is(113, 4, xfer(5, 2, 1, 0)),
        "the reset at the end of 87 frees the class 2 credit, first seen by the snapshot of slot 12");
  check(held.issue_is(161, 7, Xfer{}) && held.issue_is(169, 7, xfer(5, 2, 1, 0)),
        "the credit of the cell whose beat 7 left in 103 is not returned: the next class 2 cell waits for the "
        "return of the one issued in 112 (end of 145) and is issued in 168");
  check(held.model.stat_count(5, stat_index(kStatOutputDrop, 1)) == 1 &&
            held.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 0 &&
            held.model.stat_count(5, stat_index(kStatTransmitted, 2)) == 3,
        "the queued cell counted in class 1, the three class 2 cells counted as transmitted");

  // A multicast residue keeps the fenced output and sends to it after the flush
  Bench residue;
  residue.reset();
  residue.send(2, make_mcast(1, 0x60, 365), 9);
  residue.run_until(29);
  residue.model.start_output_flush(5);
  residue.run_until(110);
  check(residue.mcast_is(41, 2, mcast(1, 0x60, 0x40, 0, false)), "the issue in cycle 40 sends only to output 6");
  check(residue.mcast_is(49, 2, McastXfer{}) && residue.mcast_is(57, 2, McastXfer{}) &&
            residue.mcast_is(65, 2, McastXfer{}) && residue.mcast_is(73, 2, mcast(1, 0x20, 0x20, 0, true)),
        "no step offers output 5 in cycles 30 to 49; the step in 54 grants it, issued in 72");
  check(residue.departures(6) == std::vector<uint64_t>{65} && residue.departures(5) == std::vector<uint64_t>{97},
        "the copies leave in cycles 65 and 97");

  // Two outputs in one cycle: the grant for both sends nothing, and both copies follow
  Bench two;
  two.reset();
  two.send(2, make_mcast(1, 0x60, 366), 9);
  const int both = two.apb_op(60, false, 0x02C);
  const int log = two.apb_op(62, false, 0x020);
  two.run_until(29);
  check(two.model.start_output_flush(5) && two.model.start_output_flush(6), "flushes of outputs 5 and 6 requested");
  two.run_until(110);
  check(two.history[30].output_flush_start == 0x60, "both flushes start in cycle 30");
  check(two.mcast_is(41, 2, mcast(1, 0x60, 0, 0, false)) && two.mcast_is(73, 2, mcast(1, 0x60, 0x60, 0, true)),
        "the grant in cycle 40 sends nothing, both copies go in 72");
  check(two.apb[both].rdata == 0x60 && (two.apb[log].rdata & 0x3) == 0x3,
        "FLUSH_OUTPUTS bits 5 and 6, the log valid with OVERFLOW");
  check(two.model.stat_count(5, kStatOutputQueueError) == 1 && two.model.stat_count(6, kStatOutputQueueError) == 1,
        "each output counts its own word");

  // An input flush in the flush of the output it sends to. D = E = y+1 cancels the transfer, which
  // is counted at the input only, and D = E = y+3 lets it arrive, counted at the output only
  for (int offset : {1, 3}) {
    Bench meet;
    credit_one(meet);
    meet.send(3, make_cell(2, 5, 367), 9);
    meet.send(4, make_cell(2, 5, 368), 29);
    const int ports = meet.apb_op(100, false, 0x01C);
    const int outs = meet.apb_op(102, false, 0x02C);
    meet.run_until(39 + offset);
    check(meet.model.start_flush(3) && meet.model.start_output_flush(5), "both flushes requested");
    meet.run_until(140);
    const std::string tag = "D = E = y+" + std::to_string(offset) + ": ";
    const bool cancelled = offset == 1;
    check(meet.model.stat_count(3, stat_index(kStatFlushDrop, 2)) == (cancelled ? 1u : 0u) &&
              meet.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == (cancelled ? 0u : 1u),
          tag + "the cell is counted once, at the " + (cancelled ? "input" : "output"));
    check(meet.find_event(CellEvent::Kind::kDeparted, 0) == nullptr, tag + "the cell is never sent");
    // The snapshot of slot S takes the state of cycle 8S-2, fenced up to E+19 (60 or 62)
    const int64_t first_issue = cancelled ? 80 : 88;
    check(meet.issue_is(first_issue - 7, 4, Xfer{}) && meet.issue_is(first_issue + 1, 4, xfer(5, 2, 1, 0)),
          tag + "credits full at the end of E+19, first seen by the first snapshot after the fence");
    check(meet.apb[ports].rdata == 0x8 && meet.apb[outs].rdata == 0x20, tag + "FLUSH_PORTS and FLUSH_OUTPUTS");
  }

  // Reset in an output flush ends it, and nothing of it is counted
  Bench reset;
  credit_one(reset);
  reset.send(3, make_cell(2, 5, 369), 9);
  reset.run_until(49);
  reset.model.start_output_flush(5);
  reset.run_until(55);
  reset.reset();
  for (auto& port : reset.beats) {
    port.clear();
  }
  reset.apb.clear();
  reset.history.clear();
  const Cell after = make_cell(2, 5, 370);
  reset.send(3, after, 9);
  const int cleared = reset.apb_op(0, false, 0x02C);
  reset.run_until(100);
  check(reset.apb[cleared].rdata == 0 && reset.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 0 &&
            reset.model.stat_count(5, kStatOutputQueueError) == 0,
        "FLUSH_OUTPUTS and the counters read 0 after the reset");
  check(reset.egress_matches(5, 65, after), "a cell after the reset leaves at its zero-load time");
}

// Single-plane operation. Every expected value below follows from the interface specification,
// Single-plane operation, worked through the slot timing of the cases above.

using Scenario = std::function<void(Bench&)>;

// One register read with its setup phase in cycle setup, on a fresh run of the scenario
ApbOp probe(const Scenario& scenario, int64_t setup, uint16_t address, const ModelParams& params = ModelParams{}) {
  Bench bench(params);
  scenario(bench);
  const int op = bench.apb_op(setup, false, address);
  bench.run_until(setup + 2);
  return bench.apb[op];
}

bool reads(const ApbOp& op, uint32_t value) {
  return op.ready && !op.error && op.known == 0xFFFFFFFFu && op.rdata == value;
}

// Reset with plane_fence_i held at a value
Scenario fence_reset(uint8_t fence) {
  return [fence](Bench& bench) {
    bench.in.plane_fence = fence;
    bench.reset();
  };
}

// A fence written and committed so that the copy is at the end of cycle 31 (slot 4 boundary)
void commit_at_31(Bench& bench, uint32_t fence) {
  bench.apb_op(20, true, 0x134, fence);
  bench.apb_op(24, true, 0x008, 1);
}

// Two cells of one queue with plane 1 fenced from reset: each issue moves one cell on plane 0,
// and band2 = bandof(2 - 1) = 1 lets the engine of slot 5 match the pair that slot 4 holds
void test_single_plane_issue() {
  std::printf("single-plane issue\n");
  Bench bench;
  bench.in.plane_fence = 2;
  bench.reset();
  const Cell first = make_cell(0, 1, 500);
  const Cell second = make_cell(0, 1, 501);
  bench.send(0, first, 16);
  bench.send(0, second, 24);
  bench.run_until(100);
  check(bench.issue_is(49, 0, fenced_xfer(1, 0, 1, 0, 0)),
        "g = min(1, cocc) = 1 for a two-cell queue in cycle 48, head bank 0 on plane 0");
  check(bench.issue_is(57, 0, fenced_xfer(1, 0, 1, 1, 0)),
        "snapshot of slot 5 requests band2 = 1 with K = 1, so the held pair moves the bank 1 cell on plane 0");
  check(bench.issue_is(65, 0, Xfer{true, 1, 0, 0, 0, 0}),
        "engine of slot 6 matches the pair by its band2 and finds it drained");
  check(bench.issue_is(73, 0, Xfer{}), "snapshot of slot 7 has band2 0, so the pair is passed over");
  check(bench.departures(1) == std::vector<uint64_t>{73, 81} && bench.egress_matches(1, 73, first) &&
            bench.egress_matches(1, 81, second),
        "cells leave in order in cycles 73 and 81, as in two-plane operation");

  // Two-plane pair for comparison: the first cell on plane 0, the second on plane 1
  Bench pair;
  pair.reset();
  pair.send(0, first, 16);
  pair.send(0, second, 24);
  pair.run_until(60);
  check(pair.issue_is(49, 0, Xfer{true, 1, 0, 2, 0, 2}) && pair.issue_is(57, 0, Xfer{}),
        "without a fence the pair moves in cycle 48 with plane field 0b10");
}

// Plane 0 fenced by a commit copied at the end of cycle 47: the issue of cycle 48 moves one cell
// on plane 1 although the snapshot of slot 4 asked with band2 of two cells. The snapshots of
// slots 5 and 6 still use K = 2 (band2 0) and pass the held pair over; slot 7 uses K = 1.
void test_fence_commit_boundary() {
  std::printf("fence change at a commit boundary\n");
  const Scenario scenario = [](Bench& bench) {
    bench.reset();
    bench.apb_op(0, true, 0x018, 0x40);
    bench.apb_op(36, true, 0x134, 1);
    bench.apb_op(40, true, 0x008, 1);
    bench.send(0, make_cell(0, 1, 510), 16);
    bench.send(0, make_cell(0, 1, 511), 24);
  };
  Bench bench;
  scenario(bench);
  bench.run_until(110);
  check(bench.issue_is(49, 0, fenced_xfer(1, 0, 1, 0, 1)), "issue of cycle 48 uses the new fence: one cell, plane 1");
  check(bench.issue_is(57, 0, Xfer{}) && bench.issue_is(65, 0, Xfer{}),
        "engines of slots 5 and 6 use band2 with K = 2 and pass the pair over");
  check(bench.issue_is(73, 0, fenced_xfer(1, 0, 1, 1, 1)), "engine of slot 7 matches the remaining cell, bank 1 on plane 1");
  check(bench.departures(1) == std::vector<uint64_t>{73, 97}, "cells leave in cycles 73 and 97");

  // Drain of plane 0: cleared at the end of 47, set at the end of 58 with PLANE_DRAINED
  check(reads(probe(scenario, 47, 0x030), 0x100) && reads(probe(scenario, 48, 0x030), 0x001),
        "none to plane 0: PLANE_STATUS 0x100 in cycle 47, 0x001 from cycle 48");
  check(reads(probe(scenario, 58, 0x030), 0x001) && reads(probe(scenario, 59, 0x030), 0x101),
        "DRAINED set at the end of cycle 58");
  check(reads(probe(scenario, 58, 0x014), 0x00) && reads(probe(scenario, 59, 0x014), 0x40),
        "IRQ_STATUS.PLANE_DRAINED set at the same edge");
  check(!bench.history[59].irq && bench.history[59].irq_known && bench.history[60].irq &&
            bench.history[60].irq_known,
        "irq_o high from cycle 60");
  check(reads(probe(scenario, 47, 0x234), 0) && reads(probe(scenario, 48, 0x234), 1),
        "active PLANE_FENCE copied at the end of cycle 47");

  // Window rule: the issue of cycle 40 used plane 0, so its window (49 to 56) accepts plane 0
  // beats, and the window of the issue of cycle 48 (57 to 64) does not
  Bench window;
  scenario(window);
  std::map<int64_t, bool> answers;
  window.hook = [&window, &answers](int64_t now, CycleIn&) {
    if (now == 56 || now == 57) {
      answers[now] = window.model.force_beat(2, 0);
    }
  };
  const int counted = window.apb_op(70, false, 0x910);
  window.run_until(75);
  check(!answers[56] && answers[57], "plane 0 is in use in cycle 56 and out of use from cycle 57");
  check(reads(window.apb[counted], 1), "FENCED_BEATS of output 2, plane 0, counts the beat of cycle 57 only");
}

// Drained bit across fence changes, with every copy at a slot boundary
void test_plane_drain() {
  std::printf("plane drain status\n");

  // Plane 0 to plane 1 in one commit: the bit now refers to plane 1
  const Scenario move = [](Bench& bench) {
    fence_reset(1)(bench);
    commit_at_31(bench, 2);
  };
  check(reads(probe(move, 31, 0x030), 0x101) && reads(probe(move, 32, 0x030), 0x002) &&
            reads(probe(move, 42, 0x030), 0x002) && reads(probe(move, 43, 0x030), 0x102),
        "plane 0 to plane 1: DRAINED clear from the end of 31 to the end of 42");
  check(reads(probe(move, 42, 0x014), 0x00) && reads(probe(move, 43, 0x014), 0x40),
        "plane 0 to plane 1: PLANE_DRAINED set at the end of 42");

  // Removal sets the bit and the status bit at the copy
  const Scenario removal = [](Bench& bench) {
    fence_reset(2)(bench);
    commit_at_31(bench, 0);
  };
  check(reads(probe(removal, 31, 0x030), 0x102) && reads(probe(removal, 32, 0x030), 0x100),
        "removal: fence 0 and DRAINED from cycle 32");
  check(reads(probe(removal, 31, 0x014), 0x00) && reads(probe(removal, 32, 0x014), 0x40),
        "removal: PLANE_DRAINED set at the end of 31");

  // A commit that keeps the fence changes neither, also during a pending drain
  const Scenario keep = [](Bench& bench) {
    fence_reset(1)(bench);
    bench.apb_op(20, true, 0x104, 1);
    bench.apb_op(24, true, 0x008, 1);
  };
  check(reads(probe(keep, 32, 0x030), 0x101) && reads(probe(keep, 45, 0x014), 0x00),
        "commit keeping plane 0 fenced: DRAINED stays set, no PLANE_DRAINED");
  const Scenario keep_pending = [](Bench& bench) {
    bench.reset();
    commit_at_31(bench, 1);
    bench.apb_op(32, true, 0x104, 1);
    bench.apb_op(34, true, 0x008, 1);
  };
  check(reads(probe(keep_pending, 42, 0x030), 0x001) && reads(probe(keep_pending, 43, 0x030), 0x101) &&
            reads(probe(keep_pending, 42, 0x014), 0x00) && reads(probe(keep_pending, 43, 0x014), 0x40),
        "commit at the end of 39 keeping the fence leaves the drain due at the end of 42");

  // A change during a pending drain starts a new one
  const Scenario restart = [](Bench& bench) {
    bench.reset();
    commit_at_31(bench, 1);
    bench.apb_op(32, true, 0x134, 2);
    bench.apb_op(34, true, 0x008, 1);
  };
  check(reads(probe(restart, 40, 0x030), 0x002) && reads(probe(restart, 43, 0x030), 0x002) &&
            reads(probe(restart, 50, 0x030), 0x002) && reads(probe(restart, 51, 0x030), 0x102),
        "plane 0 then plane 1 at the end of 39: DRAINED set at the end of 50, not 42");
  check(reads(probe(restart, 43, 0x014), 0x00) && reads(probe(restart, 50, 0x014), 0x00) &&
            reads(probe(restart, 51, 0x014), 0x40),
        "the abandoned drain sets no PLANE_DRAINED");

  // Removal during a pending drain sets the bit at once and nothing follows at the end of 42
  const Scenario cancel = [](Bench& bench) {
    bench.reset();
    commit_at_31(bench, 1);
    bench.apb_op(32, true, 0x134, 0);
    bench.apb_op(34, true, 0x008, 1);
    bench.apb_op(40, true, 0x014, 0x40);
  };
  check(reads(probe(cancel, 39, 0x030), 0x001) && reads(probe(cancel, 43, 0x030), 0x100),
        "removal at the end of 39 ends the pending drain");
  check(reads(probe(cancel, 38, 0x014), 0x00) && reads(probe(cancel, 44, 0x014), 0x00) &&
            reads(probe(cancel, 52, 0x014), 0x00),
        "PLANE_DRAINED set at the end of 39, cleared at the end of 41 and not set again");
  Bench unclear;
  cancel(unclear);
  const int before_clear = unclear.apb_op(37, false, 0x014);
  unclear.run_until(45);
  check(reads(unclear.apb[before_clear], 0x00) && unclear.history[41].irq == false, "PLANE_DRAINED clear in cycle 37, and no interrupt while it is masked");
}

// The fence after reset comes from plane_fence_i at the end of cycle 0
void test_fence_reset_load() {
  std::printf("plane fence reset load\n");
  check(reads(probe(fence_reset(2), 0, 0x030), 0x100) && reads(probe(fence_reset(2), 0, 0x134), 0),
        "cycle 0 still holds the reset value 0");
  check(reads(probe(fence_reset(2), 1, 0x134), 2) && reads(probe(fence_reset(2), 1, 0x234), 2) &&
            reads(probe(fence_reset(2), 1, 0x030), 0x102),
        "plane_fence_i = 2 loads shadow and active at the end of cycle 0, drained");
  check(reads(probe(fence_reset(2), 30, 0x014), 0), "the load sets no status bit");
  check(reads(probe(fence_reset(3), 1, 0x134), 0) && reads(probe(fence_reset(3), 1, 0x234), 0) &&
            reads(probe(fence_reset(3), 1, 0x030), 0x100),
        "plane_fence_i = 3 loads as 0");

  // The input is ignored after cycle 0, and the value 3 leaves both planes in use
  Bench later;
  later.in.plane_fence = 3;
  later.reset();
  later.hook = [](int64_t now, CycleIn& in) { in.plane_fence = now >= 1 ? 1 : 3; };
  later.send(0, make_cell(0, 1, 520), 16);
  later.send(0, make_cell(0, 1, 521), 24);
  const int fence = later.apb_op(40, false, 0x234);
  later.run_until(60);
  check(later.issue_is(49, 0, xfer(1, 0, 2, 0)) && reads(later.apb[fence], 0),
        "with plane_fence_i = 3 the pair moves on both planes, and a later change of the input is ignored");
}

// A write that would fence both planes is refused and changes nothing
void test_fence_register() {
  std::printf("plane fence register\n");
  Bench bench;
  bench.in.plane_fence = 1;
  bench.reset();
  const int both = bench.apb_op(2, true, 0x134, 3);
  const int after_both = bench.apb_op(4, false, 0x134);
  const int wide = bench.apb_op(6, true, 0x134, 7);
  const int other_byte = bench.apb_op(8, true, 0x134, 0x0303, 0x2);
  const int after_byte = bench.apb_op(10, false, 0x134);
  const int plane1 = bench.apb_op(12, true, 0x134, 0x6);
  const int after_plane1 = bench.apb_op(14, false, 0x134);
  const int then_both = bench.apb_op(16, true, 0x134, 1, 0x1);
  const int status_write = bench.apb_op(18, true, 0x030, 0);
  const int active_write = bench.apb_op(20, true, 0x234, 0);
  const int commit = bench.apb_op(22, true, 0x008, 1);
  const int active = bench.apb_op(26, false, 0x234);
  const int beyond = bench.apb_op(28, false, 0x14C);
  bench.run_until(40);
  check(bench.apb[both].error && reads(bench.apb[after_both], 1), "write of 3 refused with pslverr, shadow stays 1");
  check(bench.apb[wide].error, "write of 7 makes the field 3 and is refused");
  check(!bench.apb[other_byte].error && reads(bench.apb[after_byte], 1),
        "write to byte 1 only leaves the field at 1 and is accepted");
  check(!bench.apb[plane1].error && reads(bench.apb[after_plane1], 2), "write of 6 sets plane 1, bit 2 ignored");
  check(!bench.apb[then_both].error, "write of 1 over 2 makes 1, not 3, and is accepted");
  check(bench.apb[status_write].error && bench.apb[active_write].error,
        "PLANE_STATUS and the active copy are read-only");
  check(!bench.apb[commit].error && reads(bench.apb[active], 1), "commit copies the last accepted value");
  check(bench.apb[beyond].error, "0x14C, past the last wait threshold, is unmapped");
}

// Multicast issues carry the plane in use, whatever bank the head is in
void test_fenced_mcast() {
  std::printf("multicast with a plane fenced\n");
  Bench bench;
  bench.in.plane_fence = 2;
  bench.reset();
  const Cell first = make_mcast(0, 0x08, 530);
  const Cell second = make_mcast(0, 0x08, 531);
  bench.send(2, first, 16);
  bench.send(2, second, 24);
  bench.run_until(100);
  check(bench.mcast_is(49, 2, McastXfer{true, 0, 0, 0, true, 0x08, 0x08}), "bank 0 cell on plane 0");
  check(bench.mcast_is(57, 2, McastXfer{true, 0, 1, 0, true, 0x08, 0x08}),
        "bank 1 cell on plane 0, one cell per issue as before");
  check(bench.departures(3) == std::vector<uint64_t>{73, 81}, "copies leave in cycles 73 and 81");

  Bench both;
  both.reset();
  both.send(2, first, 16);
  both.send(2, second, 24);
  both.run_until(60);
  check(both.mcast_is(57, 2, McastXfer{true, 0, 1, 1, true, 0x08, 0x08}), "without a fence the bank 1 cell crosses plane 1");
}

// Beats forced onto a plane out of use: counted, flagged and logged as memory 7
void test_forced_beats() {
  std::printf("forced beats on a fenced plane\n");
  std::map<int64_t, std::vector<bool>> answers;
  const Scenario fenced = [&answers](Bench& bench) {
    bench.in.plane_fence = 1;
    bench.reset();
    bench.apb_op(0, true, 0x018, 0x80);
    bench.hook = [&bench, &answers](int64_t now, CycleIn&) {
      if (now == 10) {
        answers[now] = {bench.model.force_beat(3, 1)};
      }
      if (now == 40) {
        answers[now] = {bench.model.force_beat(5, 0), bench.model.force_beat(5, 1)};
      }
    };
  };
  Bench bench;
  fenced(bench);
  const int log_first = bench.apb_op(20, false, 0x020);
  const int status = bench.apb_op(22, false, 0x014);
  const int in_use = bench.apb_op(47, false, 0x92C);
  const int log_both = bench.apb_op(50, false, 0x020);
  const int address = bench.apb_op(52, false, 0x024);
  const int syndrome = bench.apb_op(54, false, 0x028);
  const int drained = bench.apb_op(56, false, 0x030);
  bench.run_until(60);
  check(answers[10] == std::vector<bool>{true}, "cycle 10 lies before the first arrival window, so plane 1 is out of use");
  check(answers[40] == std::vector<bool>{true, false},
        "cycle 40, window of the issue of cycle 24: plane 0 fenced is out of use, plane 1 is in use and not asked");
  check(reads(bench.apb[log_first], 0x10371), "ERR_LOG: valid, UNCORRECTABLE clear, memory 7, port 3, bank 1");
  check(reads(bench.apb[status], 0x80), "IRQ_STATUS.FENCED_BEAT set");
  check(!bench.history[10].irq && bench.history[10].irq_known && bench.history[16].irq && bench.history[16].irq_known,
        "irq_o low in cycle 10 and high by cycle 16");
  check(reads(bench.apb[in_use], 0), "nothing counted for the beat on the plane in use");
  check(reads(bench.apb[log_both], 0x10373) && reads(bench.apb[address], 0) && reads(bench.apb[syndrome], 0),
        "the second beat sets OVERFLOW, address and syndrome 0");
  check(reads(bench.apb[drained], 0x101), "PLANE_STATUS unchanged");

  // The counter holds the beat by the end of the cycle 4 cycles after its arrival
  check(reads(probe(fenced, 10, 0x91C), 0), "FENCED_BEATS[3] plane 1 reads 0 in the arrival cycle");
  const ApbOp window = probe(fenced, 12, 0x91C);
  check(window.ready && !window.error && window.known == 0, "and is unknown from cycle 11 to 14");
  check(reads(probe(fenced, 15, 0x91C), 1) && reads(probe(fenced, 45, 0x928), 1),
        "FENCED_BEATS[3] plane 1 and FENCED_BEATS[5] plane 0 count one beat each");

  // Counted but not logged without ECC_EN
  ModelParams lean;
  lean.ecc_en = false;
  check(reads(probe(fenced, 50, 0x928, lean), 1) && reads(probe(fenced, 50, 0x020, lean), 0) &&
            reads(probe(fenced, 50, 0x014, lean), 0x80),
        "without ECC_EN the beat is counted and flagged, the log reads 0");

  // Blocks of ports at or beyond NUM_PORTS are unmapped
  Bench small(8);
  small.reset();
  const int last = small.apb_op(2, false, 0x900 + 8 * 7 + 4);
  const int outside = small.apb_op(4, false, 0x900 + 8 * 8);
  const int write = small.apb_op(6, true, 0x900, 1);
  small.run_until(10);
  check(reads(small.apb[last], 0) && small.apb[outside].error && small.apb[write].error,
        "FENCED_BEATS of port 7 mapped at 8 ports, port 8 unmapped, writes refused");
}

// Head-of-line wait weight. Every expected value below is worked by hand from the interface
// specification (Bands, Age promotion, Requests, Issue step, Resources that meet and Configuration
// timing) with the slot timing of the cases above: a cell whose first beat is accepted in cycle
// 16 is linked at the end of cycle 25 with stamp 3, the snapshot of slot S reads the state of
// cycle 8S-2, and the engine of slot S is issued in cycle 8S+16 and observed a cycle later.

using StateLog = std::map<int64_t, QueueState>;

// Record one queue's state at the start of every cycle of the run
void watch_queue(Bench& bench, int input, int output, int cls, StateLog& log) {
  auto previous = bench.hook;
  bench.hook = [&bench, &log, previous, input, output, cls](int64_t now, CycleIn& in) {
    if (previous) {
      previous(now, in);
    }
    log[now] = bench.model.queue_state(input, output, cls);
  };
}

// Commit written so that the copy is at the end of cycle 7
void commit_at_7(Bench& bench) { bench.apb_op(6, true, 0x008, 1); }

void test_wait_registers() {
  std::printf("wait weight registers\n");
  Bench bench;
  bench.reset();
  std::vector<int> shadow_reset;
  std::vector<int> active_reset;
  for (int k = 0; k < 5; ++k) {
    shadow_reset.push_back(bench.apb_op(2 * k, false, static_cast<uint16_t>(0x138 + 4 * k)));
    active_reset.push_back(bench.apb_op(10 + 2 * k, false, static_cast<uint16_t>(0x238 + 4 * k)));
  }
  bench.apb_op(20, true, 0x138, 0xFFFFFFFF);
  bench.apb_op(22, true, 0x13C, 0xFFFF);
  bench.apb_op(24, true, 0x140, 0x1234, 0x1);
  bench.apb_op(26, true, 0x144, 0x0200, 0x2);
  const int weight = bench.apb_op(28, false, 0x138);
  const int thresh0 = bench.apb_op(30, false, 0x13C);
  const int thresh1 = bench.apb_op(32, false, 0x140);
  const int thresh2 = bench.apb_op(34, false, 0x144);
  const int before = bench.apb_op(36, false, 0x238);
  bench.apb_op(38, true, 0x008, 1);
  std::vector<int> active;
  for (int k = 0; k < 5; ++k) {
    active.push_back(bench.apb_op(48 + 2 * k, false, static_cast<uint16_t>(0x238 + 4 * k)));
  }
  const int active_write = bench.apb_op(58, true, 0x238, 0);
  const int past_shadow = bench.apb_op(60, false, 0x14C);
  const int past_active = bench.apb_op(62, false, 0x24C);
  bench.run_until(70);
  const std::vector<uint32_t> reset_values = {0, 0, 4, 16, 48};
  bool reset_ok = true;
  for (int k = 0; k < 5; ++k) {
    reset_ok = reset_ok && reads(bench.apb[shadow_reset[k]], reset_values[k]) &&
               reads(bench.apb[active_reset[k]], reset_values[k]);
  }
  check(reset_ok, "WEIGHT 0 and WAIT_THRESH0..3 0, 4, 16, 48 in the shadow and active copies after reset");
  check(reads(bench.apb[weight], 1) && reads(bench.apb[thresh0], 0x3FF), "writes keep bit 0 of WEIGHT and bits 9:0 of a threshold");
  check(reads(bench.apb[thresh1], 0x34), "byte 0 written alone replaces the low byte of 4: 0x34");
  check(reads(bench.apb[thresh2], 0x210), "byte 1 written alone over 16 gives 0x210");
  check(reads(bench.apb[before], 0), "the active WEIGHT holds 0 before the commit");
  const std::vector<uint32_t> committed = {1, 0x3FF, 0x34, 0x210, 48};
  bool active_ok = true;
  for (int k = 0; k < 5; ++k) {
    active_ok = active_ok && reads(bench.apb[active[k]], committed[k]);
  }
  check(active_ok, "the commit copies the shadow values unchanged, a wait threshold of 0x3FF included");
  check(bench.apb[active_write].error && bench.apb[past_shadow].error && bench.apb[past_active].error,
        "the active copy is read-only, 0x14C and 0x24C are unmapped");

  // A reset returns every copy to its reset value
  bench.reset();
  bench.apb.clear();
  bench.history.clear();
  std::vector<int> again;
  for (int k = 0; k < 5; ++k) {
    again.push_back(bench.apb_op(2 * k, false, static_cast<uint16_t>(0x238 + 4 * k)));
    again.push_back(bench.apb_op(10 + 2 * k, false, static_cast<uint16_t>(0x138 + 4 * k)));
  }
  bench.run_until(22);
  bool cleared = true;
  for (int k = 0; k < 5; ++k) {
    cleared = cleared && reads(bench.apb[again[2 * k]], reset_values[k]) && reads(bench.apb[again[2 * k + 1]], reset_values[k]);
  }
  check(cleared, "after a second reset both copies read their reset values again");
}

// An enqueue to an empty queue stores wbandof(0), and one to a queue with a cell changes nothing
void test_wait_enqueue() {
  std::printf("wait weight enqueue\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x138, 1);
  bench.apb_op(2, true, 0x100, 4);
  bench.apb_op(4, true, 0x140, 1);
  commit_at_7(bench);
  bench.send(0, make_cell(0, 1, 600), 16);
  bench.send(0, make_cell(0, 1, 601), 24);
  StateLog log;
  watch_queue(bench, 0, 1, 0, log);
  bench.run_until(40);
  check(log[25].cocc == 0 && log[26].cocc == 1 && log[26].stamp == 3, "the first cell is linked at the end of cycle 25 with stamp 3");
  check(log[26].sband == 1 && log[26].band == 1, "WT = (0, 1, 16, 48): the enqueue stores wbandof(0) = 1");
  check(log[33].sband == 2, "the sweep of slot 4 in cycle 32 stores wbandof(1) = 2");
  check(log[34].cocc == 2 && log[34].sband == 2 && log[34].stamp == 3,
        "the second enqueue, to a queue holding a cell, keeps the band 2 and the stamp 3");

  // A lone cell is first requested when its band reaches 1: WT0 = 0, 1, 2 give issues in cycles
  // 48, 56 and 64, and departures 25 cycles after each
  const std::array<int64_t, 3> issue_cycle = {48, 56, 64};
  for (int wt0 = 0; wt0 < 3; ++wt0) {
    Bench lone;
    lone.reset();
    lone.apb_op(0, true, 0x138, 1);
    lone.apb_op(2, true, 0x13C, static_cast<uint32_t>(wt0));
    commit_at_7(lone);
    lone.send(0, make_cell(0, 1, 610 + wt0), 16);
    lone.run_until(100);
    const int64_t y = issue_cycle[wt0];
    const std::string tag = "WT0 = " + std::to_string(wt0) + ": ";
    check(lone.issue_is(y - 7, 0, Xfer{}) && lone.issue_is(y + 1, 0, xfer(1, 0, 1, 0)),
          tag + "nothing issued in cycle " + std::to_string(y - 8) + ", the cell issued in cycle " + std::to_string(y));
    check(lone.departures(1) == std::vector<uint64_t>{static_cast<uint64_t>(y + 25)}, tag + "departs 25 cycles after its issue");
  }
}

// A paused class 2 cell with stamp 3 and WT = (2, 5, 9, 14): the sweep of slot X in cycle 8X+2
// stores wbandof(X - 3), seen from cycle 8X+3
void test_wait_sweep_edges() {
  std::printf("wait weight sweep at the threshold edges\n");
  Bench bench;
  bench.reset();
  bench.apb_op(0, true, 0x138, 1);
  bench.apb_op(2, true, 0x100, 4);
  bench.apb_op(4, true, 0x13C, 2);
  bench.apb_op(8, true, 0x140, 5);
  bench.apb_op(10, true, 0x144, 9);
  bench.apb_op(12, true, 0x148, 14);
  bench.apb_op(14, true, 0x128, 1023);
  bench.apb_op(16, true, 0x008, 1);
  bench.send(0, make_cell(2, 1, 620), 16);
  bench.hook = [](int64_t, CycleIn& in) { in.port[1].egress_xoff = 0xF; };
  StateLog log;
  watch_queue(bench, 0, 1, 2, log);
  bench.run_until(160);
  check(log[26].sband == 0 && log[26].band == 0, "the enqueue stores wbandof(0) = 0 below WT0 = 2");
  struct Edge {
    int64_t slot;
    int below;
    int at;
    const char* name;
  };
  const std::array<Edge, 4> edges = {Edge{5, 0, 1, "wait 2 reaches WT0: band 0 to 1 at the end of cycle 42"},
                                     Edge{8, 1, 2, "wait 5 reaches WT1: band 1 to 2 at the end of cycle 66"},
                                     Edge{12, 2, 3, "wait 9 reaches WT2: band 2 to 3 at the end of cycle 98"},
                                     Edge{17, 3, 4, "wait 14 reaches WT3: band 3 to 4 at the end of cycle 138"}};
  for (const Edge& edge : edges) {
    const int64_t sweep = 8 * edge.slot + 2;
    check(log[sweep].sband == edge.below && log[sweep + 1].sband == edge.at && log[sweep + 1].band == edge.at,
          edge.name);
  }
  check(log[8 * 16 + 3].sband == 3 && log[8 * 11 + 3].sband == 2 && log[8 * 7 + 3].sband == 1,
        "waits 13, 8 and 4, one slot below each edge, read bands 3, 2 and 1");
  check(bench.issue_is(153, 0, Xfer{}) && !log[159].promoted, "the paused queue is never issued nor promoted");
}

// A queue emptied by the issue of phase 0 has band 0 from the next cycle on under either weight,
// though the sweep of class 0 in the same cycle stores the band of the stamp before the issue
void test_wait_emptied() {
  std::printf("queue emptied by the phase-0 issue\n");
  for (int weight = 0; weight < 2; ++weight) {
    Bench bench;
    bench.reset();
    bench.apb_op(0, true, 0x138, static_cast<uint32_t>(weight));
    commit_at_7(bench);
    bench.send(0, make_cell(0, 1, 630), 16);
    StateLog log;
    watch_queue(bench, 0, 1, 0, log);
    bench.run_until(90);
    const std::string tag = weight ? "wait: " : "occupancy: ";
    check(bench.issue_is(49, 0, xfer(1, 0, 1, 0)), tag + "the lone cell is issued in cycle 48");
    check(log[48].band == 1 && log[49].cocc == 0 && log[49].band == 0 && log[49].band2 == 0,
          tag + "band 1 in cycle 48, band 0 from cycle 49");
    check(log[49].sband == 1, tag + "the sweep of cycle 48 stores band 1 from the state before the issue");
    if (weight == 0) {
      check(log[50].sband == 0, tag + "the refresh of phase 1 stores bandof(0) = 0");
    } else {
      check(log[50].sband == 1 && log[56].band == 0, tag + "the stored band stays 1, the band stays 0");
    }
    check(bench.issue_is(57, 0, Xfer{}) && bench.issue_is(65, 0, Xfer{}) && bench.issue_is(73, 0, Xfer{}),
          tag + "the snapshot of slot 7 (cycle 54) requests nothing, so no match follows");
  }

  // A flush in cycle 40 meets the sweep of class 0 and wins: stored band 0
  Bench flush;
  flush.reset();
  flush.apb_op(0, true, 0x138, 1);
  commit_at_7(flush);
  flush.send(0, make_cell(0, 1, 631), 16);
  StateLog log;
  watch_queue(flush, 0, 1, 0, log);
  flush.run_until(39);
  check(flush.model.start_flush(0), "flush of input 0 requested for cycle 40");
  flush.run_until(45);
  check(log[40].sband == 1 && log[41].sband == 0 && log[41].cocc == 0, "the flush of cycle 40 leaves cocc 0 and sband 0");
}

// Cells A and B (stamps 3 and 4) and C (stamp 10) in one queue, WT0 = 8 with one threshold. The
// engine of slot 12 moves A and B in cycle 112, and the engine of slot 13 holds the pair by its
// second band (cocc 3, band 1). The sweep of slot 14 reads the stamp of A, because the stamp of
// C is loaded at the end of cycle 115, so the issue of cycle 120 finds band 1 and moves C.
void test_wait_new_head() {
  std::printf("new head keeps the band of the old stamp\n");
  for (int cls : {0, 3}) {
    const std::string tag = "class " + std::to_string(cls) + ": ";
    const Scenario scenario = [cls](Bench& bench) {
      bench.reset();
      bench.apb_op(0, true, 0x138, 1);
      bench.apb_op(2, true, 0x100, 1);
      bench.apb_op(4, true, 0x13C, 8);
      commit_at_7(bench);
      bench.send(0, make_cell(cls, 1, 640), 16);
      bench.send(0, make_cell(cls, 1, 641), 24);
      bench.send(0, make_cell(cls, 1, 642), 72);
    };
    Bench bench;
    scenario(bench);
    StateLog log;
    watch_queue(bench, 0, 1, cls, log);
    bench.run_until(160);
    check(bench.issue_is(105, 0, Xfer{}) && bench.issue_is(113, 0, xfer(1, cls, 2, 0)),
          tag + "first requested by the snapshot of slot 12, A and B issued in cycle 112");
    check(log[115].stamp == 3 && log[116].stamp == 10, tag + "the stamp of C is loaded at the end of cycle 115");
    check(log[116].sband == 1 && log[120].sband == 1, tag + "the sweep of slot 14 stored wbandof(14 - 3) = 1");
    check(bench.issue_is(121, 0, xfer(1, cls, 1, 0)), tag + "the issue of cycle 120 reads band 1 and moves C from bank 0");
    check(bench.issue_is(129, 0, Xfer{true, 1, 0, 0, 0, 0}), tag + "the engine of slot 14 finds the queue drained in cycle 128");
    check(bench.issue_is(137, 0, Xfer{}), tag + "the engine of slot 15 passes the pair over on its second band 0");
    check(bench.departures(1) == std::vector<uint64_t>{137, 145, 153}, tag + "A, B and C depart in cycles 137, 145 and 153");

    // Paused from cycle 93, PD is high from 102, so A and B still move in 112 and C stays. The sweep
    // of slot 15 reads its own stamp 10, so the band falls to wbandof(5) = 0, and returns to 1 at
    // wait 8 in slot 18
    Bench paused;
    scenario(paused);
    paused.hook = [](int64_t now, CycleIn& in) { in.port[1].egress_xoff = now >= 93 ? 0xF : 0; };
    StateLog held;
    watch_queue(paused, 0, 1, cls, held);
    paused.run_until(160);
    const int64_t sweep15 = 120 + cls;
    const int64_t sweep18 = 144 + cls;
    check(paused.issue_is(113, 0, xfer(1, cls, 2, 0)) && paused.issue_is(121, 0, Xfer{}),
          tag + "A and B move in 112, the pause held at the snapshot in 102 leaves the issue of 120 unmatched");
    check(held[sweep15].sband == 1 && held[sweep15 + 1].sband == 0,
          tag + "the old stamp's band 1 holds until the sweep of slot 15 in cycle " + std::to_string(sweep15));
    check(held[sweep18].sband == 0 && held[sweep18 + 1].sband == 1 && held[sweep18 + 1].cocc == 1,
          tag + "C reaches wait 8 in slot 18 and band 1 again");
  }
}

// A weight switch committed at the end of cycle 47 with a pair issued in cycle 48. Cells A and
// B of queue (0, 1, 0) are linked at the ends of cycles 25 and 33.
void test_wait_commit() {
  std::printf("weight switch at a commit\n");

  // Occupancy to wait, with high wait thresholds and new occupancy thresholds (3, 4) in the same
  // commit. The issue reads the stored band, bandof(2) = 2 under the old thresholds (1, 2).
  Bench to_wait;
  to_wait.reset();
  to_wait.apb_op(20, true, 0x13C, 100);
  to_wait.apb_op(22, true, 0x140, 200);
  to_wait.apb_op(24, true, 0x104, 3);
  to_wait.apb_op(26, true, 0x108, 4);
  to_wait.apb_op(28, true, 0x138, 1);
  to_wait.apb_op(40, true, 0x008, 1);
  const int old_weight = to_wait.apb_op(44, false, 0x238);
  const int new_weight = to_wait.apb_op(48, false, 0x238);
  to_wait.send(0, make_cell(0, 1, 650), 16);
  to_wait.send(0, make_cell(0, 1, 651), 24);
  StateLog log;
  watch_queue(to_wait, 0, 1, 0, log);
  to_wait.run_until(100);
  check(reads(to_wait.apb[old_weight], 0) && reads(to_wait.apb[new_weight], 1), "active WEIGHT copied at the end of cycle 47");
  check(log[48].sband == 2 && log[48].band == 2, "in cycle 48 the stored band is the occupancy band 2 of the old thresholds");
  check(to_wait.issue_is(49, 0, xfer(1, 0, 2, 0)), "the issue of cycle 48 reads it and moves the pair");
  check(to_wait.departures(1) == std::vector<uint64_t>{73, 81}, "the pair departs in cycles 73 and 81");

  // Wait to occupancy, with occupancy thresholds (3, 4) and an age limit of 10 in the same commit.
  // The issue computes bandof(2) = 0 with the new thresholds and moves nothing; the queue is
  // promoted by the sweep of slot 13 and the engine of slot 14 issues it in cycle 128.
  Bench to_occupancy;
  to_occupancy.reset();
  to_occupancy.apb_op(0, true, 0x138, 1);
  to_occupancy.apb_op(2, true, 0x008, 1);
  to_occupancy.apb_op(20, true, 0x104, 3);
  to_occupancy.apb_op(22, true, 0x108, 4);
  to_occupancy.apb_op(24, true, 0x138, 0);
  to_occupancy.apb_op(26, true, 0x128, 10);
  to_occupancy.apb_op(40, true, 0x008, 1);
  to_occupancy.send(0, make_cell(0, 1, 652), 16);
  to_occupancy.send(0, make_cell(0, 1, 653), 24);
  StateLog back;
  watch_queue(to_occupancy, 0, 1, 0, back);
  to_occupancy.run_until(170);
  check(back[47].sband == 1 && back[48].band == 0, "the stored wait band is 1 and the occupancy band of cycle 48 is 0");
  check(to_occupancy.issue_is(49, 0, Xfer{true, 1, 0, 0, 0, 0}), "the issue of cycle 48 matched under wait moves nothing");
  bool quiet = true;
  for (int64_t observed = 57; observed <= 121; observed += 8) {
    quiet = quiet && to_occupancy.issue_is(observed, 0, Xfer{});
  }
  check(quiet, "slots 5 and 6 pass the pair on band2 0, slots 7 to 13 see band 0");
  check(!back[104].promoted && back[105].promoted, "promoted at wait 10 by the sweep of cycle 104");
  check(to_occupancy.issue_is(129, 0, xfer(1, 0, 2, 0)), "the engine of slot 14 moves the pair in cycle 128");
  check(to_occupancy.departures(1) == std::vector<uint64_t>{153, 161}, "the pair departs in cycles 153 and 161");
}

// The second band under wait is 0 when the drain of a pair empties the queue and the stored band
// otherwise. WT0 = 1 with one threshold, cells linked at the ends of cycles 25, 33 and 41.
void test_wait_band2() {
  std::printf("wait weight second band\n");

  // K = 2 and three cells: band2 = 1 at cocc 3, so the engine of slot 6 matches the pair that
  // slot 5 holds, and its issue moves C, the band of the old stamp still stored
  const Scenario three = [](Bench& bench) {
    bench.reset();
    bench.apb_op(0, true, 0x138, 1);
    bench.apb_op(2, true, 0x100, 1);
    bench.apb_op(4, true, 0x13C, 1);
    commit_at_7(bench);
    bench.send(0, make_cell(0, 1, 660), 16);
    bench.send(0, make_cell(0, 1, 661), 24);
  };
  Bench bench;
  three(bench);
  bench.send(0, make_cell(0, 1, 662), 32);
  StateLog log;
  watch_queue(bench, 0, 1, 0, log);
  bench.run_until(110);
  check(log[38].cocc == 2 && log[38].band == 1 && log[38].band2 == 0, "K = 2, cocc 2: band 1, band2 0");
  check(log[46].cocc == 3 && log[46].band2 == 1, "K = 2, cocc 3: band2 is the stored band 1");
  check(bench.issue_is(49, 0, Xfer{}) && bench.issue_is(57, 0, xfer(1, 0, 2, 0)), "A and B issued in cycle 56");
  check(bench.issue_is(65, 0, xfer(1, 0, 1, 0)), "the engine of slot 6 matches on band2 1 and moves C in cycle 64");
  check(bench.issue_is(73, 0, Xfer{true, 1, 0, 0, 0, 0}) && bench.issue_is(81, 0, Xfer{}),
        "slot 7 matches on band2 and finds the queue drained, slot 8 passes the pair over");
  check(bench.departures(1) == std::vector<uint64_t>{81, 89, 97}, "departures in cycles 81, 89 and 97");

  // K = 2 and two cells: band2 = 0 and the engine of slot 6 passes the pair over
  Bench two;
  three(two);
  two.run_until(70);
  check(two.issue_is(57, 0, xfer(1, 0, 2, 0)) && two.issue_is(65, 0, Xfer{}), "two cells: the engine of slot 6 passes the pair over");

  // K = 1 with plane 1 fenced: band2 = 1 at cocc 2 and 0 at cocc 1
  Bench fenced;
  fenced.in.plane_fence = 2;
  three(fenced);
  StateLog single;
  watch_queue(fenced, 0, 1, 0, single);
  fenced.run_until(110);
  check(single[46].cocc == 2 && single[46].band2 == 1, "K = 1, cocc 2: band2 is the stored band 1");
  check(single[62].cocc == 1 && single[62].band == 1 && single[62].band2 == 0, "K = 1, cocc 1: band2 0");
  check(fenced.issue_is(57, 0, fenced_xfer(1, 0, 1, 0, 0)) && fenced.issue_is(65, 0, fenced_xfer(1, 0, 1, 1, 0)),
        "one cell per issue in cycles 56 and 64, the second matched on band2 by the engine of slot 6");
  check(fenced.issue_is(73, 0, Xfer{true, 1, 0, 0, 0, 0}) && fenced.issue_is(81, 0, Xfer{}),
        "slot 7 finds the queue drained, slot 8 passes the pair over on band2 0");
  check(fenced.departures(1) == std::vector<uint64_t>{81, 89}, "departures in cycles 81 and 89");
}

// The wait is read modulo 1024 slots. A paused cell with stamp 3 at 4 ports, WT = (0, 5, 1000,
// 1023) and an age limit of 1023: the sweep of slot X in cycle 8X stores wbandof((X - 3) mod 1024)
void test_wait_wrap() {
  std::printf("wait modulo 1024 slots\n");
  Bench bench(4);
  bench.reset();
  bench.apb_op(0, true, 0x138, 1);
  bench.apb_op(2, true, 0x100, 4);
  bench.apb_op(4, true, 0x140, 5);
  bench.apb_op(6, true, 0x144, 1000);
  bench.apb_op(8, true, 0x148, 1023);
  bench.apb_op(10, true, 0x128, 1023);
  bench.apb_op(12, true, 0x008, 1);
  bench.send(0, make_cell(0, 1, 670), 16);
  bench.hook = [](int64_t, CycleIn& in) { in.port[1].egress_xoff = 0xF; };
  StateLog log;
  watch_queue(bench, 0, 1, 0, log);
  bench.run_until(8 * 1032 + 2);
  const auto after = [&log](int64_t slot) { return log[8 * slot + 1]; };
  check(after(1002).sband == 2 && after(1003).sband == 3, "wait 999 reads band 2, wait 1000 band 3");
  check(after(1025).sband == 3 && !after(1025).promoted, "wait 1022: band 3, not promoted");
  check(after(1026).sband == 4 && after(1026).promoted && after(1026).band == 5, "wait 1023: band 4 and promoted");
  check(after(1027).sband == 1 && after(1027).promoted && after(1027).band == 5,
        "slot 1027: the wait wraps to 0, stored band 1, the promoted bit holds band 5");
  check(after(1032).sband == 2 && after(1032).band == 5, "slot 1032: wait 5 reads band 2");
}

// Under wait the older head wins the class choice. Class 1 cell A (stamp 3) and class 2 cell B
// (stamp 7) at pair (0, 1), paused until the snapshot of slot 10, WT = (0, 6): A has band 2 and B
// band 1 at that snapshot and at the issue of cycle 96. Under occupancy both have band 1 and the
// higher class goes first.
void test_wait_class_choice() {
  std::printf("class choice by wait\n");
  for (int weight = 0; weight < 2; ++weight) {
    Bench bench;
    bench.reset();
    bench.apb_op(0, true, 0x138, static_cast<uint32_t>(weight));
    bench.apb_op(2, true, 0x140, 6);
    commit_at_7(bench);
    bench.send(0, make_cell(1, 1, 680), 16);
    bench.send(0, make_cell(2, 1, 681), 48);
    bench.hook = [](int64_t now, CycleIn& in) { in.port[1].egress_xoff = now < 70 ? 0xF : 0; };
    bench.run_until(110);
    const int first = weight ? 1 : 2;
    const std::string tag = weight ? "wait: " : "occupancy: ";
    check(bench.issue_is(89, 0, Xfer{}) && bench.issue_is(97, 0, xfer(1, first, 1, 0)),
          tag + "the issue of cycle 96 chooses class " + std::to_string(first));
    check(bench.issue_is(105, 0, xfer(1, 3 - first, 1, 0)), tag + "the engine of slot 11 moves the other class in cycle 104");
  }
}
}  // namespace

// Port disable

bool ready_in(const Bench& bench, int64_t cycle, int port) { return bench.history.at(cycle).port[port].s_tready; }
uint8_t xoff_in(const Bench& bench, int64_t cycle, int port) { return bench.history.at(cycle).port[port].ingress_xoff; }

// Ready of a port in every cycle of [first, last]
bool ready_from_to(const Bench& bench, int port, int64_t first, int64_t last, bool ready) {
  for (int64_t cycle = first; cycle <= last; ++cycle) {
    if (ready_in(bench, cycle, port) != ready) {
      return false;
    }
  }
  return true;
}

// The input stops at its next cell boundary and starts again two cycles after the clear
void test_disable_input() {
  std::printf("port disable at the input\n");

  // Idle input: stopped from a+2, back from b+2
  Bench idle(8);
  idle.reset();
  idle.apb_op(9, true, kRegPortDisable, 0x04);
  idle.apb_op(29, true, kRegPortDisable, 0);
  idle.run_until(40);
  check(ready_in(idle, 11, 2) && xoff_in(idle, 11, 2) == 0 && !ready_in(idle, 12, 2) && xoff_in(idle, 12, 2) == 0xF,
        "idle input: ready in a+1, stopped with every class paused from a+2");
  check(ready_from_to(idle, 2, 12, 31, false) && ready_in(idle, 32, 2) && xoff_in(idle, 32, 2) == 0,
        "cleared with access in b: stopped in b+1, ready from b+2");
  check(ready_from_to(idle, 3, 0, 40, true), "other inputs stay ready");

  // Cell in progress with a gap in tvalid, and the next cell waiting
  Bench gaps(8);
  gaps.reset();
  gaps.apb_op(9, true, kRegPortDisable, 0x08);
  const Cell first = make_cell(1, 5, 80);
  for (int k = 0; k < 8; ++k) {
    const int64_t when = 11 + k + (k >= 3 ? 2 : 0);
    gaps.beats[3][when] = {first[k], k == 7};
  }
  gaps.send(3, make_cell(1, 5, 81), 21);
  gaps.run_until(100);
  check(ready_from_to(gaps, 3, 11, 20, true) && !ready_in(gaps, 21, 3) && xoff_in(gaps, 21, 3) == 0xF,
        "cell started in a+1 completes through a gap, input stopped from t+1");
  check(gaps.count(CellEvent::Kind::kAccepted) == 1 && gaps.departures(5).size() == 1,
        "the cell in progress is delivered and the next is not taken");

  // Beat 7 without tlast: stopped only after the beat with tlast that ends the discard
  Bench discard(8);
  discard.reset();
  discard.apb_op(9, true, kRegPortDisable, 0x10);
  discard.send(4, make_cell(0, 2, 82), 8, 7, false);
  discard.beats[4][16] = {Beat{}, false};
  discard.beats[4][17] = {Beat{}, true};
  discard.run_until(40);
  check(ready_from_to(discard, 4, 8, 17, true) && !ready_in(discard, 18, 4),
        "discard after a missing tlast keeps the input in a cell until its tlast");
  check(discard.model.stat_count(4, kStatFramingDrop) == 1, "the framing drop is counted");

  // Bit cleared with b+1 <= t: the input is never stopped
  Bench brief(8);
  brief.reset();
  brief.apb_op(9, true, kRegPortDisable, 0x40);
  brief.apb_op(16, true, kRegPortDisable, 0);
  brief.send(6, make_cell(2, 1, 83), 11);
  brief.run_until(40);
  check(ready_from_to(brief, 6, 0, 40, true) && xoff_in(brief, 20, 6) == 0,
        "a bit cleared before the cell in progress ends never stops the input");

  // A cell that ends in the cycle after the clear write still stops the input for one cycle
  Bench edge(8);
  edge.reset();
  edge.apb_op(9, true, kRegPortDisable, 0x40);
  edge.apb_op(17, true, kRegPortDisable, 0);
  edge.send(6, make_cell(2, 1, 84), 11);
  edge.run_until(40);
  check(ready_from_to(edge, 6, 0, 18, true) && !ready_in(edge, 19, 6) && ready_in(edge, 20, 6),
        "bit 1 in the cycle of the terminating beat stops the input until the clear reaches the flag");
}

// Outputs disabled at the header check: destination drops and removed copies
void test_disable_output() {
  std::printf("port disable at the output\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(19, true, kRegPortDisable, 0x20);
  const Cell old_value = make_cell(0, 5, 90);
  bench.send(0, old_value, 20);
  bench.send(1, make_cell(0, 5, 91), 21);
  const Cell partial = make_mcast(1, 0x28, 92);
  bench.send(2, partial, 21);
  bench.send(3, make_mcast(1, 0x20, 93), 21);
  Cell bad_crc = make_mcast(2, 0x28, 94);
  bad_crc[0][9] ^= 4;
  bench.send(4, bad_crc, 21);
  const int before = bench.apb_op(28, false, kRegDisabledDrop + 4 * 2);
  const int after = bench.apb_op(30, false, kRegDisabledDrop + 4 * 2);
  const int dest1 = bench.apb_op(32, false, 0x400 + 0x20 * 1 + 4);
  const int dest3 = bench.apb_op(34, false, 0x400 + 0x20 * 3 + 4);
  const int none = bench.apb_op(36, false, kRegDisabledDrop + 4 * 3);
  const int crc = bench.apb_op(38, false, kRegDisabledDrop + 4 * 4);
  bench.apb_op(40, true, kRegStatPort, 2);
  const int window = bench.apb_op(42, false, stat_low_address(stat_index(kStatDisabledCopy, 1)));
  const int high = bench.apb_op(50, false, stat_low_address(stat_index(kStatDisabledCopy, 1)) + 4);
  bench.run_until(120);

  const CellEvent* accepted = nullptr;
  const CellEvent* unicast = nullptr;
  const CellEvent* whole = nullptr;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kAccepted && event.input == 2) accepted = &event;
    if (event.kind == CellEvent::Kind::kDropped && event.input == 1) unicast = &event;
    if (event.kind == CellEvent::Kind::kDropped && event.input == 3) whole = &event;
  }
  check(bench.departures(5).size() == 1 && bench.egress_matches(5, bench.departures(5)[0], old_value),
        "a cell whose beat 0 is in the write's access cycle keeps the old value and is delivered");
  check(unicast && unicast->drop == Drop::kDest && unicast->removed == 0x20 && unicast->cycle == 29,
        "a unicast cell for a disabled output is a destination drop");
  check(accepted && accepted->dest_map == 0x28 && accepted->removed == 0x20, "multicast accepted with output 5 removed");
  check(bench.departures(3).size() == 1 && bench.egress_matches(3, bench.departures(3)[0], partial),
        "its copy to output 3 leaves unchanged, bitmap included");
  check(whole && whole->drop == Drop::kDest && whole->removed == 0x20,
        "a multicast cell whose every output is disabled is a destination drop");
  check(bench.apb[before].rdata == 0 && bench.apb[after].rdata == 1,
        "DISABLED_DROP counts the copy at the end of the cycle after the terminating beat");
  check(bench.apb[dest1].rdata == 1 && bench.apb[dest3].rdata == 1 && bench.apb[none].rdata == 0,
        "destination drops counted, no copy drop for a cell dropped whole");
  check(bench.apb[crc].rdata == 0 && bench.model.stat_count(4, kStatCrcDrop) == 1,
        "a CRC-failed multicast cell counts as a CRC drop and no copy");
  check(bench.apb[window].done == 49 && bench.apb[window].rdata == 1 && bench.apb[high].rdata == 0,
        "counter 33 read through the second window with six wait states");
  check(bench.model.stat_count(2, stat_index(kStatDisabledCopy, 1)) == 1 &&
            bench.model.stat_count(2, stat_index(kStatEnqueued, 1)) == 1,
        "the cell is enqueued once and its removed copy counted once");
}

// A port disabled in both directions keeps its own cells apart by beat 0
void test_disable_own_traffic() {
  std::printf("port disable of both directions\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(19, true, kRegPortDisable, 0x40);
  const Cell before = make_cell(3, 6, 95);
  bench.send(6, before, 13);
  bench.send(6, make_cell(3, 6, 96), 21);
  bench.send(6, make_mcast(3, 0x42, 97), 29);
  bench.apb_op(40, true, kRegPortDisable, 0);
  const int drops = bench.apb_op(50, false, kRegDisabledDrop + 4 * 6);
  bench.run_until(140);
  check(bench.departures(6).size() == 1 && bench.egress_matches(6, bench.departures(6)[0], before),
        "the cell started before the write reaches output 6");
  check(bench.model.stat_count(6, stat_index(kStatDestinationDrop, 3)) == 1,
        "the cell started in a+1 is a destination drop");
  check(ready_from_to(bench, 6, 29, 42, false) && ready_in(bench, 43, 6),
        "the input stops after that cell and the waiting cell is not taken");
  check(bench.count(CellEvent::Kind::kAccepted) == 1 && bench.apb[drops].rdata == 0, "nothing else is accepted or counted");
}

// PORT_DISABLE and DISABLED_DROP in the register map
void test_disable_registers() {
  std::printf("port disable registers\n");
  Bench bench(8);
  bench.reset();
  const int reset = bench.apb_op(0, false, kRegPortDisable);
  bench.apb_op(2, true, kRegPortDisable, 0xFFFFFFFF);
  const int masked = bench.apb_op(4, false, kRegPortDisable);
  bench.apb_op(6, true, kRegPortDisable, 0x00000000, 0xE);
  const int strobe = bench.apb_op(8, false, kRegPortDisable);
  const int read_only = bench.apb_op(10, true, kRegDisabledDrop, 1);
  const int last = bench.apb_op(12, false, kRegDisabledDrop + 4 * 7);
  const int beyond = bench.apb_op(14, false, kRegDisabledDrop + 4 * 8);
  const int upper = bench.apb_op(16, false, 0xA18);
  const int past = bench.apb_op(30, false, 0xA20);
  const int gap = bench.apb_op(32, false, 0x050);
  bench.apb_op(34, true, kRegPortDisable, 0);
  bench.run_until(40);
  check(bench.apb[reset].rdata == 0 && !bench.apb[reset].error, "PORT_DISABLE resets to 0");
  check(bench.apb[masked].rdata == 0xFF && bench.apb[strobe].rdata == 0xFF, "bits at NUM_PORTS and up read 0, strobes");
  check(bench.apb[read_only].error && !bench.apb[last].error && bench.apb[beyond].error,
        "DISABLED_DROP is read-only and mapped for ports below NUM_PORTS");
  check(!bench.apb[upper].error && bench.apb[upper].done == 23 && bench.apb[past].error && bench.apb[past].done == 31,
        "second window holds counters 32 to 35 only");
  check(bench.apb[gap].error, "the word after PORT_OUT_DRAINED is unmapped");

  ModelParams lean;
  lean.num_ports = 8;
  lean.mcast_en = false;
  lean.stats_en = false;
  lean.ecc_en = false;
  Bench small(lean);
  small.reset();
  small.apb_op(0, true, kRegPortDisable, 0x01);
  const int value = small.apb_op(2, false, kRegPortDisable);
  const int drop = small.apb_op(4, false, kRegDisabledDrop);
  const int window = small.apb_op(6, false, 0xA00);
  small.run_until(10);
  check(small.apb[value].rdata == 1 && !small.apb[drop].error && small.apb[window].error,
        "the lean build has PORT_DISABLE and DISABLED_DROP and no second window");
}

// PORT_DISCARD, the drained registers and the PORT_DRAINED bit in the register map
void test_discard_registers() {
  std::printf("port discard and drain registers\n");
  Bench bench(8);
  bench.reset();
  const int reset = bench.apb_op(0, false, kRegPortDiscard);
  bench.apb_op(2, true, kRegPortDiscard, 0xFFFFFFFF);
  const int masked = bench.apb_op(4, false, kRegPortDiscard);
  bench.apb_op(6, true, kRegPortDiscard, 0x00000000, 0xE);
  const int strobe = bench.apb_op(8, false, kRegPortDiscard);
  const int in_write = bench.apb_op(10, true, kRegPortInDrained, 1);
  const int out_write = bench.apb_op(12, true, kRegPortOutDrained, 1);
  const int in_reset = bench.apb_op(14, false, kRegPortInDrained);
  const int out_reset = bench.apb_op(16, false, kRegPortOutDrained);
  const int enable_reset = bench.apb_op(18, false, 0x018);
  bench.apb_op(20, true, 0x018, 0xFFFFFFFF);
  const int enable = bench.apb_op(22, false, 0x018);
  bench.apb_op(24, true, kRegPortDiscard, 0);
  bench.run_until(30);
  check(bench.apb[reset].rdata == 0 && !bench.apb[reset].error, "PORT_DISCARD resets to 0");
  check(bench.apb[masked].rdata == 0xFF && bench.apb[strobe].rdata == 0xFF, "PORT_DISCARD keeps bits below NUM_PORTS, by strobe");
  check(bench.apb[in_write].error && bench.apb[out_write].error, "both drained registers are read-only");
  check(bench.apb[in_reset].rdata == 0 && bench.apb[out_reset].rdata == 0 && !bench.apb[in_reset].error,
        "drained registers read 0 with every port enabled, discard bits set or not");
  check(bench.apb[enable_reset].rdata == 0x30 && bench.apb[enable].rdata == 0x1FF, "IRQ_ENABLE holds bits 8:0, reset 0x30");

  ModelParams lean;
  lean.num_ports = 8;
  lean.mcast_en = false;
  lean.stats_en = false;
  lean.ecc_en = false;
  Bench small(lean);
  small.reset();
  small.apb_op(0, true, kRegPortDiscard, 0x81);
  const int value = small.apb_op(2, false, kRegPortDiscard);
  const int in_drained = small.apb_op(4, false, kRegPortInDrained);
  const int out_drained = small.apb_op(6, false, kRegPortOutDrained);
  small.run_until(10);
  check(small.apb[value].rdata == 0x81 && !small.apb[in_drained].error && !small.apb[out_drained].error,
        "the lean build has PORT_DISCARD and both drained registers");
}

// An idle port drains at a+4, a second write of the same bit starts nothing, and a write that
// enables the port at the edge that would set the bits wins
void test_drain_idle() {
  std::printf("drain of an idle port\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(0, true, 0x018, 0x130);
  bench.apb_op(8, true, kRegPortDisable, 0x20);   // a = 9
  bench.apb_op(10, true, kRegPortDisable, 0x20);  // a bit already 1 changes nothing
  const int early = bench.apb_op(12, false, kRegPortInDrained);
  const int status_early = bench.apb_op(14, false, 0x014);
  const int in_bits = bench.apb_op(16, false, kRegPortInDrained);
  const int out_bits = bench.apb_op(18, false, kRegPortOutDrained);
  const int status = bench.apb_op(20, false, 0x014);
  bench.apb_op(29, true, kRegPortDisable, 0);  // b = 30
  const int cleared = bench.apb_op(31, false, kRegPortOutDrained);
  const int kept = bench.apb_op(33, false, 0x014);
  bench.apb_op(35, true, 0x014, 0x100);
  bench.apb_op(39, true, kRegPortDisable, 0x20);  // a = 40, bits due at the end of 44
  bench.apb_op(43, true, kRegPortDisable, 0);     // b = 44
  const int none = bench.apb_op(48, false, 0x014);
  bench.apb_op(59, true, kRegPortDisable, 0x20);  // a = 60
  bench.run_until(80);
  check(bench.drained_edge(5, false) == 13 && bench.drained_edge(5, true) == 13,
        "both bits set at the end of a+4, the repeated write changing nothing");
  check(bench.apb[early].rdata == 0 && bench.apb[in_bits].rdata == 0x20 && bench.apb[out_bits].rdata == 0x20,
        "reads set up in a+7 and later return them, one in a+3 does not");
  check(bench.apb[status_early].rdata == 0 && bench.apb[status].rdata == 0x100,
        "IRQ_STATUS.PORT_DRAINED set at the end of a+5, a cycle after the second bit");
  check(!bench.history[15].irq && bench.history[16].irq && bench.history[16].irq_known, "irq_o high from a+7 with the bit enabled");
  check(bench.drained.at(30).first == 0x20 && bench.drained.at(31).first == 0 && bench.drained.at(31).second == 0 &&
            bench.apb[cleared].rdata == 0,
        "enabling the port clears both bits at the end of its access phase");
  check(bench.apb[kept].rdata == 0x100, "PORT_DRAINED stays set after the port is enabled");
  bool quiet = true;
  for (int64_t c = 40; c <= 59; ++c) {
    quiet = quiet && bench.drained.at(c).first == 0 && bench.drained.at(c).second == 0;
  }
  check(quiet && bench.apb[none].rdata == 0, "a clear at the edge that would set the bits wins, and PORT_DRAINED is not set");
  check(bench.drained.at(64).first == 0 && bench.drained.at(65).first == 0x20 && bench.drained.at(65).second == 0x20,
        "a later disable starts a new drain from its own write");

  // Enabled at the end of n+1, a cycle after the bits were set at the end of n = 13
  Bench late(8);
  late.reset();
  late.apb_op(8, true, kRegPortDisable, 0x20);  // a = 9
  late.apb_op(13, true, kRegPortDisable, 0);    // b = 14
  const int late_status = late.apb_op(16, false, 0x014);
  late.run_until(24);
  check(late.drained.at(14).first == 0x20 && late.drained.at(14).second == 0x20 && late.drained.at(15).first == 0 &&
            late.drained.at(15).second == 0 && late.apb[late_status].rdata == 0x100,
        "enabled at the end of n+1: both bits read 1 in n+1 and PORT_DRAINED is set");
}

// A disabled input's last cell goes to a paused output. The cell of input 2 for output
// 6 has beat 7 in cycle 18, is issued in cycle 40 and written at the egress in cycle 58, and a
// pause of class 1 at output 6 from cycle 40 keeps it there.
void test_drain_input_last_cell() {
  std::printf("drain of an input whose last cell waits at a paused output\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(0, true, 0x018, 0x130);
  bench.send(2, make_cell(1, 6, 400), 11);
  bench.apb_op(19, true, kRegPortDisable, 0x04);  // a = 20
  const int before = bench.apb_op(63, false, 0x014);
  const int after = bench.apb_op(65, false, 0x014);
  bench.hook = [](int64_t now, CycleIn& in) { in.port[6].egress_xoff = now >= 40 && now < 120 ? 0x2 : 0; };
  bench.run_until(160);
  check(bench.issue_is(41, 2, xfer(6, 1, 1, 0)), "the last cell is issued in cycle 40");
  check(bench.drained_edge(2, false) == 62, "PORT_IN_DRAINED set at the end of y+22, the output still paused");
  check(bench.drained_edge(2, true) == 24, "the idle output of port 2 drains at a+4");
  check(bench.apb[before].rdata == 0 && bench.apb[after].rdata == 0x100,
        "PORT_DRAINED a cycle after the input bit, the second one");
  check(bench.departures(6) == std::vector<uint64_t>{127}, "the cell leaves output 6 only after the pause, from cycle 122");
}

// An output drains three cycles after the last beat of its last cell, however long tready is low
void test_drain_output_tready() {
  std::printf("drain of an output behind tready\n");
  Bench bench(8);
  bench.reset();
  bench.send(0, make_cell(0, 5, 410), 11);
  bench.apb_op(29, true, kRegPortDisable, 0x20);  // a = 30
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].m_tready = !(now >= 68 && now < 81); };
  bench.run_until(120);
  check(bench.departures(5) == std::vector<uint64_t>{65}, "the queued cell is sent after the disable");
  check(bench.history[85].port[5].m_tvalid && bench.history[85].port[5].m_tlast && !bench.history[86].port[5].m_tvalid,
        "beat 7 accepted in cycle 85 after the stall");
  check(bench.drained_edge(5, true) == 88, "PORT_OUT_DRAINED set at the end of x+3");
  check(bench.drained_edge(5, false) == 34, "the idle input of port 5 drains at a+4");
}

// The upstream device stops at beat 3 of a unicast cell of input 3 for output 4. Ports 3 and 4
// are disabled by a write in cycle 20 and PORT_DISCARD[3] is written in cycle 22, so input 3
// discards from cycle 24. The rest of the cell comes after the port is enabled in cycle 40.
void test_discard_stopped_upstream() {
  std::printf("discard of a cell the upstream device stopped\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(0, true, 0x018, 0x100);
  const Cell stalled = make_cell(2, 4, 420);
  bench.send(3, stalled, 10, 3, false);
  bench.apb_op(19, true, kRegPortDisable, 0x18);  // a = 20
  bench.apb_op(21, true, kRegPortDiscard, 0x08);  // discard from 24
  bench.apb_op(29, true, kRegPortDiscard, 0);     // input 3 stays stopped with the rest to come
  const int flush_drops = bench.apb_op(31, false, 0x400 + 0x20 * 3 + 0x1C);
  const int status = bench.apb_op(33, false, 0x014);
  bench.apb_op(39, true, kRegPortDisable, 0);  // b = 40
  for (int k = 4; k < 8; ++k) {
    bench.beats[3][41 + k] = {stalled[k], k == 7};
  }
  const Cell next = make_cell(2, 4, 421);
  bench.send(3, next, 49);
  bench.run_until(160);

  const auto discarded = bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard);
  check(discarded.size() == 1 && discarded[0]->cycle == 25 && discarded[0]->input == 3 && discarded[0]->cls == 2 &&
            discarded[0]->ended,
        "the cell is ended in cycle 24, released and counted at the end of cycle 25");
  check(bench.model.stat_count(3, stat_index(kStatFlushDrop, 2)) == 1 && bench.apb[flush_drops].rdata == 1,
        "counted once as a flush drop of its class");
  check(ready_from_to(bench, 3, 14, 24, true) && ready_from_to(bench, 3, 25, 41, false) && ready_in(bench, 42, 3) &&
            xoff_in(bench, 25, 3) == 0xF,
        "input 3 stopped from cycle 25 to b+1");
  check(bench.drained_edge(3, false) == 28 && bench.drained_edge(4, true) == 28,
        "input 3 and output 4 drain at the end of cycle 28, once the cell is released");
  check(bench.drained_edge(3, true) == 24 && bench.drained_edge(4, false) == 24, "the idle directions drain at a+4");
  check(bench.apb[status].rdata == 0x100 && !bench.history[30].irq && bench.history[31].irq,
        "PORT_DRAINED set at the end of cycle 29 and irq_o high from 31");
  check(bench.model.stat_count(3, kStatFramingDrop) == 0 && bench.count(CellEvent::Kind::kAccepted) == 1 &&
            bench.departures(4).size() == 1 && bench.egress_matches(4, bench.departures(4)[0], next),
        "the late beats up to tlast are discarded without a drop, and the next cell is delivered");
}

// Cells ended at each stage of a discard, input 1 to output 6 with port 1 disabled. The upstream
// device sends beats 0 to last_beat, with tlast on the last one when last is set.
void discard_case(const char* what, int64_t disable, int64_t discard, int64_t start, bool bad_crc, int last_beat,
                  bool last, const std::function<void(Bench&)>& checks) {
  Bench bench(8);
  bench.reset();
  Cell cell = make_cell(3, 6, 430);
  if (bad_crc) {
    cell[0][13] ^= 1;
  }
  bench.apb_op(discard - 1, true, kRegPortDiscard, 0x02);
  bench.apb_op(disable - 1, true, kRegPortDisable, 0x02);
  bench.send(1, cell, start, last_beat, last);
  bench.run_until(120);
  std::printf(" %s\n", what);
  checks(bench);
}

void test_discard_input_cases() {
  std::printf("discard at the input\n");

  // Discard set ahead, disable in a = 20, beat 0 in a+1 and beat 7 in a+8: ended in n = t0+7 = a+8,
  // the cycle of its terminating beat, released and counted in a+9, stopped from a+9
  discard_case("beat 0 in a+1", 20, 5, 21, false, 7, true, [](Bench& bench) {
    const auto discarded = bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard);
    check(discarded.size() == 1 && discarded[0]->cycle == 29 && discarded[0]->ended &&
              bench.count(CellEvent::Kind::kAccepted) == 0 && bench.model.stat_count(1, kStatFramingDrop) == 0,
          "the cell allocated in a+2 is ended in a+8, released and counted in a+9");
    check(ready_from_to(bench, 1, 21, 28, true) && ready_from_to(bench, 1, 29, 60, false) && xoff_in(bench, 29, 1) == 0xF,
          "input 1 stopped from a+9");
    check(bench.drained_edge(1, false) == 32, "input 1 drains once occ is 0 in a+10");
  });

  // The same cell with tlast on beat 4 in a+5, before n: a framing drop as without the discard
  discard_case("beat 0 in a+1, terminating beat first", 20, 5, 21, false, 4, true, [](Bench& bench) {
    const auto framing = bench.events_of(CellEvent::Kind::kDropped, Drop::kFraming);
    check(framing.size() == 1 && framing[0]->cycle == 26 && !framing[0]->ended &&
              bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard).empty() &&
              bench.model.stat_count(1, stat_index(kStatFlushDrop, 3)) == 0,
          "the cell ends with a framing drop counted in a+6, not by the discard");
    check(ready_from_to(bench, 1, 21, 25, true) && ready_from_to(bench, 1, 26, 60, false),
          "input 1 stopped from a+6, after the terminating beat");
    check(bench.drained_edge(1, false) == 29, "input 1 drains once the release leaves occ at 0 in a+7");
  });

  // Disable in 14, discard in 15, so input 1 discards from 17. Beat 0 in 14 and the upstream stops
  // after beat 2: not ended in 17 to 20, but in 21 = t0+7
  discard_case("beat 0 six cycles before n", 14, 15, 14, false, 2, false, [](Bench& bench) {
    const auto discarded = bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard);
    check(discarded.size() == 1 && discarded[0]->cycle == 22 && discarded[0]->ended &&
              bench.model.stat_count(1, stat_index(kStatFlushDrop, 3)) == 1,
          "ended in t0+7, released and counted once in t0+8");
    check(ready_from_to(bench, 1, 14, 21, true) && ready_from_to(bench, 1, 22, 60, false),
          "input 1 keeps tready high until it ends the cell, stopped from t0+8");
    check(bench.drained_edge(1, false) == 25, "input 1 drains once occ is 0 in t0+9");
  });

  // Disable in 14, discard in 15, so input 1 discards from 17 = t0+7, the cycle of the terminating beat
  discard_case("terminating beat in n", 14, 15, 10, false, 7, true, [](Bench& bench) {
    const auto discarded = bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard);
    check(discarded.size() == 1 && discarded[0]->cycle == 18 && bench.count(CellEvent::Kind::kAccepted) == 0 &&
              bench.model.stat_count(1, stat_index(kStatEnqueued, 3)) == 0,
          "a cell whose last beat comes in n is cancelled and never linked");
    check(bench.model.stat_count(1, kStatFramingDrop) == 0 && ready_in(bench, 17, 1) && !ready_in(bench, 18, 1),
          "no framing drop, stopped from n+1");
  });

  // Discard from 18, one cycle after the terminating beat: the cell completes and is delivered
  discard_case("terminating beat before n", 15, 16, 10, false, 7, true, [](Bench& bench) {
    check(bench.count(CellEvent::Kind::kAccepted) == 1 && bench.departures(6).size() == 1 &&
              bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard).empty(),
          "the cell is linked and sent");
    check(bench.drained_edge(1, false) == 62, "input 1 drains at y+22 of its transfer in cycle 40");
  });

  // A cell that failed its CRC check, stopped after beat 3, keeps its own counter in the cycle after
  // it is ended. Discard from 17 and beat 0 in 12, so n = t0+7 = 19.
  discard_case("bad CRC", 14, 15, 12, true, 3, false, [](Bench& bench) {
    const auto crc = bench.events_of(CellEvent::Kind::kDropped, Drop::kCrc);
    check(crc.size() == 1 && crc[0]->cycle == 20 && crc[0]->ended && bench.model.stat_count(1, kStatCrcDrop) == 1 &&
              bench.model.stat_count(1, stat_index(kStatFlushDrop, 3)) == 0,
          "counted as a CRC drop at n+1 = t0+8, not as a flush drop");
    check(ready_from_to(bench, 1, 12, 19, true) && ready_from_to(bench, 1, 20, 60, false), "stopped from n+1");
  });
}

// A discard after a missing tlast, ended by the discard of input 1. Cell A (to output 6) has beat 7
// without tlast in 17 and the upstream device stops before the tlast. Port 1 is disabled with
// a = 20 and PORT_DISCARD set ahead, so input 1 discards from 22 and ends the discard at once,
// whatever the age of A. The tlast comes after the enable (b = 40) and cell B follows it.
void test_discard_missing_tlast() {
  std::printf("discard after a missing tlast ended by a discard\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(4, true, kRegPortDiscard, 0x02);
  bench.apb_op(19, true, kRegPortDisable, 0x02);  // a = 20
  bench.apb_op(39, true, kRegPortDisable, 0);     // b = 40
  bench.send(1, make_cell(0, 6, 450), 10, 7, false);
  bench.beats[1][42] = {Beat{}, true};
  const Cell next = make_cell(0, 6, 451);
  bench.send(1, next, 43);
  bench.run_until(120);
  const auto framing = bench.events_of(CellEvent::Kind::kDropped, Drop::kFraming);
  check(framing.size() == 1 && framing[0]->cycle == 18 && !framing[0]->ended &&
            bench.count(CellEvent::Kind::kDropped) == 1 && bench.model.stat_count(1, kStatFramingDrop) == 1,
        "A is one framing drop, and ending its discard counts nothing");
  check(ready_from_to(bench, 1, 10, 22, true) && ready_from_to(bench, 1, 23, 41, false) && xoff_in(bench, 23, 1) == 0xF &&
            ready_in(bench, 42, 1),
        "input 1 in a cell until n = 22, stopped from n+1 to b+1");
  check(bench.drained_edge(1, false) == 25, "input 1 drains at the end of n+3");
  check(bench.count(CellEvent::Kind::kAccepted) == 1 && bench.departures(6).size() == 1 &&
            bench.egress_matches(6, bench.departures(6)[0], next),
        "the beat with tlast after the enable is discarded, and cell B is delivered");
}

// A cell ended by a discard right behind a cell that completes at the same input. PORT_DISCARD[3]
// is set ahead. Cell 1 (input 3 to output 6, class 1) has its beat 7 in cycle t, and ports 3 and 5
// are disabled by a write with access phase a = t. Cell 2 (to output 5, class 2) has its beat 0 in
// a+1, so it is a destination drop, and the upstream device stops after its beat 1. Cell 2 is ended
// in a+8 and counted in a+9, at least 6 cycles after cell 1's enqueue notice (W+1), and both cells
// are counted once. An even t gives W = t+2 and the 6-cycle gap, an odd t 7 cycles.
void back_to_back_case(int64_t first) {
  const int64_t t = first + 7;
  const int64_t a = t;
  const int64_t notice = (t & 1) ? t + 2 : t + 3;
  Bench bench(8);
  bench.reset();
  bench.apb_op(4, true, kRegPortDiscard, 0x08);
  bench.apb_op(a - 1, true, kRegPortDisable, 0x28);
  bench.send(3, make_cell(1, 6, 440), first);
  bench.send(3, make_cell(2, 5, 441), t + 1, 1, false);
  const int drops = bench.apb_op(a + 30, false, 0x400 + 0x20 * 3 + 0x04);
  std::map<int64_t, std::pair<uint64_t, uint64_t>> counts;
  bench.hook = [&](int64_t now, CycleIn&) {
    counts[now] = {bench.model.stat_count(3, stat_index(kStatEnqueued, 1)),
                   bench.model.stat_count(3, stat_index(kStatDestinationDrop, 2))};
  };
  bench.run_until(a + 60);

  // Cycle at whose end each counter first rose
  int64_t enqueued = -1;
  int64_t dropped = -1;
  for (const auto& [cycle, value] : counts) {
    if (enqueued < 0 && value.first != 0) {
      enqueued = cycle - 1;
    }
    if (dropped < 0 && value.second != 0) {
      dropped = cycle - 1;
    }
  }
  const std::string tag = (t & 1) ? "beat 7 in an odd cycle: " : "beat 7 in an even cycle: ";
  std::printf(" cell 1 from cycle %lld, a = %lld\n", static_cast<long long>(first), static_cast<long long>(a));
  const auto dest = bench.events_of(CellEvent::Kind::kDropped, Drop::kDest);
  check(bench.count(CellEvent::Kind::kAccepted) == 1 && dest.size() == 1 && dest[0]->input == 3 && dest[0]->cls == 2 &&
            dest[0]->ended && dest[0]->cycle == static_cast<uint64_t>(a + 9),
        tag + "cell 2 is a destination drop ended in a+8 and counted in a+9");
  check(enqueued == notice && dropped == a + 9 && dropped - enqueued == ((t & 1) ? 7 : 6),
        tag + "cell 1 counted at its enqueue notice W+1, cell 2 " + std::to_string(dropped - enqueued) +
            " cycles later");
  check(counts.rbegin()->second == std::make_pair<uint64_t, uint64_t>(1, 1) && bench.apb[drops].rdata == 1 &&
            bench.model.stat_count(3, kStatFramingDrop) == 0,
        tag + "each cell counted once, and DROP reads one destination drop");
  check(ready_from_to(bench, 3, first, a + 8, true) && ready_from_to(bench, 3, a + 9, a + 60, false),
        tag + "input 3 takes beats until it ends cell 2 and is stopped from a+9");
  check(bench.departures(6).size() == 1, tag + "cell 1 is delivered to output 6");
}

// An input flush of a discarding input. Input 1 discards from 17, and its cell for output 6 has
// beat 0 in 14, is allocated at the end of 15 and stops after beat 2, so the discard ends it in
// n = t0+7 = 21. A flush in D = 19 or D = n cancels the cell, so the discard counts nothing and the
// flush counts it through occ. A flush in D = n+1 leaves the discard's release at the end of D, and
// the cell is a flush drop counted then, not a cell held at D+7.
void discard_flush_case(int64_t flush, int64_t drained) {
  Bench bench(8);
  bench.reset();
  bench.apb_op(14, true, kRegPortDiscard, 0x02);
  bench.apb_op(13, true, kRegPortDisable, 0x02);  // a = 14
  bench.send(1, make_cell(3, 6, 445), 14, 2, false);
  std::map<int64_t, uint64_t> counts;
  bench.hook = [&](int64_t now, CycleIn&) { counts[now] = bench.model.stat_count(1, stat_index(kStatFlushDrop, 3)); };
  bench.run_until(flush - 1);
  const bool started = bench.model.start_flush(1);
  bench.run_until(60);
  int64_t counted = -1;
  for (const auto& [cycle, value] : counts) {
    if (counted < 0 && value != 0) {
      counted = cycle - 1;
    }
  }
  const std::string tag = "D = " + std::to_string(flush) + ": ";
  std::printf(" flush from cycle %lld\n", static_cast<long long>(flush));
  check(started, tag + "flush of input 1 requested");
  const auto discarded = bench.events_of(CellEvent::Kind::kDropped, Drop::kDiscard);
  const auto flushed = bench.events_of(CellEvent::Kind::kDropped, Drop::kFlush);
  if (flush <= 21) {
    check(discarded.empty() && flushed.size() == 1 && flushed[0]->cycle == 22 && flushed[0]->ended,
          tag + "the cancelled cell is ended in n and not released or counted by the discard");
    check(counted == flush + 7, tag + "counted through occ at D+7");
  } else {
    check(flushed.empty() && discarded.size() == 1 && discarded[0]->cycle == 22 && discarded[0]->ended,
          tag + "the discard releases the cell at the end of D");
    check(counted == flush, tag + "counted at the end of D, not through occ at D+7");
  }
  check(counts.rbegin()->second == 1 && bench.model.stat_count(1, kStatFramingDrop) == 0, tag + "counted once");
  const int64_t low = std::min<int64_t>(22, flush + 1);
  check(ready_from_to(bench, 1, 14, low - 1, true) && ready_from_to(bench, 1, low, 60, false),
        tag + "tready low from D+1 or n+1, whichever comes first, by the flush and the stop flag");
  check(bench.drained_edge(1, false) == drained, tag + "input 1 drains at the end of " + std::to_string(drained));
}

void test_discard_input_flush() {
  std::printf("input flush of a discarding input\n");
  discard_flush_case(19, 29);  // inside the seven cycles the discard waits, drained at D+10
  discard_flush_case(21, 31);  // D = n, drained at D+10
  discard_flush_case(22, 25);  // D = n+1, occ 0 from D+1, drained at D+3
}

void test_discard_back_to_back() {
  std::printf("discard of a cell right behind a completed one\n");
  back_to_back_case(16);
  back_to_back_case(17);
}

// Output 5 as a sink. Three cells queued there behind a pause of every class (classes 2, 0 and 1,
// queued in cycles 51, 59 and 67) are dropped at phases 5, 7 and 1 from the first cycle of the
// discard (84), highest class first, and a class-3 cell waiting at input 3 is requested by the
// snapshot of slot 11, the first to see the pause ignored, and dropped as it arrives.
void test_discard_output() {
  std::printf("discard at the output\n");
  Bench bench(8);
  bench.reset();
  bench.apb_op(0, true, 0x018, 0x100);
  bench.send(0, make_cell(2, 5, 440), 3);
  bench.send(1, make_cell(0, 5, 441), 11);
  bench.send(2, make_cell(1, 5, 442), 19);
  bench.send(3, make_cell(3, 5, 443), 51);  // requested first at 62, with PD high from 56
  bench.apb_op(79, true, kRegPortDisable, 0x20);  // a = 80
  bench.apb_op(81, true, kRegPortDiscard, 0x20);  // discard from 84
  bench.apb_op(129, true, kRegPortDiscard, 0);
  const int drops = bench.apb_op(140, false, 0x014);
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now >= 47 ? 0xF : 0; };
  bench.run_until(160);

  check(bench.issue_is(33, 0, xfer(5, 2, 1, 0)) && bench.issue_is(41, 1, xfer(5, 0, 1, 0)) &&
            bench.issue_is(49, 2, xfer(5, 1, 1, 0)),
        "three cells issued before the pause reaches the scheduler");
  check(bench.issue_is(97, 3, Xfer{}) && bench.issue_is(105, 3, xfer(5, 3, 1, 0)),
        "the paused class-3 cell is issued by the engine of slot 11 and not before");
  const auto lost = bench.events_of(CellEvent::Kind::kLost, Drop::kDiscard);
  std::vector<std::pair<uint64_t, int>> seen;
  for (const CellEvent* event : lost) {
    seen.push_back({event->cycle, event->cls});
  }
  const std::vector<std::pair<uint64_t, int>> expected = {{85, 2}, {87, 1}, {89, 0}, {123, 3}};
  check(seen == expected, "queued cells dropped in cycles 85, 87 and 89 by class, the arrival in y+19 = 123");
  check(lost.size() == 4 && lost[3]->dest_map == 0x20 && lost[3]->issued_lost == 0x20, "each drop names output 5");
  bool counted = true;
  for (int c = 0; c < kClasses; ++c) {
    counted = counted && bench.model.stat_count(5, stat_index(kStatOutputDrop, c)) == 1;
  }
  check(counted, "each dropped cell counted once at output 5 in the class chosen at issue");
  check(bench.departures(5).empty() && bench.count(CellEvent::Kind::kDeparted) == 0, "nothing leaves output 5");
  check(bench.drained_edge(5, true) == 126 && bench.drained_edge(5, false) == 84,
        "output 5 drains at y+22 of the last arrival, its idle input at a+4");
  check(bench.apb[drops].rdata == 0x100, "a discard drop sets no status bit besides PORT_DRAINED");
}

// Credits come back at the drop. Class 2 has one credit per egress bank and no shared pool, and
// output 5 is paused from cycle 0. Its three queued cells at input 0 move as a pair in cycle 56
// once output 5 discards, and the third cell needs the bank-0 credit that the drop in 75 returns.
void test_discard_output_credits() {
  std::printf("discard at the output returns credits\n");
  Bench bench(8);
  credit_one(bench);
  bench.send(0, make_cell(2, 5, 450), 3);
  bench.send(0, make_cell(2, 5, 451), 11);
  bench.send(0, make_cell(2, 5, 452), 19);
  bench.apb_op(29, true, kRegPortDisable, 0x20);  // a = 30
  bench.apb_op(31, true, kRegPortDiscard, 0x20);  // discard from 34
  bench.hook = [](int64_t, CycleIn& in) { in.port[5].egress_xoff = 0xF; };
  bench.run_until(140);
  check(bench.issue_is(49, 0, Xfer{}) && bench.issue_is(57, 0, xfer(5, 2, 2, 0)),
        "the engine of slot 5 is the first to see the pause ignored and moves a pair");
  check(bench.issue_is(81, 0, Xfer{}) && bench.issue_is(89, 0, Xfer{}) && bench.issue_is(97, 0, xfer(5, 2, 1, 0)),
        "the third cell waits for the bank-0 credit, first seen by the snapshot of slot 10");
  std::vector<uint64_t> cycles;
  for (const CellEvent* event : bench.events_of(CellEvent::Kind::kLost, Drop::kDiscard)) {
    cycles.push_back(event->cycle);
  }
  check(cycles == std::vector<uint64_t>{75, 75, 115} &&
            bench.model.stat_count(5, stat_index(kStatOutputDrop, 2)) == 3,
        "each cell of the pair and the third cell dropped as they arrive");
  check(bench.drained_edge(5, true) == 118, "output 5 drains at y+22");
}

// Multicast cell A of input 3 owes output 5 a copy that a class-1 pause holds back.
// Cell B of input 3, checked before output 5 is disabled in cycle 22, fails its CRC check and is
// released. Output 5 stays undrained until A's copy leaves, or with PORT_DISCARD until it is dropped.
void owed_case(bool discard) {
  Bench bench(8);
  bench.reset();
  const Cell a = make_mcast(1, 0x24, 460);
  bench.send(3, a, 11);
  Cell b = make_mcast(1, 0x60, 461);
  b[0][12] ^= 0x80;
  bench.send(3, b, 20);
  bench.apb_op(21, true, kRegPortDisable, 0x20);  // a = 22
  if (discard) {
    bench.apb_op(59, true, kRegPortDiscard, 0x20);  // discard from 62
  }
  std::map<int64_t, std::array<int, 3>> owed;
  bench.hook = [&](int64_t now, CycleIn& in) {
    in.port[5].egress_xoff = discard || now < 100 ? 0x2 : 0;
    owed[now] = {bench.model.owed(3, 2), bench.model.owed(3, 5), bench.model.owed(3, 6)};
  };
  bench.run_until(200);
  const std::string tag = discard ? "discard: " : "pause released: ";

  bool counts = true;
  for (const auto& [cycle, value] : owed) {
    const int to2 = cycle >= 13 && cycle < 42 ? 1 : 0;
    const int to6 = cycle == 22 ? 1 : 0;
    const int64_t leaves = discard ? 90 : 122;
    const int to5 = cycle < 13 || cycle >= leaves ? 0 : cycle == 22 ? 2 : 1;
    counts = counts && value == std::array<int, 3>{to2, to5, to6};
  }
  check(counts, tag + "owed counts rise at t0+1, fall at the CRC release and at y+1 of each copy");
  check(bench.mcast_is(41, 3, mcast(1, 0x04, 0x04, 0, false)), tag + "the copy to output 2 leaves in cycle 40");
  check(bench.model.stat_count(3, kStatCrcDrop) == 1, tag + "B counted as a CRC drop");
  check(bench.drained_edge(5, false) == 26, tag + "input 5 idle, drained at a+4");
  if (discard) {
    check(bench.mcast_is(89, 3, mcast(1, 0x20, 0x20, 0, true)), tag + "A's copy to output 5 issued in 88, the pause ignored");
    const auto lost = bench.events_of(CellEvent::Kind::kLost, Drop::kDiscard);
    check(lost.size() == 1 && lost[0]->cycle == 107 && lost[0]->dest_map == 0x20, tag + "and dropped at output 5 in 107");
    check(bench.drained_edge(5, true) == 110, tag + "output 5 drains at y+22");
  } else {
    check(bench.mcast_is(121, 3, mcast(1, 0x20, 0x20, 0, true)), tag + "A's copy to output 5 issued in 120");
    check(bench.departures(5) == std::vector<uint64_t>{145}, tag + "and sent from cycle 145");
    check(bench.drained_edge(5, true) == 155, tag + "output 5 drains at x+3 of that copy");
  }
}

// Owed counts of a framing release, a flush and a discard cancel
void test_owed_counts() {
  std::printf("owed multicast copies\n");
  owed_case(false);
  owed_case(true);

  Bench bench(8);
  bench.reset();
  bench.send(1, make_mcast(0, 0x0C, 470), 10, 4, true);  // tlast on beat 4
  bench.send(1, make_mcast(0, 0x0C, 471), 20);
  const Cell stalled = make_mcast(2, 0x60, 472);
  bench.send(4, stalled, 12, 3, false);
  bench.apb_op(4, true, kRegPortDiscard, 0x10);
  bench.apb_op(19, true, kRegPortDisable, 0x10);  // input 4 discards from 22
  std::map<int64_t, std::array<int, 2>> owed;
  bench.hook = [&](int64_t now, CycleIn& in) {
    in.port[2].egress_xoff = 0x1;
    in.port[3].egress_xoff = 0x1;
    owed[now] = {bench.model.owed(1, 3), bench.model.owed(4, 6)};
  };
  bench.run_until(39);
  bench.model.start_flush(1);  // D = 40
  bench.run_until(60);
  bool framing = true;
  bool flush = true;
  bool cancel = true;
  for (const auto& [cycle, value] : owed) {
    if (cycle < 20) {
      framing = framing && value[0] == (cycle >= 12 && cycle < 16 ? 1 : 0);
    } else {
      flush = flush && value[0] == (cycle >= 22 && cycle < 48 ? 1 : 0);
    }
    cancel = cancel && value[1] == (cycle >= 14 && cycle < 24 ? 1 : 0);
  }
  check(framing, "a framing release at the end of the cycle after tlast removes the fanout");
  check(flush, "a flush clears the count at the end of D+7");
  check(cancel, "a multicast cell cancelled by a discard removes its fanout at n+1");
  check(bench.model.stat_count(4, stat_index(kStatFlushDrop, 2)) == 1 && bench.model.stat_count(4, stat_index(kStatDisabledCopy, 2)) == 0,
        "the cancelled cell is a flush drop and none of its copies a copy drop");
}

// A flush empties a draining input or output: the input bit at D+10, the output bit at E+22
void test_drain_flushes() {
  std::printf("drain through flushes\n");
  Bench input(8);
  input.reset();
  input.send(6, make_cell(0, 7, 480), 11);
  input.apb_op(29, true, kRegPortDisable, 0x40);
  input.hook = [](int64_t, CycleIn& in) { in.port[7].egress_xoff = 0x1; };
  input.run_until(49);
  input.model.start_flush(6);  // D = 50
  input.run_until(80);
  check(input.drained_edge(6, false) == 60 && input.model.stat_count(6, stat_index(kStatFlushDrop, 0)) == 1,
        "input 6 drains at D+10 with its paused cell flushed");

  Bench output(8);
  output.reset();
  output.send(6, make_cell(0, 7, 481), 11);
  output.apb_op(29, true, kRegPortDisable, 0x80);
  output.hook = [](int64_t now, CycleIn& in) { in.port[7].egress_xoff = now >= 45 ? 0x1 : 0; };
  output.run_until(69);
  output.model.start_output_flush(7);  // E = 70
  output.run_until(110);
  check(output.issue_is(41, 6, xfer(7, 0, 1, 0)) && output.departures(7).empty(), "the cell waits at output 7");
  check(output.drained_edge(7, true) == 92 && output.model.stat_count(7, stat_index(kStatOutputDrop, 0)) == 1,
        "output 7 drains at E+22 with its queued cell flushed");
}

// A discard of output 5 from cycle 84 to 86 drops one queued cell in phase 5 (85). The sink ends
// in 87, and the two cells left wait for the pause and leave by strict priority once it ends.
void test_discard_output_end() {
  std::printf("end of a discard at the output\n");
  Bench bench(8);
  bench.reset();
  bench.send(0, make_cell(2, 5, 490), 3);
  bench.send(1, make_cell(0, 5, 491), 11);
  bench.send(2, make_cell(1, 5, 492), 19);
  bench.apb_op(79, true, kRegPortDisable, 0x20);  // a = 80
  bench.apb_op(81, true, kRegPortDiscard, 0x20);  // discard from 84
  bench.apb_op(84, true, kRegPortDiscard, 0);     // last discard cycle 86
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now >= 47 && now < 100 ? 0xF : 0; };
  bench.run_until(160);
  const auto lost = bench.events_of(CellEvent::Kind::kLost, Drop::kDiscard);
  check(lost.size() == 1 && lost[0]->cycle == 85 && lost[0]->cls == 2, "one queued cell dropped, in cycle 85");
  check(bench.departures(5) == std::vector<uint64_t>{107, 115}, "the others start in 102 and 110 after the pause ends");
  check(bench.egress_matches(5, 107, make_cell(1, 5, 492)) && bench.egress_matches(5, 115, make_cell(0, 5, 491)),
        "class 1 before class 0");
  check(bench.drained_edge(5, true) == 125, "output 5 drains at x+3 of the last cell");
}

// An output flush of a discarding output: in E to E+19 the flush keeps its own rules and the
// discard drops nothing, so the three queued cells are flush drops counted at E+19
void test_discard_output_flush() {
  std::printf("output flush of a discarding output\n");
  Bench bench(8);
  bench.reset();
  bench.send(0, make_cell(2, 5, 495), 3);
  bench.send(1, make_cell(0, 5, 496), 11);
  bench.send(2, make_cell(1, 5, 497), 19);
  bench.apb_op(79, true, kRegPortDisable, 0x20);  // a = 80
  bench.apb_op(81, true, kRegPortDiscard, 0x20);  // discard from 84
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now >= 47 ? 0xF : 0; };
  bench.run_until(83);
  bench.model.start_output_flush(5);  // E = 84
  bench.run_until(140);
  const auto flushed = bench.events_of(CellEvent::Kind::kLost, Drop::kOutputFlush);
  check(bench.events_of(CellEvent::Kind::kLost, Drop::kDiscard).empty() && flushed.size() == 3 &&
            flushed[0]->cycle == 103,
        "no discard drop in the flush, the queued cells counted at E+19");
  check(bench.drained_edge(5, true) == 106, "output 5 drains at E+22");
}

// A queued cell dropped by a discard pops its class queue as a start does. Two class-0 cells wait
// at paused output 5 behind a class-2 one. The discard drops the class-2 cell in 85 and the first
// class-0 cell in 87, which reads its uncorrectable link entry, so the output must flush by 89.
void test_discard_output_link() {
  std::printf("discard pop of an egress link entry\n");
  Bench bench(8);
  bench.reset();
  bench.send(0, make_cell(2, 5, 498), 3);
  bench.send(1, make_cell(0, 5, 499), 11);
  bench.send(2, make_cell(0, 5, 500), 19);
  bench.apb_op(79, true, kRegPortDisable, 0x20);  // a = 80
  bench.apb_op(81, true, kRegPortDiscard, 0x20);  // discard from 84
  bench.hook = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now >= 47 ? 0xF : 0; };
  bench.run_until(69);
  const CellEvent* first = nullptr;
  for (const auto& event : bench.events) {
    if (event.kind == CellEvent::Kind::kAccepted && event.input == 1) first = &event;
  }
  WordError error;
  error.flips = {0, 1};
  const bool planted = first != nullptr && bench.model.inject_egress_link_error(first->id, 5, error);
  bench.run_until(86);
  const int64_t before = bench.model.output_flush_due(5);
  bench.run_until(87);
  check(planted && before == -1 && bench.model.output_flush_due(5) == 89,
        "the entry is read at the drop in 87 and calls for a flush by 89");
}

// Credit turn of output 5 with thresholds (2, 4), so that a lone cell requests only once
// promoted, and age limit 2. Cells are of class 2 unless a test says otherwise.
struct TurnBench {
  Bench bench{8};
  std::map<int64_t, std::array<Turn, 4>> turn;      // O[5][c] held in each cycle
  std::map<int64_t, std::array<PoolTurn, 2>> pool;  // K[5][e] held in each cycle
  int64_t release = -1;          // first cycle of output 5's tready, -1 while stopped
  int64_t release_end = -1;      // last cycle of a release window, -1 for none
  int64_t count_from = 0;        // first cycle whose turn events are counted
  TurnEvents events{};
  std::function<void(int64_t, CycleIn&)> extra;

  explicit TurnBench(uint32_t reserve) {
    bench.reset();
    bench.apb_op(0, true, 0x104, 2);
    bench.apb_op(2, true, 0x108, 4);
    bench.apb_op(4, true, 0x128, 2);
    bench.apb_op(6, true, 0x11C, reserve);
    bench.apb_op(8, true, 0x008, 1);
    bench.hook = [this](int64_t now, CycleIn& in) {
      for (int c = 0; c < 4; ++c) {
        turn[now][c] = bench.model.turn(5, c);
      }
      for (int e = 0; e < 2; ++e) {
        pool[now][e] = bench.model.pool_turn(5, e);
      }
      const TurnEvents last = now > count_from ? bench.model.turn_events() : TurnEvents{};
      events.passed += last.passed;
      events.passed_after_flush += last.passed_after_flush;
      events.left_paused += last.left_paused;
      events.passed_held += last.passed_held;
      events.pool_passed += last.pool_passed;
      events.withheld += last.withheld;
      events.withheld_head_bank += last.withheld_head_bank;
      events.withheld_other_class += last.withheld_other_class;
      events.owner_last_credit += last.owner_last_credit;
      events.mcast_last_credit += last.mcast_last_credit;
      events.other_bank_take += last.other_bank_take;
      events.other_class_no_owner_credit += last.other_class_no_owner_credit;
      const bool open = release >= 0 && now >= release && (release_end < 0 || now <= release_end);
      in.port[5].m_tready = open;
      if (extra) {
        extra(now, in);
      }
    };
  }

  void send(int input, int64_t start, uint32_t tag, int cls = 2) { bench.send(input, make_cell(cls, 5, tag), start); }

  // Issue cycles of cells to output 5 in order, with their inputs and classes
  struct Issue {
    int64_t cycle;
    int input;
    int cls;
  };
  std::vector<Issue> issues() const {
    std::vector<Issue> found;
    for (const auto& [cycle, out] : bench.history) {
      if (!out.issue_valid) {
        continue;
      }
      for (int i = 0; i < 8; ++i) {
        if (out.issue[i].matched && out.issue[i].output == 5 && out.issue[i].count >= 1) {
          found.push_back({cycle - 1, i, out.issue[i].cls});
        }
      }
    }
    return found;
  }

  int64_t issued(int input, int cls = 2) const {
    for (const auto& issue : issues()) {
      if (issue.input == input && issue.cls == cls) {
        return issue.cycle;
      }
    }
    return -1;
  }

  bool owns(int64_t cycle, int input, int cls = 2) const {
    auto it = turn.find(cycle);
    return it != turn.end() && it->second[cls].valid && it->second[cls].input == input;
  }

  // O[5][c] has no owner in the cycle
  bool free(int64_t cycle, int cls = 2) const {
    auto it = turn.find(cycle);
    return it != turn.end() && !it->second[cls].valid;
  }

  // K[5][bank] names the class in the cycle, or has no class with cls -1
  bool names(int64_t cycle, int bank, int cls) const {
    auto it = pool.find(cycle);
    if (it == pool.end()) {
      return false;
    }
    const PoolTurn& named = it->second[bank];
    return cls < 0 ? !named.valid : named.valid && named.cls == cls;
  }

  // O names the same queue in every cycle from first to last
  bool owns_throughout(int64_t first, int64_t last, int input, int cls) const {
    bool held = true;
    for (int64_t n = first; n <= last; ++n) {
      held = held && owns(n, input, cls);
    }
    return held;
  }
};

std::vector<int> inputs_of(const std::vector<TurnBench::Issue>& issues) {
  std::vector<int> inputs;
  for (const auto& issue : issues) {
    inputs.push_back(issue.input);
  }
  return inputs;
}

void test_credit_turn() {
  std::printf("credit turn\n");

  // One credit per bank and no pool. Input 4's cell holds the credit at the stopped output, input
  // 3 is promoted and takes the turn, then inputs 1 and 2, ahead of it in order, are promoted
  TurnBench ahead(0x15011515);
  ahead.send(4, 16, 300);
  ahead.send(3, 100, 301);
  ahead.send(1, 180, 302);
  ahead.send(2, 180, 303);
  ahead.release = 400;
  ahead.bench.run_until(900);
  const auto order = ahead.issues();
  check(inputs_of(order) == std::vector<int>{4, 3, 1, 2}, "the owner is served before the inputs ahead of it");
  const int64_t owner_issue = ahead.issued(3);
  check(owner_issue >= 400, "the owner waits for the returned credit");
  bool held = true;
  for (int64_t n = 300; n <= owner_issue + 1; ++n) {
    held = held && ahead.owns(n, 3);
  }
  check(held, "O holds input 3 while inputs 1 and 2 are promoted");
  check(ahead.owns(owner_issue + 1, 3) && ahead.owns(owner_issue + 2, 1),
        "the turn passes at the end of y+1 to the next promoted input in order");
  check(ahead.events.passed == 2 && ahead.events.owner_last_credit == 4, "two passes, four last credits to owners");

  // Input 3 owns the turn and input 1 waits behind it. One credit returns in cycle 8K+3, and input 3
  // is flushed in cycle D = 8K+4, so that its queue never takes the credit. O passes at the end of
  // D+1, the snapshot of cycle 8K+6 still reads the flushed owner, and the one of 8K+14 is the first
  // to request for input 1, whose cell is issued in cycle 8K+32
  TurnBench flushed(0x15011515);
  flushed.send(4, 16, 310);
  flushed.send(3, 100, 311);
  flushed.send(1, 180, 312);
  int64_t k = -1;
  bool started = false;
  flushed.extra = [&](int64_t now, CycleIn& in) {
    if (k < 0 && now >= 300) {
      k = (now + 16 + 7) / 8;
    }
    if (k >= 0) {
      in.port[5].m_tready = (now >= 8 * k - 7 && now <= 8 * k) || now >= 8 * k + 48;
      if (now == 8 * k + 4) {
        started = flushed.bench.model.start_flush(3);
      }
    }
  };
  flushed.bench.run_until(700);
  check(started, "flush of the owner started");
  check(flushed.owns(8 * k + 5, 3) && flushed.owns(8 * k + 6, 1), "the turn passes at the end of D+1");
  check(flushed.issued(1) == 8 * k + 32, "the snapshot of cycle 8K+6 reads the owner of cycle 8K+5");
  check(flushed.events.passed_after_flush == 1, "one pass after a flush");

  // A multicast cell of the class with a residue for output 5 takes the returned credit though input
  // 3 owns the turn, and input 3 is served after the copy's credit returns
  TurnBench copy(0x15011515);
  copy.send(4, 16, 320);
  copy.send(3, 100, 321);
  copy.bench.send(6, make_mcast(2, 0xA0, 322), 180);
  copy.release = 400;
  copy.bench.run_until(900);
  int64_t copy_to_7 = -1;
  int64_t copy_to_5 = -1;
  for (const auto& [cycle, out] : copy.bench.history) {
    if (!out.issue_valid) {
      continue;
    }
    if ((out.mcast[6].dest >> 7 & 1) && copy_to_7 < 0) {
      copy_to_7 = cycle - 1;
    }
    if ((out.mcast[6].dest >> 5 & 1) && copy_to_5 < 0) {
      copy_to_5 = cycle - 1;
    }
  }
  check(copy_to_7 >= 0 && copy_to_7 < 400, "the copy to the open output leaves at once");
  check(copy_to_5 >= 400 && copy_to_5 < copy.issued(3), "the copy to output 5 takes the returned credit first");
  check(copy.owns(copy_to_5 - 1, 3), "the turn is held by input 3 when the copy takes the last credit");
  check(copy.events.mcast_last_credit == 1, "one copy took the last credit");

  // No reserve and a pool of two. Inputs 4 and 5 hold both credits at the stopped output, input 3
  // owns the turn and input 1 waits behind it. One credit returns: with one of two left CT2 is low,
  // so only the owner takes it
  TurnBench pool(0x14001515);
  pool.send(4, 16, 330);
  pool.send(5, 24, 331);
  pool.send(3, 100, 332);
  pool.send(1, 180, 333);
  pool.release = 400;
  pool.release_end = 407;
  pool.extra = [&](int64_t now, CycleIn& in) {
    if (now >= 600) {
      in.port[5].m_tready = true;
    }
  };
  pool.bench.run_until(900);
  const auto pool_order = pool.issues();
  check(pool_order.size() == 4 && pool_order[0].cycle < 400 && pool_order[1].cycle < 400,
        "both credits of the pool taken without a return");
  check(pool.issued(3) >= 400 && pool.issued(3) < 600, "the owner takes the one credit back from the pool");
  check(pool.issued(1) >= 600, "the other input waits while one credit of two is free");
  check(pool.events.withheld > 0, "a request of input 1 was kept from the last credit");
}

// Credit and pool turns of the classes of an output. Reserve 0x1F00001F gives classes 0 and 3 31
// credits per bank and leaves classes 1 and 2 a shared pool of 2. Lone cells arrive in bank 0 and
// are promoted at the end of cycle 8 * (stamp + 2) + class, stamp being the slot of their notice.
void test_credit_turn_classes() {
  std::printf("credit turn over classes\n");

  // Inputs 4 (class 1) and 5 (class 2) fill the pool at the stopped output. Input 2's class 2 cell
  // (notice 109, promoted end of 122) owns O[5][2] from cycle 124, and its class waits in bank 0,
  // so K[5][0] names class 2 from 125. Input 1's class 1 cell (notice 189, promoted end of 201)
  // owns O[5][1] from 203. The first return leaves one pool credit: CT[1] is high, but CTO[1] is
  // low because class 2 would have none after that take, so only the class 2 owner takes it.
  TurnBench shared(0x1F00001F);
  shared.count_from = 100;
  shared.send(4, 16, 340, 1);
  shared.send(5, 24, 341, 2);
  shared.send(2, 100, 342, 2);
  shared.send(1, 180, 343, 1);
  shared.release = 400;
  shared.release_end = 407;
  shared.extra = [](int64_t now, CycleIn& in) {
    if (now >= 600) {
      in.port[5].m_tready = true;
    }
  };
  shared.bench.run_until(900);
  const auto shared_order = shared.issues();
  check(shared_order.size() == 4 && shared_order[0].cycle < 400 && shared_order[1].cycle < 400,
        "classes 1 and 2 fill the shared pool without a return");
  const int64_t shared_owner = shared.issued(2, 2);
  check(shared.owns_throughout(124, shared_owner + 1, 2, 2), "O[5][2] names input 2 from cycle 124 to its issue y+1");
  check(!shared.owns(123, 2, 2), "O[5][2] takes input 2 at the end of the cycle after its promotion");
  check(shared.names(124, 0, -1) && shared.names(125, 0, 2), "K[5][0] names class 2 one cycle after O[5][2] is set");
  check(shared.owns(202, 1, 1) == false && shared.owns_throughout(203, shared.issued(1, 1) + 1, 1, 1),
        "O[5][1] names input 1 from cycle 203, beside O[5][2]");
  check(shared_owner >= 400 && shared_owner < 600, "the class 2 owner takes the returned pool credit");
  check(shared.issued(1, 1) >= 600, "the class 1 owner waits while K[5][0] names class 2");
  check(shared.names(shared_owner + 1, 0, 2) && shared.names(shared_owner + 2, 0, 1),
        "K[5][0] passes to class 1 at the end of y+1");
  check(shared.free(shared_owner + 2, 2), "O[5][2] clears at the end of y+1 with no other contender");
  check(shared.events.withheld_other_class > 0 && shared.events.withheld_head_bank == 0,
        "input 1's class 1 request was kept from the pool credit by the pool turn alone");
  check(shared.events.pool_passed == 1, "one pass of the pool turn");

  // Input 3's class 2 queue owns the turn and input 1's waits, with class 2's one credit held at
  // the stopped output. A multicast cell of class 3 from input 3 for output 6 alone is granted by
  // the step of slot S, so input 3 is held in cycles 8S to 8S+7: it stops contending in 8S, O
  // passes to input 1 at the end of 8S, and input 1 is served first once the output opens
  TurnBench held(0x15011515);
  held.send(4, 16, 350);
  held.send(3, 100, 351);
  held.send(1, 180, 352);
  held.bench.send(3, make_mcast(3, 1u << 6, 353), 260);
  held.release = 600;
  held.bench.run_until(1000);
  int64_t grant_slot = -1;
  for (const auto& [cycle, out] : held.bench.history) {
    if (out.issue_valid && out.mcast[3].valid && (out.mcast[3].grant >> 6 & 1) && grant_slot < 0) {
      grant_slot = (cycle - 1) / 8 - 2;
    }
  }
  check(grant_slot > 0 && 8 * grant_slot > 268, "the multicast step grants input 3 output 6 after the cell is stored");
  check(held.owns_throughout(124, 8 * grant_slot, 3, 2), "queue (3, 2) owns the turn up to cycle 8S");
  check(held.owns_throughout(8 * grant_slot + 1, held.issued(1) + 1, 1, 2),
        "O names queue (1, 2) from 8S+1 to its issue y+1, though input 3 contends again from 8S+8");
  check(held.names(8 * grant_slot, 0, 2) && held.names(8 * grant_slot + 1, 0, -1) &&
            held.names(8 * grant_slot + 2, 0, 2),
        "K[5][0] clears at the end of 8S, when class 2 has no owner that contends, and names it again from 8S+2");
  check(held.issued(1) >= 600 && held.issued(1) < held.issued(3), "input 1 is served before input 3");
  check(held.owns(held.issued(1) + 2, 3, 2), "the turn returns to input 3 after input 1's issue");
  check(held.events.passed_held == 1, "one pass from an owner held by multicast");

  // Both pool credits held, input 3's class 2 queue owns O[5][2] and input 1's class 1 queue owns
  // O[5][1]. Class 2 is paused at output 5 from the sample at the end of cycle 300, so PM[5][2] is
  // high from 309 to 501 (the sample at the end of 500 is low). In 309 input 3 stops contending,
  // so at its end O[5][2] clears and K[5][0] passes to class 1. The window at 400 sends input 4's
  // class 1 cell, because class 2 is paused at the egress, and input 1 takes the pool credit.
  // O[5][1] and K[5][0] then clear, and queue (3, 2) takes O[5][2] again at the end of 502.
  TurnBench paused(0x1F00001F);
  paused.send(4, 16, 360, 1);
  paused.send(5, 24, 361, 2);
  paused.send(3, 100, 362, 2);
  paused.send(1, 180, 363, 1);
  paused.release = 400;
  paused.release_end = 407;
  paused.extra = [](int64_t now, CycleIn& in) {
    in.port[5].egress_xoff = now >= 300 && now < 500 ? 0x4 : 0;
    if (now >= 600) {
      in.port[5].m_tready = true;
    }
  };
  paused.bench.run_until(1000);
  const int64_t paused_issue = paused.issued(1, 1);
  check(paused.owns_throughout(124, 309, 3, 2) && paused.free(310, 2),
        "the paused owner's turn clears at the end of the first cycle with PM high");
  check(paused.names(309, 0, 2) && paused.names(310, 0, 1), "K[5][0] passes to class 1 at the same edge");
  check(paused_issue >= 400 && paused_issue < 500, "queue (1, 1) takes the pool credit returned at 400");
  check(paused.free(paused_issue + 2, 1) && paused.names(paused_issue + 2, 0, -1) && paused.free(502, 2),
        "O[5][1] and K[5][0] clear after the issue");
  check(paused.owns(503, 3, 2) && paused.names(503, 0, -1) && paused.names(504, 0, 2),
        "O[5][2] names queue (3, 2) once its class is open again, and K[5][0] names class 2 a cycle later");
  check(paused.issued(3, 2) >= 600, "queue (3, 2) is served once the output opens");

  // Pool turn rotation. Inputs 4 (class 1) and 5 (class 2) fill the pool. Input 2's class 2 queue
  // owns O[5][2] and K[5][0] names class 2 from 125. Input 1's class 1 queue (promoted end of
  // 201) owns O[5][1], and input 3's class 2 queue (notice 309, promoted end of 322) waits behind
  // input 2. One cell leaves in each window at 400, 500 and 600, class 2 first at the strict
  // egress, and each frees one pool credit: K[5][0] hands it to class 2, class 1 and class 2 again.
  TurnBench rotation(0x1F00001F);
  rotation.count_from = 100;
  rotation.send(4, 16, 380, 1);
  rotation.send(5, 24, 381, 2);
  rotation.send(2, 100, 382, 2);
  rotation.send(1, 180, 383, 1);
  rotation.send(3, 300, 384, 2);
  rotation.extra = [](int64_t now, CycleIn& in) {
    const int64_t offset = now % 100;
    in.port[5].m_tready = (now >= 400 && offset < 8) || now >= 700;
  };
  rotation.bench.run_until(1000);
  const auto rotation_order = rotation.issues();
  const bool rotated = rotation_order.size() == 5 && rotation_order[2].input == 2 && rotation_order[2].cls == 2 &&
                       rotation_order[3].input == 1 && rotation_order[3].cls == 1 &&
                       rotation_order[4].input == 3 && rotation_order[4].cls == 2;
  check(rotated, "the pool credits go to queues (2, 2), (1, 1) and (3, 2) in turn");
  check(rotated && rotation_order[2].cycle >= 400 && rotation_order[2].cycle < 500 &&
            rotation_order[3].cycle >= 500 && rotation_order[3].cycle < 600 && rotation_order[4].cycle >= 600 &&
            rotation_order[4].cycle < 700,
        "one pool credit per window");
  const int64_t first = rotation.issued(2, 2);
  const int64_t second = rotation.issued(1, 1);
  check(rotation.owns(first + 1, 2, 2) && rotation.owns(first + 2, 3, 2),
        "O[5][2] passes from input 2 to input 3 at the end of y+1");
  check(rotation.names(first + 1, 0, 2) && rotation.names(first + 2, 0, 1),
        "K[5][0] passes from class 2 to class 1 at the same edge, though input 3 waits there from y+2");
  check(rotation.names(second + 1, 0, 1) && rotation.names(second + 2, 0, 2),
        "K[5][0] passes back to class 2 at the end of the class 1 owner's y+1");
  check(rotation.events.pool_passed == 2 && rotation.events.passed == 1, "two pool passes and one credit turn pass");

  // Reserve 0x1F00011F gives class 1 one credit per bank, class 2 none and a pool of one. Input 5's
  // class 2 cell takes the pool, and input 2's class 2 queue owns O[5][2], so K[5][0] names class 2.
  // Input 1's class 1 queue takes its own reserve at once, because class 2 cannot take a credit
  // there (CT[2] low), though CTO[1] is low too.
  TurnBench reserve(0x1F00011F);
  reserve.send(5, 16, 390, 2);
  reserve.send(2, 100, 391, 2);
  reserve.send(1, 180, 392, 1);
  reserve.release = 400;
  reserve.bench.run_until(700);
  const int64_t reserve_issue = reserve.issued(1, 1);
  check(reserve_issue > 0 && reserve_issue < 400 && reserve.owns(reserve_issue - 1, 2, 2) &&
            reserve.names(reserve_issue - 1, 0, 2),
        "a class 1 queue takes its reserve while K[5][0] names class 2");
  check(reserve.issued(2, 2) >= 400, "the owner waits for the pool credit");
  check(reserve.events.other_class_no_owner_credit == 1, "one take allowed by CT of the pool turn's class low");

  // No pool, and one credit per bank for classes 1 and 2 (reserve 0x1F01011F). Input 2's class 1
  // queue (promoted end of 121) owns O[5][1] from 123, so K[5][0] names class 1 from 124. Input
  // 1's class 2 queue is promoted at the end of 122 and owns O[5][2]. The engine of slot 16
  // (diagonal 0) sees both: output 5 searches from input 5 and grants input 1, whose take is
  // allowed by CTO[5][0][2], made for class 1 of K[5][0], because class 1 keeps its own credit.
  // A check of class 2 against its own room (CT2 low) would refuse it.
  TurnBench room(0x1F01011F);
  room.send(1, 100, 395, 2);
  room.send(2, 100, 396, 1);
  room.bench.run_until(400);
  check(room.owns_throughout(123, 143, 2, 1) && room.owns_throughout(124, 143, 1, 2),
        "O[5][1] names input 2 from 123 and O[5][2] input 1 from 124");
  check(room.names(123, 0, -1) && room.names(124, 0, 1) && room.names(143, 0, 1),
        "K[5][0] names class 1 from cycle 124");
  check(room.issued(1, 2) == 144, "input 1's class 2 cell is issued in cycle 144 by room for the pool turn's class");
  check(room.issued(2, 1) > 144, "the class 1 owner is issued after it");
  check(room.events.withheld == 0, "no request was kept from a credit");

  // The check reads K of the cycle before. The shared setup, with input 4's class 1 cell sent in
  // the window at 400: its pool credit returns at the end of 408. Class 2 is paused from the sample
  // at the end of 404, so PM[5][2] is high from 413, input 2 stops contending there, and K[5][0]
  // passes to class 1 at the end of 413. The snapshot of slot 52 reads the check of 414, which
  // reads K of 413 (class 2, whose CTO[1] is low), so input 1 first requests for the snapshot of
  // slot 53 and is issued in cycle 440.
  TurnBench late(0x1F00001F);
  late.send(4, 16, 370, 1);
  late.send(5, 24, 371, 2);
  late.send(2, 100, 372, 2);
  late.send(1, 180, 373, 1);
  late.release = 400;
  late.release_end = 407;
  late.extra = [](int64_t now, CycleIn& in) { in.port[5].egress_xoff = now >= 404 ? 0x4 : 0; };
  late.bench.run_until(600);
  check(late.names(413, 0, 2) && late.names(414, 0, 1), "K[5][0] passes to class 1 at the end of 413");
  check(late.issued(1, 1) == 440, "input 1's class 1 cell is issued in cycle 440, a slot after the pass");

  // Three classes share a pool of 3 (reserve 0x0000003D). Input 2's class 2 queue owns K[5][0]
  // first, and the owners of classes 1 (promoted end of 201) and 3 (end of 283) wait behind it. The
  // window at 400 frees one pool credit for input 2, and K[5][0] then passes to class 3, the first
  // waiting class after class 2 in the order 3, 0, 1.
  TurnBench three(0x0000003D);
  three.send(4, 16, 375, 1);
  three.send(5, 24, 376, 2);
  three.send(6, 32, 377, 3);
  three.send(2, 100, 378, 2);
  three.send(1, 180, 379, 1);
  three.send(3, 260, 380, 3);
  three.release = 400;
  three.release_end = 407;
  three.bench.run_until(600);
  const int64_t three_first = three.issued(2, 2);
  check(three_first >= 400 && three.names(three_first + 1, 0, 2) && three.names(three_first + 2, 0, 3),
        "K[5][0] passes from class 2 to class 3, over class 1");
}

// The credit turn keeps the last credit of its class only in the bank of its owner's committed
// head. Reserve 0x15011515 gives class 2 one credit per bank and no pool, so CT2 of class 2 is low
// wherever its credit is free. Input 6's pair takes both credits at the stopped output. Input 1
// holds two cells in banks 0 and 1 and owns O[5][2] from its promotion (notice 117, end of 122).
// Input 3's lone cell (notice 189) waits behind it. The window at 300 sends input 6's bank 0 cell:
// input 1's head takes that credit alone, because bank 1 has none, so its head moves to bank 1
// and O[5][2] passes to input 3, whose head is in bank 0. The window at 400 sends input 6's bank
// 1 cell, and input 1 takes that credit though input 3 owns the turn. Input 3 waits for the bank 0
// credit of the window at 500.
void test_credit_turn_banks() {
  std::printf("credit turn and the owner's head bank\n");
  TurnBench banks(0x15011515);
  banks.send(6, 16, 400);
  banks.send(6, 24, 401);
  banks.send(1, 100, 402);
  banks.send(1, 108, 403);
  banks.send(3, 180, 404);
  banks.extra = [](int64_t now, CycleIn& in) {
    const int64_t offset = now % 100;
    in.port[5].m_tready = (now >= 300 && offset < 8) || now >= 600;
  };
  std::map<int64_t, int> head_of_input1;
  auto hook = banks.bench.hook;
  banks.bench.hook = [&](int64_t now, CycleIn& in) {
    hook(now, in);
    head_of_input1[now] = banks.bench.model.queue_state(1, 5, 2).head_bank;
  };
  banks.bench.run_until(800);
  std::vector<int64_t> input1;
  int64_t input3 = -1;
  int64_t pair = -1;
  for (const auto& issue : banks.issues()) {
    if (issue.input == 1) input1.push_back(issue.cycle);
    if (issue.input == 3 && input3 < 0) input3 = issue.cycle;
    if (issue.input == 6 && pair < 0) pair = issue.cycle;
  }
  int pair_count = 0;
  for (const auto& [cycle, out] : banks.bench.history) {
    if (out.issue_valid && out.issue[6].matched && out.issue[6].output == 5) pair_count += out.issue[6].count;
  }
  check(pair >= 0 && pair < 100 && pair_count == 2, "input 6's pair takes both class 2 credits");
  check(input1.size() == 2 && input1[0] >= 300 && input1[0] < 400 && input1[1] >= 400 && input1[1] < 500,
        "input 1's cells take the bank 0 credit of window 300 and the bank 1 credit of window 400");
  check(input1.size() == 2 && head_of_input1[input1[0] + 1] == 1, "input 1's head is in bank 1 after its first issue");
  check(banks.owns_throughout(124, input1.empty() ? 0 : input1[0] + 1, 1, 2), "input 1 owns O[5][2] to its first issue");
  check(!input1.empty() && banks.owns_throughout(input1[0] + 2, input1.size() == 2 ? input1[1] : 0, 3, 2),
        "input 3 owns O[5][2] when input 1's bank 1 head is issued");
  check(!input1.empty() && banks.names(input1[0] + 3, 0, 2) && banks.names(input1[0] + 3, 1, -1),
        "K[5][0] names class 2 and K[5][1] nothing while input 3 waits in bank 0");
  check(input3 >= 500 && input3 < 600, "input 3 takes the bank 0 credit of window 500");
  check(banks.events.other_bank_take == 1, "one take by a non-owner in the bank away from the owner's head");
  check(banks.events.withheld_head_bank > 0, "input 3 was kept from the bank 0 credit by input 1's turn");
  check(banks.events.owner_last_credit == 4,
        "input 6's pair (promoted at the end of 42), input 1's first cell and input 3's took last credits as owners");
}

// An owner whose class has no credit keeps its turns and holds nothing back. Reserve 0x1F041C01
// gives class 0 one credit per bank, class 2 four and no pool. From cycle 16 inputs 1 and 2 each
// keep one class 2 cell queued, always in bank 0, and fill class 2's four bank 0 credits at the
// stopped output, two cells in the transmit buffer and two behind them. Input 4's class 0 cell
// (cycle 200) then holds class 0's bank 0 credit behind class 2, which outranks it at the egress.
// Input 0's class 0 queue (notice 309, promoted end of 320) owns O[5][0] from 322. From cycle 500
// output 5 sends one cell every 8 slots, and each freed class 2 credit is the last of four, so it
// goes to the owner of O[5][2] and inputs 1 and 2 alternate. K[5][0] passes to class 0 at the
// first class 2 issue and keeps it, and class 2 reads its own turn alone.
void test_credit_turn_owner_without_credit() {
  std::printf("credit turn of a class with no credit\n");
  TurnBench alternate(0x1F041C01);
  alternate.send(4, 200, 500, 0);
  alternate.send(0, 300, 501, 0);
  constexpr int64_t kOpen = 500;
  constexpr int64_t kEnd = 2000;
  alternate.release = kOpen;
  alternate.extra = [](int64_t now, CycleIn& in) { in.port[5].m_tready = now >= kOpen && now % 64 < 8; };
  std::array<int64_t, 3> empty_since{-1, -1, -1};
  std::array<bool, 3> sent{};
  int heads_in_bank1 = 0;
  uint32_t tag = 510;
  auto hook = alternate.bench.hook;
  alternate.bench.hook = [&](int64_t now, CycleIn& in) {
    hook(now, in);
    for (int input = 1; input <= 2; ++input) {
      const QueueState state = alternate.bench.model.queue_state(input, 5, 2);
      if (state.cocc >= 1) {
        sent[input] = false;
        empty_since[input] = -1;
        heads_in_bank1 += state.head_bank == 1;
        continue;
      }
      if (sent[input] || now < 16 || now >= kEnd) {
        continue;
      }
      if (empty_since[input] < 0) {
        empty_since[input] = now;
      }
      // Send once the issued cell has left the input buffer, so that the next one starts in bank 0
      if (now - empty_since[input] >= 24) {
        alternate.bench.send(input, make_cell(2, 5, tag++), now + 1);
        sent[input] = true;
      }
    }
  };
  alternate.bench.run_until(kEnd);
  std::vector<int> order;
  int64_t first_open_issue = -1;
  for (const auto& issue : alternate.issues()) {
    if (issue.cycle >= kOpen && issue.cls == 2) {
      order.push_back(issue.input);
      if (first_open_issue < 0) first_open_issue = issue.cycle;
    }
  }
  bool alternates = order.size() >= 15;
  for (size_t k = 1; k < order.size(); ++k) {
    alternates = alternates && order[k] != order[k - 1];
  }
  check(heads_in_bank1 == 0, "every class 2 head of inputs 1 and 2 is in bank 0");
  check(alternates, "inputs 1 and 2 take class 2's freed credits in turn, " + std::to_string(order.size()) + " issues");
  check(!alternate.owns(321, 0, 0) && alternate.owns_throughout(322, kEnd, 0, 0),
        "input 0 owns O[5][0] from 322 to the end");
  bool named = first_open_issue > 0;
  for (int64_t n = first_open_issue + 2; n <= kEnd; ++n) {
    named = named && alternate.names(n, 0, 0);
  }
  check(named && alternate.names(first_open_issue + 1, 0, 2),
        "K[5][0] passes to class 0 at the end of the first class 2 owner's y+1 and keeps it");
  check(alternate.issued(0, 0) < 0, "input 0's class 0 cell is never issued");
  check(alternate.events.withheld_other_class == 0, "the pool turn keeps no class 2 request from a credit");
  check(alternate.events.withheld_head_bank > 0, "the class 2 turn keeps the last credit from the other input");
}

// Inputs 1 and 2 each keep one cell of a class queued for output 5 from cycle start on. The next
// cell is sent once the queue has been empty for 24 cycles, after the issued cell has left the
// input buffer, so that every head is in bank 0. served() lists the inputs of the issues of that
// class to output 5 from a cycle on.
struct KeepQueued {
  Bench& bench;
  int cls;
  int64_t start;
  std::array<int64_t, 3> empty_since{-1, -1, -1};
  std::array<bool, 3> sent{};
  int heads_in_bank1 = 0;
  uint32_t tag = 600;

  void step(int64_t now) {
    for (int input = 1; input <= 2; ++input) {
      const QueueState state = bench.model.queue_state(input, 5, cls);
      if (state.cocc >= 1) {
        sent[input] = false;
        empty_since[input] = -1;
        heads_in_bank1 += state.head_bank == 1;
        continue;
      }
      if (sent[input] || now < start) {
        continue;
      }
      if (empty_since[input] < 0) {
        empty_since[input] = now;
      }
      if (now - empty_since[input] >= 24) {
        bench.send(input, make_cell(cls, 5, tag++), now + 1);
        sent[input] = true;
      }
    }
  }

  std::vector<int> served(int64_t from) const {
    std::vector<int> inputs;
    for (const auto& [cycle, out] : bench.history) {
      if (!out.issue_valid || cycle - 1 < from) {
        continue;
      }
      for (int input = 1; input <= 2; ++input) {
        if (out.issue[input].matched && out.issue[input].output == 5 && out.issue[input].count >= 1 &&
            out.issue[input].cls == cls) {
          inputs.push_back(input);
        }
      }
    }
    return inputs;
  }
};

// After every issue the counts of inputs 1 and 2 differ by one at most
bool balanced_inputs(const std::vector<int>& inputs) {
  int difference = 0;
  for (int input : inputs) {
    difference += input == 1 ? 1 : -1;
    if (difference > 1 || difference < -1) {
      return false;
    }
  }
  return true;
}

bool alternate_inputs(const std::vector<int>& inputs) {
  for (size_t k = 1; k < inputs.size(); ++k) {
    if (inputs[k] == inputs[k - 1]) {
      return false;
    }
  }
  return true;
}

// The two cases that a single turn over every queue of an output left unserved, at 8 ports, with
// age limit 2 and the reserves committed in cycles 0 to 7. In case A class 2 keeps one credit per
// bank, classes 1 and 3 none, and the pool of 3 per bank is held by six paused class 3 cells, so
// input 0's promoted class 1 queue can take no credit while it owns O[5][1] and K[5][0]. In case B
// class 0 keeps one credit per bank, held by two of input 0's cells behind class 3 at the egress,
// and its third cell owns O[5][0] and K[5][0] with no credit. Output 5 frees one credit at a time,
// and inputs 1 and 2 must take the freed credits of their class in turn.
void test_credit_turn_mended_cases() {
  std::printf("credit turn, cases of a single turn per output\n");
  constexpr int64_t kEnd = 4000;

  Bench a(8);
  a.reset();
  a.apb_op(0, true, 0x128, 2);
  a.apb_op(2, true, 0x11C, 0x0001003C);
  a.apb_op(4, true, 0x008, 1);
  a.send(4, make_cell(0, 5, 700), 8);
  a.send(4, make_cell(0, 5, 701), 16);
  for (int k = 0; k < 6; ++k) {
    a.send(4, make_cell(3, 5, 702 + k), 208 + 8 * k);
  }
  a.send(0, make_cell(1, 5, 710), 848);
  a.send(0, make_cell(1, 5, 711), 856);
  KeepQueued class2{a, 2, 1048};
  a.hook = [&](int64_t now, CycleIn& in) {
    in.port[5].m_tready = now < 8 || (now >= 1048 && (now + 48) % 64 < 8);
    in.port[5].egress_xoff = now >= 808 ? 0x8 : 0;
    class2.step(now);
  };
  a.run_until(kEnd);
  const auto a_served = class2.served(1048);
  check(class2.heads_in_bank1 == 0, "case A: every class 2 head of inputs 1 and 2 is in bank 0");
  check(a_served.size() >= 40 && alternate_inputs(a_served),
        "case A: inputs 1 and 2 take class 2's freed credits in turn, " + std::to_string(a_served.size()) + " issues");
  const QueueState unfunded = a.model.queue_state(0, 5, 1);
  check(unfunded.promoted && unfunded.cocc == 2 && a.model.turn(5, 1) == Turn{0, 1, true} &&
            a.model.pool_turn(5, 0) == PoolTurn{1, true},
        "case A: input 0's class 1 queue waits promoted, owning O[5][1] and K[5][0]");

  Bench b(8);
  b.reset();
  b.apb_op(0, true, 0x128, 2);
  b.apb_op(2, true, 0x11C, 0x041E1D01);
  b.apb_op(4, true, 0x008, 1);
  for (int k = 0; k < 3; ++k) {
    b.send(0, make_cell(0, 5, 720 + k), 808 + 8 * k);
  }
  KeepQueued class3{b, 3, 8};
  b.hook = [&](int64_t now, CycleIn& in) {
    in.port[5].m_tready = now < 8 || (now + 24) % 64 < 8 || (now + 16) % 64 < 8;
    class3.step(now);
  };
  b.run_until(kEnd);
  const auto b_served = class3.served(1000);
  check(class3.heads_in_bank1 == 0, "case B: every class 3 head of inputs 1 and 2 is in bank 0");
  // Output 5 frees two credits 16 cycles apart in every 64, and each input takes one of them
  check(b_served.size() >= 80 && balanced_inputs(b_served),
        "case B: inputs 1 and 2 take class 3's freed credits in turn, " + std::to_string(b_served.size()) + " issues");
  const QueueState starved = b.model.queue_state(0, 5, 0);
  check(starved.promoted && starved.cocc == 1 && b.model.turn(5, 0) == Turn{0, 0, true} &&
            b.model.pool_turn(5, 0) == PoolTurn{0, true},
        "case B: input 0's third class 0 cell waits promoted, owning O[5][0] and K[5][0]");
}

int main() {
  test_reset();
  test_apb_across_reset();
  test_phases();
  test_pair();
  test_header_errors();
  test_framing();
  test_admission();
  test_engine();
  test_engine_diagonal();
  test_diagonal_slots();
  test_commit();
  test_backpressure();
  test_credits();
  test_ingress_pause();
  test_scheduler_pause();
  test_registers();
  test_ideal();
  test_mcast_basic();
  test_mcast_residue();
  test_mcast_speculative();
  test_age_promotion();
  test_egress_drr();
  test_stats_window();
  test_ecc_corrected();
  test_ecc_poison();
  test_ecc_tuser();
  test_flush();
  test_output_flush();
  test_single_plane_issue();
  test_fence_commit_boundary();
  test_plane_drain();
  test_fence_reset_load();
  test_fence_register();
  test_fenced_mcast();
  test_forced_beats();
  test_wait_registers();
  test_wait_enqueue();
  test_wait_sweep_edges();
  test_wait_emptied();
  test_wait_new_head();
  test_wait_commit();
  test_wait_band2();
  test_wait_wrap();
  test_wait_class_choice();
  test_disable_input();
  test_disable_output();
  test_disable_own_traffic();
  test_disable_registers();
  test_discard_registers();
  test_drain_idle();
  test_drain_input_last_cell();
  test_drain_output_tready();
  test_discard_stopped_upstream();
  test_discard_input_cases();
  test_discard_back_to_back();
  test_discard_input_flush();
  test_discard_missing_tlast();
  test_discard_output();
  test_discard_output_credits();
  test_discard_output_end();
  test_discard_output_flush();
  test_discard_output_link();
  test_owed_counts();
  test_drain_flushes();
  test_credit_turn();
  test_credit_turn_classes();
  test_credit_turn_banks();
  test_credit_turn_owner_without_credit();
  test_credit_turn_mended_cases();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
