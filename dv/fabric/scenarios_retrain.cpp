#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr uint64_t kLeaveSlack = 6;       // a word on rx_data_i to the last packet word the port may still send
constexpr uint64_t kFirstInit = 4;        // first cycle with phy_link_up_i high to the first INIT
constexpr uint64_t kInitAnswer = 6;       // INIT on rx_data_i to the answer on tx_data_o
constexpr uint64_t kNakBound = 4;         // word on rx_data_i to its NAK on tx_data_o
constexpr uint64_t kStayUp = 3000;        // cycles the link must stay up after a retrain
constexpr uint16_t kAckTimeout = 150;
constexpr int kShortPhy = 2;              // cycles each way on the PHY of a cut packet
constexpr int kLongPhy = 14;              // the PHY delay bound of the specification

// One word at a switch port in one cycle.
struct PortWord {
  uint64_t cycle;
  bool ctrl;
  int type;  // -1 for a data word
  uint64_t body;
  bool phy;  // phy_link_up_i in that cycle
};

// Words on tx_data_o and rx_data_i of one port of switch 0, and the rises of
// phy_link_up_i, phy_retrain_o and the monitor's link state, all by the cycle
// in which the pins show them. IDLE is left out.
struct PortTrace {
  std::vector<PortWord> tx;
  std::vector<PortWord> rx;
  std::vector<uint64_t> phy_rises;
  std::vector<uint64_t> retrain_rises;
  std::vector<uint64_t> up_rises;
  bool phy = true;
  bool retrain = false;
  bool up = true;

  void record(Fabric& f, int port) {
    const Fabric::Switch& s = f.switches[0];
    bool phy_now = f.link_of(0, port).up;
    bool up_now = s.monitor[port].up();
    if (phy_now && !phy) phy_rises.push_back(f.cycle);
    if (s.retrain[port] && !retrain) retrain_rises.push_back(f.cycle);
    if (up_now && !up) up_rises.push_back(f.cycle);
    phy = phy_now;
    retrain = s.retrain[port];
    up = up_now;
    auto keep = [&](const Word& w, std::vector<PortWord>& to) {
      if (!w.valid) return;
      int type = w.ctrl ? ctrl_type(w.data) : -1;
      if (type == kIdle && ctrl_crc_ok(w.data)) return;
      to.push_back({f.cycle, w.ctrl, type, w.ctrl ? ctrl_body(w.data) : w.data, phy_now});
    };
    keep(s.tx[port], tx);
    keep(s.rx[port], rx);
  }
};

// Installs the trace, with an optional step that may put stray words on the
// port's rx_data_i first.
void watch(Fabric& f, int port, PortTrace& trace, std::function<void()> inject) {
  f.on_links = [&f, port, &trace, inject] {
    if (inject) inject();
    trace.record(f, port);
  };
}

const PortWord* first_tx(const PortTrace& trace, uint64_t from, int type) {
  for (const auto& w : trace.tx)
    if (w.cycle >= from && w.type == type) return &w;
  return nullptr;
}

// Packet framing of what the port sent from a cycle on, starting outside a
// packet. Returns the first word that breaks it, or nullptr.
const PortWord* framing_break(const PortTrace& trace, uint64_t from) {
  bool inside = false;
  for (const auto& w : trace.tx) {
    if (w.cycle < from) continue;
    bool packet_word = w.type == -1 || w.type == kEnd || w.type == kEndNull;
    if (packet_word && !inside) return &w;
    if (w.type == kStart) inside = true;
    if (w.type == kEnd || w.type == kEndNull) inside = false;
  }
  return nullptr;
}

const char* word_name(const PortWord& w) { return w.type < 0 ? "data word" : cw_name(w.type); }

uint32_t captured_code(Fabric& f) {
  uint32_t cap = f.apb_read(0, PC_SW_ERR_CAP);
  return cap & PC_SW_ERR_CAP_VALID ? (cap & PC_SW_ERR_CAP_CODE_MASK) >> PC_SW_ERR_CAP_CODE_SHIFT : 0;
}

void clear_errors(Fabric& f, int port) {
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_ERRORS(port), 0);
  f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
}

// Runs until the port's link is up again at both ends.
bool link_back(Fabric& f, int port, uint64_t cycles) {
  const int node = f.switches[0].peer[port].index;
  return f.run(cycles, [&] { return f.switches[0].monitor[port].up() && f.nodes[node]->link_up(); });
}

