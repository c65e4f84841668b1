#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vpc_switch.h"
#include "fabric.h"
#include "pc_switch_regs.h"
#include "scenario.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace pc {

// Setup, wait state and access of one APB transfer.
constexpr size_t kApbWriteCycles = 3;

// Coverage builds write the counts of each context when a run ends, to a file named from the
// environment so that every run of the test list keeps its own. Declare the writer after the
// Fabric, so that it writes before the model that holds the counters is freed.
struct CoverageWriter {
  VerilatedContext* context;
  ~CoverageWriter() {
#if VM_COVERAGE
    static int written = 0;
    if (const char* prefix = std::getenv("PC_COVERAGE_FILE"))
      context->coveragep()->write((std::string(prefix) + "-" + std::to_string(written++) + ".dat").c_str());
#endif
  }
};

// Every flop without a reset starts from a random value drawn from --seed, so a failing run
// reruns exactly. The switches of a fabric differ, because each model has its own name.
VerilatedContext* context_of(const Options& o) {
  auto* context = new VerilatedContext;
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  context->randReset(2);
  context->randSeed(int(o.seed & 0x7FFFFFFF));
  printf("initial state random, seed %d\n", context->randSeed());
  return context;
}

// BRING-UP
bool bring_up(Fabric& f, Checks& checks, int reset_cycles) {
  for (int s = 0; s < f.switch_count; s++) f.set_reset(s, true);
  for (int i = 0; i < reset_cycles; i++) f.step();
  for (int s = 0; s < f.switch_count; s++) f.set_reset(s, false);
  bool up = f.run(4000, [&] { return f.all_links_up(); });
  f.iso_period = 1000;
  return checks.check(up, "every link up within 4,000 cycles of reset (cycle %llu)", (unsigned long long)f.cycle);
}

bool drain(Fabric& f, uint64_t cycles) {
  return f.run(cycles, [&] {
    if (f.packet_limit && f.model.created() < f.packet_limit) return false;
    for (auto& n : f.nodes)
      if (n->queued() || n->unacked()) return false;
    return f.model.pending() == 0;
  });
}

void set_sources(Fabric& f, double load) {
  for (auto& s : f.sources) {
    s.load = load;
    s.dst = -1;
  }
}

void stop_sources(Fabric& f) {
  for (auto& s : f.sources) s.load = 0;
}

// REPORT
void print_throughput(Fabric& f, uint64_t start, uint64_t end) {
  double span = end > start ? double(end - start) : 1.0;
  printf("\nThroughput per destination, payload words per cycle over cycles %llu to %llu:\n",
         (unsigned long long)start, (unsigned long long)end);
  for (int n = 0; n < f.node_count; n++)
    printf("  node %2d  %6llu packets  %.3f\n", n, (unsigned long long)f.model.delivered_packets[n],
           f.model.delivered_words[n] / span);
}

int saqs_in_use(uint32_t status) {
  return __builtin_popcount(status & PC_SW_ISO_STATUS_IN_MASK) + __builtin_popcount(status & PC_SW_ISO_STATUS_OUT_MASK);
}

void print_isolation(Fabric& f) {
  if (!f.iso_readable || f.iso_history.empty()) {
    printf("\nIsolation queues in use per port: n/a, %s\n",
           f.iso_readable ? "no sample taken" : "ISO_STATUS could not be read (PSLVERR)");
    return;
  }
  printf("\nIsolation queues in use per port over time, input/output SAQs, printed when they change:\n");
  const int max_lines = 60;
  int lines = 0;
  const std::vector<uint32_t>* last = nullptr;
  std::vector<int> peak(f.iso_history.front().status.size(), 0);
  for (const auto& sample : f.iso_history) {
    for (size_t i = 0; i < peak.size(); i++) peak[i] = std::max(peak[i], saqs_in_use(sample.status[i]));
    if (last && *last == sample.status) continue;
    last = &sample.status;
    if (++lines > max_lines) continue;
    printf("  %8llu ", (unsigned long long)sample.cycle);
    for (int sw = 0; sw < f.switch_count; sw++) {
      printf(" sw%d", sw);
      for (int p = 0; p < kPorts; p++) {
        uint32_t v = sample.status[sw * kPorts + p];
        printf(" %d/%d", __builtin_popcount(v & PC_SW_ISO_STATUS_IN_MASK),
               __builtin_popcount(v & PC_SW_ISO_STATUS_OUT_MASK));
      }
    }
    printf("\n");
  }
  if (lines > max_lines) printf("  (%d more changes)\n", lines - max_lines);
  printf("  peak SAQs in use per port:");
  for (int sw = 0; sw < f.switch_count; sw++) {
    printf(" sw%d", sw);
    for (int p = 0; p < kPorts; p++) printf(" %d", peak[sw * kPorts + p]);
  }
  printf("\n");
}

struct PortCounters {
  uint32_t value[9];
  bool error;
};

