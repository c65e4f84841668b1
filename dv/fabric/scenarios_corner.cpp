#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr uint64_t kHoldSlack = 40;     // an XOFF on the wire to the last START it may let through, with margin
constexpr uint64_t kRoundSettle = 300;  // a round's packets leave and its SAQs are released

uint32_t in_saqs(Fabric& f, int sw, int port) {
  uint32_t status = f.apb_read(sw, PC_SW_ISO_STATUS(port));
  return (status & PC_SW_ISO_STATUS_IN_MASK) >> PC_SW_ISO_STATUS_IN_SHIFT;
}

uint32_t out_saqs(Fabric& f, int sw, int port) {
  uint32_t status = f.apb_read(sw, PC_SW_ISO_STATUS(port));
  return (status & PC_SW_ISO_STATUS_OUT_MASK) >> PC_SW_ISO_STATUS_OUT_SHIFT;
}

CornerCounts corners_of(Fabric& f) {
  CornerCounts sum;
  for (const auto& s : f.model.switches) sum += s.corners;
  return sum;
}

bool every_saq_free(Fabric& f) {
  if (!f.sample_isolation()) return false;
  for (uint32_t v : f.iso_history.back().status)
    if (saqs_in_use(v)) return false;
  return true;
}

int overflow_used(Fabric& f, int sw, int port) {
  int used = 0;
  for (const auto& e : f.model.switches[sw].port[port].overflow) used += e.valid;
  return used;
}

// The queue model checks a switch from its first commit that matches a header at
// its pins, so one packet crosses switch 0 before a scenario starts.
void go_live(Fabric& f) {
  f.nodes[1]->enqueue(f.model.create(1, 2, 1, f.cycle));
  drain(f, 2000);
}

// New STARTs that switch sw sends on port p.
struct StartCount {
  Fabric& f;
  int sw;
  int port;
  uint64_t starts = 0;
  void step() {
    const Word& w = f.switches[sw].tx[port];
    if (w.valid && w.ctrl && ctrl_type(w.data) == kStart) starts++;
  }
  uint64_t over(uint64_t cycles) {
    uint64_t before = starts;
    f.run(cycles, nullptr);
    return starts - before;
  }
};

}  // namespace