// One retrain with the ACKs withheld on a fabric of its own, from reset. The
// ACK for the outstanding packets is placed at a given cycle, 0 for none.
struct EarlyAck {
  bool asked = false;
  uint64_t rise = 0;
  bool placed = false;
  int first = -1;   // sequence of the first START
  int replay = -1;  // sequence of the first START once the PHY is back
  bool charge_first = false;
  bool clean = false;  // no model mismatch and no assertion
};

EarlyAck early_ack(Checks& checks, const Options& o, uint64_t at) {
  std::unique_ptr<VerilatedContext> context(context_of(o));
  EarlyAck result;
  {
    Fabric f(o, context.get(), 0, 0);
    const int port = o.port & 7;
    if (!bring_up(f, checks, 16)) return result;
    const int node = f.switches[0].peer[port].index;
    const int src = (node + 1) % f.node_count;
    PhyLink& link = f.link_of(0, port);
    link.retrain_delay = 12;
    f.apb_write(0, PC_SW_ACK_TIMEOUT, kAckTimeout);
    PortTrace trace;
    watch(f, port, trace, [&] {
      if (f.cycle != at) return;
      f.switches[0].rx[port] = ctrl_word(kAck, ack_body(f.nodes[node]->rx.expected, false, 0));
      result.placed = link.up;
    });
    f.nodes[node]->hold_acks = true;
    for (int k = 0; k < 3; k++) f.nodes[src]->enqueue(f.model.create(src, node, 2 + 2 * k, f.cycle));
    result.asked = f.run(6000, [&] { return !trace.retrain_rises.empty(); });
    bool up = result.asked && link_back(f, port, 3000);
    f.run(200, nullptr);
    f.nodes[node]->hold_acks = false;
    bool done = up && f.run(6000, [&] { return f.model.pending() == 0; });
    f.on_links = nullptr;
    f.model.finish(f.cycle);
    if (result.asked) result.rise = trace.retrain_rises.front();
    const PortWord* first = first_tx(trace, 0, kStart);
    const uint64_t back = trace.phy_rises.empty() ? 0 : trace.phy_rises.back();
    const PortWord* replay = back ? first_tx(trace, back, kStart) : nullptr;
    const PortWord* charge = back ? first_tx(trace, back, kCharge) : nullptr;
    if (first) result.first = body_seq(first->body);
    if (replay) result.replay = body_seq(replay->body);
    result.charge_first = charge && replay && charge->cycle < replay->cycle;
    result.clean = done && f.model.mismatches == 0 && f.model.lost == 0 && context->errorCount() == 0;
  }
  return result;
}

}  // namespace

bool single_only(Fabric& f, Checks& checks) {
  return checks.check(f.node_count == kPorts, "the scenario runs on the single-switch topology");
}

