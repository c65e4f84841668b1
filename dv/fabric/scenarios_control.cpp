#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vpc_switch.h"
#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

// Each of NAK, ACK and a credit limit goes ahead of an XOFF at most once per 16
// cycles, so the first of two XOFFs can leave up to three cycles late.
constexpr uint64_t kXoffGap = 16;
constexpr uint64_t kXoffHandover = 3;
constexpr uint64_t kApbAccessCycles = 3;  // setup, wait state and access of one transfer

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

Channel& channel_to_switch(Fabric& f, int sw, int port) {
  for (auto& link : f.links) {
    if (!link.b.node && link.b.index == sw && link.b.port == port) return link.ab;
    if (!link.a.node && link.a.index == sw && link.a.port == port) return link.ba;
  }
  return f.links.front().ab;
}

Channel& channel_from_switch(Fabric& f, int sw, int port) {
  for (auto& link : f.links) {
    if (!link.b.node && link.b.index == sw && link.b.port == port) return link.ba;
    if (!link.a.node && link.a.index == sw && link.a.port == port) return link.ab;
  }
  return f.links.front().ba;
}

// Swaps the endnode on a port of switch 0 for one with its own credit window.
void replace_node(Fabric& f, int node, int window) {
  EndnodeConfig config;
  config.window = window;
  f.nodes[node] = std::make_unique<Endnode>(node, &f.model, config);
  int port = 0;
  for (int p = 0; p < kPorts; p++)
    if (f.switches[0].peer[p].node && f.switches[0].peer[p].index == node) port = p;
  f.nodes[node]->on_delivery = [&f, port](int n, const RxPacket& pkt, uint64_t at) {
    f.model.depart(0, port, pkt, at);
    f.model.deliver(n, pkt, at);
  };
}

// A slow partner. The endnode raises its limit only once per period, to the
// cells received plus its window, so it takes at most one window per period.
struct SlowSink {
  int node = -1;
  uint64_t period = 1;
  void step(Fabric& f) const {
    if (node >= 0) f.nodes[node]->freeze_credit = f.cycle % period != 0;
  }
};

bool is_ctrl(const Word& w, int type) { return w.valid && w.ctrl && ctrl_type(w.data) == type; }

// XOFF GAP MONITOR
// Two XOFFs with one prefix on tx_data_o with no XON between them belong to one
// stay of a SAQ in link Xoff, so they must be the resend gap apart.
struct XoffGapMonitor {
  struct Last {
    uint64_t xoff = 0;
    bool open = false;
  };
  std::map<uint64_t, Last> last[kPorts];
  uint64_t xoffs[kPorts] = {};
  uint64_t xons[kPorts] = {};
  uint64_t violations = 0;
  uint64_t closest = UINT64_MAX;

  void step(Fabric& f, int sw) {
    uint64_t now = f.cycle - 1;
    for (int p = 0; p < kPorts; p++) {
      if (!f.switches[sw].monitor[p].up()) {
        last[p].clear();
        continue;
      }
      const Word& w = f.switches[sw].tx[p];
      bool xoff = is_ctrl(w, kXoff);
      if (!xoff && !is_ctrl(w, kXon)) continue;
      uint64_t body = ctrl_body(w.data);
      int len = body_prefix_len(body);
      uint64_t key = (uint64_t(len) << 32) | (body_prefix(body) & prefix_mask(len));
      Last& l = last[p][key];
      if (!xoff) {
        xons[p]++;
        l.open = false;
        continue;
      }
      xoffs[p]++;
      if (l.open) {
        uint64_t gap = now - l.xoff;
        closest = std::min(closest, gap);
        if (gap + kXoffHandover < kXoffGap) {
          if (++violations <= 8)
            printf("XOFF GAP cycle %llu: switch %d port %d sent XOFF %x/%d again %llu cycles after the last one, with "
                   "no XON between\n",
                   (unsigned long long)now, sw, p, unsigned(key & 0x3FFFFFFFu), len, (unsigned long long)gap);
        }
      }
      l.open = true;
      l.xoff = now;
    }
  }
};

}  // namespace