void report(Fabric& f, Checks& checks, uint64_t start, uint64_t end, bool counters_exact) {
  print_throughput(f, start, end);

  print_isolation(f);

  // ENDNODE COUNTERS
  EndnodeCounters sum{};
  RxCounters rx{};
  for (auto& n : f.nodes) {
    sum.starts += n->count.starts;
    sum.replays += n->count.replays;
    sum.ack_timeouts += n->count.ack_timeouts;
    sum.naks_sent += n->count.naks_sent;
    sum.naks_received += n->count.naks_received;
    sum.charges_sent += n->count.charges_sent;
    sum.retrain_requests += n->count.retrain_requests;
    sum.restarts += n->count.restarts;
    sum.xoff_received += n->count.xoff_received;
    sum.xon_received += n->count.xon_received;
    sum.xoff_held_cycles += n->count.xoff_held_cycles;
    sum.resumes += n->count.resumes;
    sum.credit_violations += n->count.credit_violations;
    rx.ctrl_crc += n->rx.count.ctrl_crc;
    rx.header_crc += n->rx.count.header_crc;
    rx.payload_crc += n->rx.count.payload_crc;
    rx.framing += n->rx.count.framing;
    rx.seq_gap += n->rx.count.seq_gap;
    rx.seq_dup += n->rx.count.seq_dup;
    rx.null_ends += n->rx.count.null_ends;
    rx.unexplained += n->rx.count.unexplained;
  }
  uint64_t damaged = 0, dropped = 0, retrains = 0;
  for (auto& link : f.links) {
    damaged += link.ab.corrupted + link.ba.corrupted;
    dropped += link.ab.dropped + link.ba.dropped;
    retrains += link.retrains;
  }
  printf("\nRetry and error counters, endnodes (sum):\n");
  printf("  STARTs %llu, replays %llu, ACK timeouts %llu, NAKs sent %llu, NAKs received %llu, CHARGEs %llu\n",
         (unsigned long long)sum.starts, (unsigned long long)sum.replays, (unsigned long long)sum.ack_timeouts,
         (unsigned long long)sum.naks_sent, (unsigned long long)sum.naks_received,
         (unsigned long long)sum.charges_sent);
  printf("  retrain requests %llu, link restarts %llu, resumes %llu, credit violations by the switch %llu\n",
         (unsigned long long)sum.retrain_requests, (unsigned long long)sum.restarts, (unsigned long long)sum.resumes,
         (unsigned long long)sum.credit_violations);
  printf("  XOFFs %llu, XONs %llu, cycles a packet was held by Xoff %llu\n", (unsigned long long)sum.xoff_received,
         (unsigned long long)sum.xon_received, (unsigned long long)sum.xoff_held_cycles);
  printf("  received: control CRC %llu, header CRC %llu, payload CRC %llu, framing %llu, gaps %llu, duplicates %llu, "
         "END_NULL %llu, CRC errors without a PHY error %llu\n",
         (unsigned long long)rx.ctrl_crc, (unsigned long long)rx.header_crc, (unsigned long long)rx.payload_crc,
         (unsigned long long)rx.framing, (unsigned long long)rx.seq_gap, (unsigned long long)rx.seq_dup,
         (unsigned long long)rx.null_ends, (unsigned long long)rx.unexplained);
  printf("  PHY: words damaged %llu, control words dropped %llu, retrains %llu\n", (unsigned long long)damaged,
         (unsigned long long)dropped, (unsigned long long)retrains);

  // SWITCH REGISTERS
  static const char* names[9] = {"RX_PKTS", "RX_BYTES", "TX_PKTS", "TX_BYTES", "RX_DISC",
                                 "IN_DROP", "OUT_DROP", "REPLAYS", "ERRORS"};
  printf("\nRetry and error counters, switch registers:\n  sw port");
  for (auto* name : names) printf(" %9s", name);
  printf("\n");
  bool counters_match = true;
  bool apb_ok = true;
  uint64_t mon_errors = 0;
  for (int s = 0; s < f.switch_count; s++) {
    for (int p = 0; p < kPorts; p++) {
      PortCounters c{};
      for (int k = 0; k < 9; k++) {
        bool error = false;
        c.value[k] = f.apb_read(s, PC_SW_PORT_CNT_BASE(p) + 4 * k, &error);
        apb_ok &= !error;
      }
      printf("  %2d %4d", s, p);
      for (auto v : c.value) printf(" %9u", v);
      printf("\n");
      PortMonitor& mon = f.switches[s].monitor[p];
      mon_errors += mon.rx.count.unexplained;
      if (counters_exact) {
        bool match = c.value[0] == uint32_t(mon.rx.count.headers) && c.value[2] == uint32_t(mon.tx_ends) &&
                     c.value[3] == uint32_t(8 * mon.tx_payload_words) && c.value[4] == 0 && c.value[5] == 0 &&
                     c.value[6] == 0;
        if (!match && counters_match)
          printf("  switch %d port %d: monitors saw %llu accepted headers, %llu packet ends, %llu payload words sent\n",
                 s, p, (unsigned long long)mon.rx.count.headers, (unsigned long long)mon.tx_ends,
                 (unsigned long long)mon.tx_payload_words);
        counters_match &= match;
      }
    }
    bool error = false;
    uint32_t cap = f.apb_read(s, PC_SW_ERR_CAP, &error);
    uint32_t status = f.apb_read(s, PC_SW_LINK_STATUS, &error);
    printf("  switch %d: LINK_STATUS %02x, ERR_CAP %08x (code %u, unit %u, port %u)\n", s, status & 0xFF, cap,
           (cap & PC_SW_ERR_CAP_CODE_MASK) >> PC_SW_ERR_CAP_CODE_SHIFT,
           (cap & PC_SW_ERR_CAP_UNIT_MASK) >> PC_SW_ERR_CAP_UNIT_SHIFT,
           (cap & PC_SW_ERR_CAP_PORT_MASK) >> PC_SW_ERR_CAP_PORT_SHIFT);
  }
  for (int s = 0; s < f.switch_count; s++) {
    uint64_t replays = 0, naks = 0, xoff = 0, xon = 0, restarts = 0;
    for (auto& mon : f.switches[s].monitor) {
      replays += mon.tx_replayed_starts;
      naks += mon.tx_naks;
      xoff += mon.tx_xoff;
      xon += mon.tx_xon;
      restarts += mon.restarts;
    }
    printf("  switch %d at its pins: replayed STARTs %llu, NAKs %llu, XOFFs %llu, XONs %llu, link restarts %llu\n", s,
           (unsigned long long)replays, (unsigned long long)naks, (unsigned long long)xoff, (unsigned long long)xon,
           (unsigned long long)restarts);
  }
  checks.check(apb_ok, "counter reads complete without PSLVERR");
  if (counters_exact)
    checks.check(counters_match, "switch traffic counters equal what the port monitors saw, no drops or discards");

  // REFERENCE MODEL
  f.model.finish(f.cycle);
  printf("\nReference model: %zu packets, %llu delivered, %llu excused by a reset and lost, %llu lost, %llu mismatches\n",
         f.model.created(), (unsigned long long)f.model.delivered, (unsigned long long)f.model.written_off,
         (unsigned long long)f.model.lost, (unsigned long long)f.model.mismatches);
  if (f.model.delivered)
    printf("Network latency, first START to END at the destination: mean %.1f, max %llu cycles\n",
           double(f.model.latency_sum) / f.model.delivered, (unsigned long long)f.model.latency_max);
  for (int s = 0; s < f.switch_count; s++) {
    auto& sw = f.switches[s];
    if (sw.latency_count)
      printf("Switch %d header in to header out: mean %.1f, max %llu cycles over %llu packets\n", s,
             double(sw.latency_sum) / sw.latency_count, (unsigned long long)sw.latency_max,
             (unsigned long long)sw.latency_count);
  }
  printf("\n");
  checks.check(f.model.mismatches == 0, "reference model and invariants: %llu mismatches",
               (unsigned long long)f.model.mismatches);
  checks.check(f.model.lost == 0, "no packet lost (%llu lost)", (unsigned long long)f.model.lost);
  checks.check(!f.watchdog_fired, "watchdog: delivery never stalled for %llu cycles",
               (unsigned long long)f.options.watchdog);
  checks.check(rx.unexplained == 0 && mon_errors == 0, "no CRC error on a word the PHY left intact");
  checks.check(sum.credit_violations == 0, "the switch never passed an endnode's credit limit");
}