// RETRAIN WITH A LOW RETRAIN_LIMIT
// The port's PHY has the 14-cycle delay bound. Each round sends one packet to
// the endnode on the port with RETRAIN_LIMIT 2 or 1.
// Every copy of it is damaged on the wire until the port asks for a retrain, so
// the endnode NAKs each. From then on the link is clean and software clears the
// fence whenever it is set. The resume must carry the replay, which the endnode
// takes, and the link must stay up.
void retrain_limit(Fabric& f, Checks& checks, const Options& o) {
  const int port = o.port & 7;
  PhyLink& link = f.link_of(0, port);
  link.ab.configure(kLongPhy, 0, 0, o.seed * 1000 + 1);
  link.ba.configure(kLongPhy, 0, 0, o.seed * 1000 + 2);
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  const int node = f.switches[0].peer[port].index;
  const int src = (node + 1) % f.node_count;
  const int rounds = 6;
  std::mt19937_64 rng(o.seed);
  Channel& to_node = link.a.node ? link.ba : link.ab;
  PortTrace trace;
  watch(f, port, trace, nullptr);
  uint64_t start = f.cycle;

  // The newest word in the channel is followed, as it leaves the switch.
  bool damaging = false;
  int damage_at = 0;
  int position = -3;
  uint64_t damaged = 0;
  f.on_step = [&] {
    const Word& w = to_node.ahead(to_node.latency() - 1);
    if (!w.valid) return;
    if (w.ctrl && ctrl_type(w.data) == kStart) position = -2;
    if (w.ctrl || position < -2) return;
    if (++position == damage_at && damaging) {
      to_node.damage(to_node.latency() - 1, 5);
      damaged++;
    }
  };
  auto clear_fence = [&] {
    if (f.apb_read(0, PC_SW_PORT_CTRL(port)) & PC_SW_PORT_CTRL_FENCE) f.apb_write(0, PC_SW_PORT_CTRL(port), 0);
  };

  for (int round = 0; round < rounds; round++) {
    const int limit = 2 - round % 2;
    const int len = round == 0 ? 4 : 1 + int(rng() % kMaxLen);
    damage_at = int(rng() % len);
    f.apb_write(0, PC_SW_RETRAIN_LIMIT, uint32_t(limit));
    f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
    const uint64_t retrains_before = link.retrains;
    const uint64_t node_retrains = f.nodes[node]->count.retrain_requests;
    const size_t rises_before = trace.retrain_rises.size();
    const uint64_t damaged_before = damaged;
    const uint64_t round_start = f.cycle;
    damaging = true;
    f.nodes[src]->enqueue(f.model.create(src, node, len, f.cycle));

    // Copies are damaged until the first retrain request.
    bool delivered = false;
    bool fenced = false;
    while (f.cycle < round_start + 8000 && !delivered && !f.watchdog_fired && !f.assertion_stop) {
      f.run(32, nullptr);
      if (trace.retrain_rises.size() > rises_before) damaging = false;
      fenced |= (f.apb_read(0, PC_SW_PORT_CTRL(port)) & PC_SW_PORT_CTRL_FENCE) != 0;
      clear_fence();
      delivered = f.model.pending() == 0;
    }
    damaging = false;
    const uint64_t requests = link.retrains - retrains_before;
    uint64_t resumed = 0;
    for (uint64_t up : trace.up_rises)
      if (up > round_start) resumed = up;

    // STAYING UP
    const uint64_t after_before = link.retrains;
    const uint64_t watch_end = f.cycle + kStayUp;
    while (f.cycle < watch_end && !f.watchdog_fired && !f.assertion_stop) {
      f.run(64, nullptr);
      fenced |= (f.apb_read(0, PC_SW_PORT_CTRL(port)) & PC_SW_PORT_CTRL_FENCE) != 0;
      clear_fence();
    }
    const uint64_t later = link.retrains - after_before;
    const uint32_t status = f.apb_read(0, PC_SW_LINK_STATUS);
    const uint32_t irq = f.apb_read(0, PC_SW_IRQ_STATUS);
    printf("Round %d: RETRAIN_LIMIT %d, %d-word packet, %llu copies damaged, %llu retrain requests until delivery "
           "(last resume at %llu), %llu in the %llu cycles after, packet %s, fence %s\n",
           round, limit, len, (unsigned long long)(damaged - damaged_before), (unsigned long long)requests,
           (unsigned long long)resumed, (unsigned long long)later, (unsigned long long)kStayUp,
           delivered ? "delivered" : "not delivered", fenced ? "set" : "never set");
    checks.check(f.nodes[node]->count.retrain_requests == node_retrains,
                 "round %d: the endnode asked for no retrain of its own", round);
    checks.check(requests == 1, "round %d, RETRAIN_LIMIT %d: port %d asked for one retrain (%llu)", round, limit, port,
                 (unsigned long long)requests);
    checks.check(delivered, "round %d, RETRAIN_LIMIT %d: the replay of the resume delivered the packet", round, limit);
    checks.check(later == 0 && (status & PC_SW_LINK_STATUS_UP(port)),
                 "round %d, RETRAIN_LIMIT %d: the link stays up for %llu cycles after the packet (%llu more "
                 "retrains, LINK_STATUS %02x)",
                 round, limit, (unsigned long long)kStayUp, (unsigned long long)later, status & 0xFF);
    if (limit == 1)
      checks.check((irq & PC_SW_IRQ_FENCE(port)) != 0,
                   "round %d, RETRAIN_LIMIT 1: the one retrain request failed and fenced port %d", round, port);
    else
      checks.check(!fenced && !(irq & PC_SW_IRQ_FENCE(port)),
                   "round %d, RETRAIN_LIMIT 2: one retrain request sets no fence (IRQ_STATUS %08x)", round, irq);
  }
  f.on_step = nullptr;
  f.apb_write(0, PC_SW_RETRAIN_LIMIT, PC_SW_RETRAIN_LIMIT_RESET);
  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered once");
  f.on_links = nullptr;
  report(f, checks, start, f.cycle, false);
}