void clear_counts(Fabric& f) {
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
  for (int p = 0; p < kPorts; p++) {
    f.apb_write(0, PC_SW_IN_DROPS(p), 0);
    f.apb_write(0, PC_SW_OUT_DROPS(p), 0);
    f.apb_write(0, PC_SW_ERRORS(p), 0);
    f.apb_write(0, PC_SW_HOL_TIMEOUTS(p), 0);
  }
}

// XOFF RESEND GAP
// Input SAQ thresholds one cell apart, a sink that takes its credit once per 14
// to 20 cycles and one upstream at full load whose XOFF arrives 1 to 14 cycles
// after it left, so the SAQ for the sink's output flaps between link Xoff and
// Xon. Each round draws new thresholds and a new sink period. Every XOFF on
// tx_data_o is checked against the last one for its prefix.
void xoff_gap(Fabric& f, Checks& checks, const Options& o) {
  std::mt19937_64 rng(o.seed * 31 + 5);
  const int sink = o.port & 7;
  const int sender = (sink + 1) % f.node_count;
  const int delay = 1 + int(rng() % 14);
  replace_node(f, sink, 1 + int(rng() % 2));
  channel_from_switch(f, 0, sender).configure(delay, 0, 0, o.seed * 100 + sender);
  SlowSink slow{sink, 14};
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  printf("Endnode %d sends to endnode %d and hears the switch %d cycles after it sends\n", sender, sink, delay);

  XoffGapMonitor gaps;
  double tokens = 0;
  bool sending = true;
  f.on_step = [&] {
    slow.step(f);
    gaps.step(f, 0);
    if (!sending) return;
    tokens += 1.0;
    int len = rng() % 4 ? 1 : 2 + int(rng() % 3);
    if (tokens < len + 3 || f.nodes[sender]->queued() > 8) return;
    tokens -= len + 3;
    f.nodes[sender]->enqueue(f.model.create(sender, sink, len, f.cycle));
  };
  uint64_t start = f.cycle;
  const uint64_t round_cycles = o.cycles ? o.cycles : 5000;
  for (int round = 0; round < 4; round++) {
    int threshold = 2 + int(rng() % 7);
    slow.period = 14 + rng() % 7;
    f.apb_write(0, PC_SW_IN_XON, 1);
    f.apb_write(0, PC_SW_IN_XOFF, uint32_t(threshold));
    f.apb_write(0, PC_SW_IN_XON, uint32_t(threshold - 1));
    uint64_t before = gaps.violations;
    f.run(round_cycles, nullptr);
    printf("Round %d: IN_XOFF %d, IN_XON %d, sink credit every %llu cycles, %llu XOFFs too early\n", round, threshold,
           threshold - 1, (unsigned long long)slow.period, (unsigned long long)(gaps.violations - before));
  }
  sending = false;
  bool done = drain(f, 200000);
  f.on_step = nullptr;

  printf("XOFFs %llu and XONs %llu sent to endnode %d, closest XOFF pair without an XON between %lld cycles\n",
         (unsigned long long)gaps.xoffs[sender], (unsigned long long)gaps.xons[sender], sender,
         gaps.closest == UINT64_MAX ? -1ll : (long long)gaps.closest);
  checks.check(gaps.xons[sender] >= 20, "the SAQ left link Xoff at least 20 times (%llu XONs)",
               (unsigned long long)gaps.xons[sender]);
  checks.check(gaps.violations == 0,
               "every XOFF resent while its SAQ stays in link Xoff comes at least %llu cycles after the last, 16 less "
               "the words that may go ahead (%llu too early)",
               (unsigned long long)(kXoffGap - kXoffHandover), (unsigned long long)gaps.violations);
  checks.check(done, "every packet delivered");
  f.nodes[sink]->freeze_credit = false;
  report(f, checks, start, f.cycle, false);
}