// SCENARIOS

uint64_t default_packets(const Options& o, uint64_t single, uint64_t fabric) {
  if (o.packets) return uint64_t(o.packets);
  return o.topo == "single" ? single : fabric;
}

void uniform(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  f.packet_limit = default_packets(o, 2000, 3000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "all %llu packets delivered at load %.2f", (unsigned long long)f.packet_limit, o.load);
  report(f, checks, start, f.cycle, true);
}

void idle_latency(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  f.run(600, nullptr);
  std::mt19937_64 rng(o.seed);
  int trials = o.packets ? o.packets : 24;
  int measured = 0;
  for (int t = 0; t < trials; t++) {
    int src = int(rng() % f.node_count);
    int dst = int(rng() % (f.node_count - 1));
    if (dst >= src) dst++;
    int len = t % 3 == 0 ? 1 : t % 3 == 1 ? kMaxLen : 1 + int(rng() % kMaxLen);
    uint64_t before = 0;
    for (auto& s : f.switches) before += s.latency_count;
    f.nodes[src]->enqueue(f.model.create(src, dst, len, f.cycle));
    bool ok = f.run(1000, [&] { return f.model.pending() == 0; });
    uint64_t after = 0;
    for (auto& s : f.switches) after += s.latency_count;
    measured += ok && after > before;
    f.run(100, nullptr);
  }
  uint64_t worst = 0;
  for (auto& s : f.switches) worst = std::max(worst, s.latency_max);
  checks.check(measured == trials, "%d of %d single packets measured at every switch they crossed", measured, trials);
  checks.check(measured > 0 && worst <= 24, "idle latency, header in to header out, at most 24 cycles (worst %llu)",
               (unsigned long long)worst);
  report(f, checks, 0, f.cycle, true);
}

void backpressure(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  f.packet_limit = default_packets(o, 3000, 4000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  int victim = 0;
  f.run(3000, nullptr);
  f.nodes[victim]->freeze_credit = true;
  uint64_t words_before = f.model.delivered_words[victim];
  f.run(4000, nullptr);
  uint64_t words_frozen = f.model.delivered_words[victim] - words_before;
  f.nodes[victim]->freeze_credit = false;
  printf("node %d held its credit limit for 4,000 cycles and took %llu payload words meanwhile\n", victim,
         (unsigned long long)words_frozen);
  checks.check(words_frozen <= (32 + 8) * kCellWords,
               "a node that returns no credit gets at most its window and the packet in flight (%llu words)",
               (unsigned long long)words_frozen);
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "all packets delivered after the credits resume");
  report(f, checks, start, f.cycle, true);
}

Channel& toward_switch(Fabric& f, int sw, int port) {
  for (auto& link : f.links) {
    if (!link.b.node && link.b.index == sw && link.b.port == port) return link.ab;
    if (!link.a.node && link.a.index == sw && link.a.port == port) return link.ba;
  }
  return f.links.front().ab;
}

// Steps until every port in the mask has sent INIT with reply 1. Returns the
// cycles taken, or -1 after the limit.
int init_answered(Fabric& f, int sw, uint32_t ports, int limit) {
  uint64_t from = f.cycle;
  uint32_t answered = 0;
  while (f.cycle < from + uint64_t(limit)) {
    f.step();
    for (int p = 0; p < kPorts; p++) {
      const Word& w = f.switches[sw].tx[p];
      if (w.ctrl && ctrl_type(w.data) == kInit && body_reply(ctrl_body(w.data))) answered |= 1u << p;
    }
    if ((answered & ports) == ports) return int(f.cycle - from);
  }
  return -1;
}

void reset_under_traffic(Fabric& f, Checks& checks, const Options& o, int reset_cycles) {
  if (!bring_up(f, checks, reset_cycles)) return;
  f.packet_limit = default_packets(o, 3000, 4000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  int victim = o.topo == "single" ? 0 : 4;
  f.run(4000, nullptr);

  // Hold the reset until a word is two cycles from the switch, so that the
  // first cycle out of reset, the second after rst_n rises, carries an APB
  // read and a word on the links.
  // Endnodes restart their links so that an INIT, which the port must take and
  // answer, reaches every port. Between switches the neighbours stop sending
  // once their credits run out, so only one START can be had, which the port
  // must ignore until its link is up.
  f.set_reset(victim, true);
  for (int i = 0; i < 16; i++) f.step();
  bool endnodes = true;
  for (int p = 0; p < kPorts; p++) endnodes &= f.switches[victim].peer[p].node;
  if (endnodes)
    for (int p = 0; p < kPorts; p++) f.nodes[f.switches[victim].peer[p].index]->reset_link();
  uint32_t arriving = 0;
  for (int i = 0; i < 2000; i++) {
    arriving = 0;
    for (int p = 0; p < kPorts; p++) {
      const Word& w = toward_switch(f, victim, p).ahead(1);
      if (w.valid && w.ctrl && ctrl_type(w.data) == (endnodes ? kInit : kStart)) arriving |= 1u << p;
    }
    if (endnodes ? arriving == 0xFF : arriving != 0) break;
    f.step();
  }
  f.set_reset(victim, false);
  f.step();
  f.queue_apb(victim, false, PC_SW_ID, 0);
  uint64_t first = f.cycle;
  if (endnodes) {
    int answered = init_answered(f, victim, 0xFF, 16);
    checks.check(arriving == 0xFF && answered >= 0,
                 "an INIT reached every port in the first cycle after reset, each answered with reply 1 (%d cycles)",
                 answered);
  } else {
    checks.check(arriving != 0, "a START reached the switch in the first cycle after reset (ports %02x)", arriving);
  }
  while (f.switches[victim].apb.busy && f.cycle < first + 16) f.step();
  checks.check(f.switches[victim].apb.setup_cycle == first && f.switches[victim].apb.rdata == PC_SW_ID_VALUE &&
                   !f.switches[victim].apb.error,
               "an APB read in the first cycle after reset returns ID %08x", f.switches[victim].apb.rdata);

  bool up = f.run(4000, [&] { return f.all_links_up(); });
  checks.check(up, "every link up again after the reset");
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "traffic after the reset delivered");
  report(f, checks, start, f.cycle, false);
}