// INIT BEFORE THE PHY IS UP
// The PHY of the port drops for 30 to 60 cycles, and an INIT with reply 0 is on
// rx_data_i one or two cycles before phy_link_up_i rises. It does not count, so
// the port's first INIT has reply 0, and its first INIT with reply 1 answers
// the endnode's first INIT that arrives with the PHY up.
void down_init(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  const int port = o.port & 7;
  const int rounds = 8;
  std::mt19937_64 rng(o.seed);
  PhyLink& link = f.link_of(0, port);
  int lead = 0;
  bool sent = false;
  PortTrace trace;
  watch(f, port, trace, [&] {
    if (link.up || sent || link.down != lead) return;
    f.switches[0].rx[port] = ctrl_word(kInit, init_body(true, false));
    sent = true;
  });
  uint64_t start = f.cycle;

  for (int round = 0; round < rounds; round++) {
    lead = 1 + round % 2;
    const int low = 30 + int(rng() % 31);
    const uint64_t retrains_before = link.retrains;
    f.run(100 + rng() % 64, nullptr);
    sent = false;
    f.take_phy_down(link, low);
    const uint64_t fall = f.cycle;
    bool up = link_back(f, port, 2000);
    f.run(100, nullptr);
    uint64_t rise = 0;
    for (uint64_t r : trace.phy_rises)
      if (r > fall) {
        rise = r;
        break;
      }
    const PortWord* stray = nullptr;
    const PortWord* heard = nullptr;
    for (const auto& w : trace.rx) {
      if (w.cycle < fall || w.type != kInit) continue;
      if (!w.phy && !stray) stray = &w;
      if (w.phy && !heard) heard = &w;
    }
    const PortWord* first = first_tx(trace, fall, kInit);
    const PortWord* answer = nullptr;
    for (const auto& w : trace.tx)
      if (w.cycle >= fall && w.type == kInit && body_reply(w.body)) {
        answer = &w;
        break;
      }
    auto at = [rise](const PortWord* w) { return w ? (long long)w->cycle - (long long)rise : -1000ll; };
    printf("Round %d: PHY low %d cycles, up at %llu. Stray INIT at %lld, first INIT out at %lld (reply %d), "
           "endnode INIT in at %lld, first reply 1 out at %lld\n",
           round, low, (unsigned long long)rise, at(stray), at(first), first ? int(body_reply(first->body)) : -1,
           at(heard), at(answer));
    checks.check(sent && stray && stray->cycle + lead == rise,
                 "round %d: an INIT on rx_data_i %d cycles before phy_link_up_i rose", round, lead);
    checks.check(up && link.retrains == retrains_before, "round %d: the link came up again with no retrain request",
                 round);
    checks.check(first && !body_reply(first->body),
                 "round %d: the port's first INIT of the bring-up has reply 0 (the stray INIT %d cycles before the "
                 "PHY rose does not count)",
                 round, lead);
    checks.check(first && first->cycle == rise + kFirstInit,
                 "round %d: the first INIT is on tx_data_o %llu cycles after phy_link_up_i rose (%lld)", round,
                 (unsigned long long)kFirstInit, at(first));
    checks.check(heard && answer && answer->cycle == heard->cycle + kInitAnswer,
                 "round %d: the first INIT with reply 1 is the answer, %llu cycles after the endnode's INIT (%lld)",
                 round, (unsigned long long)kInitAnswer,
                 heard && answer ? (long long)answer->cycle - (long long)heard->cycle : -1000ll);
  }
  f.on_links = nullptr;
  f.packet_limit = f.model.created() + 300;
  set_sources(f, o.load);
  bool done = drain(f, 100000);
  checks.check(done, "traffic delivered after the bring-ups");
  report(f, checks, start, f.cycle, false);
}