// FENCED DISCARD AT AN OUTPUT
// One packet of 13 or 32 words crosses the idle switch, and its output is
// fenced 8 to 13 cycles after its START reached the input, when it is often in
// the output queues. Each discard must be counted and reported as FENCED_DROP
// by the unit that made it.
void out_fence_drop(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  std::mt19937_64 rng(o.seed * 131 + 7);
  const int output = o.port & 7;
  const int trials = 24;
  int out_discards = 0;
  int in_discards = 0;
  int delivered = 0;
  bool bits_ok = true;
  bool reports_ok = true;
  for (int t = 0; t < trials; t++) {
    int input = int(rng() % (kPorts - 1));
    if (input >= output) input++;
    int len = rng() % 2 ? 13 : 32;
    int delay = 8 + int(rng() % 6);
    clear_counts(f);
    uint64_t delivered_before = f.model.delivered;
    f.nodes[input]->enqueue(f.model.create(input, output, len, f.cycle));
    uint64_t arrived = 0;
    f.run(400, [&] {
      if (is_ctrl(f.switches[0].rx[input], kStart)) arrived = f.cycle - 1;
      return arrived != 0;
    });
    while (f.cycle + kApbAccessCycles - 1 < arrived + uint64_t(delay)) f.step();
    f.queue_apb(0, true, PC_SW_PORT_CTRL(output), PC_SW_PORT_CTRL_FENCE);
    while (f.switches[0].apb.busy) f.step();
    uint64_t fenced = f.cycle - 1;
    uint32_t set = f.apb_read(0, PC_SW_PORT_CTRL(output));
    f.run(200, nullptr);
    f.apb_write(0, PC_SW_PORT_CTRL(output), 0);
    uint32_t cleared = f.apb_read(0, PC_SW_PORT_CTRL(output));
    f.run(200, nullptr);
    bits_ok &= (set & PC_SW_PORT_CTRL_FENCE) && !(cleared & PC_SW_PORT_CTRL_FENCE);

    uint32_t out_drops = f.apb_read(0, PC_SW_OUT_DROPS(output));
    uint32_t in_drops = f.apb_read(0, PC_SW_IN_DROPS(input));
    uint32_t errors_out = f.apb_read(0, PC_SW_ERRORS(output));
    uint32_t errors_in = f.apb_read(0, PC_SW_ERRORS(input));
    uint32_t cap = f.apb_read(0, PC_SW_ERR_CAP);
    uint32_t info = f.apb_read(0, PC_SW_ERR_INFO);
    uint32_t irq = f.apb_read(0, PC_SW_IRQ_STATUS);
    bool got = f.model.delivered != delivered_before;
    uint32_t code = field(cap, PC_SW_ERR_CAP_CODE_MASK, PC_SW_ERR_CAP_CODE_SHIFT);
    uint32_t unit = field(cap, PC_SW_ERR_CAP_UNIT_MASK, PC_SW_ERR_CAP_UNIT_SHIFT);
    uint32_t port = field(cap, PC_SW_ERR_CAP_PORT_MASK, PC_SW_ERR_CAP_PORT_SHIFT);
    uint32_t address = field(info, PC_SW_ERR_INFO_ADDR_MASK, PC_SW_ERR_INFO_ADDR_SHIFT);
    bool captured = cap & PC_SW_ERR_CAP_VALID;
    bool error_bit = irq & PC_SW_IRQ_ERROR;
    printf("Trial %2d: %2d words from input %d, fence at START + %llu: %s, OUT_DROPS %u, IN_DROPS %u, ERRORS %u/%u, "
           "ERR_CAP %08x, IRQ_STATUS %08x\n",
           t, len, input, (unsigned long long)(fenced - arrived),
           got ? "delivered" : out_drops ? "dropped at the output" : in_drops ? "dropped at the input" : "not seen",
           out_drops, in_drops, errors_out, errors_in, cap, irq);

    bool ok = true;
    if (out_drops) {
      out_discards++;
      ok = out_drops == 1 && errors_out == 1 && captured && code == PC_SW_ERR_FENCED_DROP &&
           unit == PC_SW_UNIT_OUTQ && port == uint32_t(output) && error_bit;
    } else if (in_drops) {
      in_discards++;
      ok = in_drops == 1 && errors_in == 1 && captured && code == PC_SW_ERR_FENCED_DROP && unit == PC_SW_UNIT_INQ &&
           port == uint32_t(input) && address == uint32_t(output) && error_bit;
    } else {
      delivered += got;
      ok = got && !captured && errors_out == 0 && errors_in == 0;
    }
    if (!ok && reports_ok)
      printf("  expected exactly one drop counted in ERRORS of its port and captured as FENCED_DROP of that unit, or "
             "a delivery with no event\n");
    reports_ok &= ok;
  }
  printf("%d trials: %d discarded at the output, %d at the input, %d delivered\n", trials, out_discards, in_discards,
         delivered);
  checks.check(bits_ok, "PORT_CTRL.FENCE reads 1 after each write of 1 and 0 after each write of 0");
  checks.check(out_discards > 0, "the fence caught the packet in the output queues in some trials (%d)", out_discards);
  checks.check(out_discards + in_discards + delivered == trials, "every packet delivered or discarded once");
  checks.check(reports_ok,
               "every fenced discard counted once in OUT_DROPS or IN_DROPS and in ERRORS, and captured as FENCED_DROP "
               "with the unit and port that made it");

  // Later packets of the same flows show the discarded ones as written off.
  uint64_t start = f.cycle;
  f.packet_limit = f.model.created() + 500;
  set_sources(f, o.load);
  bool done = drain(f, 200000);
  checks.check(done, "traffic after the fences delivered");
  report(f, checks, start, f.cycle, false);
}

