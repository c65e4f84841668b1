#include <algorithm>
#include <cstdio>
#include <vector>

#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr int kGrantCycles = 2;     // one grant per input every two cycles, also from a single queue
constexpr int kNormalCells = 64;    // allowance of an output's normal queue
constexpr int kInputCells = 256;
constexpr int kWideWindow = 255;    // largest CREDIT_WINDOW, at least the free cells of a loaded input
constexpr int kBacklog = 160;
constexpr int kSettlePackets = 8;   // left out at the start of the drain

struct LimitSample {
  uint64_t cycle;
  uint16_t limit;
};

}  // namespace

// Input `--port` fills DQ[o] with 1-word packets while output o is held in soft
// reset, with isolation off so that every packet stays in that one queue. The
// reset flushes output o and the allocator grants nothing into it until its
// buffer has rebuilt its free list. No packet for o arrived before the reset,
// so the output buffer is empty when the drain starts and the first 64 grants
// fit its normal-queue allowance, whatever its link does meanwhile.
//
// The credit window is raised above the free cells of the loaded input, so the
// limit that the input advertises is R + A. An arriving packet moves R and A
// by the same count, so the limit rises by exactly one for every cell freed,
// and the CREDIT words on the input's link time the drain at the pins.
void one_queue(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  const int in = o.port & 7;
  const int out = (in + 4) % kPorts;
  const int src = f.switches[0].peer[in].index;
  const int dst = f.switches[0].peer[out].index;
  uint64_t start = f.cycle;

  // SETUP
  f.apb_write(0, PC_SW_CTRL, f.apb_read(0, PC_SW_CTRL) & ~PC_SW_CTRL_ISO_EN);
  f.apb_write(0, PC_SW_CREDIT_WINDOW, kWideWindow);
  for (auto& monitor : f.switches[0].monitor) monitor.window = kWideWindow;

  std::vector<LimitSample> limits;
  uint64_t out_starts = 0;
  f.on_step = [&] {
    const Word& w = f.switches[0].tx[in];
    if (w.ctrl && ctrl_crc_ok(w.data)) {
      int type = ctrl_type(w.data);
      uint64_t body = ctrl_body(w.data);
      if (type == kCredit || (type == kAck && body_credit_valid(body))) limits.push_back({f.cycle, body_limit(body)});
    }
    const Word& t = f.switches[0].tx[out];
    if (t.ctrl && ctrl_type(t.data) == kStart) out_starts++;
  };
  f.run(64, nullptr);

  // BACKLOG
  f.apb_write(0, PC_SW_PORT_CTRL(out), PC_SW_PORT_CTRL_RESET);
  uint32_t committed_before = f.apb_read(0, PC_SW_RX_PKTS(in));
  std::vector<uint64_t> ids;
  for (int k = 0; k < kBacklog; k++) {
    ids.push_back(f.model.create(src, dst, 1, f.cycle));
    f.nodes[src]->enqueue(ids.back());
  }
  bool sent = f.run(4000, [&] { return f.nodes[src]->queued() == 0 && f.nodes[src]->unacked() == 0; });
  f.run(64, nullptr);
  uint32_t committed = f.apb_read(0, PC_SW_RX_PKTS(in)) - committed_before;
  uint32_t out_sent = f.apb_read(0, PC_SW_TX_PKTS(out));
  checks.check(sent && committed == kBacklog, "%d packets taken by input %d while output %d is in reset (%u)", kBacklog,
               in, out, committed);
  checks.check(out_sent == 0 && out_starts == 0, "output %d has sent nothing since bring-up (TX_PKTS %u, STARTs %llu)",
               out, out_sent, (unsigned long long)out_starts);
  checks.check(!limits.empty(), "input %d advertised a credit limit before the drain", in);
  uint16_t base = limits.empty() ? 0 : limits.back().limit;

  // DRAIN
  f.apb_write(0, PC_SW_PORT_CTRL(out), 0);
  uint64_t release = f.cycle;
  bool done = f.run(20000, [&] {
    for (uint64_t id : ids)
      if (!f.model.packet(id).done) return false;
    return true;
  });
  f.run(64, nullptr);
  f.on_step = nullptr;
  checks.check(done, "the backlog delivered after the reset of output %d ends", out);

  // GRANT RATE
  // The steady part runs from the eighth freed cell to the last sample at most
  // 64 cells in, which the empty output takes without waiting for its link.
  printf("Drain of input %d DQ[%d], credit limit beyond its value before the drain (%u):\n  cycle  freed\n", in, out,
         base);
  const LimitSample* first = nullptr;
  const LimitSample* last = nullptr;
  for (const auto& s : limits) {
    if (s.cycle < release) continue;
    int freed = cred_diff(s.limit, base);
    if (freed <= kNormalCells + 8) printf("  %5llu  %5d\n", (unsigned long long)(s.cycle - release), freed);
    if (!first && freed >= kSettlePackets) first = &s;
    if (freed <= kNormalCells) last = &s;
  }
  bool measured = first && last && last->cycle >= first->cycle + 4 * kCtrlMinGap;
  int cells = measured ? cred_diff(last->limit, first->limit) : 0;
  uint64_t span = measured ? last->cycle - first->cycle : 0;
  double rate = span ? double(cells) / double(span) : 0;
  printf("Steady drain: %d packets in %llu cycles, %.3f packets per cycle\n", cells, (unsigned long long)span, rate);
  checks.check(measured, "at least four credit limits in the steady part of the drain");

  // A limit is sampled at the cycle its word goes out, which can fall just
  // before a free, so the count is allowed one cell short.
  checks.check(measured && (cells + 1) * kGrantCycles >= int(span),
               "one input queue drains at one packet every %d cycles or better (%d in %llu cycles, %.3f per cycle)",
               kGrantCycles, cells, (unsigned long long)span, rate);
  int total = limits.empty() ? 0 : cred_diff(limits.back().limit, base);
  int expected = std::min(kWideWindow, kInputCells) - (kInputCells - kBacklog);
  checks.check(total == expected, "the limit rose by every freed cell, %d up to the window (%d)", expected, total);
  report(f, checks, start, f.cycle, true);
}