// ERROR WORDS WHILE THE PHY IS DOWN
// The PHY of the port drops, and 1 to 20 cycles later a control word with a bad
// CRC-16 or with a type of 11 to 15 is on rx_data_i. The port reports the fall
// as RETRAIN and nothing else.
void down_error(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  const int port = o.port & 7;
  const int rounds = 10;
  std::mt19937_64 rng(o.seed);
  PhyLink& link = f.link_of(0, port);
  uint64_t inject_at = 0;
  Word noise;
  PortTrace trace;
  watch(f, port, trace, [&] {
    if (f.cycle == inject_at && !link.up) f.switches[0].rx[port] = noise;
  });
  uint64_t start = f.cycle;

  for (int round = 0; round < rounds; round++) {
    const bool bad_crc = round % 2 == 0;
    const int after = 1 + int(rng() % 20);
    const int low = after + 10 + int(rng() % 30);
    if (bad_crc) {
      noise = ctrl_word(int(rng() % 11), rng() & 0xFFF);
      noise.data ^= uint64_t(1) << (48 + rng() % 16);
    } else {
      noise = ctrl_word(11 + int(rng() % 5), 0);
    }
    clear_errors(f, port);
    f.take_phy_down(link, low);
    inject_at = f.cycle + uint64_t(after);
    bool up = link_back(f, port, 2000);
    f.run(200, nullptr);
    const uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port)) & PC_SW_ERRORS_MASK;
    const uint32_t code = captured_code(f);
    bool injected = false;
    for (const auto& w : trace.rx) injected |= w.cycle == inject_at && !w.phy;
    printf("Round %d: PHY low %d cycles, %s on rx_data_i %d cycles after the fall: ERRORS %u, ERR_CAP code %u (%s)\n",
           round, low, bad_crc ? "a control word with a bad CRC-16" : "a control word of type 11 to 15", after, errors,
           code, error_name(code));
    checks.check(injected && up, "round %d: the word was on rx_data_i with phy_link_up_i low, and the link came back",
                 round);
    checks.check(errors == 1 && code == PC_SW_ERR_RETRAIN,
                 "round %d: the fall is the port's only event, RETRAIN (ERRORS %u, ERR_CAP %s)", round, errors,
                 error_name(code));
  }
  f.on_links = nullptr;
  f.packet_limit = f.model.created() + 300;
  set_sources(f, o.load);
  bool done = drain(f, 100000);
  checks.check(done, "traffic delivered after the PHY drops");
  report(f, checks, start, f.cycle, false);
}