// HEAD-OF-QUEUE DISCARDS AT A SLOW OUTPUT
// HOL_TIMEOUT 3 and RESIDENCY 5. The sink endnode raises its credit limit once
// per 4 to 10 cycles, to the cells received plus a window of 2 to 4 cells, so
// credit trickles in as from a full buffer that is emptied one cell at a time,
// and the output often waits for credit with a head in hand. Every other
// endnode sends mostly one-word packets to it at 80% load, and the sink holds
// an XOFF for one of a few prefixes now and then. Every discard must be counted
// once in its drop counter and in HOL_TIMEOUTS, and every packet must be
// delivered or written off.
void out_hol_report(Fabric& f, Checks& checks, const Options& o) {
  std::mt19937_64 rng(o.seed * 977 + 3);
  const int sink = o.port & 7;
  const int window = 2 + int(rng() % 3);
  replace_node(f, sink, window);
  SlowSink slow{sink, 1};
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  f.apb_write(0, PC_SW_HOL_TIMEOUT, 3);
  f.apb_write(0, PC_SW_RESIDENCY, 5);
  clear_counts(f);
  printf("Sink endnode %d: credit window of %d cells\n", sink, window);

  // An output drop names only the route, which is the same for every packet
  // here, and the flow sequence. Each source skips its own share of the 12-bit
  // sequence space, so that no two packets in the output queues share both.
  uint64_t skipped = 0;
  for (int n = 0, k = 0; n < f.node_count; n++) {
    if (n == sink) continue;
    for (int i = 0; i < 585 * k; i++) f.model.excuse(f.model.create(n, sink, 1, f.cycle), f.cycle);
    skipped += 585 * k++;
  }

  std::vector<double> tokens(kPorts, 0);
  std::vector<int> next_len(kPorts, 1);
  bool sending = true;
  uint64_t next_word = f.cycle + 100 + rng() % 400;
  // Prefixes with turn 0 of 0 match every packet to the sink, whose route is 0
  // once the switch has taken its turn.
  constexpr int kPrefixes = 6;
  const std::pair<uint32_t, int> prefixes[kPrefixes] = {{0, 1}, {0, 2}, {0, 3}, {1, 1}, {010, 2}, {2, 1}};
  int holding = -1;
  int words = 0;
  f.on_step = [&] {
    slow.step(f);
    if (!sending) return;
    for (int n = 0; n < f.node_count; n++) {
      if (n == sink) continue;
      tokens[n] += 0.8;
      if (tokens[n] < next_len[n] + 3 || f.nodes[n]->queued() > 16) continue;
      tokens[n] -= next_len[n] + 3;
      f.nodes[n]->enqueue(f.model.create(n, sink, next_len[n], f.cycle));
      next_len[n] = rng() % 4 ? 1 : 1 + int(rng() % (kCellWords * window));
    }
    if (f.cycle < next_word) return;
    words++;
    if (holding >= 0) {
      f.nodes[sink]->release_xoff(prefixes[holding].first, prefixes[holding].second);
      holding = -1;
      next_word = f.cycle + 100 + rng() % 400;
      return;
    }
    holding = int(rng() % kPrefixes);
    f.nodes[sink]->hold_xoff(prefixes[holding].first, prefixes[holding].second);
    next_word = f.cycle + 30 + rng() % 120;
  };
  uint64_t start = f.cycle;
  for (int round = 0; round < 3; round++) {
    slow.period = 4 + rng() % 7;
    printf("Round %d: the sink raises its limit every %llu cycles\n", round, (unsigned long long)slow.period);
    f.run(o.cycles ? o.cycles : 2000, nullptr);
  }
  sending = false;
  if (holding >= 0) f.nodes[sink]->release_xoff(prefixes[holding].first, prefixes[holding].second);

  // A discarded packet counts as pending until a later one of its flow arrives,
  // so the drain waits for the switch and the endnodes to empty instead.
  bool done = f.run(100000, [&] {
    for (auto& n : f.nodes)
      if (n->queued() || n->unacked()) return false;
    return f.model.switches[0].inflight.empty();
  });
  f.on_step = nullptr;
  f.nodes[sink]->freeze_credit = false;
  checks.check(done, "every packet delivered or discarded after the traffic stops");
  f.run(200, nullptr);

  uint32_t in_drops = 0, out_drops = 0, timeouts = 0;
  bool ports_ok = true;
  printf("XOFF and XON words from the sink: %d\n  port  IN_DROPS OUT_DROPS HOL_TIMEOUTS ERRORS\n", words);
  for (int p = 0; p < kPorts; p++) {
    uint32_t in = f.apb_read(0, PC_SW_IN_DROPS(p));
    uint32_t out = f.apb_read(0, PC_SW_OUT_DROPS(p));
    uint32_t hol = f.apb_read(0, PC_SW_HOL_TIMEOUTS(p));
    uint32_t errors = f.apb_read(0, PC_SW_ERRORS(p));
    printf("  %4d %9u %9u %12u %6u\n", p, in, out, hol, errors);
    in_drops += in;
    out_drops += out;
    timeouts += hol;
    // Only head-of-queue timeouts discard here, and input p and output n carry
    // nothing, so each port's HOL_TIMEOUTS equals its one drop counter.
    ports_ok &= hol == in + out && errors >= hol && (p == sink ? in == 0 : out == 0);
  }
  report(f, checks, start, f.cycle, false);
  uint64_t written_off = f.model.written_off - skipped;
  printf("Discards: IN_DROPS %u, OUT_DROPS %u, HOL_TIMEOUTS %u, written off by the model %llu\n", in_drops, out_drops,
         timeouts, (unsigned long long)written_off);
  checks.check(out_drops > 0, "heads discarded at output %d (%u)", sink, out_drops);
  checks.check(ports_ok, "every port counts each discard once in its drop counter, in HOL_TIMEOUTS and in ERRORS");
  checks.check(in_drops + out_drops == written_off,
               "IN_DROPS and OUT_DROPS count every packet the model wrote off (%u of %llu)", in_drops + out_drops,
               (unsigned long long)written_off);
}