// Four endnodes send to the endnode on the reset port at full rate, so that the
// other inputs allocate SAQs for it and hold markers when the reset comes.
void port_reset(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  int port = o.port & 7;
  int victim_node = f.node_count == 8 ? port : port % 4;  // the endnode on that port of switch 0
  f.packet_limit = default_packets(o, 3000, 4000);
  f.iso_period = 500;
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  f.run(3000, nullptr);
  int hot = 0;
  for (int n = 0; n < f.node_count && hot < 4; n++) {
    if (n == victim_node) continue;
    f.sources[n].load = 1.0;
    f.sources[n].dst = victim_node;
    hot++;
  }
  f.run(1000, nullptr);

  // RESET WITH SAQS IN USE
  bool sampled = f.sample_isolation();
  int in_use = 0;
  if (sampled)
    for (int p = 0; p < kPorts; p++) in_use += saqs_in_use(f.iso_history.back().status[p]);
  checks.check(sampled && in_use > 0, "SAQs in use in switch 0 when port %d is reset (%s)", port,
               sampled ? std::to_string(in_use).c_str() : "ISO_STATUS unreadable");
  f.apb_write(0, PC_SW_PORT_CTRL(port), PC_SW_PORT_CTRL_RESET);
  f.run(100, nullptr);
  bool error = false;
  uint32_t held = f.apb_read(0, PC_SW_ISO_STATUS(port), &error);
  checks.check(!error && held == 0, "ISO_STATUS of port %d reads 0 while the port is held in reset (%08x%s)", port,
               held, error ? ", PSLVERR" : "");
  f.run(100, nullptr);

  // RESET RELEASE
  // The write that clears RESET takes its setup cycle, the register block's
  // wait state and its access cycle. Meanwhile the other endnodes send at full
  // rate among themselves, and the endnode on the port restarts its link every
  // cycle, so that an INIT is always near. The write starts when an INIT and a
  // packet or control word on every other port are three cycles away, so the
  // first cycle after the reset carries an INIT on the port, a word on every
  // other port and an APB read.
  LinkEnd peer = f.switches[0].peer[port];
  Channel& toward = toward_switch(f, 0, port);
  auto init_at = [](const Word& w) { return w.valid && w.ctrl && ctrl_type(w.data) == kInit; };
  auto busy_at = [](const Word& w) { return w.valid && !(w.ctrl && ctrl_type(w.data) == kIdle); };
  std::vector<int> others;
  for (int p = 0; p < kPorts; p++)
    if (p != port) others.push_back(p);
  for (size_t k = 0; k < others.size(); k++) {
    Source& source = f.sources[f.switches[0].peer[others[k]].index];
    source.load = 1.0;
    source.dst = f.switches[0].peer[others[(k + 1) % others.size()]].index;
  }
  bool aligned = false;
  for (int i = 0; i < 4000 && !aligned; i++) {
    if (peer.node) f.nodes[peer.index]->reset_link();
    aligned = !peer.node || init_at(toward.ahead(kApbWriteCycles));
    for (int p : others) aligned &= busy_at(toward_switch(f, 0, p).ahead(kApbWriteCycles));
    if (!aligned) f.step();
  }
  f.queue_apb(0, true, PC_SW_PORT_CTRL(port), 0);
  while (f.switches[0].apb.busy) f.step();
  uint64_t first = f.cycle;
  int busy_ports = 0;
  for (int p : others) busy_ports += busy_at(toward_switch(f, 0, p).peek());
  bool init_first = init_at(toward.peek());
  set_sources(f, o.load);
  f.queue_apb(0, false, PC_SW_PORT_CTRL(port), 0);
  if (peer.node) {
    int answered = init_answered(f, 0, 1u << port, 16);
    checks.check(init_first && answered >= 0,
                 "an INIT reached port %d in the first cycle after its reset and was answered with reply 1 (%d cycles)",
                 port, answered);
  }
  while (f.switches[0].apb.busy) f.step();
  checks.check(f.switches[0].apb.setup_cycle == first && !f.switches[0].apb.error && f.switches[0].apb.rdata == 0,
               "an APB read of PORT_CTRL(%d) in the first cycle after the reset returns 0 (%08x)", port,
               f.switches[0].apb.rdata);
  checks.check(busy_ports == kPorts - 1, "a word other than IDLE reached each other port in that cycle (%d of %d)",
               busy_ports, kPorts - 1);

  bool up = f.run(4000, [&] { return f.all_links_up(); });
  checks.check(up, "port %d link up again after its soft reset", port);
  checks.check(f.switches[0].monitor[port].restarts >= 2, "port %d came up without resume after its reset", port);
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "traffic delivered after the port reset, other ports lose nothing");
  f.run(1000, nullptr);
  sampled = f.sample_isolation();
  in_use = 0;
  if (sampled)
    for (int p = 0; p < kPorts; p++) in_use += saqs_in_use(f.iso_history.back().status[p]);
  checks.check(sampled && in_use == 0, "every SAQ released once the traffic has drained (%s in use)",
               sampled ? std::to_string(in_use).c_str() : "ISO_STATUS unreadable");
  report(f, checks, start, f.cycle, false);
}