// ACK WHILE A RETRAIN IS ASKED FOR
// The endnode on the port withholds its ACKs, so the port replays on ACK timeout
// and asks for a retrain. The PHY keeps the link up for 12 cycles after the
// request, and an ACK for every outstanding packet is on rx_data_i 1 to 8
// cycles after phy_retrain_o rose, or one or two cycles before it. It does not
// count, so the resume replays from the first outstanding packet. The first
// round places no ACK and shows the replay that every round must match.
void retrain_ack(Fabric& f, Checks& checks, const Options& o) {
  if (!single_only(f, checks)) return;

  // ACK BEFORE THE REQUEST
  // A run from reset finds the cycle in which phy_retrain_o rises. Two more runs
  // from reset, identical up to that cycle, place the ACK two cycles and one
  // cycle before it. Each fabric sets the monitors' model, so it is set back.
  EarlyAck learn = early_ack(checks, o, 0);
  set_monitor_model(&f.model);
  printf("Retrain from reset: asked at %llu, first START %d, first START after the PHY is back %d\n",
         (unsigned long long)learn.rise, learn.first, learn.replay);
  checks.check(learn.asked && learn.clean && learn.replay == learn.first && learn.charge_first,
               "with no ACK, the resume replays from sequence %d, starting with CHARGE (%d)", learn.first,
               learn.replay);
  for (int lead = 2; lead >= 1 && learn.asked; lead--) {
    EarlyAck early = early_ack(checks, o, learn.rise - uint64_t(lead));
    set_monitor_model(&f.model);
    printf("ACK %d cycles before phy_retrain_o rose at %llu: first START after the PHY is back %d\n", lead,
           (unsigned long long)early.rise, early.replay);
    checks.check(early.placed && early.rise == learn.rise,
                 "the ACK was on rx_data_i %d cycles before phy_retrain_o rose, in the same cycle as without it", lead);
    checks.check(early.replay == learn.first && early.charge_first && early.clean,
                 "an ACK %d cycles before phy_retrain_o rose does not count, so the resume replays from sequence %d "
                 "(%d)",
                 lead, learn.first, early.replay);
  }

  // ACK WHILE THE REQUEST IS HIGH
  if (!bring_up(f, checks, 16)) return;
  const int port = o.port & 7;
  const int node = f.switches[0].peer[port].index;
  const int src = (node + 1) % f.node_count;
  const int rounds = 6;
  std::mt19937_64 rng(o.seed);
  PhyLink& link = f.link_of(0, port);
  link.retrain_delay = 12;
  f.apb_write(0, PC_SW_ACK_TIMEOUT, kAckTimeout);
  uint64_t inject_at = 0;
  Word ack;
  PortTrace trace;
  watch(f, port, trace, [&] {
    if (f.cycle == inject_at) f.switches[0].rx[port] = ack;
  });
  uint64_t start = f.cycle;

  for (int round = 0; round < rounds; round++) {
    const int packets = 1 + int(rng() % 3);
    const int after = 1 + int(rng() % 8);
    const uint64_t round_start = f.cycle;
    const size_t rises_before = trace.retrain_rises.size();
    const uint64_t retrains_before = link.retrains;
    inject_at = 0;
    f.nodes[node]->hold_acks = true;
    for (int k = 0; k < packets; k++) f.nodes[src]->enqueue(f.model.create(src, node, 1 + int(rng() % 8), f.cycle));

    // The ACK is placed once the request shows.
    bool asked = f.run(6000, [&] { return trace.retrain_rises.size() > rises_before; });
    const uint64_t rise = asked ? trace.retrain_rises.back() : 0;
    ack = ctrl_word(kAck, ack_body(f.nodes[node]->rx.expected, false, 0));
    inject_at = round > 0 ? rise + uint64_t(after) : 0;
    bool up = asked && link_back(f, port, 3000);
    const uint64_t back = trace.phy_rises.empty() ? 0 : trace.phy_rises.back();
    f.run(200, nullptr);
    f.nodes[node]->hold_acks = false;
    bool done = f.run(6000, [&] { return f.model.pending() == 0; });

    const PortWord* first_new = nullptr;
    for (const auto& w : trace.tx)
      if (w.cycle >= round_start && w.type == kStart) {
        first_new = &w;
        break;
      }
    const PortWord* replay = first_tx(trace, back, kStart);
    const PortWord* charge = first_tx(trace, back, kCharge);
    bool placed = false;
    for (const auto& w : trace.rx) placed |= w.cycle == inject_at && w.type == kAck && w.phy;
    printf("Round %d: %d packets from sequence %d, retrain asked at %llu, ACK %d on rx_data_i at %llu, link up at "
           "%llu, first START after it: sequence %d at %llu, CHARGE at %llu\n",
           round, packets, first_new ? body_seq(first_new->body) : -1, (unsigned long long)rise,
           body_seq(ctrl_body(ack.data)), (unsigned long long)inject_at, (unsigned long long)back,
           replay ? body_seq(replay->body) : -1, replay ? (unsigned long long)replay->cycle : 0ull,
           charge ? (unsigned long long)charge->cycle : 0ull);
    checks.check(asked && (placed || round == 0),
                 "round %d: port %d asked for a retrain and the ACK was on rx_data_i %d cycles after, with "
                 "phy_link_up_i high", round, port, round > 0 ? after : 0);
    checks.check(up, "round %d: the link came up again", round);
    checks.check(first_new && replay && body_seq(replay->body) == body_seq(first_new->body),
                 "round %d: the resume replays from the first outstanding packet, sequence %d (first START %d)", round,
                 first_new ? body_seq(first_new->body) : -1, replay ? body_seq(replay->body) : -1);
    checks.check(charge && replay && charge->cycle < replay->cycle, "round %d: the replay starts with CHARGE", round);
    checks.check(done, "round %d: every packet delivered once", round);
    f.run(300, nullptr);
    checks.check(link.retrains - retrains_before == 1, "round %d: one retrain request (%llu)", round,
                 (unsigned long long)(link.retrains - retrains_before));
  }
  link.retrain_delay = 0;
  f.on_links = nullptr;
  f.apb_write(0, PC_SW_ACK_TIMEOUT, PC_SW_ACK_TIMEOUT_RESET);
  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered once");
  report(f, checks, start, f.cycle, false);
}