// SOFTWARE CLEAR AGAINST A RAS FENCE
// RETRAIN_LIMIT 1, ACK_TIMEOUT 60 and every ACK and NAK of the partner on the
// port damaged on the wire, so the first retrain request fails and the RAS
// block fences the port. A probe run finds the edge at which IRQ_STATUS.FENCE
// is set (irq_o rises with it), and each later run, a fresh switch with the same
// seed, writes 0 to PORT_CTRL.FENCE so that the write takes effect a few edges
// before or after it.
namespace {

struct FenceRun {
  uint64_t fence_edge = 0;  // edge at which irq_o rose
  uint64_t write_edge = 0;  // edge at which the write of 0 took effect
  bool wrote = false;
  bool fenced = false;
  uint32_t control = 0;
  int assertions = 0;
  uint64_t mismatches = 0;
};

FenceRun fence_run(const Options& o, Checks& checks, int jitter, int64_t write_at) {
  std::unique_ptr<VerilatedContext> context(context_of(o));
  Fabric f(o, context.get(), 0, 0);
  FenceRun r;
  const int port = o.port & 7;
  const int sender = (port + 1) % f.node_count;
  if (!bring_up(f, checks, 16)) return r;
  f.apb_write(0, PC_SW_RETRAIN_LIMIT, 1);
  f.apb_write(0, PC_SW_ACK_TIMEOUT, 60);
  f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
  f.apb_write(0, PC_SW_IRQ_ENABLE, PC_SW_IRQ_FENCE(port));
  f.run(uint64_t(jitter), nullptr);

  Channel& back = channel_to_switch(f, 0, port);
  bool queued = false;
  f.on_step = [&] {
    const Word& w = back.ahead(back.latency() - 1);
    if (is_ctrl(w, kAck) || is_ctrl(w, kNak)) back.damage(back.latency() - 1, 0);
    if (!r.fenced && f.switches[0].top->irq_o) {
      r.fenced = true;
      r.fence_edge = f.cycle - 1;
    }
    if (write_at >= 0 && !queued && int64_t(f.cycle) + int64_t(kApbAccessCycles) - 1 == write_at) {
      f.queue_apb(0, true, PC_SW_PORT_CTRL(port), 0);
      queued = true;
    } else if (queued && !r.wrote && !f.switches[0].apb.busy) {
      r.wrote = true;
      r.write_edge = f.cycle - 1;
    }
  };
  f.nodes[sender]->enqueue(f.model.create(sender, port, 1 + jitter % kMaxLen, f.cycle));
  uint64_t limit = f.cycle + 3000;
  while (f.cycle < limit && !(r.fenced && (write_at < 0 || r.wrote) && f.cycle > r.fence_edge + 8)) f.step();
  f.on_step = nullptr;
  r.control = f.apb_read(0, PC_SW_PORT_CTRL(port));
  r.assertions = context->errorCount();
  r.mismatches = f.model.mismatches;
  return r;
}

}  // namespace

