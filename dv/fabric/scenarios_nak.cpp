#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "scenario.h"

namespace pc {

namespace {

constexpr uint64_t kDecode = 4;    // word on rx_data_i to the first ACK or NAK on tx_data_o that can carry it
constexpr uint64_t kAckSlack = 2;  // a NAK may take the ACK's cycle, and a reason meeting a word waits for its report
constexpr uint64_t kHistory = 64;
constexpr uint64_t kGapNak = 20;   // first error on rx_data_i to the NAK that its gap holds back
constexpr int kToNode = 10;        // PHY of the exact case, tx_data_o to the endnode
constexpr int kFromNode = 9;
constexpr int kShortPhy = 2;       // PHY of the random rounds, so that a replay can close the pair
constexpr int kFaultsShown = 24;

bool covers(uint8_t carried, uint8_t owed) { return seq_diff(carried, owed) < 128; }

// ACK AND NAK LEDGER
// What the port owes, from the port monitor's receiver as it takes the words on
// rx_data_i, settled against the ACKs and NAKs on tx_data_o. A reason on rx_data_i
// in cycle a can be carried from cycle a + 4 on, and by the rule for a reason that
// meets the owed word, also by the word of cycle a + 3.
struct Owed {
  uint64_t cycle;
  uint8_t seq;
  uint64_t paid = 0;
  bool late = false;
};

struct SentWord {
  uint64_t cycle;
  int type;
  uint8_t seq;
};

struct Ledger {
  int port = 0;
  bool started = false;
  uint64_t first = 0;
  uint8_t expected[kHistory] = {};
  RxCounters last{};
  uint8_t last_expected = 0;
  bool last_discarding = false;
  uint64_t last_nak = 0;
  uint64_t last_ack = 0;
  bool nak_seen = false;
  bool ack_seen = false;

  std::vector<Owed> naks;
  std::vector<Owed> acks;
  std::vector<uint64_t> advances;  // good ENDs on rx_data_i
  std::vector<SentWord> sent;

  uint64_t unowed = 0;
  uint64_t late_naks = 0;
  uint64_t late_acks = 0;
  uint64_t stale = 0;
  uint64_t busy = 0;
  int shown = 0;

  [[gnu::format(printf, 3, 4)]] void fault(uint64_t cycle, const char* fmt, ...) {
    if (shown++ >= kFaultsShown) return;
    char text[256];
    va_list args;
    va_start(args, fmt);
    vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    printf("ACK/NAK cycle %llu: port %d %s\n", (unsigned long long)cycle, port, text);
  }

  uint64_t faults() const { return unowed + late_naks + late_acks + stale + busy; }