// PACKET CUT BY A LINK DROP
// Each round sends one 32-word packet to the endnode on the port and cuts the
// link 1 to 30 cycles after its START is on tx_data_o. With resume the cut
// comes from a PHY drop of 3 to 30 cycles or from an INIT with reply 0 of an
// endnode that keeps its session, and the replay must start with CHARGE.
// Without resume the endnode restarts from scratch. In every case nothing of
// the cut packet may go out once the link has left the up state.
void cut_packet(Fabric& f, Checks& checks, const Options& o, bool resume) {
  const int port = o.port & 7;

  // A short PHY on the port brings the link back while the cut packet is still
  // being taken from the output queues.
  PhyLink& link = f.link_of(0, port);
  link.ab.configure(kShortPhy, 0, 0, o.seed * 1000 + 1);
  link.ba.configure(kShortPhy, 0, 0, o.seed * 1000 + 2);
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  const int node = f.switches[0].peer[port].index;
  const int src = (node + 1) % f.node_count;
  const int rounds = 16;
  std::mt19937_64 rng(o.seed);
  PortTrace trace;
  watch(f, port, trace, nullptr);
  uint64_t start = f.cycle;

  for (int round = 0; round < rounds; round++) {
    const int after = 1 + int(rng() % 30);
    const bool phy_drop = resume && round % 2 == 0;
    const int low = 3 + int(rng() % 28);
    f.run(64 + rng() % 64, nullptr);
    const uint64_t round_start = f.cycle;
    const uint64_t retrains_before = link.retrains;
    const uint64_t framing_before = f.nodes[node]->rx.count.framing;
    f.nodes[src]->enqueue(f.model.create(src, node, kMaxLen, f.cycle));
    bool started = f.run(2000, [&] { return first_tx(trace, round_start, kStart) != nullptr; });
    if (!checks.check(started, "round %d: the packet started", round)) break;
    const uint64_t start_out = first_tx(trace, round_start, kStart)->cycle;
    f.run(start_out + uint64_t(after) - f.cycle, nullptr);
    const uint64_t cut = f.cycle;
    if (phy_drop)
      f.take_phy_down(link, low);
    else if (resume)
      f.nodes[node]->restart_bring_up(f.cycle);
    else
      f.nodes[node]->reset_link();

    // An INIT from the endnode is on the wire for the PHY delay, so the link
    // leaves the up state when it arrives.
    const uint64_t leave = phy_drop ? cut : cut + uint64_t(kShortPhy);
    bool up = f.run(3000, [&] { return f.cycle > leave + kLeaveSlack && f.switches[0].monitor[port].up(); });
    const uint64_t id = f.model.created() - 1;
    bool done = f.run(6000, [&] { return f.model.packet(id).done || (!resume && f.model.packet(id).excused); });
    f.run(100, nullptr);

    const PortWord* bad = framing_break(trace, leave + kLeaveSlack);
    const PortWord* charge = first_tx(trace, leave + kLeaveSlack, kCharge);
    const PortWord* replay = first_tx(trace, leave + kLeaveSlack, kStart);
    uint64_t back = 0;
    for (uint64_t r : trace.up_rises)
      if (r > leave && !back) back = r;
    const char* how = phy_drop ? "PHY low" : resume ? "INIT with reply 0, resume 1" : "INIT with reply 0, resume 0";
    printf("Round %d: START out at %llu, cut %d cycles later by %s%s, link up at %llu, first word breaking the "
           "framing: %s at %lld\n",
           round, (unsigned long long)start_out, after, how,
           phy_drop ? (" for " + std::to_string(low) + " cycles").c_str() : "", (unsigned long long)back,
           bad ? word_name(*bad) : "none", bad ? (long long)bad->cycle - (long long)back : 0ll);
    checks.check(up, "round %d: the link came up again", round);
    checks.check(!bad,
                 "round %d: no word of the cut packet outside a packet on tx_data_o after the cut (%s %lld cycles "
                 "after the link came up)",
                 round, bad ? word_name(*bad) : "none", bad ? (long long)bad->cycle - (long long)back : 0ll);
    if (resume)
      checks.check(charge && replay && charge->cycle < replay->cycle, "round %d: the replay starts with CHARGE", round);
    checks.check(done, "round %d: the packet delivered once%s", round, resume ? "" : " or written off by the restart");
    const uint64_t framing = f.nodes[node]->rx.count.framing - framing_before;
    checks.check(framing == 0 && link.retrains == retrains_before,
                 "round %d: the endnode saw no framing error (%llu) and no retrain was asked for", round,
                 (unsigned long long)framing);
  }
  f.on_links = nullptr;
  report(f, checks, start, f.cycle, false);
}

void cut_resume(Fabric& f, Checks& checks, const Options& o) { cut_packet(f, checks, o, true); }
void cut_restart(Fabric& f, Checks& checks, const Options& o) { cut_packet(f, checks, o, false); }