// A failed retrain seen at the pins: the port must send only IDLE while
// phy_retrain_o is high, which the port monitor checks.
void retrain_idle(Fabric& f, Checks& checks, const Options& o) {
  (void)f;
  std::mt19937_64 rng(o.seed * 53 + 1);
  for (int round = 0; round < 2; round++) {
    int jitter = int(rng() % 64);
    FenceRun r = fence_run(o, checks, jitter, -1);
    checks.check(r.fenced, "the failed retrain fences port %d (start jitter %d)", o.port & 7, jitter);
    checks.check(r.mismatches == 0, "the port monitor and the model saw no violation around the retrain (%llu)",
                 (unsigned long long)r.mismatches);
  }
  set_monitor_model(&f.model);
}

void fence_clear_race(Fabric& f, Checks& checks, const Options& o) {
  (void)f;
  std::mt19937_64 rng(o.seed * 53 + 1);
  int cases = 0;
  int wrong = 0;
  bool same_edge = false;
  bool next_edge = false;
  for (int round = 0; round < 2; round++) {
    int jitter = int(rng() % 64);
    FenceRun probe = fence_run(o, checks, jitter, -1);
    if (!checks.check(probe.fenced, "the failed retrain fences port %d, irq_o rises (start jitter %d)", o.port & 7,
                      jitter))
      continue;
    checks.check(probe.control & PC_SW_PORT_CTRL_FENCE, "PORT_CTRL.FENCE reads 1 after the RAS fence");
    printf("Start jitter %d: IRQ_STATUS.FENCE set at edge %llu\n", jitter, (unsigned long long)probe.fence_edge);
    for (int offset = -3; offset <= 3; offset++) {
      FenceRun r = fence_run(o, checks, jitter, int64_t(probe.fence_edge) + offset);
      if (!r.fenced || !r.wrote) {
        checks.check(false, "run with the write at fence %+d: fence %d, write %d", offset, r.fenced, r.wrote);
        continue;
      }
      int64_t relative = int64_t(r.write_edge) - int64_t(r.fence_edge);
      bool expect = relative <= 0;
      bool bit = r.control & PC_SW_PORT_CTRL_FENCE;
      same_edge |= relative == 0;
      next_edge |= relative == 1;
      cases++;
      printf("  write of 0 at fence %+lld: PORT_CTRL.FENCE %d, expected %d%s\n", (long long)relative, bit, expect,
             bit == expect ? "" : "  WRONG");
      wrong += bit != expect;
      checks.check(r.assertions == 0, "no assertion fired in the run with the write at fence %+lld (%d)",
                   (long long)relative, r.assertions);
    }
  }
  checks.check(same_edge && next_edge, "the sweep put a write at the fence edge and at the edge after it");
  checks.check(cases > 0 && wrong == 0,
               "a write of 0 at or before the fence edge leaves the bit 1, a later one clears it (%d of %d wrong)",
               wrong, cases);
  set_monitor_model(&f.model);
}