  void step(Fabric& f) {
    const uint64_t c = f.cycle;
    const LinkRx& rx = f.switches[0].monitor[port].rx;
    if (!started) {
      started = true;
      first = c;
      std::fill(expected, expected + kHistory, rx.expected);
      last = rx.count;
      last_expected = rx.expected;
      last_discarding = rx.nak_wait;
      return;
    }

    // SENT
    const Word& w = f.switches[0].tx[port];
    int type = w.valid && w.ctrl && ctrl_crc_ok(w.data) ? ctrl_type(w.data) : -1;
    if (type == kAck || type == kNak) {
      uint64_t body = ctrl_body(w.data);
      uint8_t seq = body_seq(body);
      uint8_t latest = expected[(c - kDecode) % kHistory];
      sent.push_back({c, type, seq});
      if (c >= first + kDecode && seq != latest) {
        stale++;
        fault(c, "%s carries %u, the latest E is %u", cw_name(type), seq, latest);
      }
      if (type == kNak) {
        if (body_busy(body)) {
          busy++;
          fault(c, "NAK %u with the busy bit, no packet was refused", seq);
        }
        bool owed = false;
        for (auto& d : naks) {
          if (d.paid || d.late || d.cycle + kDecode > c + 1) continue;
          d.paid = c;
          owed = true;
        }
        if (!owed) {
          unowed++;
          fault(c, "NAK %u that no error owes", seq);
        }
        last_nak = c;
        nak_seen = true;
      } else {
        last_ack = c;
        ack_seen = true;
      }
      for (auto& d : acks)
        if (!d.paid && !d.late && d.cycle + kDecode <= c + 1 && covers(seq, d.seq)) d.paid = c;
    }

    // DEADLINES
    // An owed NAK goes 4 cycles after its word or 16 after the last NAK. An owed
    // ACK goes within the ACK gap, and while a NAK is owed it may wait for it.
    bool nak_waits = false;
    for (auto& d : naks) {
      if (d.paid || d.late) continue;
      uint64_t due = std::max(d.cycle + kDecode, nak_seen ? last_nak + kCtrlMinGap : 0);
      if (c < due) {
        nak_waits = true;
        continue;
      }
      d.late = true;
      late_naks++;
      fault(c, "the NAK owed by the error on rx_data_i at %llu was due at %llu and has not gone",
            (unsigned long long)d.cycle, (unsigned long long)due);
    }
    for (auto& d : acks) {
      if (d.paid || d.late || nak_waits) continue;
      uint64_t due = std::max(d.cycle + kDecode, ack_seen ? last_ack + kCtrlMinGap : 0) + kAckSlack;
      if (c < due) continue;
      d.late = true;
      late_acks++;
      fault(c, "ACK %u owed since rx_data_i at %llu was due by %llu and has not gone", d.seq,
            (unsigned long long)d.cycle, (unsigned long long)due);
    }

    // OWED
    const RxCounters& n = rx.count;
    uint64_t errors = n.framing + n.header_crc + n.payload_crc + n.seq_gap;
    uint64_t before = last.framing + last.header_crc + last.payload_crc + last.seq_gap;
    if (errors > before && !last_discarding) naks.push_back({c, rx.expected});
    if (rx.expected != last_expected) advances.push_back(c);
    if (rx.expected != last_expected || n.seq_dup > last.seq_dup) acks.push_back({c, rx.expected});
    last = n;
    last_expected = rx.expected;
    last_discarding = rx.nak_wait;
    expected[c % kHistory] = rx.expected;
  }

  bool settled() const {
    for (const auto& d : naks)
      if (!d.paid && !d.late) return false;
    for (const auto& d : acks)
      if (!d.paid && !d.late) return false;
    return true;
  }
};

// STIMULUS
// Words for the endnode's script and packets for its queue, by the cycle in which
// the endnode sends them. A damaged word is flipped on the wire after it is sent.
enum Kind { kPush, kEnqueue, kDamage };

struct Action {
  uint64_t cycle;
  Kind kind;
  std::vector<Word> words;
  int value;  // packet length, or the bit to flip
};

struct Plan {
  int node = 0;
  int dst = 0;
  Channel* toward = nullptr;
  std::vector<Action> actions;
  std::vector<uint64_t> packets;