void apb_smoke(Fabric& f, Checks& checks, const Options&) {
  if (!bring_up(f, checks, 16)) return;
  bool error = false;

  // RESET VALUES
  struct Reset {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const Reset resets[] = {
      {PC_SW_ID, PC_SW_ID_VALUE, "ID"},
      {PC_SW_VERSION, PC_SW_VERSION_VALUE, "VERSION"},
      {PC_SW_CTRL, PC_SW_CTRL_RESET, "CTRL"},
      {PC_SW_IN_XOFF, PC_SW_IN_XOFF_RESET, "IN_XOFF"},
      {PC_SW_IN_XON, PC_SW_IN_XON_RESET, "IN_XON"},
      {PC_SW_OUT_XOFF, PC_SW_OUT_XOFF_RESET, "OUT_XOFF"},
      {PC_SW_OUT_XON, PC_SW_OUT_XON_RESET, "OUT_XON"},
      {PC_SW_CREDIT_WINDOW, PC_SW_CREDIT_WINDOW_RESET, "CREDIT_WINDOW"},
      {PC_SW_REFRESH, PC_SW_REFRESH_RESET, "REFRESH"},
      {PC_SW_ACK_TIMEOUT, PC_SW_ACK_TIMEOUT_RESET, "ACK_TIMEOUT"},
      {PC_SW_HOL_TIMEOUT, PC_SW_HOL_TIMEOUT_RESET, "HOL_TIMEOUT"},
      {PC_SW_RETRAIN_LIMIT, PC_SW_RETRAIN_LIMIT_RESET, "RETRAIN_LIMIT"},
      {PC_SW_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {PC_SW_ERR_CAP, 0, "ERR_CAP"},
      {PC_SW_PORT_CTRL(3), 0, "PORT_CTRL(3)"},
      {PC_SW_ISO_STATUS(3), 0, "ISO_STATUS(3)"},
  };
  for (const auto& r : resets) {
    uint32_t v = f.apb_read(0, r.addr, &error);
    checks.check(v == r.value && !error, "%s reads %08x after reset (expected %08x)", r.name, v, r.value);
  }
  // The INIT exchange may restart a link once, which sets LINK_DOWN.
  uint32_t irq_status = f.apb_read(0, PC_SW_IRQ_STATUS, &error);
  checks.check((irq_status & ~PC_SW_IRQ_LINK_DOWN_MASK) == 0, "IRQ_STATUS holds no bit other than LINK_DOWN (%08x)",
               irq_status);
  uint32_t links = f.apb_read(0, PC_SW_LINK_STATUS, &error);
  checks.check((links & 0xFF) == 0xFF, "LINK_STATUS shows every link up (%02x)", links & 0xFF);

  // READ AND WRITE
  struct Field {
    uint32_t addr;
    uint32_t mask;
    uint32_t reset;
    const char* name;
  };
  const Field fields[] = {
      {PC_SW_REFRESH, PC_SW_REFRESH_MASK, PC_SW_REFRESH_RESET, "REFRESH"},
      {PC_SW_HOL_TIMEOUT, PC_SW_HOL_TIMEOUT_MASK, PC_SW_HOL_TIMEOUT_RESET, "HOL_TIMEOUT"},
      {PC_SW_IN_XOFF, PC_SW_THRESHOLD_MASK, PC_SW_IN_XOFF_RESET, "IN_XOFF"},
      {PC_SW_IRQ_ENABLE, 0x00FFFF03u, 0, "IRQ_ENABLE"},
  };
  for (const auto& fl : fields) {
    f.apb_write(0, fl.addr, 0xFFFFFFFFu, 0xF, &error);
    uint32_t all = f.apb_read(0, fl.addr);
    f.apb_write(0, fl.addr, 0x5A5A5A5Au & fl.mask, 0x1, &error);
    uint32_t low = f.apb_read(0, fl.addr);
    f.apb_write(0, fl.addr, 0, 0x0, &error);
    uint32_t none = f.apb_read(0, fl.addr);
    f.apb_write(0, fl.addr, fl.reset);
    uint32_t back = f.apb_read(0, fl.addr);
    uint32_t expect_low = (fl.mask & 0xFFFFFF00u) | (0x5Au & fl.mask);
    checks.check(all == fl.mask && low == expect_low && none == low && back == fl.reset && !error,
                 "%s: ones read %08x, byte-0 strobe %08x, no strobe %08x, restore %08x", fl.name, all, low, none,
                 back);
  }

  // ERRORS
  f.apb_read(0, 0x00C, &error);
  checks.check(error, "PSLVERR on a read of unmapped 0x00C");
  uint32_t v = f.apb_read(0, PC_SW_PORT_CNT_BASE(1) + 0x28, &error);
  checks.check(error && v == 0, "PSLVERR and zero on a read of unmapped 0x168");
  f.apb_write(0, PC_SW_ID, 0, 0xF, &error);
  checks.check(error && f.apb_read(0, PC_SW_ID) == PC_SW_ID_VALUE, "a write to ID is refused and changes nothing");
  f.apb_write(0, PC_SW_ISO_STATUS(3), 0xF0F, 0xF, &error);
  checks.check(error && f.apb_read(0, PC_SW_ISO_STATUS(3)) == 0, "a write to ISO_STATUS is refused and changes nothing");

  // COUNTER WRITES
  f.apb_write(0, PC_SW_TX_REPLAYS(2), 1234);
  checks.check(f.apb_read(0, PC_SW_TX_REPLAYS(2)) == 1234, "a traffic counter takes a written value");
  f.apb_write(0, PC_SW_TX_REPLAYS(2), 0);

  // LINK DOWN INTERRUPT
  f.apb_write(0, PC_SW_IRQ_ENABLE, PC_SW_IRQ_LINK_DOWN(3));
  f.apb_write(0, PC_SW_PORT_CTRL(3), PC_SW_PORT_CTRL_RESET);
  f.run(8, nullptr);
  uint32_t status = f.apb_read(0, PC_SW_IRQ_STATUS);
  bool irq = f.switches[0].top->irq_o;
  checks.check((status & PC_SW_IRQ_LINK_DOWN(3)) && irq, "a port reset sets LINK_DOWN(3) and raises irq_o (%08x)",
               status);
  f.apb_write(0, PC_SW_PORT_CTRL(3), 0);
  f.apb_write(0, PC_SW_IRQ_STATUS, PC_SW_IRQ_LINK_DOWN(3));
  f.run(4, nullptr);
  status = f.apb_read(0, PC_SW_IRQ_STATUS);
  checks.check(!(status & PC_SW_IRQ_LINK_DOWN(3)) && !f.switches[0].top->irq_o,
               "writing 1 clears LINK_DOWN(3) and drops irq_o (%08x)", status);
  f.apb_write(0, PC_SW_IRQ_ENABLE, 0);
  f.run(2000, [&] { return f.all_links_up(); });
  f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
  for (int p = 0; p < kPorts; p++)
    for (int k = 0; k < 8; k++) f.apb_write(0, PC_SW_PORT_CNT_BASE(p) + 4 * k, 0);
  for (int p = 0; p < kPorts; p++) f.apb_write(0, PC_SW_ERRORS(p), 0);

  // COUNTERS UNDER TRAFFIC
  // The port monitors restart their counts here, so the counters are compared with
  // what crossed the pins from now on.
  Options o = f.options;
  o.scenario = "apb";
  uint64_t start = f.cycle;
  for (int p = 0; p < kPorts; p++) {
    PortMonitor& mon = f.switches[0].monitor[p];
    mon.rx.count = RxCounters{};
    mon.tx_ends = 0;
    mon.tx_payload_words = 0;
  }
  f.packet_limit = f.model.created() + 1000;
  set_sources(f, 0.5);
  bool done = drain(f, 200000);
  checks.check(done, "1,000 packets delivered after the register test");
  report(f, checks, start, f.cycle, true);
}

// RELEASE ORDER
// The last releases of the SAQs allocated before a cycle, from the model's mirror,
// each with the cycles (relative to that cycle) at which it last became empty,
// unblocked and clear of its Xoff flag, and its XON: the one sent upstream for an
// input SAQ, the internal one taken by the bus for an output SAQ. SAQs allocated
// later are counted apart, because the uniform traffic makes some of its own.
void print_releases(Fabric& f, uint64_t from, size_t shown) {
  std::vector<ReleaseRecord> before;
  size_t later = 0;
  uint64_t later_first = 0;
  uint64_t later_last = 0;
  for (const auto& r : f.model.release_log) {
    if (r.allocated < from) {
      before.push_back(r);
      continue;
    }
    later++;
    if (!later_first || r.allocated < later_first) later_first = r.allocated;
    later_last = std::max(later_last, r.cycle);
  }
  auto at = [from](uint64_t cycle) {
    return cycle ? std::to_string((long long)cycle - (long long)from) : std::string("-");
  };
  printf("Last releases of the SAQs allocated before cycle %llu, with their conditions (cycles after it):\n",
         (unsigned long long)from);
  for (size_t i = before.size() > shown ? before.size() - shown : 0; i < before.size(); i++) {
    const ReleaseRecord& r = before[i];
    printf("  %6s  switch %d %s %d entry %d, prefix %x/%d, allocated %s: empty %s, unblocked %s, Xoff cleared %s%s, "
           "XON %s\n",
           at(r.cycle).c_str(), r.sw, r.side == kSideIn ? "input" : "output", r.port, r.entry, r.prefix, r.len,
           at(r.allocated).c_str(), at(r.emptied).c_str(), at(r.unblocked).c_str(), at(r.xoff_cleared).c_str(),
           r.xoff_cleared ? (r.xoff_aged ? " by age" : " by XON") : "", at(r.xon).c_str());
  }
  printf("SAQs allocated from cycle %llu on and released: %zu", (unsigned long long)from, later);
  if (later) printf(", the first allocated %s, the last released %s", at(later_first).c_str(), at(later_last).c_str());
  printf("\n");
}

// With isolation off the hot spot must hurt the other destinations, which
// shows that the isolated run depends on its SAQs.
void hotspot(Fabric& f, Checks& checks, const Options& o, bool isolation) {
  if (!bring_up(f, checks, 16)) return;
  if (!isolation)
    for (int s = 0; s < f.switch_count; s++) f.apb_write(s, PC_SW_CTRL, f.apb_read(s, PC_SW_CTRL) & ~PC_SW_CTRL_ISO_EN);
  const int hot = 0;
  std::vector<int> hot_sources = f.node_count == 16 ? std::vector<int>{4, 8, 12, 1} : std::vector<int>{1, 2, 3, 4};
  std::vector<bool> is_hot(f.node_count, false);
  for (int n : hot_sources) is_hot[n] = true;

  // The hot destination is one of the uniform senders.
  for (int n = 0; n < f.node_count; n++) {
    f.sources[n].load = is_hot[n] ? 0 : 0.7;
    f.sources[n].dst = -1;
    f.sources[n].tag = 0;
  }
  auto cold_words = [&] {
    uint64_t words = 0;
    for (int n = 0; n < f.node_count; n++)
      if (n != hot) words += f.model.delivered_words[n];
    return words;
  };
  auto all_free = [&](const Fabric::IsoSample& sample) {
    for (uint32_t v : sample.status)
      if (saqs_in_use(v)) return false;
    return true;
  };

  // BEFORE THE WINDOW
  uint64_t window = o.cycles ? o.cycles : 30000;
  f.iso_period = 500;
  f.run(5000, nullptr);
  uint64_t before_start = f.cycle;
  uint64_t before_words = cold_words();
  f.run(10000, nullptr);
  double before = double(cold_words() - before_words) / double(f.cycle - before_start);
  int busy_before = 0;
  for (const auto& sample : f.iso_history) busy_before += sample.cycle >= before_start && !all_free(sample);

  // HOT SPOT
  // A short injection queue keeps the hot sources busy without a backlog that
  // would take tens of thousands of cycles to drain after the window.
  for (int n : hot_sources) {
    f.sources[n].load = 1.0;
    f.sources[n].dst = hot;
    f.sources[n].tag = 1;
    f.sources[n].queue_limit = 16;
  }
  uint64_t during_start = f.cycle;
  uint64_t during_words = cold_words();
  f.run(window, nullptr);
  double during = double(cold_words() - during_words) / double(f.cycle - during_start);
  for (int n : hot_sources) f.sources[n].load = 0;

  printf("Throughput to the other destinations: %.3f words per cycle before the hot spot, %.3f during it\n", before,
         during);
  if (isolation)
    checks.check(during >= 0.9 * before, "throughput to the other destinations within 10%% during the hot spot (%.1f%%)",
                 before > 0 ? 100.0 * during / before : 0.0);
  else
    checks.check(during < 0.9 * before,
                 "with isolation off, throughput to the other destinations falls by more than 10%% (%.1f%% of before)",
                 before > 0 ? 100.0 * during / before : 0.0);

  // RELEASE
  // The uniform traffic goes on while the hot-spot backlog drains and for 1,500
  // cycles after its last delivery, with ISO_STATUS sampled every 50 cycles.
  f.iso_period = 50;
  bool hot_drained = f.run(200000, [&] { return f.model.delivered_tag[1] == f.model.created_tag[1]; });
  uint64_t last_hot = f.model.last_delivery_tag[1];
  f.run(1500, nullptr);
  uint64_t free_at = 0;
  for (const auto& sample : f.iso_history) {
    if (sample.cycle >= last_hot && all_free(sample)) {
      free_at = sample.cycle;
      break;
    }
  }
  printf("Samples with a SAQ in use before the hot spot: %d. Last hot-spot delivery at cycle %llu, every SAQ free at "
         "%s\n",
         busy_before, (unsigned long long)last_hot, free_at ? std::to_string(free_at).c_str() : "no sample");
  if (isolation) print_releases(f, last_hot, 12);
  checks.check(hot_drained, "every hot-spot packet delivered after the window");
  checks.check(f.iso_readable && free_at && free_at - last_hot <= 1000,
               "every isolation queue free within 1,000 cycles of the last hot-spot delivery (%s)",
               !f.iso_readable ? "ISO_STATUS unreadable"
               : free_at       ? (std::to_string(free_at - last_hot) + " cycles").c_str()
                               : "never free");
  f.iso_period = 500;
  stop_sources(f);
  bool done = drain(f, 200000);
  checks.check(done, "every packet delivered after the hot spot");
  report(f, checks, before_start, f.cycle, false);
}

// SRAM FAULTS
// The endnode after the chosen port stops returning credit and the endnode on
// that port sends only to it, so packets wait in the port's input buffer. Then
// one bit is flipped in both SECDED words of every row of that input data RAM,
// and every word read before it is rewritten carries exactly one error.
void sram_fault(Fabric& f, Checks& checks, const Options& o) {
  const int rows = 512;
  if (!bring_up(f, checks, 16)) return;
  int port = o.port & 7;
  int target = (port + 1) % f.node_count;
  f.packet_limit = default_packets(o, 2000, 3000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  f.run(2000, nullptr);
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_ERRORS(port), 0);

  f.nodes[target]->freeze_credit = true;
  f.sources[port].dst = target;
  f.run(2000, nullptr);
  int waiting = 0;
  for (const auto& [id, flight] : f.model.switches[0].inflight) waiting += flight.in == port;

  std::string ram = "g_port[" + std::to_string(port) + "].u_inq.u_cbuf.u_data";
  int flipped = 0;
  for (int row = 0; row < rows; row++) flipped += f.flip_ram_bit(0, ram, row, 3) + f.flip_ram_bit(0, ram, row, 72 + 40);
  checks.check(flipped == 2 * rows, "%d of %d single-bit flips made in %s", flipped, 2 * rows, ram.c_str());
  checks.check(waiting > 0, "packets from input %d waiting in the switch when the bits flipped (%d)", port, waiting);
  f.nodes[target]->freeze_credit = false;
  f.sources[port].dst = -1;

  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "all %llu packets delivered through the flipped RAM", (unsigned long long)f.packet_limit);
  uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port));
  uint32_t cap = f.apb_read(0, PC_SW_ERR_CAP);
  uint32_t info = f.apb_read(0, PC_SW_ERR_INFO);
  uint32_t code = (cap & PC_SW_ERR_CAP_CODE_MASK) >> PC_SW_ERR_CAP_CODE_SHIFT;
  uint32_t unit = (cap & PC_SW_ERR_CAP_UNIT_MASK) >> PC_SW_ERR_CAP_UNIT_SHIFT;
  uint32_t cap_port = (cap & PC_SW_ERR_CAP_PORT_MASK) >> PC_SW_ERR_CAP_PORT_SHIFT;
  printf("Port %d after the flips: ERRORS %u, ERR_CAP %08x, ERR_INFO %08x\n", port, errors, cap, info);
  checks.check(errors > 0, "the corrected errors are counted in ERRORS of port %d (%u)", port, errors);
  checks.check((cap & PC_SW_ERR_CAP_VALID) && code == PC_SW_ERR_DATA_SBE && unit == 3 && cap_port == uint32_t(port),
               "first error captured is DATA_SBE of the input queues of port %d (code %u, unit %u, port %u)", port, code,
               unit, cap_port);
  uint64_t null_ends = 0;
  for (auto& n : f.nodes) null_ends += n->rx.count.null_ends;
  checks.check(null_ends == 0, "no packet nullified (%llu END_NULL at the endnodes)", (unsigned long long)null_ends);
  report(f, checks, start, f.cycle, true);
}