// Endnodes 1 and 2 send 32-word packets to endnode 0, endnode 1 a few cycles
// ahead, so output 0 queues the two flows interleaved with equal routes and
// equal flow sequences. Endnode 0 holds its credit, so the packets after the
// first four wait in output 0. One payload word of endnode 2's fourth packet is
// damaged on the wire after its header has been granted, so the output holds a
// copy with a bad trailer right behind an intact copy of the same route and
// flow sequence. The drop that follows names only its route and flow sequence.
void shared_route_drop(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  const int sink = 0;
  const int packets = o.packets ? o.packets : 12;
  const int victim = 3;
  const int damaged_word = 20;
  uint64_t start = f.cycle;
  f.run(200, nullptr);

  Channel* toward = nullptr;
  for (auto& link : f.links)
    if (link.a.node && link.a.index == 2) toward = &link.ab;

  // DAMAGE
  // The newest word in the channel is followed, so the flip lands on a word
  // that the switch has not seen yet.
  int starts = 0;
  int payload = -1;
  bool damaged = false;
  f.on_step = [&] {
    const Word& w = toward->ahead(toward->latency() - 1);
    if (!w.valid || damaged) return;
    if (w.ctrl) {
      if (ctrl_type(w.data) == kStart) {
        starts++;
        payload = -1;
      }
      return;
    }
    payload++;
    if (starts == victim + 1 && payload == damaged_word) {
      toward->damage(toward->latency() - 1, 17);
      damaged = true;
    }
  };

  f.nodes[sink]->freeze_credit = true;
  for (int k = 0; k < packets; k++) f.nodes[1]->enqueue(f.model.create(1, sink, kMaxLen, f.cycle));
  f.run(6, nullptr);
  for (int k = 0; k < packets; k++) f.nodes[2]->enqueue(f.model.create(2, sink, kMaxLen, f.cycle));
  f.run(800, nullptr);
  f.nodes[sink]->freeze_credit = false;
  bool done = drain(f, 20000);
  f.on_step = nullptr;

  uint32_t out_drops = f.apb_read(0, PC_SW_OUT_DROPS(sink));
  uint32_t in_drops = f.apb_read(0, PC_SW_IN_DROPS(2));
  uint64_t null_ends = f.nodes[sink]->rx.count.null_ends;
  checks.check(damaged && toward->corrupted == 1, "one payload word of packet %d of endnode 2 damaged on the wire",
               victim + 1);
  checks.check(out_drops + in_drops + null_ends == 1,
               "the damaged copy dropped or nullified once (OUT_DROPS %u, IN_DROPS %u, END_NULL %llu)", out_drops,
               in_drops, (unsigned long long)null_ends);
  checks.check(done, "every packet of both flows delivered, the damaged one by its replay");
  report(f, checks, start, f.cycle, false);
}

// Endnode 0 holds an XOFF for all of its traffic, so output 0 allocates a SAQ,
// and endnode 1 sends a 7-cell packet into it. Once the XOFF is released,
// endnode 2 sends a 4-cell packet, a cycle later in every round, so that in
// some round its grant meets the free of the first packet's cells. The SAQ
// never holds 8 cells (OUT_XOFF) at the end of a cycle, but grant and free in
// one cycle pass through 11.
void saq_threshold(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  const int sink = 0;
  const int rounds = o.packets ? o.packets : 64;
  const int period = 400;
  const int held = 80;
  uint64_t start = f.cycle;

  int allocated = 0;
  for (int r = 0; r < rounds; r++) {
    uint64_t round_start = f.cycle;
    f.nodes[sink]->hold_xoff(0, 1);
    f.nodes[1]->enqueue(f.model.create(1, sink, 7 * kCellWords, f.cycle));
    f.run(held, nullptr);
    if (f.sample_isolation()) allocated += (f.iso_history.back().status[sink] & PC_SW_ISO_STATUS_OUT_MASK) != 0;
    f.nodes[sink]->release_xoff(0, 1);
    f.run(uint64_t(r), nullptr);
    f.nodes[2]->enqueue(f.model.create(2, sink, 4 * kCellWords, f.cycle));
    f.run(round_start + period - f.cycle, nullptr);
  }
  checks.check(allocated == rounds, "output %d held a SAQ during the XOFF of every round (%d of %d)", sink, allocated,
               rounds);
  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered");
  f.run(1000, nullptr);
  bool sampled = f.sample_isolation();
  checks.check(sampled && f.iso_history.back().status[sink] == 0, "every SAQ of port %d released at the end", sink);
  report(f, checks, start, f.cycle, true);
}

}  // namespace pc
