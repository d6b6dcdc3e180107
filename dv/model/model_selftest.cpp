// Reference model self-test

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

struct ApbOp {
  int64_t setup;
  bool write;
  uint16_t address;
  uint32_t data;
  uint8_t strobe = 0xF;
  uint32_t rdata = 0;
  bool error = false;
  bool ready = false;
};

struct Bench {
  Model model;
  CycleIn in{};
  std::map<int64_t, CycleOut> history;
  std::vector<CellEvent> events;
  std::array<std::map<int64_t, std::pair<Beat, bool>>, kMaxPorts> beats;
  std::vector<ApbOp> apb;
  std::function<void(int64_t, CycleIn&)> hook;

  explicit Bench(int ports = 32) : model(make_params(ports)) {}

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
        if (op.setup == now || op.setup + 1 == now) {
          in.psel = true;
          in.penable = op.setup + 1 == now;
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
      CycleOut out;
      model.cycle(in, out);
      if (access) {
        access->rdata = out.prdata;
        access->error = out.pslverr;
        access->ready = out.pready;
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

Xfer xfer(int output, int cls, int count, int head_bank) {
  return Xfer{true, output, cls, count, head_bank};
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

  auto match = engine.run(requests, 2, 4, 8);
  check(match[0] == 0 && match[1] == -1 && match[2] == 2 && match[3] == -1,
        "first run matches (0,0) and (2,2)");
  check(engine.iterations() == 1, "first run takes one iteration");
  check(engine.grant_pointer(1, 0) == 1 && engine.accept_pointer(1, 0) == 1 &&
            engine.grant_pointer(1, 2) == 3 && engine.accept_pointer(1, 2) == 3 &&
            engine.grant_pointer(1, 1) == 0 && engine.grant_pointer(2, 0) == 0,
        "band 1 pointers move one past the accepted pairs");

  match = engine.run(requests, 2, 4, 8);
  check(match[0] == 1 && match[1] == 0 && match[2] == 2 && match[3] == -1,
        "second run follows the moved pointers");
  check(engine.grant_pointer(1, 0) == 2 && engine.accept_pointer(1, 0) == 2 &&
            engine.accept_pointer(1, 1) == 1 && engine.grant_pointer(1, 1) == 1,
        "second run pointers");

  EngineRequests drained = requests;
  for (auto& row : drained.req2) {
    row.fill(0);
  }
  match = engine.run(drained, 2, 4, 8);
  check(match[0] == -1 && match[1] == -1 && match[2] == 0 && match[3] == -1,
        "pairs of the previous matching use the second band");

  // Second-iteration accepts leave the pointers alone
  MatchEngine second(4);
  EngineRequests late;
  late.req[0][0] = late.req[0][1] = 1;
  late.req[1][1] = 1;
  late.req2 = late.req;
  match = second.run(late, 2, 4, 8);
  check(match[0] == 0 && match[1] == 1 && second.iterations() == 2,
        "second iteration matches (1,1)");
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
  match = capped.run(full, 1, 1, 8);
  check(match[0] == 0 && match[1] == -1 && match[2] == -1 && match[3] == -1,
        "band cap of one stops after one iteration");
  match = capped.run(full, 1, 1, 8);
  check(match[0] == 1 && match[1] == 0 && match[2] == -1 && match[3] == -1,
        "capped second run");

  // Higher band first
  MatchEngine banded(4);
  EngineRequests bands;
  bands.req[0][1] = 2;
  bands.req[0][0] = 1;
  bands.req[1][1] = 1;
  bands.req2 = bands.req;
  match = banded.run(bands, 2, 4, 8);
  check(match[0] == 1 && match[1] == -1, "band 2 phase runs before band 1");
  check(banded.grant_pointer(2, 1) == 1 && banded.accept_pointer(2, 0) == 2 &&
            banded.grant_pointer(1, 0) == 0 && banded.accept_pointer(1, 0) == 0,
        "only band 2 pointers move");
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
}

// Register map basics
void test_registers() {
  std::printf("registers\n");
  Bench bench;
  bench.reset();
  const int id = bench.apb_op(0, false, 0x000);
  const int build = bench.apb_op(2, false, 0x004);
  const int unmapped = bench.apb_op(4, false, 0x010);
  const int read_only = bench.apb_op(6, true, 0x000, 0);
  const int strobe = bench.apb_op(8, true, 0x114, 0x0000FFFF, 0x2);
  const int caps = bench.apb_op(10, false, 0x114);
  const int slot = bench.apb_op(20, false, 0x00C);
  const int beyond = bench.apb_op(22, false, 0x400 + 0x20 * 32);
  const int gap = bench.apb_op(24, false, 0x400 + 0x1C);
  bench.run_until(30);
  check(bench.apb[id].rdata == 0x454D4201 && bench.apb[id].ready && !bench.apb[id].error, "ID");
  check(bench.apb[build].rdata == 0x01000020, "BUILD");
  check(bench.apb[unmapped].error && bench.apb[read_only].error, "unmapped and read-only errors");
  check(!bench.apb[strobe].error && bench.apb[caps].rdata == 0x0F04, "byte strobe on CAPS");
  check(bench.apb[slot].rdata == 2, "SLOT in the setup phase");
  check(bench.apb[beyond].error && bench.apb[gap].error, "drop counter holes are unmapped");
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

}  // namespace

int main() {
  test_reset();
  test_phases();
  test_pair();
  test_header_errors();
  test_framing();
  test_admission();
  test_engine();
  test_commit();
  test_backpressure();
  test_credits();
  test_ingress_pause();
  test_registers();
  test_ideal();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