struct Goodput {
  double words_per_cycle = 0;
  uint64_t first = 0;  // cycles of the steady part
  uint64_t last = 0;
  bool complete = false;
};

Goodput linkerr_run(const Options& o, Checks& checks, double corrupt, double drop, uint64_t packets, bool full_report) {
  std::unique_ptr<VerilatedContext> context(context_of(o));
  Fabric f(o, context.get(), corrupt, drop);
  CoverageWriter coverage{context.get()};
  Goodput g;
  if (!bring_up(f, checks, 16)) return g;
  f.packet_limit = packets;
  uint64_t start = f.cycle;
  set_sources(f, 1.0);

  // STEADY PART
  // Goodput is taken between the deliveries of the first and the last tenth
  // of the packets, so start-up and the drain at the end are left out.
  auto words = [&] {
    uint64_t sum = 0;
    for (auto w : f.model.delivered_words) sum += w;
    return sum;
  };
  uint64_t first_words = 0;
  uint64_t last_words = 0;
  g.complete = f.run(o.cycles ? o.cycles : 40 * packets + 100000, [&] {
    if (!g.first && f.model.delivered >= packets / 10) {
      g.first = f.cycle;
      first_words = words();
    }
    if (!g.last && f.model.delivered >= packets - packets / 10) {
      g.last = f.cycle;
      last_words = words();
    }
    if (f.model.created() < packets) return false;
    for (auto& n : f.nodes)
      if (n->queued() || n->unacked()) return false;
    return f.model.pending() == 0;
  });
  if (g.last > g.first) g.words_per_cycle = double(last_words - first_words) / double(g.last - g.first);
  printf("%s run: %llu packets, goodput %.3f payload words per cycle between cycles %llu and %llu, %s\n",
         full_report ? "Link-error" : "Error-free reference", (unsigned long long)packets, g.words_per_cycle,
         (unsigned long long)g.first, (unsigned long long)g.last, g.complete ? "complete" : "incomplete");
  if (full_report) {
    checks.check(g.complete, "all %llu packets delivered through the damaging PHYs", (unsigned long long)packets);
    report(f, checks, start, f.cycle, false);
    checks.check(context->errorCount() == 0, "no assertion fired (%d)", context->errorCount());
  } else {
    f.model.finish(f.cycle);
    checks.check(f.model.mismatches == 0 && f.model.lost == 0 && context->errorCount() == 0,
                 "error-free reference run: %llu model mismatches, %llu packets lost, %d assertions",
                 (unsigned long long)f.model.mismatches, (unsigned long long)f.model.lost, context->errorCount());
  }
  return g;
}