// ONE-CYCLE CHIP RESET UNDER TRAFFIC
// rst_n is low for exactly one cycle, three times at random points of uniform
// traffic. The switch must come up again and deliver every later packet.
void reset_pulse(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  std::mt19937_64 rng(o.seed * 211 + 9);
  f.packet_limit = 0;
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  f.run(2000, nullptr);
  for (int pulse = 0; pulse < 3; pulse++) {
    f.run(500 + rng() % 2000, nullptr);
    uint64_t at = f.cycle;

    // A switch that registers rst_n acts on it a cycle late and may still make
    // decisions in the cycle after the pulse. The model is therefore reset only
    // after that cycle, and the port monitors ignore the pins from the pulse
    // until two cycles after it.
    for (int s = 0; s < f.switch_count; s++) {
      for (auto& monitor : f.switches[s].monitor) {
        monitor.link_down(true);
        monitor.hold(true);
      }
      f.switches[s].in_reset = true;
    }
    f.step();
    for (int s = 0; s < f.switch_count; s++) f.switches[s].in_reset = false;
    f.step();
    for (int s = 0; s < f.switch_count; s++) {
      f.set_reset(s, true);
      f.set_reset(s, false);
      for (auto& monitor : f.switches[s].monitor) monitor.hold(true);
    }
    f.step();
    f.step();
    for (int s = 0; s < f.switch_count; s++)
      for (auto& monitor : f.switches[s].monitor) monitor.hold(false);
    bool up = f.run(4000, [&] { return f.all_links_up(); });
    printf("Reset pulse %d at cycle %llu, links up again at %llu\n", pulse, (unsigned long long)at,
           (unsigned long long)f.cycle);
    checks.check(up, "every link up again after the one-cycle reset at cycle %llu", (unsigned long long)at);
  }
  checks.check(f.first_assertion == 0, "no checker fired across the pulses (first failure at cycle %llu)",
               (unsigned long long)f.first_assertion);
  f.packet_limit = f.model.created() + 1500;
  bool done = drain(f, o.cycles ? o.cycles : 200000);
  checks.check(done, "every packet created after the pulses delivered");
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