// DISCARDING ACROSS A RESUME
// The endnode on the port sends a START ahead of E, so the port reports SEQ_GAP,
// NAKs and discards. The PHY then drops for 10 to 60 cycles and the link comes
// up with resume, with no packet from the endnode. The receiver waits for the
// START with sequence E, so it owes no further NAK, and a later START ahead
// raises SEQ_GAP and a NAK within 4 cycles.
void resume_discard(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16) || !single_only(f, checks)) return;
  const int port = o.port & 7;
  const int node = f.switches[0].peer[port].index;
  const int rounds = 5;
  const uint64_t quiet = 3 * kAckTimeout + 50;
  std::mt19937_64 rng(o.seed);
  PhyLink& link = f.link_of(0, port);
  f.apb_write(0, PC_SW_ACK_TIMEOUT, kAckTimeout);
  f.run(500, nullptr);
  PortTrace trace;
  watch(f, port, trace, nullptr);
  uint64_t start = f.cycle;

  auto start_ahead = [&](uint64_t* arrived) {
    Endnode& n = *f.nodes[node];
    uint8_t seq = uint8_t(n.next_seq() + 1 + rng() % 16);
    n.send_control(kStart, start_body(seq, n.charge()));
    size_t seen = trace.rx.size();
    bool ok = f.run(100, [&] {
      for (size_t i = seen; i < trace.rx.size(); i++)
        if (trace.rx[i].type == kStart && body_seq(trace.rx[i].body) == seq) {
          *arrived = trace.rx[i].cycle;
          return true;
        }
      return false;
    });
    f.run(20, nullptr);
    return ok;
  };
  // The trace grows as the run goes on, so cycles are kept rather than its words.
  auto nak_after = [&](uint64_t from) -> uint64_t {
    const PortWord* nak = first_tx(trace, from, kNak);
    return nak ? nak->cycle : 0;
  };

  for (int round = 0; round < rounds; round++) {
    clear_errors(f, port);
    uint64_t first_in = 0;
    bool first_ok = start_ahead(&first_in);
    const uint64_t first_nak = nak_after(first_in);
    const uint32_t first_code = captured_code(f);
    f.run(5 + rng() % 40, nullptr);

    const int low = 10 + int(rng() % 51);
    f.take_phy_down(link, low);
    bool up = link_back(f, port, 2000);
    const uint64_t back = f.cycle;
    f.run(quiet, nullptr);
    int naks = 0;
    for (const auto& w : trace.tx) naks += w.cycle >= back && w.type == kNak;

    clear_errors(f, port);
    uint64_t second_in = 0;
    bool second_ok = start_ahead(&second_in);
    const uint64_t second_nak = nak_after(second_in);
    const uint32_t second_code = captured_code(f);
    const uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port)) & PC_SW_ERRORS_MASK;
    auto delay = [](uint64_t nak, uint64_t in) { return nak ? (long long)nak - (long long)in : -1ll; };
    printf("Round %d: START ahead in at %llu, NAK %lld cycles later, %s. PHY low %d cycles, link up at %llu, %d NAKs "
           "in the %llu cycles after. START ahead in at %llu, NAK %lld cycles later, %s, ERRORS %u\n",
           round, (unsigned long long)first_in, delay(first_nak, first_in), error_name(first_code), low,
           (unsigned long long)back, naks, (unsigned long long)quiet, (unsigned long long)second_in,
           delay(second_nak, second_in), error_name(second_code), errors);
    checks.check(first_ok && first_nak && first_nak <= first_in + kNakBound && first_code == PC_SW_ERR_SEQ_GAP,
                 "round %d: the first START ahead is reported as SEQ_GAP and NAKed within %llu cycles", round,
                 (unsigned long long)kNakBound);
    checks.check(up, "round %d: the link came up with resume", round);
    checks.check(naks == 0, "round %d: no NAK in the %llu cycles after the resume (%d)", round,
                 (unsigned long long)quiet, naks);
    checks.check(second_ok && second_nak && second_nak <= second_in + kNakBound,
                 "round %d: a START ahead after the resume is NAKed within %llu cycles (%lld)", round,
                 (unsigned long long)kNakBound, delay(second_nak, second_in));
    checks.check(second_code == PC_SW_ERR_SEQ_GAP && errors == 1,
                 "round %d: it is the port's one event, SEQ_GAP (%s, ERRORS %u)", round, error_name(second_code),
                 errors);

    // A packet with sequence E ends the discarding.
    const int src_dst = (node + 1) % f.node_count;
    f.nodes[node]->enqueue(f.model.create(node, src_dst, 1 + int(rng() % kMaxLen), f.cycle));
    bool done = f.run(4000, [&] { return f.model.pending() == 0; });
    checks.check(done, "round %d: the next packet from the endnode delivered", round);
  }
  f.on_links = nullptr;
  f.apb_write(0, PC_SW_ACK_TIMEOUT, PC_SW_ACK_TIMEOUT_RESET);
  bool done = drain(f, 20000);
  checks.check(done, "every packet delivered once");
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