// The two parts can run as separate processes (--reference only, then off), which
// halves the wall time of a long run. The goodput is then compared by hand.
void linkerr(Checks& checks, const Options& o) {
  uint64_t packets = default_packets(o, 2000, 3000);
  Goodput clean;
  if (o.reference != "off") {
    clean = linkerr_run(o, checks, 0, 0, packets, false);
    checks.check(clean.complete, "error-free reference run complete");
  }
  if (o.reference == "only") return;
  Goodput noisy = linkerr_run(o, checks, 1e-4, 1e-3, packets, true);
  if (o.reference == "off") return;
  checks.check(clean.complete && noisy.words_per_cycle >= 0.9 * clean.words_per_cycle,
               "goodput with link errors at least 90%% of error free, same seed, packets and load (%.3f vs %.3f words "
               "per cycle, %.1f%%)",
               noisy.words_per_cycle, clean.words_per_cycle,
               clean.words_per_cycle > 0 ? 100.0 * noisy.words_per_cycle / clean.words_per_cycle : 0.0);
}

void usage() {
  printf("usage: pc_fabric --topo single|leaf4spine2 --scenario NAME [--seed N] [--packets N] [--port P] "
         "[--cycles N] [--load F] [--iso on|off] [--trace SWITCH:PORT] [--reference on|off|only]\n"
         "scenarios: idle-latency uniform backpressure reset random-init apb hotspot linkerr port-reset sram line-rate\n"
         "  pointer-error hol-timeout hol-timeout-xoff cam-parity one-queue\n  shared-route-drop saq-threshold xoff-cam-full "
         "xoff-ovf-match nested-prefix release-race null-after-header\n  port-reset-markers xoff-age fence xoff-round-trip\n  xoff-round-trip-queued\n"
         "  retrain-limit down-init down-error retrain-ack cut-resume cut-restart resume-discard\n"
         "  xoff-gap out-fence-drop out-hol-report fence-clear-race retrain-idle\n  reset-pulse nak-advance nak-advance-random\n"
         "  credit-room fence-clear-drop out-fence-clear-drop\n");
}

}  // namespace pc