// XOFF WITH THE CAM FULL
// Packets to endnode 0 leave switch 0 with route 0, so XOFFs for prefixes with a
// non-zero turn match none of them. Four such prefixes fill the output CAM, and
// the XOFF for 0/1 that follows must go to the overflow table and hold every
// packet to endnode 0 until its XON. Eight more prefixes fill the overflow
// table, and a ninth must hold every queue of the output until an overflow
// entry frees. At the input side, input 1 gets four SAQs from the internal
// XOFFs of four outputs, and the XOFF of a fifth output finds its CAM full.
void xoff_cam_full(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  follow_refusals(f);
  const int sw = 0;
  const int sink = 0;
  Endnode& node = *f.nodes[sink];
  const CornerCounts& seen = f.model.switches[sw].corners;
  uint64_t start = f.cycle;
  StartCount out{f, sw, sink};
  f.on_step = [&] { out.step(); };

  // OUTPUT CAM FULL
  for (uint32_t p = 1; p <= 4; p++) node.hold_xoff(p, 1);
  f.run(200, nullptr);
  uint32_t cam = out_saqs(f, sw, sink);
  checks.check(cam == 0xF, "output %d allocates four SAQs for prefixes that no packet matches (ISO_STATUS output %x)",
               sink, cam);
  for (int n = 1; n <= 3; n++) {
    f.sources[n].load = 0.25;
    f.sources[n].dst = sink;
  }
  f.run(500, nullptr);
  uint64_t before = out.over(500);

  // XOFF INTO THE OVERFLOW TABLE
  uint64_t into_overflow = seen.overflow_cam_full;
  node.hold_xoff(0, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t held = out.over(1000);
  checks.check(seen.overflow_cam_full > into_overflow,
               "the XOFF for 0/1 enters the overflow table while every entry of output %d is valid", sink);
  checks.check(before > 0 && held == 0,
               "packets to endnode %d start before the XOFF (%llu in 500 cycles) and none while the overflow entry "
               "holds them (%llu in 1,000)",
               sink, (unsigned long long)before, (unsigned long long)held);
  uint64_t freed = seen.overflow_freed;
  node.release_xoff(0, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t resumed = out.over(500);
  checks.check(seen.overflow_freed > freed && overflow_used(f, sw, sink) == 0 && resumed > 0,
               "the XON frees the overflow entry and the held packets drain (%llu STARTs in 500 cycles)",
               (unsigned long long)resumed);

  // OVERFLOW TABLE FULL
  std::vector<std::pair<uint32_t, int>> spare;
  for (uint32_t turn = 1; turn <= 7; turn++) spare.push_back({turn << kTurnBits, 2});
  spare.push_back({5, 1});
  for (const auto& [prefix, len] : spare) node.hold_xoff(prefix, len);
  f.run(200, nullptr);
  int full = overflow_used(f, sw, sink);
  uint64_t beside = out.over(300);
  checks.check(full == 8 && beside > 0,
               "eight more XOFFs fill the overflow table (%d entries) and packets to endnode %d still start (%llu)", full,
               sink, (unsigned long long)beside);
  node.hold_xoff(6, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t stalled = out.over(600);
  checks.check(stalled == 0,
               "a ninth XOFF with the CAM and the overflow table full holds every queue of output %d (%llu STARTs in "
               "600 cycles)",
               sink, (unsigned long long)stalled);
  node.release_xoff(5, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t unstalled = out.over(500);
  checks.check(unstalled > 0, "the output starts packets again once an overflow entry frees (%llu STARTs)",
               (unsigned long long)unstalled);

  // RELEASE
  for (uint32_t p = 1; p <= 4; p++) node.release_xoff(p, 1);
  for (const auto& [prefix, len] : spare) node.release_xoff(prefix, len);
  node.release_xoff(6, 1);
  stop_sources(f);
  bool drained = drain(f, 20000);
  f.run(200, nullptr);
  checks.check(drained && out_saqs(f, sw, sink) == 0 && overflow_used(f, sw, sink) == 0,
               "after the XONs every packet is delivered, every output entry released and the overflow table empty");

  // INPUT CAM FULL
  // A 32-word packet brings an output SAQ to OUT_XOFF, so its internal XOFF names
  // the input it came from.
  if (f.node_count == kPorts) {
    const int in = 1;
    for (int out_port = 3; out_port <= 7; out_port++) f.nodes[out_port]->hold_xoff(0, 1);
    f.run(200, nullptr);
    for (int out_port = 3; out_port <= 6; out_port++) f.nodes[in]->enqueue(f.model.create(in, out_port, kMaxLen, f.cycle));
    f.run(500, nullptr);
    uint32_t used = in_saqs(f, sw, in);
    checks.check(used == 0xF, "input %d holds four SAQs made from internal XOFFs of outputs 3 to 6 (ISO_STATUS input %x)",
                 in, used);
    f.apb_write(sw, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
    uint64_t refused_before = seen.in_xoff_cam_full;
    f.nodes[in]->enqueue(f.model.create(in, 7, kMaxLen, f.cycle));
    std::vector<ErrorEvent> events;
    collect_errors(f, sw, 400, &events);
    bool refused = false;
    for (const auto& e : events)
      refused |= e.code == PC_SW_ERR_ALLOC_REFUSED && e.unit == PC_SW_UNIT_INQ && e.port == uint32_t(in);
    checks.check(seen.in_xoff_cam_full > refused_before,
                 "output 7 sends an internal XOFF naming input %d while all four of its entries are valid", in);
    checks.check(refused, "the allocation is refused and reported as ALLOC_REFUSED of the input queues of port %d", in);
    for (int out_port = 3; out_port <= 7; out_port++) f.nodes[out_port]->release_xoff(0, 1);
    bool done = drain(f, 20000);
    f.run(500, nullptr);
    checks.check(done && every_saq_free(f), "every packet delivered and every SAQ released after the XONs");
  }
  f.on_step = nullptr;
  report(f, checks, start, f.cycle, false);
}

// XOFF ON AN OVERFLOW ENTRY WITH A CAM ENTRY FREE
// Four XOFFs that no packet matches fill the CAM of output 0, and the XOFF for
// 0/1 that follows goes to the overflow table. The XON for 1/1 frees one CAM
// entry. The next XOFF for 0/1 matches the overflow entry exactly, so it must
// take the free entry, in Xoff, and free the overflow entry in the same cycle.
// The queue model checks that outcome on every such XOFF.
void xoff_ovf_match(Fabric& f, Checks& checks, const Options& o) {
  (void)o;
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  follow_refusals(f);
  const int sw = 0;
  const int sink = 0;
  Endnode& node = *f.nodes[sink];
  const CornerCounts& seen = f.model.switches[sw].corners;
  const PortQueues& mirror = f.model.switches[sw].port[sink];
  uint64_t start = f.cycle;
  StartCount out{f, sw, sink};
  f.on_step = [&] { out.step(); };
  auto entry_of = [&](uint32_t prefix, int len) {
    for (int k = 0; k < kSaqs; k++)
      if (mirror.out_entry[k].valid && mirror.out_entry[k].prefix == prefix && mirror.out_entry[k].len == len) return k;
    return -1;
  };

  // OUTPUT CAM FULL
  for (uint32_t p = 1; p <= 4; p++) node.hold_xoff(p, 1);
  f.run(200, nullptr);
  uint32_t cam = out_saqs(f, sw, sink);
  checks.check(cam == 0xF, "output %d allocates four SAQs for prefixes that no packet matches (ISO_STATUS output %x)",
               sink, cam);
  for (int n = 1; n <= 3; n++) {
    f.sources[n].load = 0.25;
    f.sources[n].dst = sink;
  }
  f.run(500, nullptr);

  // XOFF INTO THE OVERFLOW TABLE
  uint64_t into_overflow = seen.overflow_cam_full;
  node.hold_xoff(0, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t held = out.over(500);
  checks.check(seen.overflow_cam_full > into_overflow && overflow_used(f, sw, sink) == 1 && entry_of(0, 1) < 0,
               "the XOFF for 0/1 enters the overflow table while every entry of output %d is valid", sink);
  checks.check(held == 0, "no packet to endnode %d starts while the overflow entry holds them (%llu in 500 cycles)",
               sink, (unsigned long long)held);

  // ONE CAM ENTRY FREED
  int freed_entry = entry_of(1, 1);
  node.release_xoff(1, 1);
  f.run(100, nullptr);
  cam = out_saqs(f, sw, sink);
  checks.check(freed_entry >= 0 && !((cam >> freed_entry) & 1) && overflow_used(f, sw, sink) == 1,
               "the XON for 1/1 releases entry %d of output %d and the overflow entry for 0/1 stays (ISO_STATUS output "
               "%x)", freed_entry, sink, cam);

  // XOFF ON THE OVERFLOW ENTRY
  uint64_t freed = seen.overflow_freed;
  uint64_t mismatches = f.model.mismatches;
  node.hold_xoff(0, 1);
  f.run(kHoldSlack, nullptr);
  int taken = entry_of(0, 1);
  cam = out_saqs(f, sw, sink);
  checks.check(taken >= 0 && mirror.out_entry[taken].xoff && cam == 0xF,
               "the next XOFF for 0/1 takes the free entry of output %d in Xoff (entry %d, ISO_STATUS output %x)", sink,
               taken, cam);
  checks.check(seen.overflow_freed > freed && overflow_used(f, sw, sink) == 0,
               "the same XOFF frees the overflow entry for 0/1 (%d overflow entries in use)", overflow_used(f, sw, sink));
  checks.check(f.model.mismatches == mismatches, "the queue model sees the entry taken and the overflow entry freed "
               "in the decision cycle of the XOFF");
  uint64_t still = out.over(500);
  checks.check(still == 0, "packets to endnode %d stay held while 0/1 is in Xoff (%llu STARTs in 500 cycles)", sink,
               (unsigned long long)still);

  // RELEASE
  node.release_xoff(0, 1);
  f.run(kHoldSlack, nullptr);
  uint64_t resumed = out.over(500);
  checks.check(resumed > 0, "the XON for 0/1 lets the held packets go (%llu STARTs in 500 cycles)",
               (unsigned long long)resumed);
  for (uint32_t p = 2; p <= 4; p++) node.release_xoff(p, 1);
  stop_sources(f);
  bool drained = drain(f, 20000);
  f.run(200, nullptr);
  checks.check(drained && out_saqs(f, sw, sink) == 0 && overflow_used(f, sw, sink) == 0,
               "after the XONs every packet is delivered, every output entry released and the overflow table empty");
  f.on_step = nullptr;
  report(f, checks, start, f.cycle, false);
}

// LONGER PREFIX UNDER A SHORTER ONE
// Endnode 3 holds its credit, so output 3 of switch 0 fills and the inputs
// that send to it allocate detection SAQs for prefix 3/1, which fill behind
// their markers. Endnode 3 then sends XOFF 0/1 and takes its credit back: output
// 3 allocates a SAQ that the queued packets enter, and its internal XOFFs make
// the inputs allocate 3/2 under their 3/1 SAQs. The XOFF for 0/2 that follows
// makes output 3 allocate 0/2 under 0/1 while 0/1 holds packets. On
// leaf4spine2 two of the senders are on other leaves, so their packets reach
// switch 0 through the spines, whose outputs get the XOFFs of the leaf inputs.
void nested_prefix(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  follow_refusals(f);
  const int sink = 3;
  std::vector<int> senders = {1, 2};
  if (f.node_count > kPorts) senders = {1, 2, 5, 9};
  uint64_t start = f.cycle;
  Endnode& node = *f.nodes[sink];

  node.freeze_credit = true;
  for (int n : senders) {
    f.sources[n].load = 1.0;
    f.sources[n].dst = sink;
    f.sources[n].queue_limit = 16;
  }
  auto detection_with_packets = [&] {
    for (int p = 0; p < kPorts; p++) {
      const PortQueues& q = f.model.switches[0].port[p];
      for (int k = 0; k < kSaqs; k++)
        if (q.in_entry[k].valid && q.in_entry[k].len == 1 && q.in_entry[k].prefix == uint32_t(sink) &&
            !q.in_q[kPorts + k].empty())
          return true;
    }
    return false;
  };
  bool detected = f.run(4000, detection_with_packets);
  checks.check(detected, "an input of switch 0 holds packets in a SAQ for prefix %d/1 while endnode %d holds its credit",
               sink, sink);

  CornerCounts before = corners_of(f);
  node.hold_xoff(0, 1);
  node.freeze_credit = false;
  f.run(800, nullptr);
  node.hold_xoff(0, 2);
  f.run(800, nullptr);
  CornerCounts during = corners_of(f);
  printf("Nested allocations with packets in the parent SAQ: %llu at inputs, %llu at outputs\n",
         (unsigned long long)(during.in_nested - before.in_nested),
         (unsigned long long)(during.out_nested - before.out_nested));
  checks.check(during.in_nested > before.in_nested,
               "an input SAQ allocated under a shorter-prefix SAQ that holds packets of its prefix");
  checks.check(during.out_nested > before.out_nested,
               "an output SAQ allocated under a shorter-prefix SAQ that holds packets of its prefix");

  node.release_xoff(0, 2);
  node.release_xoff(0, 1);
  f.run(2000, nullptr);
  stop_sources(f);
  bool done = drain(f, 40000);
  checks.check(done, "every packet delivered once and in order after the XONs");
  f.run(1000, nullptr);
  checks.check(every_saq_free(f), "every SAQ of the fabric released after the drain");
  report(f, checks, start, f.cycle, false);
}

// RELEASE MEETS A PACKET OR AN XOFF
// Each case is a round that leaves an isolation queue of switch 0 empty and in
// Xon in a known cycle, with the meeting packet or XOFF sent a little earlier
// or later in every round, until the queue model sees the case.
void release_race(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  const int sw = 0;
  const int sink = 0;
  uint64_t start = f.cycle;
  Endnode& node = *f.nodes[sink];
  const CornerCounts& seen = f.model.switches[sw].corners;
  const int sweep = o.packets ? o.packets : 40;
  auto send_at = [&](int offset, const std::function<void()>& first, const std::function<void()>& second) {
    if (offset < 0) {
      second();
      f.run(uint64_t(-offset), nullptr);
      first();
    } else {
      first();
      f.run(uint64_t(offset), nullptr);
      second();
    }
  };

  // OUTPUT, GRANT
  // An empty output SAQ for 0/1 leaves Xoff when its XON is decoded. A one-word
  // packet from endnode 1 is granted into it about then.
  int rounds = 0;
  for (int offset = -24; offset < -24 + sweep && !seen.out_release_vs_grant; offset++, rounds++) {
    node.send_control(kXoff, xoff_body(0, 1));
    f.run(60, nullptr);
    send_at(
        offset, [&] { node.send_control(kXon, xoff_body(0, 1)); },
        [&] { f.nodes[1]->enqueue(f.model.create(1, sink, 1, f.cycle)); });
    f.run(kRoundSettle, nullptr);
  }
  checks.check(seen.out_release_vs_grant > 0,
               "output: a grant into an empty SAQ in the first cycle it meets the release conditions keeps it (%d "
               "rounds)",
               rounds);

  // OUTPUT, XOFF
  // XON and XOFF for 0/1 in consecutive words, so the XOFF is decoded in the
  // first cycle the empty SAQ meets the release conditions.
  for (rounds = 0; rounds < 4 && !seen.out_release_vs_xoff; rounds++) {
    node.send_control(kXoff, xoff_body(0, 1));
    f.run(60, nullptr);
    node.send_control(kXon, xoff_body(0, 1));
    node.send_control(kXoff, xoff_body(0, 1));
    f.run(60, nullptr);
    node.send_control(kXon, xoff_body(0, 1));
    f.run(kRoundSettle, nullptr);
  }
  checks.check(seen.out_release_vs_xoff > 0,
               "output: a link XOFF in the first cycle an empty SAQ meets the release conditions keeps it, in Xoff (%d "
               "rounds)",
               rounds);

  // INPUT ROUND
  // A 32-word packet from endnode 1 brings output 0's SAQ for 0/1 to OUT_XOFF, so
  // input 1 allocates SAQ 0/2 in Xoff. Two one-word packets wait in it. At the
  // XON of endnode 0 the output drains, its internal XON clears the input SAQ,
  // which sends its two packets and becomes releasable. The meeting packet or
  // XOFF goes at the offset from that XON. For the XOFF, a 4-cell packet from
  // endnode 3 waits behind the 32 words, so that the output SAQ is still in use
  // and at OUT_XON when the input SAQ empties.
  auto input_round = [&](int offset, const std::function<void()>& meet, bool keep, int last_len = 1) {
    node.send_control(kXoff, xoff_body(0, 1));
    f.run(40, nullptr);
    f.nodes[1]->enqueue(f.model.create(1, sink, kMaxLen, f.cycle));
    if (keep) {
      f.run(20, nullptr);
      f.nodes[3]->enqueue(f.model.create(3, sink, 4 * kCellWords, f.cycle));
    }
    f.run(150, nullptr);
    f.nodes[1]->enqueue(f.model.create(1, sink, 1, f.cycle));
    f.nodes[1]->enqueue(f.model.create(1, sink, last_len, f.cycle));
    f.run(80, nullptr);
    uint64_t xon = f.cycle;
    if (meet)
      send_at(offset, [&] { node.send_control(kXon, xoff_body(0, 1)); }, meet);
    else
      node.send_control(kXon, xoff_body(0, 1));
    f.run(2 * kRoundSettle, nullptr);
    return xon;
  };

  // Calibration rounds: the cycle at which input 1 releases its SAQ after the XON.
  const PortQueues& in_q = f.model.switches[sw].port[1];
  auto calibrate = [&](bool keep, int last_len = 1) {
    uint64_t xon = input_round(0, nullptr, keep, last_len);
    int released = -1;
    for (int k = 0; k < kSaqs; k++) {
      uint64_t at = in_q.released_at[kSideIn][k];
      if (at > xon && at != UINT64_MAX && in_q.released[kSideIn][k].len == 2) released = int(at - xon);
    }
    printf("Input 1 released its SAQ for 0/2 %d cycles after the XON of endnode 0%s, last packet %d words\n",
           released, keep ? ", with a packet of endnode 3 behind the 32 words" : "", last_len);
    checks.check(released > 0, "input 1 allocates and releases a SAQ for 0/2 in the calibration round");
    return released;
  };
  int released = calibrate(false);

  // INPUT, PACKET
  // A one-word header from endnode 1 needs about 14 cycles from the endnode to the
  // commit stage.
  rounds = 0;
  for (int offset = released - 30; released > 0 && offset < released - 30 + sweep && !seen.in_release_vs_packet;
       offset++, rounds++)
    input_round(offset, [&] { f.nodes[1]->enqueue(f.model.create(1, sink, 1, f.cycle)); }, false);
  checks.check(seen.in_release_vs_packet > 0,
               "input: a header in lookup in the first cycle the SAQ meets the release conditions keeps it (%d rounds)",
               rounds);

  // INPUT, XOFF
  // A 4-cell packet from endnode 2 is granted into output 0's SAQ, whose count
  // reaches OUT_XOFF again, and the internal XOFF names the prefix of input 1's SAQ.
  // That SAQ meets the release conditions in the cycle the last beat of its last
  // packet leaves, a cycle before the monitor shows the entry freed. The XOFF is
  // aimed at that cycle from two measured figures: the release cycle for each
  // length of the last packet, and the delay from queueing endnode 2's packet to
  // its XOFF on the bus while the output is held. The two grants cannot share a
  // cycle of the output, so the lengths whose last beat leaves later go first.
  const uint64_t xoff_key = uint64_t(2) << 32;  // prefix 0/2
  uint64_t queued = 0;
  uint64_t first_xoff = 0;
  f.on_step = [&] {
    auto named = f.model.switches[sw].bcast.find(xoff_key);
    if (queued && !first_xoff && named != f.model.switches[sw].bcast.end() && named->second.xoff &&
        named->second.cycle >= queued)
      first_xoff = named->second.cycle;
  };
  auto meet_xoff = [&] {
    queued = f.cycle;
    first_xoff = 0;
    f.nodes[2]->enqueue(f.model.create(2, sink, 4 * kCellWords, f.cycle));
  };
  input_round(-40, meet_xoff, true);
  int delay = first_xoff ? int(first_xoff - queued) : -1;
  printf("Internal XOFF for 0/2 on the notification bus %d cycles after endnode 2 queues its packet\n", delay);
  checks.check(delay > 0, "endnode 2's packet into the held output SAQ sends an internal XOFF for 0/2");

  rounds = 0;
  int hit_len = 0;
  int hit_offset = 0;
  const int reach = 2;
  for (int last_len = 4; last_len >= 1 && delay > 0 && !seen.in_release_vs_xoff; last_len--) {
    released = calibrate(true, last_len);
    int aim = released - 1 - delay;
    for (int offset = aim - reach; released > 0 && offset <= aim + reach && !seen.in_release_vs_xoff;
         offset++, rounds++) {
      input_round(offset, meet_xoff, true, last_len);
      hit_len = last_len;
      hit_offset = offset;
    }
  }
  f.on_step = nullptr;
  if (seen.in_release_vs_xoff)
    printf("Input XOFF case with a last packet of %d words, endnode 2 queueing %d cycles after the XON\n", hit_len,
           hit_offset);
  checks.check(seen.in_release_vs_xoff > 0,
               "input: an internal XOFF in the first cycle the SAQ meets the release conditions keeps it, in Xoff (%d "
               "rounds)",
               rounds);

  printf("Release cases seen: output grant %llu, output XOFF %llu, input packet %llu, input XOFF %llu\n",
         (unsigned long long)seen.out_release_vs_grant, (unsigned long long)seen.out_release_vs_xoff,
         (unsigned long long)seen.in_release_vs_packet, (unsigned long long)seen.in_release_vs_xoff);
  bool done = drain(f, 20000);
  f.run(500, nullptr);
  checks.check(done && every_saq_free(f), "every packet delivered and every SAQ released at the end");
  report(f, checks, start, f.cycle, true);
}

// NULLIFIED AFTER THE HEADER LEFT
// Endnode 1 sends one 32-word packet through an idle fabric. Word 28 of its
// payload is damaged on the wire into switch 0 after switch 0 has sent the
// header on, so every switch on the path ends the packet with END_NULL, and the
// replay delivers it.
void null_after_header(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  const int src = 1;
  const int dst = f.node_count > kPorts ? 14 : 2;
  const int damaged_word = 28;
  f.run(200, nullptr);
  uint64_t start = f.cycle;

  Hop path[kMaxHops];
  uint32_t route = 0;
  int hops = f.route(src, dst, path, &route);
  Channel* toward = nullptr;
  for (auto& link : f.links)
    if (link.a.node && link.a.index == src) toward = &link.ab;

  // The newest word in the channel is followed, so the flip lands on a word
  // that switch 0 has not seen yet.
  int payload = -1;
  bool damaged = false;
  uint64_t header_out = 0;
  uint64_t damaged_in = 0;
  std::vector<int> nulls(hops, 0);
  f.on_step = [&] {
    const Word& w = toward->ahead(toward->latency() - 1);
    if (w.valid && !damaged) {
      if (w.ctrl && ctrl_type(w.data) == kStart) payload = -2;
      else if (!w.ctrl && ++payload == damaged_word) {
        toward->damage(toward->latency() - 1, 9);
        damaged = true;
      }
    }
    const Word& in = f.switches[path[0].sw].rx[path[0].in];
    if (in.valid && in.corrupt && !damaged_in) damaged_in = f.cycle;
    for (int h = 0; h < hops; h++) {
      const Word& out = f.switches[path[h].sw].tx[path[h].out];
      if (!out.ctrl && h == 0 && !header_out) header_out = f.cycle;
      if (out.ctrl && ctrl_type(out.data) == kEndNull) nulls[h]++;
    }
  };

  f.nodes[src]->enqueue(f.model.create(src, dst, kMaxLen, f.cycle));
  bool done = drain(f, 20000);
  f.run(100, nullptr);
  f.on_step = nullptr;
  printf("Header left switch %d at cycle %llu, damaged word arrived at cycle %llu. END_NULL per hop:", path[0].sw,
         (unsigned long long)header_out, (unsigned long long)damaged_in);
  for (int n : nulls) printf(" %d", n);
  printf("\n");
  checks.check(damaged && toward->corrupted == 1, "payload word %d damaged on the wire into switch %d", damaged_word,
               path[0].sw);
  checks.check(header_out && damaged_in > header_out,
               "the header had left switch %d before the damaged word arrived (%lld cycles before)", path[0].sw,
               (long long)(damaged_in - header_out));
  bool every_hop = true;
  for (int n : nulls) every_hop &= n == 1;
  checks.check(every_hop, "every switch on the path ended the packet once with END_NULL");
  checks.check(f.nodes[dst]->rx.count.null_ends == 1, "endnode %d received one END_NULL (%llu)", dst,
               (unsigned long long)f.nodes[dst]->rx.count.null_ends);
  checks.check(done, "the packet delivered once by its replay");
  report(f, checks, start, f.cycle, false);
}

// PORT RESET WITH MARKERS OUTSTANDING
// Endnode p holds its credit, so its output fills and the inputs that send to
// it allocate detection SAQs behind their DQ[p] packets. Endnode p also holds
// an XOFF for 0/1, so output p allocates a SAQ behind its normal queue. The
// port is reset while the observation interface shows markers outstanding at
// inputs and at the output.
void port_reset_markers(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  follow_refusals(f);
  const int port = o.port & 7;
  const int victim = f.switches[0].peer[port].index;
  uint64_t start = f.cycle;
  Endnode& node = *f.nodes[victim];
  std::vector<int> others;
  for (int p = 0; p < kPorts; p++)
    if (p != port && f.switches[0].peer[p].node) others.push_back(f.switches[0].peer[p].index);
  for (size_t k = 0; k < others.size(); k++) {
    f.sources[others[k]].load = 0.5;
    f.sources[others[k]].dst = k < 3 ? victim : others[(k + 1) % others.size()];
    f.sources[others[k]].queue_limit = 16;
  }
  node.freeze_credit = true;
  f.run(1500, nullptr);
  node.hold_xoff(0, 1);

  auto markers = [&](bool output) {
    int blocked = 0;
    for (const auto& q : f.model.switches[0].port)
      for (const auto& e : output ? q.out_entry : q.in_entry) blocked += e.valid && e.blocked;
    return blocked;
  };
  f.run(3000, [&] { return markers(false) > 0 && markers(true) > 0; });
  int in_markers = markers(false);
  int out_markers = markers(true);
  f.apb_write(0, PC_SW_PORT_CTRL(port), PC_SW_PORT_CTRL_RESET);
  printf("Port %d reset with %d input and %d output markers outstanding\n", port, in_markers, out_markers);
  checks.check(in_markers > 0 && out_markers > 0,
               "markers outstanding at inputs (%d) and at outputs (%d) when port %d is reset, from the observation "
               "interface",
               in_markers, out_markers, port);
  f.run(200, nullptr);
  node.freeze_credit = false;
  node.release_xoff(0, 1);
  f.apb_write(0, PC_SW_PORT_CTRL(port), 0);

  bool up = f.run(4000, [&] { return f.all_links_up(); });
  checks.check(up, "port %d link up again after its reset", port);
  f.run(3000, nullptr);
  stop_sources(f);
  bool done = drain(f, 40000);
  checks.check(done, "traffic delivered after the reset, only packets held for or from port %d may be lost", port);
  f.run(500, nullptr);
  checks.check(every_saq_free(f), "every SAQ released after the drain");
  report(f, checks, start, f.cycle, false);
}

// FENCE UNDER TRAFFIC
// Uniform traffic, and three endnodes send to the endnode on the fenced port at
// half rate. That endnode holds an XOFF for all its traffic, so its output
// allocates a SAQ whose internal XOFFs put input SAQs in Xoff, and packets for
// it wait at the inputs and in its output when the fence is set. The port is
// fenced for 400 cycles and then cleared, and the XOFF is let go. The model
// judges every drop and every Xoff clear by the cycles of the fence as each unit
// takes it.
void fence(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  follow_refusals(f);
  const int sw = 0;
  const int port = o.port & 7;
  const int victim = f.switches[sw].peer[port].index;
  const uint64_t held = 400;
  f.packet_limit = default_packets(o, 3000, 4000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  int hot = 0;
  for (int n = 0; n < f.node_count && hot < 3; n++) {
    if (n == victim) continue;
    f.sources[n].load = 0.5;
    f.sources[n].dst = victim;
    f.sources[n].queue_limit = 16;
    hot++;
  }
  f.run(1000, nullptr);
  f.nodes[victim]->hold_xoff(0, 1);
  f.run(1000, nullptr);
  int in_xoff = 0;
  for (const auto& q : f.model.switches[sw].port)
    for (const auto& e : q.in_entry) in_xoff += e.valid && e.xoff && int(e.prefix & 7) == port;
  checks.check(in_xoff > 0, "input SAQs in Xoff for output %d when the fence is set (%d)", port, in_xoff);

  // FENCE
  auto model_drops = [&] {
    uint64_t drops = 0;
    for (const auto& q : f.model.switches[sw].port) drops += q.count.drops;
    return drops;
  };
  for (int p = 0; p < kPorts; p++) {
    f.apb_write(sw, PC_SW_IN_DROPS(p), 0);
    f.apb_write(sw, PC_SW_OUT_DROPS(p), 0);
  }
  uint64_t drops_before = model_drops();
  uint32_t committed_before = f.apb_read(sw, PC_SW_RX_PKTS(port));
  uint64_t delivered_before = f.model.delivered_packets[victim];
  const PortMonitor& monitor = f.switches[sw].monitor[port];
  uint64_t naks_before = monitor.tx_naks;
  uint64_t starts_before = f.nodes[victim]->count.starts;
  f.apb_write(sw, PC_SW_PORT_CTRL(port), PC_SW_PORT_CTRL_FENCE);
  uint64_t fenced = f.cycle;
  f.run(held, nullptr);
  uint64_t naks = monitor.tx_naks - naks_before;
  uint64_t starts = f.nodes[victim]->count.starts - starts_before;
  uint32_t committed_fenced = f.apb_read(sw, PC_SW_RX_PKTS(port));
  f.apb_write(sw, PC_SW_PORT_CTRL(port), 0);
  uint64_t cleared = f.cycle;
  f.nodes[victim]->release_xoff(0, 1);
  uint64_t fence_drops = model_drops() - drops_before;
  printf("Port %d fenced from cycle %llu to %llu: %llu drops on the observation interface, %u packets committed on "
         "the port, %llu STARTs from endnode %d and %llu NAKs meanwhile\n",
         port, (unsigned long long)fenced, (unsigned long long)cleared, (unsigned long long)fence_drops,
         committed_fenced - committed_before, (unsigned long long)starts, victim, (unsigned long long)naks);
  checks.check(fence_drops > 0, "packets for or from port %d discarded while it is fenced (%llu)", port,
               (unsigned long long)fence_drops);
  checks.check(starts == 0 || naks > 0,
               "port %d NAKs the packets that it refuses while fenced (%llu STARTs from endnode %d, %llu NAKs)", port,
               (unsigned long long)starts, victim, (unsigned long long)naks);

  // RESUME
  uint64_t resumed = 0;
  f.run(4000, [&] {
    if (f.cycle % 8 == 0 && f.apb_read(sw, PC_SW_RX_PKTS(port)) != committed_fenced) resumed = f.cycle;
    return resumed != 0;
  });
  checks.check(resumed != 0, "port %d commits packets again after the fence is cleared (%lld cycles)", port,
               resumed ? (long long)(resumed - cleared) : -1ll);

  // Uniform traffic goes on for a while, so that a later packet of each flow shows
  // the packets that the fence lost as written off.
  set_sources(f, o.load);
  f.packet_limit = f.model.created() + 1000;
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "every packet delivered or written off by a fenced drop");
  checks.check(f.model.delivered_packets[victim] > delivered_before, "endnode %d receives packets after the fence",
               victim);
  uint32_t counted = 0;
  for (int p = 0; p < kPorts; p++)
    counted += f.apb_read(sw, PC_SW_IN_DROPS(p)) + f.apb_read(sw, PC_SW_OUT_DROPS(p));
  uint64_t reported = model_drops() - drops_before;
  checks.check(counted == reported,
               "IN_DROPS and OUT_DROPS of every port count every drop on the observation interface (%u of %llu)",
               counted, (unsigned long long)reported);
  report(f, checks, start, f.cycle, false);
}

// XOFF AGEING AGAINST A REFRESHING XOFF
// Endnode 0 sends single XOFFs for prefix 1/1, which no packet matches. The
// first one shows the refresh tick phase (the flag clears at a tick) and the
// cycles from the pins to the flag. Each later round sends a second XOFF whose
// decode falls a few cycles before, on or after the third tick after the
// first. Only a decode after the tick lets the flag clear at that tick. In the
// last round the XOFF is on the pins in the cycle after the tick, when the
// clear shows.
void xoff_age(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  go_live(f);
  const int sw = 0;
  const int sink = 0;
  const int refresh = 64;
  const uint32_t prefix = 1;
  uint64_t start = f.cycle;
  Endnode& node = *f.nodes[sink];
  f.apb_write(sw, PC_SW_REFRESH, refresh);
  f.switches[sw].monitor[sink].refresh = refresh;
  const PortQueues& q = f.model.switches[sw].port[sink];
  const uint64_t key = (uint64_t(1) << 32) | prefix;

  // FLAG FOLLOWER
  // The mirror shows the flag as it stood in the cycle just simulated, and a
  // change shows one cycle after the cycle that decided it.
  uint64_t set_at = 0;
  uint64_t cleared_at = 0;
  bool was_set = false;
  f.on_step = [&] {
    bool set = false;
    for (const auto& e : q.out_entry) set |= e.valid && e.len == 1 && e.prefix == prefix && e.xoff;
    if (set && !was_set) set_at = f.cycle - 2;
    if (!set && was_set) cleared_at = f.cycle - 2;
    was_set = set;
  };
  auto xoff_heard = [&] {
    auto it = q.rx_xoff.find(key);
    return it == q.rx_xoff.end() ? UINT64_MAX : it->second.xoff_cycle;
  };

  // CALIBRATION
  node.send_control(kXoff, xoff_body(prefix, 1));
  f.run(4 * refresh, [&] { return cleared_at != 0; });
  uint64_t heard = xoff_heard();
  int decode = int(set_at - heard);
  uint64_t tick = cleared_at;
  printf("XOFF at the pins in cycle %llu, flag set in cycle %llu (%d later), cleared at the tick of cycle %llu\n",
         (unsigned long long)heard, (unsigned long long)set_at, decode, (unsigned long long)tick);
  checks.check(cleared_at && decode > 0 && cleared_at > heard + 2 * refresh && cleared_at <= set_at + 3 * refresh,
               "a single XOFF sets the flag and it clears two to three refresh periods later");
  f.run(refresh, nullptr);

  // ROUNDS
  bool met = false;
  bool outcomes = true;
  for (int delta = -3; delta <= 5 && cleared_at; delta++) {
    node.send_control(kXoff, xoff_body(prefix, 1));
    f.run(20, nullptr);
    uint64_t first = set_at;
    uint64_t next_tick = tick + ((first - tick) / refresh + 1) * refresh;
    uint64_t third = next_tick + 2 * refresh;
    uint64_t target = third + uint64_t(int64_t(delta)) - uint64_t(decode);  // at the pins
    uint64_t send = target - uint64_t(f.options.phy_latency);
    cleared_at = 0;
    f.run(send - f.cycle, nullptr);
    node.send_control(kXoff, xoff_body(prefix, 1));
    f.run(uint64_t(f.options.phy_latency) + 2 * uint64_t(decode) + 8, nullptr);
    uint64_t second = xoff_heard();
    bool at_tick = second + uint64_t(decode) == third;
    met |= at_tick;
    bool cleared = cleared_at == third;
    bool expected = second + uint64_t(decode) > third;
    outcomes &= cleared == expected;
    printf("  round %+d: first flag %llu, third tick %llu, second XOFF decoded %llu, flag %s at the tick\n", delta,
           (unsigned long long)first, (unsigned long long)third, (unsigned long long)(second + decode),
           cleared ? "cleared" : "kept");

    // The last XOFF ages out by itself before the next round.
    f.run(5 * refresh, [&] { return cleared_at > third; });
    tick = cleared_at > third ? cleared_at : tick;
    f.run(refresh, nullptr);
  }
  f.on_step = nullptr;
  checks.check(met, "a round decoded the refreshing XOFF in the cycle of the third refresh tick");
  checks.check(outcomes, "the flag cleared at the third tick only where the refreshing XOFF was decoded after it");
  f.apb_write(sw, PC_SW_REFRESH, kDefaultRefresh);
  report(f, checks, start, f.cycle, true);
}

// XOFF ROUND TRIP
// Endnode 0 holds its credit while the sources on other leaves whose flows share
// one spine downlink send to it, so the leaf 0 input on that link allocates a
// SAQ for 0/1 and fills it from the spine. Each round times the input's first
// XOFF for the SAQ from the START of P0 on rx_data_i to the START of the last
// packet for 0/1 that the spine sends before it stops.
namespace {

constexpr int kXoffLoopFixed = 36;      // rows of the XOFF round-trip table other than the two PHY rows
constexpr int kXoffLoopLimit = 64;      // the same table at the 14-cycle PHY bound
constexpr uint64_t kXoffOnWire = 19;    // START of P0 to the XOFF on tx_data_o, behind NAK, ACK and CREDIT
constexpr uint64_t kXoffHold = 400;     // cycles the sink stays frozen after P0
constexpr uint64_t kXoffRoundLimit = 8000;

struct XoffRound {
  bool in_xoff = false;     // link Xoff as the commits and the XON words on the pins show it
  uint64_t p0_start = 0;    // 0 while no P0 is known
  uint64_t p0_commit = 0;
  uint64_t xoff_sent = 0;   // first XOFF for the prefix on tx_data_o after the commit of P0
  uint64_t xon_sent = 0;
  uint64_t last_start = 0;  // last START for the prefix on rx_data_i since P0
  int after_p0 = 0;         // those STARTs, P0 excluded
  int peak_cells = 0;
};

}  // namespace

void xoff_round_trip(Fabric& f, Checks& checks, const Options& o) {
  if (!checks.check(o.topo == "leaf4spine2", "xoff-round-trip runs on leaf4spine2 only")) return;
  if (!bring_up(f, checks, 16)) return;
  const int sink = 0;
  const uint32_t prefix = uint32_t(sink % 4);
  const int prefix_len = 1;
  const int rounds = o.packets ? o.packets : 8;
  const uint64_t phy = uint64_t(f.options.phy_latency);
  const uint64_t budget = kXoffLoopFixed + 2 * phy;
  std::mt19937_64 rng(o.seed * 31 + 7);
  uint64_t start = f.cycle;

  // SENDERS ON ONE SPINE DOWNLINK
  std::map<int, std::vector<int>> by_link;  // leaf 0 input port, senders
  for (int n = 4; n < f.node_count; n++) {
    Hop path[kMaxHops];
    uint32_t route = 0;
    if (f.route(n, sink, path, &route) == 3) by_link[path[2].in].push_back(n);
  }
  int port = by_link.begin()->first;
  for (const auto& [p, nodes] : by_link)
    if (nodes.size() > by_link[port].size()) port = p;
  const std::vector<int> senders = by_link[port];
  const int upstream = 4 + (port - 4) / 2;
  printf("Senders");
  for (int n : senders) printf(" %d", n);
  printf(" reach endnode %d through switch %d and input %d of switch 0\n", sink, upstream, port);

  // WATCHES
  XoffRound round;
  uint64_t busy_naks = 0;
  std::map<uint64_t, uint64_t> start_of;  // header cycle to START cycle on the watched input
  PortMonitor& monitor = f.switches[0].monitor[port];
  auto header = monitor.rx.on_header;
  monitor.rx.on_header = [&, header](const RxPacket& pkt) {
    if (header) header(pkt);
    start_of[pkt.header_cycle] = pkt.start_cycle;
    while (start_of.size() > 64) start_of.erase(start_of.begin());
    if (!round.p0_start || !prefix_match(header_route(pkt.header), prefix, prefix_len)) return;
    if (round.xon_sent && pkt.start_cycle > round.xon_sent + 2 * phy) return;
    if (pkt.start_cycle > round.p0_start) round.after_p0++;
    round.last_start = std::max(round.last_start, pkt.start_cycle);
  };

  // P0 is the packet whose commit takes the SAQ from below IN_XOFF to IN_XOFF or
  // more while it is not in link Xoff. Its START is found from the header cycle
  // that the monitor reported with the commit.
  f.model.on_commit = [&](int sw, int in, int queue, uint64_t header_cycle, int cells_before, int cells) {
    if (sw != 0 || in != port || queue < kPorts || queue >= kInQueues) return;
    const QueueEntry& entry = f.model.switches[0].port[port].in_entry[queue - kPorts];
    if (!entry.valid || entry.prefix != prefix || entry.len != prefix_len) return;
    round.peak_cells = std::max(round.peak_cells, cells_before + cells);
    int threshold = f.model.switches[0].config.xoff_cells;
    if (round.in_xoff || cells_before >= threshold || cells_before + cells < threshold) return;
    round.in_xoff = true;
    if (round.p0_start || !start_of.count(header_cycle)) return;
    round.p0_start = start_of[header_cycle];
    round.p0_commit = f.model.now;
    round.last_start = round.p0_start;
  };

  f.on_step = [&] {
    const Word& w = f.switches[0].tx[port];
    if (!w.valid || !w.ctrl) return;
    int type = ctrl_type(w.data);
    uint64_t body = ctrl_body(w.data);
    uint64_t at = f.cycle;
    if (type == kNak && body_busy(body)) busy_naks++;
    bool ours = body_prefix(body) == prefix && body_prefix_len(body) == prefix_len;
    if (type == kXoff && ours && round.p0_start && !round.xoff_sent && at >= round.p0_commit) round.xoff_sent = at;
    if (type == kXon && ours) {
      round.in_xoff = false;
      if (round.xoff_sent && !round.xon_sent) round.xon_sent = at;
    }
  };

  // ROUNDS
  // Each round has its own packet length and a random delay before the sink
  // freezes, so that P0 and the last START fall at different word offsets. In
  // the second half the other endnodes of leaf 0 also send to the other leaves
  // at full rate, so ACK and CREDIT words wait ahead of the XOFF and of the
  // spine's STARTs.
  Endnode& node = *f.nodes[sink];
  uint64_t worst = 0;
  int worst_round = -1;
  int measured = 0;
  int peak_cells = 0;
  for (int r = 0; r < rounds; r++) {
    int mode = r % 4;
    bool reverse = (r / 4) % 2 == 1;
    auto length = [&] {
      if (mode == 0) return 1;
      if (mode == 1) return kMaxLen;
      if (mode == 2) return 1 + int(rng() % kCellWords);
      return 1 + int(rng() % kMaxLen);
    };
    f.run(rng() % 97, nullptr);
    round = XoffRound{};
    node.freeze_credit = true;
    bool timed = f.run(kXoffRoundLimit, [&] {
      for (int n : senders)
        if (f.nodes[n]->queued() < 4) f.nodes[n]->enqueue(f.model.create(n, sink, length(), f.cycle));
      for (int n = 1; reverse && n < 4; n++)
        if (f.nodes[n]->queued() < 2)
          f.nodes[n]->enqueue(f.model.create(n, 4 + int(rng() % (f.node_count - 4)), length(), f.cycle));
      return round.xoff_sent && f.cycle > round.p0_start + kXoffHold;
    });
    node.freeze_credit = false;

    bool seen = timed && round.p0_start && round.xoff_sent;
    uint64_t trip = seen ? round.last_start - round.p0_start : 0;
    printf("Round %d, length mode %d%s: P0 START at %llu, XOFF on tx_data_o %llu cycles later, last START for %u/%d "
           "%llu cycles after P0 with %d STARTs after P0, SAQ peak %d cells%s\n",
           r, mode, reverse ? " with leaf 0 sending" : "", (unsigned long long)round.p0_start, (unsigned long long)(round.xoff_sent - round.p0_start),
           prefix, prefix_len, (unsigned long long)trip, round.after_p0, round.peak_cells,
           round.xon_sent ? ", XON sent in the hold" : "");
    checks.check(seen, "round %d: the SAQ for %u/%d at input %d of switch 0 crossed IN_XOFF and sent its XOFF", r,
                 prefix, prefix_len, port);
    if (seen) {
      measured++;
      checks.check(round.xoff_sent - round.p0_start <= kXoffOnWire,
                   "round %d: XOFF on tx_data_o within %llu cycles of the START of P0 (%llu)", r,
                   (unsigned long long)kXoffOnWire, (unsigned long long)(round.xoff_sent - round.p0_start));
      if (trip > worst || worst_round < 0) {
        worst = trip;
        worst_round = r;
      }
    }
    peak_cells = std::max(peak_cells, round.peak_cells);

    bool done = drain(f, 40000);
    checks.check(done, "round %d: every packet delivered after the sink took its credit back", r);
    f.run(200, nullptr);
    bool free = f.run(6000, [&] { return f.cycle % 100 == 0 && every_saq_free(f); });
    checks.check(free, "round %d: every SAQ released after the drain", r);
    if (!done || !free) break;
  }

  printf("XOFF round trip, START of P0 to the last START for %u/%d on rx_data_i: worst %llu cycles in round %d of "
         "%d measured, budget %llu with the %llu-cycle PHY\n",
         prefix, prefix_len, (unsigned long long)worst, worst_round, measured, (unsigned long long)budget,
         (unsigned long long)phy);
  checks.check(measured > 0 && worst <= budget, "XOFF round trip at most %d + 2 x %llu = %llu cycles (worst %llu)",
               kXoffLoopFixed, (unsigned long long)phy, (unsigned long long)budget, (unsigned long long)worst);
  checks.check(measured > 0 && worst <= uint64_t(kXoffLoopLimit),
               "XOFF round trip at most %d cycles, the bound at the 14-cycle PHY (worst %llu)", kXoffLoopLimit,
               (unsigned long long)worst);
  checks.check(peak_cells <= kSaqBound, "the SAQ for %u/%d held at most %d cells (peak %d)", prefix, prefix_len,
               kSaqBound, peak_cells);
  checks.check(busy_naks == 0, "no busy NAK from input %d of switch 0 on an error-free run (%llu)", port,
               (unsigned long long)busy_naks);

  f.on_step = nullptr;
  f.model.on_commit = nullptr;
  monitor.rx.on_header = header;
  report(f, checks, start, f.cycle, false);
}

// XOFF ROUND TRIP BEHIND OWED WORDS
// Three endnodes of leaf 0 hold their credit until the spine input that carries
// their flows keeps a SAQ in link Xoff for each. With REFRESH above the 16-cycle
// gap, those three SAQs owe their XOFF together at every refresh tick. In each
// round the fourth endnode's SAQ is filled to one cell below IN_XOFF and P0 is
// aimed one cycle further ahead of the first XOFF of a tick than in the round
// before, so that in some rounds the XOFF of P0 waits behind all three.
namespace {

// REFRESH is more than the 16-cycle gap plus three takes, so each tick finds all
// three gaps run out. At 40 the XOFFs of one tick reached the spine while P0 was
// crossing it and held P0 back by up to six cycles, into the next tick, so the
// aim could not reach the rounds that matter.
constexpr int kTickRefresh = 80;
constexpr int kTickWindow = 16;        // CREDIT_WINDOW, so the fourth SAQ finds its reserve beside four full DQs
constexpr int kOwedOthers = 3;         // owed words ahead of the XOFF in the table's worst row
constexpr uint64_t kTakeToPins = 3;    // flow control's take to tx_data_o, from the table
constexpr int kAimFirst = 7;           // P0's START before the first XOFF of a tick, in round 0
constexpr uint64_t kTickGap = 10;      // the words of one tick are closer than this
constexpr uint64_t kFillLimit = 4000;
constexpr int kBatches = 16;
constexpr uint64_t kSettle = 300;

struct OwedWord {
  uint64_t cycle;
  uint64_t key;
  bool xon;
};

uint64_t word_key(uint32_t prefix, int len) { return (uint64_t(len) << 32) | prefix; }

}  // namespace

void xoff_round_trip_queued(Fabric& f, Checks& checks, const Options& o) {
  if (!checks.check(o.topo == "leaf4spine2", "xoff-round-trip-queued runs on leaf4spine2 only")) return;
  if (!bring_up(f, checks, 16)) return;
  const int rounds = o.packets ? o.packets : 6;
  const uint64_t phy = uint64_t(f.options.phy_latency);
  const uint64_t budget = kXoffLoopFixed + 2 * phy;
  const int threshold = f.model.switches[0].config.xoff_cells;
  uint64_t start = f.cycle;

  // PATHS
  // The leaf 0 input whose fewest senders per endnode is largest carries every
  // flow of the scenario. Endnode 3 is measured, endnodes 0 to 2 are held.
  std::map<int, std::vector<int>> senders[kPorts];  // per leaf 0 input, per endnode
  for (int n = 4; n < f.node_count; n++) {
    for (int d = 0; d < 4; d++) {
      Hop path[kMaxHops];
      uint32_t route = 0;
      if (f.route(n, d, path, &route) == 3) senders[path[2].in][d].push_back(n);
    }
  }
  int port = -1;
  size_t fewest = 0;
  for (int p = 4; p < kPorts; p++) {
    size_t least = senders[p].size() == 4 ? SIZE_MAX : 0;
    for (const auto& [d, nodes] : senders[p]) least = std::min(least, nodes.size());
    if (least > fewest) {
      fewest = least;
      port = p;
    }
  }
  if (!checks.check(port >= 0, "a leaf 0 input carries flows to all four endnodes of leaf 0")) return;
  auto& from = senders[port];
  const int measured = 3;
  const uint64_t measured_key = word_key(uint32_t(measured), 1);
  printf("Input %d of switch 0 carries the flows of", port);
  for (const auto& [d, nodes] : from) {
    printf(" endnode %d from", d);
    for (int n : nodes) printf(" %d", n);
    printf(";");
  }
  printf(" endnode %d is measured\n", measured);

  f.apb_write(0, PC_SW_REFRESH, kTickRefresh);
  f.apb_write(0, PC_SW_CREDIT_WINDOW, kTickWindow);

  // WATCHES
  XoffRound round;
  bool armed = false;
  uint64_t busy_naks = 0;
  uint64_t tick_start = 0;    // first XOFF of the last tick of the held SAQs on tx_data_o
  uint64_t last_other = 0;
  uint64_t last_start = 0;    // last START for the measured endnode on rx_data_i
  std::map<uint64_t, uint64_t> xoff_at, xon_at;  // last XOFF and XON on tx_data_o per prefix
  std::deque<OwedWord> words;
  std::map<uint64_t, uint64_t> start_of;
  PortMonitor& monitor = f.switches[0].monitor[port];
  auto header = monitor.rx.on_header;
  monitor.rx.on_header = [&, header](const RxPacket& pkt) {
    if (header) header(pkt);
    start_of[pkt.header_cycle] = pkt.start_cycle;
    while (start_of.size() > 64) start_of.erase(start_of.begin());
    if (!prefix_match(header_route(pkt.header), uint32_t(measured), 1)) return;
    last_start = pkt.start_cycle;
    if (!round.p0_start) return;
    if (pkt.start_cycle > round.p0_start) round.after_p0++;
    round.last_start = std::max(round.last_start, pkt.start_cycle);
  };

  f.model.on_commit = [&](int sw, int in, int queue, uint64_t header_cycle, int cells_before, int cells) {
    if (sw != 0 || in != port || queue < kPorts || queue >= kInQueues) return;
    const QueueEntry& entry = f.model.switches[0].port[port].in_entry[queue - kPorts];
    if (!entry.valid || entry.prefix != uint32_t(measured) || entry.len != 1) return;
    round.peak_cells = std::max(round.peak_cells, cells_before + cells);
    if (round.in_xoff || cells_before >= threshold || cells_before + cells < threshold) return;
    round.in_xoff = true;
    if (!armed || round.p0_start || !start_of.count(header_cycle)) return;
    round.p0_start = start_of[header_cycle];
    round.p0_commit = f.model.now;
    round.last_start = round.p0_start;
  };

  f.on_step = [&] {
    const Word& w = f.switches[0].tx[port];
    if (!w.valid || !w.ctrl) return;
    int type = ctrl_type(w.data);
    uint64_t body = ctrl_body(w.data);
    uint64_t at = f.cycle;
    if (type == kNak && body_busy(body)) busy_naks++;
    if (type != kXoff && type != kXon) return;
    uint64_t key = word_key(body_prefix(body), body_prefix_len(body));
    (type == kXoff ? xoff_at : xon_at)[key] = at;
    words.push_back({at, key, type == kXon});
    while (words.size() > 64) words.pop_front();
    if (key != measured_key) {
      if (at > last_other + kTickGap) tick_start = at;
      last_other = at;
      return;
    }
    if (type == kXoff && round.p0_start && !round.xoff_sent && at >= round.p0_commit) round.xoff_sent = at;
    if (type == kXon) {
      round.in_xoff = false;
      if (round.xoff_sent && !round.xon_sent) round.xon_sent = at;
    }
  };

  uint64_t created[4] = {};
  auto send = [&](int n, int d) {
    f.nodes[n]->enqueue(f.model.create(n, d, 1, f.cycle));
    created[d]++;
  };
  auto feed = [&](int d, size_t depth) {
    for (int n : from[d])
      if (f.nodes[n]->queued() < depth) send(n, d);
  };
  auto entry_of = [&](int d) {
    for (int k = 0; k < kSaqs; k++) {
      const QueueEntry& e = f.model.switches[0].port[port].in_entry[k];
      if (e.valid && e.prefix == uint32_t(d) && e.len == 1) return k;
    }
    return -1;
  };
  auto in_link_xoff = [&](int d) {
    uint64_t key = word_key(uint32_t(d), 1);
    return xoff_at.count(key) && (!xon_at.count(key) || xon_at[key] < xoff_at[key]);
  };

  // Each count is raised in batches of its shortfall from one endnode, so it
  // never passes its target. A DQ is counted in packets, which are one cell each.
  auto fill_to = [&](int n, int d, const std::function<int()>& level, int target) {
    for (int batch = 0; batch < kBatches && level() < target; batch++) {
      int shortfall = target - level();
      for (int i = 0; i < shortfall; i++) send(n, d);
      f.run(kFillLimit, [&] { return !f.nodes[n]->queued(); });
      f.run(kSettle, nullptr);
    }
    return level() == target;
  };
  auto dq_level = [&](int d) { return [&, d] { return int(f.model.switches[0].port[port].in_q[d].size()); }; };
  auto saq_level = [&](int d) {
    return [&, d] {
      int k = entry_of(d);
      return k >= 0 ? f.model.switches[0].port[port].in_cells_shown[k] : 0;
    };
  };

  // HELD SAQS
  // The packet that takes a held SAQ to IN_XOFF is the last one sent to its
  // endnode, so the spine queues none behind it. A packet of that prefix in the
  // spine's normal queue would be held there for good and block the normal queue.
  for (int d = 0; d < 4; d++) {
    if (d == measured) continue;
    int n = from[d].front();
    f.nodes[d]->freeze_credit = true;
    bool detected = fill_to(n, d, dq_level(d), threshold);
    f.run(kSettle, [&] { return entry_of(d) >= 0; });
    bool filled = entry_of(d) >= 0 && fill_to(n, d, saq_level(d), threshold - 1);
    send(n, d);
    f.run(kFillLimit, [&] { return in_link_xoff(d); });
    f.run(kSettle, nullptr);
    checks.check(detected && filled && in_link_xoff(d),
                 "input %d of switch 0 holds SAQ %d for %d/1 in link Xoff while endnode %d holds its credit", port,
                 entry_of(d), d, d);
  }

  // ROUNDS
  Endnode& sink = *f.nodes[measured];
  const int first_sender = from[measured].front();
  uint64_t latency = 0;  // enqueue at the first sender to the START on rx_data_i
  uint64_t worst = 0;
  int worst_round = -1;
  int measured_rounds = 0;
  int behind_all = 0;
  int peak_cells = 0;
  for (int r = 0; r < rounds; r++) {
    // FILL
    // The last packet before P0 goes alone and gives the latency from the
    // endnode to the input.
    sink.freeze_credit = true;
    armed = false;
    round = XoffRound{};
    bool detected = fill_to(first_sender, measured, dq_level(measured), threshold);
    f.run(kSettle, [&] { return entry_of(measured) >= 0; });
    int k = entry_of(measured);
    bool filled = k >= 0 && fill_to(first_sender, measured, saq_level(measured), threshold - 2);
    uint64_t queued_at = f.cycle;
    send(first_sender, measured);
    f.run(kSettle, [&] { return last_start > queued_at; });
    if (last_start > queued_at) latency = last_start - queued_at;
    f.run(kSettle, nullptr);
    int level = saq_level(measured)();
    bool ready = detected && filled && level == threshold - 1 && !in_link_xoff(measured) && tick_start;
    checks.check(ready, "round %d: SAQ %d for %d/1 at %d cells, one below IN_XOFF, ticks seen", r, k, measured,
                 level);
    if (!ready) break;

    // AIM
    int lead = kAimFirst + r;
    uint64_t tick = tick_start;
    while (tick < f.cycle + latency + uint64_t(lead) + 2) tick += kTickRefresh;
    uint64_t target = tick - uint64_t(lead);
    f.run(target - latency - f.cycle, nullptr);
    armed = true;
    send(first_sender, measured);
    bool timed = f.run(kXoffRoundLimit, [&] {
      if (f.nodes[first_sender]->queued() < 4) send(first_sender, measured);
      if (round.p0_start) feed(measured, 4);
      return round.xoff_sent && f.cycle > round.p0_start + kXoffHold;
    });
    bool seen = timed && round.p0_start && round.xoff_sent;
    checks.check(seen, "round %d: P0 took the SAQ for %d/1 to IN_XOFF and its XOFF went out", r, measured);

    // WORDS AHEAD
    // A word that flow control takes in the cycle of the request or later reaches
    // tx_data_o at least kTakeToPins cycles after the request.
    int ahead = 0;
    printf("Round %d: P0 aimed %d cycles before a tick, START at %llu (%+lld), commit %llu cycles later", r, lead,
           (unsigned long long)round.p0_start, (long long)round.p0_start - (long long)target,
           (unsigned long long)(round.p0_commit - round.p0_start));
    if (seen) {
      uint64_t request = round.p0_commit + 1;
      printf(", owed words on tx_data_o before its XOFF:");
      for (const auto& w : words) {
        if (w.key == measured_key || w.cycle < request + kTakeToPins || w.cycle >= round.xoff_sent) continue;
        ahead++;
        printf(" %s %llx/%llu at +%llu", w.xon ? "XON" : "XOFF", (unsigned long long)(w.key & 0x3FFFFFFFull),
               (unsigned long long)(w.key >> 32), (unsigned long long)(w.cycle - round.p0_start));
      }
      if (!ahead) printf(" none");
    }
    uint64_t on_wire = seen ? round.xoff_sent - round.p0_start : 0;
    uint64_t trip = seen ? round.last_start - round.p0_start : 0;
    int missing = kOwedOthers - std::min(ahead, kOwedOthers);
    uint64_t wire_limit = kXoffOnWire - 2 * uint64_t(missing);
    uint64_t trip_limit = budget - 2 * uint64_t(missing);
    printf("; XOFF at +%llu, last START for %d/1 at +%llu with %d STARTs after P0, SAQ peak %d cells\n",
           (unsigned long long)on_wire, measured, (unsigned long long)trip, round.after_p0, round.peak_cells);
    if (seen) {
      measured_rounds++;
      behind_all += ahead >= kOwedOthers;
      checks.check(on_wire <= wire_limit,
                   "round %d: XOFF on tx_data_o within %llu cycles of the START of P0 behind %d owed words (%llu)", r,
                   (unsigned long long)wire_limit, ahead, (unsigned long long)on_wire);
      checks.check(trip <= trip_limit,
                   "round %d: round trip at most %llu cycles behind %d owed words with the %llu-cycle PHY (%llu)", r,
                   (unsigned long long)trip_limit, ahead, (unsigned long long)phy, (unsigned long long)trip);
      if (ahead >= kOwedOthers && (trip > worst || worst_round < 0)) {
        worst = trip;
        worst_round = r;
      }
    }
    peak_cells = std::max(peak_cells, round.peak_cells);

    // DRAIN
    armed = false;
    sink.freeze_credit = false;
    bool drained = f.run(4 * kFillLimit, [&] {
      return f.model.delivered_packets[measured] == created[measured] && entry_of(measured) < 0;
    });
    checks.check(drained, "round %d: the packets for endnode %d delivered and its SAQ released", r, measured);
    if (!drained || !seen) break;
  }

  printf("XOFF behind %d owed words in %d of %d measured rounds, worst round trip among them %llu cycles in round "
         "%d, budget %llu with the %llu-cycle PHY\n",
         kOwedOthers, behind_all, measured_rounds, (unsigned long long)worst, worst_round,
         (unsigned long long)budget, (unsigned long long)phy);
  checks.check(behind_all > 0, "a round's XOFF waited behind %d owed words of its port, the table's worst row",
               kOwedOthers);
  checks.check(behind_all > 0 && worst <= budget, "XOFF round trip behind %d owed words at most %d + 2 x %llu = %llu "
               "cycles (worst %llu)", kOwedOthers, kXoffLoopFixed, (unsigned long long)phy,
               (unsigned long long)budget, (unsigned long long)worst);
  checks.check(peak_cells <= kSaqBound, "the SAQ for %d/1 held at most %d cells (peak %d)", measured, kSaqBound,
               peak_cells);
  checks.check(busy_naks == 0, "no busy NAK from input %d of switch 0 on an error-free run (%llu)", port,
               (unsigned long long)busy_naks);

  // RELEASE
  f.on_step = nullptr;
  f.model.on_commit = nullptr;
  monitor.rx.on_header = header;
  for (int d = 0; d < 4; d++) f.nodes[d]->freeze_credit = false;
  bool done = drain(f, 40000);
  checks.check(done, "every packet delivered after the endnodes took their credit back");
  bool free = f.run(6000, [&] { return f.cycle % 100 == 0 && every_saq_free(f); });
  checks.check(free, "every SAQ released after the drain");
  f.apb_write(0, PC_SW_REFRESH, kDefaultRefresh);
  f.apb_write(0, PC_SW_CREDIT_WINDOW, PC_SW_CREDIT_WINDOW_RESET);
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