  void step(Fabric& f) {
    for (const auto& a : actions) {
      if (a.cycle != f.cycle) continue;
      if (a.kind == kPush)
        for (const auto& w : a.words) f.nodes[node]->send_word(w);
      if (a.kind == kEnqueue) {
        packets.push_back(f.model.create(node, dst, a.value, f.cycle));
        f.nodes[node]->enqueue(packets.back());
      }
      if (a.kind == kDamage) toward->damage(toward->latency() - 1, a.value);
    }
  }
};

// Receiver errors of a pair. The second error of a pair meets a discarding
// receiver, so it starts with the START that ends the discarding. A CRC-32 error is
// a real packet damaged on the wire, and the others are scripted words.
enum Error { kPayloadCrc, kHeaderCrc, kEndEarly, kNullEarly, kAhead, kEndOutside, kErrorTypes };

const char* error_text(Error e, bool second) {
  switch (e) {
    case kPayloadCrc:
      return "CRC-32";
    case kHeaderCrc:
      return "CRC-16";
    case kEndEarly:
      return "END before the header";
    case kNullEarly:
      return "END_NULL before the header";
    case kAhead:
      return second ? "START ahead inside a packet" : "START ahead";
    default:
      return "END outside a packet";
  }
}

Word start_word(uint8_t seq, uint16_t charge) { return ctrl_word(kStart, start_body(seq, charge)); }

std::vector<Word> error_words(Error e, bool second, uint8_t expected, uint16_t charge, std::mt19937_64& rng) {
  const uint64_t end_body = uint64_t(expected) << 36;
  std::vector<Word> words;
  if (second || e != kAhead) words.push_back(start_word(expected, charge));
  switch (e) {
    case kHeaderCrc: {
      Word header{make_header(uint32_t(rng() % kPorts), 1 + int(rng() % kMaxLen), int(rng() % 4096)), false, true,
                  true};
      header.data ^= uint64_t(1) << (rng() % 64);
      words.push_back(header);
      break;
    }
    case kEndEarly:
      words.push_back(ctrl_word(kEnd, end_body | (rng() & 0xFFFFFFFFu)));
      break;
    case kNullEarly:
      words.push_back(ctrl_word(kEndNull, end_body));
      break;
    case kAhead:
      words.push_back(start_word(uint8_t(expected + 1 + rng() % 127), charge));
      break;
    case kEndOutside:
      words.assign(1, ctrl_word(kEnd, end_body | (rng() & 0xFFFFFFFFu)));
      break;
    default:
      break;
  }
  return words;
}

std::vector<Word> idles(int count) { return std::vector<Word>(size_t(std::max(count, 0)), idle_word()); }

std::vector<Word> joined(std::vector<Word> a, const std::vector<Word>& b) {
  a.insert(a.end(), b.begin(), b.end());
  return a;
}

// One pair and its good packet, laid out from a given cycle of the endnode. The
// gap holds the second NAK until 20 cycles after the first error, and the good END
// is aimed at offset cycles from that NAK. Error cycles are those of rx_data_i.
struct Round {
  Error first = kEndEarly;
  Error second = kEndEarly;
  int length = 4;
  int pad = 0;     // IDLE words between the errors
  int offset = 0;  // good END less the held NAK, as aimed
  uint64_t first_error = 0;
  uint64_t second_error = 0;
  uint64_t good_end = 0;
};

Plan lay_out(Fabric& f, int port, Round& r, uint64_t start, std::mt19937_64& rng) {
  const int node = f.switches[0].peer[port].index;
  PhyLink& link = f.link_of(0, port);
  Plan plan;
  plan.node = node;
  plan.dst = (node + 1) % f.node_count;
  plan.toward = &link.ab;
  const uint64_t up = link.ab.latency();
  const uint64_t down = link.ba.latency();
  const Endnode& n = *f.nodes[node];
  const uint8_t e = n.next_seq();
  const uint16_t charge = n.charge();
  const int len = r.length;
  const uint16_t after = uint16_t(charge + cells_of(len));
  auto damage = [&](uint64_t packet_start) {
    int word = int(rng() % uint64_t(len));
    plan.actions.push_back({packet_start + 3 + uint64_t(word), kDamage, {}, int(rng() % 64)});
  };

  if (r.first == kPayloadCrc) {
    // The replay that the first NAK starts is the good packet.
    const uint64_t end = start + uint64_t(len) + 2;
    r.first_error = end + up;
    std::vector<Word> second = error_words(r.second, true, e, after, rng);
    r.second_error = end + uint64_t(second.size()) + up;
    const uint64_t earliest = r.first_error + kDecode + down + 1;
    uint64_t charge_at = std::max(earliest, end + 1 + second.size());
    uint64_t aimed = r.first_error + kGapNak + uint64_t(int64_t(r.offset)) - uint64_t(len) - 3 - up;
    charge_at = std::max(charge_at, aimed);
    plan.actions.push_back({start, kEnqueue, {}, len});
    damage(start);
    plan.actions.push_back({end + 1, kPush, joined(second, idles(int(charge_at - end - 1 - second.size()))), 0});
    r.good_end = charge_at + uint64_t(len) + 3 + up;
  } else if (r.second == kPayloadCrc) {
    // The damaged copy has started when the first NAK reaches the endnode, so the
    // replay that the NAK starts is the good packet.
    std::vector<Word> first = joined(error_words(r.first, false, e, charge, rng), idles(r.pad));
    const uint64_t packet = start + first.size();
    const uint64_t end = packet + uint64_t(len) + 2;
    r.first_error = start + first.size() - uint64_t(r.pad) - 1 + up;
    r.second_error = end + up;
    const uint64_t earliest = r.first_error + kDecode + down + 1;
    uint64_t charge_at = std::max(earliest, end + 1);
    uint64_t aimed = r.first_error + kGapNak + uint64_t(int64_t(r.offset)) - uint64_t(len) - 3 - up;
    charge_at = std::max(charge_at, aimed);
    plan.actions.push_back({start, kPush, first, 0});
    plan.actions.push_back({start, kEnqueue, {}, len});
    damage(packet);
    if (charge_at > end + 1) plan.actions.push_back({end + 1, kPush, idles(int(charge_at - end - 1)), 0});
    r.good_end = charge_at + uint64_t(len) + 3 + up;
  } else {
    // Both errors scripted, and the good packet a new one right after them.
    std::vector<Word> first = error_words(r.first, false, e, charge, rng);
    std::vector<Word> second = error_words(r.second, true, e, charge, rng);
    r.first_error = start + first.size() - 1 + up;
    r.second_error = r.first_error + uint64_t(r.pad) + second.size();
    uint64_t aimed = r.first_error + kGapNak + uint64_t(int64_t(r.offset)) - uint64_t(len) - 2 - up;
    uint64_t packet = std::max(aimed, r.second_error - up + 1);
    std::vector<Word> words = joined(joined(joined(first, idles(r.pad)), second),
                                     idles(int(packet - start - first.size() - uint64_t(r.pad) - second.size())));
    plan.actions.push_back({start, kPush, words, 0});
    plan.actions.push_back({start, kEnqueue, {}, len});
    r.good_end = packet + uint64_t(len) + 2 + up;
  }
  return plan;
}

bool node_sent(const Channel& toward, int type) {
  const Word& w = toward.ahead(toward.latency() - 1);
  return w.valid && w.ctrl && ctrl_type(w.data) == type;
}

// The endnode sends CREDIT once per refresh period and nothing else while idle, so
// a round laid out right after its CREDIT meets no word of its own.
bool quiet_and_aligned(Fabric& f, int port, const Ledger& ledger) {
  const int node = f.switches[0].peer[port].index;
  const LinkRx& rx = f.switches[0].monitor[port].rx;
  bool quiet = f.run(4000, [&] {
    return f.model.pending() == 0 && f.nodes[node]->unacked() == 0 && !rx.nak_wait && !rx.inside() &&
           ledger.settled();
  });
  const Channel& toward = f.link_of(0, port).ab;
  return quiet && f.run(2 * kDefaultRefresh, [&] { return node_sent(toward, kCredit); });
}

struct Outcome {
  uint64_t start = 0;
  uint64_t end = 0;
  bool laid_out = false;
  bool settled = false;
};

// One round from the cycle after the endnode's CREDIT, until the port owes nothing.
Outcome run_round(Fabric& f, int port, Ledger& ledger, Round& r, std::mt19937_64& rng) {
  Outcome out;
  out.laid_out = quiet_and_aligned(f, port, ledger);
  out.start = f.cycle + 1;
  Plan plan = lay_out(f, port, r, out.start, rng);
  f.on_step = [&f, &plan] { plan.step(f); };
  const int node = plan.node;
  const LinkRx& rx = f.switches[0].monitor[port].rx;
  f.run(200, nullptr);
  out.settled = f.run(4000, [&] {
    return f.model.pending() == 0 && f.nodes[node]->unacked() == 0 && !rx.nak_wait && ledger.settled();
  });
  f.run(100, nullptr);
  f.on_step = nullptr;
  out.end = f.cycle;
  return out;
}

// Owed NAKs, good ENDs and words sent from a cycle on, before another.
std::vector<Owed> naks_between(const Ledger& l, uint64_t from, uint64_t to) {
  std::vector<Owed> v;
  for (const auto& d : l.naks)
    if (d.cycle >= from && d.cycle < to) v.push_back(d);
  return v;
}

std::vector<uint64_t> advances_between(const Ledger& l, uint64_t from, uint64_t to) {
  std::vector<uint64_t> v;
  for (uint64_t a : l.advances)
    if (a >= from && a < to) v.push_back(a);
  return v;
}

std::string sent_between(const Ledger& l, uint64_t from, uint64_t to, uint64_t origin) {
  std::string s;
  for (const auto& w : l.sent) {
    if (w.cycle < from || w.cycle >= to) continue;
    char text[48];
    snprintf(text, sizeof text, "%s%s %u at %+lld", s.empty() ? "" : ", ", cw_name(w.type), w.seq,
             (long long)w.cycle - (long long)origin);
    s += text;
  }
  return s.empty() ? "none" : s;
}

void check_ledger(Checks& checks, const Ledger& l) {
  printf("Port %d at its pins: %zu NAKs owed, %zu ACKs owed, %zu ACKs and NAKs sent\n", l.port, l.naks.size(),
         l.acks.size(), l.sent.size());
  checks.check(l.unowed == 0, "every NAK on tx_data_o is owed by a receiver error (%llu not owed)",
               (unsigned long long)l.unowed);
  checks.check(l.late_naks == 0, "every owed NAK goes 4 cycles after its error or 16 after the last NAK (%llu late)",
               (unsigned long long)l.late_naks);
  checks.check(l.late_acks == 0, "every owed ACK goes within the ACK rate limit (%llu late)",
               (unsigned long long)l.late_acks);
  checks.check(l.stale == 0, "every ACK and NAK carries the latest E (%llu stale)", (unsigned long long)l.stale);
  checks.check(l.busy == 0, "no NAK has the busy bit (%llu)", (unsigned long long)l.busy);
}

// Packets from the endnode on the port, so that E starts where the scenario wants it.
bool warm_up(Fabric& f, int port, int packets) {
  const int node = f.switches[0].peer[port].index;
  for (int k = 0; k < packets; k++) f.nodes[node]->enqueue(f.model.create(node, (node + 1) % f.node_count, 2, f.cycle));
  return f.run(4000, [&] { return f.model.pending() == 0 && f.nodes[node]->unacked() == 0; });
}

}  // namespace

// NAK AFTER E MOVES ON
// The case as found, on the given port, with E at 4 and the PHY at 9 cycles to the
// switch and 10 back. END before the header twice, seven IDLE words apart, and a
// 4-word packet after one more IDLE, so that its good END is on rx_data_i three
// cycles before the second NAK leaves on its gap. The first NAK makes the endnode
// replay the packet, which arrives as a duplicate.
void nak_advance(Fabric& f, Checks& checks, const Options& o) {
  const int port = o.port & 7;
  PhyLink& link = f.link_of(0, port);
  link.ab.configure(kFromNode, 0, 0, o.seed * 1000 + 1);
  link.ba.configure(kToNode, 0, 0, o.seed * 1000 + 2);
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  std::mt19937_64 rng(o.seed);
  Ledger ledger;
  ledger.port = port;
  f.on_links = [&f, &ledger] { ledger.step(f); };
  const uint64_t start = f.cycle;
  bool warm = warm_up(f, port, 4);
  const uint8_t e = f.switches[0].monitor[port].rx.expected;
  checks.check(warm && e == 4, "four packets from the endnode on port %d taken, E is %u", port, e);

  Round r;
  r.first = kEndEarly;
  r.second = kEndEarly;
  r.length = 4;
  r.pad = 7;
  r.offset = -3;
  Outcome out = run_round(f, port, ledger, r, rng);
  const uint64_t a = r.first_error - 1;
  printf("Case: START %u at %llu with its END a cycle later, again at %+lld, the good END laid out at %+lld\n", e,
         (unsigned long long)a, (long long)(r.second_error - a - 1), (long long)(r.good_end - a));
  printf("ACKs and NAKs sent, cycles from the first START: %s\n", sent_between(ledger, a, out.end, a).c_str());

  std::vector<Owed> owed = naks_between(ledger, out.start, out.end);
  std::vector<uint64_t> ends = advances_between(ledger, out.start, out.end);
  checks.check(out.laid_out && out.settled, "the round was laid out after the endnode's CREDIT and settled");
  checks.check(owed.size() == 2 && owed[0].cycle == a + 1 && owed[1].cycle == a + 10,
               "the receiver owes a NAK for the END at +1 and for the END at +10");
  checks.check(ends.size() == 1 && ends[0] == a + 18, "the good END at +18 moves E to %u (%+lld)", uint8_t(e + 1),
               ends.empty() ? -1ll : (long long)(ends[0] - a));
  const SentWord* first_nak = nullptr;
  const SentWord* held_nak = nullptr;
  int later_naks = 0;
  for (const auto& w : ledger.sent) {
    if (w.cycle < a || w.type != kNak) continue;
    if (!first_nak)
      first_nak = &w;
    else if (!held_nak)
      held_nak = &w;
    else
      later_naks++;
  }
  checks.check(first_nak && first_nak->cycle == a + 5 && first_nak->seq == e, "NAK %u at +5, 4 cycles after the END",
               e);
  checks.check(held_nak && held_nak->cycle == a + 21 && held_nak->seq == e,
               "NAK %u at +21, 16 cycles after the first, with E as it stands before the good END reaches the "
               "transmitter",
               e);
  checks.check(later_naks == 0, "no further NAK, because no error follows (%d)", later_naks);
  const SentWord* ack = nullptr;
  for (const auto& w : ledger.sent)
    if (w.cycle > a + 21 && w.type == kAck && w.seq == uint8_t(e + 1) && !ack) ack = &w;
  checks.check(ack && ack->cycle <= a + 22 + kAckSlack, "ACK %u by +%llu for the good END (%+lld)", uint8_t(e + 1),
               (unsigned long long)(22 + kAckSlack), ack ? (long long)(ack->cycle - a) : -1ll);

  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered once");
  check_ledger(checks, ledger);
  f.on_links = nullptr;
  report(f, checks, start, f.cycle, false);
}

// Random pairs of receiver errors, each followed by a good packet whose END is
// aimed from seven cycles before to two cycles after the NAK that waits for its
// gap. The PHY of the port is 2 cycles each way, so that the replay started by the
// first NAK can be the good packet.
void nak_advance_random(Fabric& f, Checks& checks, const Options& o) {
  const int port = o.port & 7;
  PhyLink& link = f.link_of(0, port);
  link.ab.configure(kShortPhy, 0, 0, o.seed * 1000 + 1);
  link.ba.configure(kShortPhy, 0, 0, o.seed * 1000 + 2);
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  std::mt19937_64 rng(o.seed);
  const int rounds = o.packets ? o.packets : 8;
  Ledger ledger;
  ledger.port = port;
  f.on_links = [&f, &ledger] { ledger.step(f); };
  const uint64_t start = f.cycle;
  warm_up(f, port, 1 + int(rng() % 6));

  int laid_out = 0;
  int paired = 0;
  int aimed = 0;
  int close = 0;
  for (int k = 0; k < rounds; k++) {
    Round r;
    r.first = Error(rng() % kErrorTypes);
    // An END outside a packet, the last type, can only come first.
    do r.second = Error(rng() % (kErrorTypes - 1));
    while (r.first == kPayloadCrc && r.second == kPayloadCrc);
    r.length = 1 + int(rng() % 4);
    r.pad = int(rng() % 5);
    r.offset = -7 + int(rng() % 10);
    const uint64_t before = ledger.faults();
    Outcome out = run_round(f, port, ledger, r, rng);
    const uint64_t a = r.first_error;

    std::vector<Owed> owed = naks_between(ledger, out.start, out.end);
    std::vector<uint64_t> ends = advances_between(ledger, out.start, out.end);
    const bool pair = owed.size() == 2 && owed[0].cycle == r.first_error && owed[1].cycle == r.second_error;
    const bool good = ends.size() == 1 && ends[0] == r.good_end;
    const long long held = pair && owed[1].paid ? (long long)owed[1].paid : 0;
    const long long off = held && good ? (long long)ends[0] - held : 99;
    printf("Round %d: %s at %llu, then %s at %+lld, %d-word good packet, END at %+lld (laid out %+lld), held NAK "
           "at %+lld, END %+lld from it. Sent: %s%s\n",
           k, error_text(r.first, false), (unsigned long long)a, error_text(r.second, true),
           (long long)(r.second_error - a), r.length, ends.empty() ? -1ll : (long long)(ends[0] - a),
           (long long)(r.good_end - a), held ? held - (long long)a : -1ll, off,
           sent_between(ledger, a, out.end, a).c_str(), ledger.faults() > before ? " FAULT" : "");
    laid_out += out.laid_out && out.settled;
    paired += pair;
    aimed += good;
    close += off >= -7 && off <= 2;
  }
  checks.check(laid_out == rounds, "%d of %d rounds laid out after the endnode's CREDIT and settled", laid_out,
               rounds);
  checks.check(paired == rounds, "in %d of %d rounds the receiver owes a NAK for each error of the pair", paired,
               rounds);
  checks.check(aimed == rounds, "in %d of %d rounds the good END is on rx_data_i where it was laid out", aimed, rounds);
  checks.check(close == rounds, "in %d of %d rounds the good END is 7 cycles before to 2 after the held NAK", close,
               rounds);

  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered once");
  check_ledger(checks, ledger);
  f.on_links = nullptr;
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