using namespace pc;

int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  Options o;
  bool isolation = true;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (i + 1 >= argc) {
      usage();
      return 2;
    }
    std::string value = argv[++i];
    if (arg == "--topo")
      o.topo = value;
    else if (arg == "--scenario")
      o.scenario = value;
    else if (arg == "--seed")
      o.seed = strtoull(value.c_str(), nullptr, 0);
    else if (arg == "--packets")
      o.packets = atoi(value.c_str());
    else if (arg == "--port")
      o.port = atoi(value.c_str());
    else if (arg == "--cycles")
      o.cycles = strtoull(value.c_str(), nullptr, 0);
    else if (arg == "--load")
      o.load = atof(value.c_str());
    else if (arg == "--iso" && (value == "on" || value == "off"))
      isolation = value == "on";
    else if (arg == "--trace")
      sscanf(value.c_str(), "%d:%d", &o.trace_switch, &o.trace_port);
    else if (arg == "--reference" && (value == "on" || value == "off" || value == "only"))
      o.reference = value;
    else {
      usage();
      return 2;
    }
  }
  if (o.topo != "single" && o.topo != "leaf4spine2") {
    usage();
    return 2;
  }
  printf("pc_fabric --topo %s --scenario %s --seed %llu\n", o.topo.c_str(), o.scenario.c_str(),
         (unsigned long long)o.seed);

  Checks checks;
  if (o.scenario == "linkerr") {
    linkerr(checks, o);
    checks.summary();
    return checks.failed ? 1 : 0;
  }

  std::unique_ptr<VerilatedContext> context(context_of(o));
  {
    Fabric f(o, context.get(), 0, 0);
    CoverageWriter coverage{context.get()};
    if (o.scenario == "uniform")
      uniform(f, checks, o);
    else if (o.scenario == "idle-latency")
      idle_latency(f, checks, o);
    else if (o.scenario == "backpressure")
      backpressure(f, checks, o);
    else if (o.scenario == "reset")
      reset_under_traffic(f, checks, o, 16);
    else if (o.scenario == "random-init")
      reset_under_traffic(f, checks, o, 2);
    else if (o.scenario == "port-reset")
      port_reset(f, checks, o);
    else if (o.scenario == "apb")
      apb_smoke(f, checks, o);
    else if (o.scenario == "hotspot")
      hotspot(f, checks, o, isolation);
    else if (o.scenario == "sram")
      sram_fault(f, checks, o);
    else if (o.scenario == "line-rate")
      line_rate(f, checks, o);
    else if (o.scenario == "pointer-error")
      pointer_error(f, checks, o);
    else if (o.scenario == "hol-timeout")
      hol_timeout(f, checks, o);
    else if (o.scenario == "hol-timeout-xoff")
      hol_timeout_xoff(f, checks, o);
    else if (o.scenario == "cam-parity")
      cam_parity(f, checks, o);
    else if (o.scenario == "one-queue")
      one_queue(f, checks, o);
    else if (o.scenario == "shared-route-drop")
      shared_route_drop(f, checks, o);
    else if (o.scenario == "saq-threshold")
      saq_threshold(f, checks, o);
    else if (o.scenario == "xoff-cam-full")
      xoff_cam_full(f, checks, o);
    else if (o.scenario == "xoff-ovf-match")
      xoff_ovf_match(f, checks, o);
    else if (o.scenario == "nested-prefix")
      nested_prefix(f, checks, o);
    else if (o.scenario == "release-race")
      release_race(f, checks, o);
    else if (o.scenario == "null-after-header")
      null_after_header(f, checks, o);
    else if (o.scenario == "port-reset-markers")
      port_reset_markers(f, checks, o);
    else if (o.scenario == "xoff-age")
      xoff_age(f, checks, o);
    else if (o.scenario == "fence")
      fence(f, checks, o);
    else if (o.scenario == "xoff-round-trip")
      xoff_round_trip(f, checks, o);
    else if (o.scenario == "xoff-round-trip-queued")
      xoff_round_trip_queued(f, checks, o);
    else if (o.scenario == "retrain-limit")
      retrain_limit(f, checks, o);
    else if (o.scenario == "down-init")
      down_init(f, checks, o);
    else if (o.scenario == "down-error")
      down_error(f, checks, o);
    else if (o.scenario == "retrain-ack")
      retrain_ack(f, checks, o);
    else if (o.scenario == "cut-resume")
      cut_resume(f, checks, o);
    else if (o.scenario == "cut-restart")
      cut_restart(f, checks, o);
    else if (o.scenario == "resume-discard")
      resume_discard(f, checks, o);
    else if (o.scenario == "xoff-gap")
      xoff_gap(f, checks, o);
    else if (o.scenario == "out-fence-drop")
      out_fence_drop(f, checks, o);
    else if (o.scenario == "out-hol-report")
      out_hol_report(f, checks, o);
    else if (o.scenario == "fence-clear-race")
      fence_clear_race(f, checks, o);
    else if (o.scenario == "retrain-idle")
      retrain_idle(f, checks, o);
    else if (o.scenario == "reset-pulse")
      reset_pulse(f, checks, o);
    else if (o.scenario == "fence-clear-drop")
      fence_clear_drop(f, checks, o, false);
    else if (o.scenario == "out-fence-clear-drop")
      fence_clear_drop(f, checks, o, true);
    else if (o.scenario == "nak-advance")
      nak_advance(f, checks, o);
    else if (o.scenario == "nak-advance-random")
      nak_advance_random(f, checks, o);
    else if (o.scenario == "credit-room")
      credit_room(f, checks, o);
    else {
      usage();
      return 2;
    }
    printf("Simulated %llu cycles\n", (unsigned long long)f.cycle);
  }
  checks.check(context->errorCount() == 0, "no assertion fired (%d)", context->errorCount());
  checks.summary();
  return checks.failed ? 1 : 0;
}
