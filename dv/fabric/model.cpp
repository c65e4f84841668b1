#include "model.h"

#include <algorithm>
#include <cstdio>

namespace pc {

// CAM

int Cam::lookup(uint32_t route) const {
  int best = -1;
  for (int k = 0; k < 4; k++) {
    if (entry[k].valid && prefix_match(route, entry[k].prefix, entry[k].len) &&
        (best < 0 || entry[k].len > entry[best].len))
      best = k;
  }
  return best;
}

int Cam::used() const {
  int n = 0;
  for (const auto& e : entry) n += e.valid;
  return n;
}

// MODEL

namespace {

uint64_t order_key(const SwitchModel::InFlight& f) { return (uint64_t(f.in) << 32) | f.route; }

// A link XOFF or XON on the receive pins in cycle a sets or clears the output flag
// or overflow entry at the end of cycle a + 4, and a refresh tick in that cycle
// does not see it yet.
constexpr uint64_t kXoffDecode = 4;
constexpr size_t kWordsKept = 6;  // one more than can arrive before the oldest is decoded

// A chip reset loses what the switch holds, and of that only a packet whose END had
// already left may still arrive: the PHY delay bound of 14 cycles, the transmit flop
// and the END decode.
constexpr uint64_t kOnWire = 14 + 2;

// The shown prefix of an entry can change once both copies have failed. An input
// entry is lost at the latest 16 cycles later, in the rewrite cycle after its next
// scrub check, and its lost flag shows in the cycle after that.
constexpr uint64_t kLostWindow = 17;

// An entry or flag shown in cycle now was decided in now - 1, from the last word
// decoded by then.
bool heard_xoff(const PortQueues& q, uint64_t key, uint64_t now) {
  auto heard = q.rx_xoff.find(key);
  if (heard == q.rx_xoff.end()) return false;
  bool xoff = false;
  for (const auto& w : heard->second.words)
    if (w.first + kXoffDecode < now) xoff = w.second;
  return xoff;
}

}  // namespace

Model::Model(int nodes, int switch_count, RouteFn route)
    : switches(switch_count),
      nodes_(nodes),
      route_(std::move(route)),
      flow_seq_(nodes * nodes, 0),
      flows_(nodes * nodes) {
  delivered_words.assign(nodes, 0);
  delivered_packets.assign(nodes, 0);
}

void Model::mismatch(uint64_t cycle, const char* fmt, ...) {
  mismatches++;
  if (mismatches > uint64_t(max_messages)) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("MISMATCH cycle %llu: %s\n", (unsigned long long)cycle, text);
}

void Model::trace(int sw, int port, const char* fmt, ...) {
  if (sw != trace_sw || port != trace_port) return;
  char text[256];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("trace %llu switch %d port %d queues: %s\n", (unsigned long long)now, sw, port, text);
}

uint64_t Model::create(int src, int dst, int len, uint64_t cycle, int tag) {
  Packet k;
  k.id = packets_.size();
  k.src = src;
  k.dst = dst;
  k.len = len;
  k.tag = tag;
  k.created = cycle;
  k.hops = route_(src, dst, k.path, &k.route);
  int& seq = flow_seq_[src * nodes_ + dst];
  k.fseq = seq;
  seq = (seq + 1) & 0xFFF;
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < len; i++) crc = crc32_update(crc, payload_word(k.id, i));
  k.crc = crc32_final(crc);
  created_tag[tag & 1]++;
  flows_[src * nodes_ + dst].push_back(k.id);
  packets_.push_back(k);
  return k.id;
}

void Model::sent(uint64_t id, int node, uint64_t cycle) {
  Packet& k = packets_[id];
  if (k.src != node) mismatch(cycle, "packet %llu queued at node %d was sent by node %d", (unsigned long long)id, k.src, node);
  if (!k.was_sent) {
    k.was_sent = true;
    k.sent = cycle;
  }
}

uint64_t Model::packet_id(const RxPacket& p, uint64_t cycle, const char* where) {
  if (p.payload.empty()) {
    mismatch(cycle, "%s: packet without payload", where);
    return UINT64_MAX;
  }
  uint64_t id = payload_id(p.payload[0]);
  if (id >= packets_.size()) {
    mismatch(cycle, "%s: unknown packet, first payload word %016llx", where, (unsigned long long)p.payload[0]);
    return UINT64_MAX;
  }
  return id;
}

bool Model::check_payload(const Packet& k, const RxPacket& p, uint64_t cycle, const char* where) {
  bool ok = header_len(p.header) == k.len && header_fseq(p.header) == k.fseq && int(p.payload.size()) == k.len;
  for (int i = 0; ok && i < k.len; i++) ok = p.payload[i] == payload_word(k.id, i);
  if (!ok)
    mismatch(cycle, "%s: packet %llu (node %d to %d) has header %016llx and %zu payload words, expected length %d flow sequence %d",
             where, (unsigned long long)k.id, k.src, k.dst, (unsigned long long)p.header, p.payload.size(), k.len, k.fseq);
  return ok;
}

void Model::arrive(int sw, int port, const RxPacket& p, uint64_t cycle) {
  char where[64];
  snprintf(where, sizeof where, "switch %d input %d", sw, port);
  uint64_t id = packet_id(p, cycle, where);
  if (id == UINT64_MAX) return;
  Packet& k = packets_[id];
  if (!check_payload(k, p, cycle, where)) return;

  SwitchModel& s = switches[sw];
  if (s.inflight.count(id)) {
    mismatch(cycle, "%s: packet %llu accepted twice", where, (unsigned long long)id);
    return;
  }
  int hop = k.next_hop;
  if (hop >= k.hops || k.path[hop].sw != sw || k.path[hop].in != port) {
    mismatch(cycle, "%s: packet %llu (node %d to %d) is off its path at hop %d", where, (unsigned long long)id, k.src,
             k.dst, hop);
    return;
  }
  uint32_t route = header_route(p.header);
  uint32_t expected_route = k.route >> (kTurnBits * hop);
  if (route != expected_route) {
    mismatch(cycle, "%s: packet %llu arrived with route %08x, expected %08x", where, (unsigned long long)id, route,
             expected_route);
    return;
  }
  k.next_hop++;

  // COPY AT THE INPUT
  PortQueues& q = s.port[port];
  if (q.last_commit && q.last_commit->id == UINT64_MAX && q.last_commit->route == route &&
      q.last_commit->fseq == k.fseq && q.last_commit->committed > p.header_cycle) {
    q.last_commit->id = id;

    // A flush can drop a packet whose END is still arriving, and the END is then acknowledged.
    if (q.last_commit->dropped || q.last_commit->cut) excuse(id, cycle);
  } else {
    q.arrivals.push_back({id, route, k.fseq, p.header_cycle});
    if (q.arrivals.size() > 32) q.arrivals.pop_front();
  }

  // QUEUE CHOICE
  SwitchModel::InFlight f;
  f.in = port;
  f.out = int(route & 7);
  int in_entry = s.in_cam[port].lookup(route);
  f.in_queue = in_entry >= 0 ? 8 + in_entry : f.out;
  int out_entry = s.out_cam[f.out].lookup(route >> kTurnBits);
  f.out_queue = out_entry >= 0 ? 1 + out_entry : 0;
  f.route = route;
  f.arrived = cycle;
  s.inflight[id] = f;
  s.order[order_key(f)].push_back(id);
}

void Model::depart(int sw, int port, const RxPacket& p, uint64_t cycle) {
  char where[64];
  snprintf(where, sizeof where, "switch %d output %d", sw, port);
  uint64_t id = packet_id(p, cycle, where);
  if (id == UINT64_MAX) return;
  if (!check_payload(packets_[id], p, cycle, where)) return;
  SwitchModel& s = switches[sw];
  auto it = s.inflight.find(id);
  if (it == s.inflight.end()) {
    auto ghost = s.ghosts.find(id);
    if (ghost != s.ghosts.end() && cycle - ghost->second <= kOnWire) {
      s.ghosts.erase(ghost);
      return;
    }
    mismatch(cycle, "%s: packet %llu left but is not held by the switch (lost state or a duplicate)", where,
             (unsigned long long)id);
    return;
  }
  SwitchModel::InFlight f = it->second;
  if (f.out != port)
    mismatch(cycle, "%s: packet %llu from input %d left on output %d, its route names output %d", where,
             (unsigned long long)id, f.in, port, f.out);

  // ORDER PER INPUT AND ROUTE
  // The CAMs are not visible at the pins, so order is checked only between
  // packets that every lookup sends to the same queues, or whose markers
  // keep them in order: those with the same input and route.
  {
    auto& order = s.order[order_key(f)];
    while (!order.empty() && order.front() != id) {
      uint64_t front = order.front();
      auto other = s.inflight.find(front);
      if (other == s.inflight.end()) {
        order.pop_front();
      } else if (packets_[front].excused) {
        s.inflight.erase(other);
        order.pop_front();
      } else {
        mismatch(cycle, "%s: packet %llu overtook packet %llu from input %d with the same route", where,
                 (unsigned long long)id, (unsigned long long)front, f.in);
        break;
      }
    }
    auto pos = std::find(order.begin(), order.end(), id);
    if (pos != order.end()) order.erase(pos);
  }
  s.inflight.erase(it);
}

void Model::take_back(int sw, uint64_t id) {
  SwitchModel& s = switches[sw];
  auto it = s.inflight.find(id);
  if (it == s.inflight.end()) return;
  auto& order = s.order[order_key(it->second)];
  order.erase(std::remove(order.begin(), order.end(), id), order.end());
  s.inflight.erase(it);
  packets_[id].next_hop--;
}

void Model::close_flow(const Packet& k, uint64_t cycle) {
  auto& flow = flows_[k.src * nodes_ + k.dst];
  auto pos = std::find(flow.begin(), flow.end(), k.id);
  if (pos == flow.end()) return;
  size_t index = pos - flow.begin();
  size_t kept = 0;
  for (size_t i = 0; i < index; i++) {
    uint64_t earlier = flow[kept];
    Packet& e = packets_[earlier];
    if (e.excused) {
      e.done = true;
      written_off++;
      flow.erase(flow.begin() + kept);
    } else {
      mismatch(cycle, "node %d: flow from node %d delivered sequence %d before %d (packets %llu, %llu)", k.dst, k.src,
               k.fseq, e.fseq, (unsigned long long)k.id, (unsigned long long)earlier);
      kept++;
    }
  }
  flow.erase(flow.begin() + kept);
}

void Model::deliver(int node, const RxPacket& p, uint64_t cycle) {
  char where[64];
  snprintf(where, sizeof where, "node %d", node);
  uint64_t id = packet_id(p, cycle, where);
  if (id == UINT64_MAX) return;
  Packet& k = packets_[id];
  if (!check_payload(k, p, cycle, where)) return;
  if (k.done) {
    mismatch(cycle, "%s: packet %llu (flow sequence %d from node %d) delivered twice or after it was written off",
             where, (unsigned long long)id, k.fseq, k.src);
    return;
  }
  if (k.dst != node) mismatch(cycle, "%s: packet %llu for node %d delivered here", where, (unsigned long long)id, k.dst);
  if (header_route(p.header) != 0)
    mismatch(cycle, "%s: packet %llu arrived with route %08x, not fully consumed", where, (unsigned long long)id,
             header_route(p.header));
  if (k.next_hop != k.hops)
    mismatch(cycle, "%s: packet %llu arrived after %d of %d switches", where, (unsigned long long)id, k.next_hop,
             k.hops);
  if (!k.was_sent) mismatch(cycle, "%s: packet %llu arrived before its source sent it", where, (unsigned long long)id);

  close_flow(k, cycle);
  k.done = true;
  k.delivered = cycle;
  delivered++;
  last_delivery = cycle;
  delivered_tag[k.tag & 1]++;
  last_delivery_tag[k.tag & 1] = cycle;
  delivered_words[node] += k.len;
  delivered_packets[node]++;
  uint64_t latency = cycle - k.sent;
  latency_sum += latency;
  latency_max = std::max(latency_max, latency);
}

// RESETS

void Model::excuse(uint64_t id, uint64_t) {
  if (id < packets_.size()) packets_[id].excused = true;
}

// A packet cut through to the port is not in flight until its END arrives.
void Model::excuse_port(int sw, int port, uint64_t cycle) {
  for (const auto& [id, f] : switches[sw].inflight) {
    if (f.in == port || f.out == port) excuse(id, cycle);
  }
  uint64_t last = switches[sw].port[port].last_sent;
  if (last != UINT64_MAX) excuse(last, cycle);
}

void Model::reset_switch(int sw, uint64_t cycle) {
  SwitchModel& s = switches[sw];
  for (const auto& [id, f] : s.inflight) {
    excuse(id, cycle);
    s.ghosts[id] = cycle;
  }
  s.inflight.clear();
  s.order.clear();
  for (auto& c : s.in_cam) c = Cam{};
  for (auto& c : s.out_cam) c = Cam{};
  for (auto& p : s.port) {
    PortQueues fresh;
    fresh.count = p.count;
    p = std::move(fresh);
  }
  for (auto& g : s.granted) g.clear();
  for (auto& g : s.room_waiting) g.clear();
  s.bcast.clear();
}

void Model::finish(uint64_t cycle) {
  if (finished_) return;
  finished_ = true;
  bool granted = false;
  for (int sw = 0; sw < int(switches.size()); sw++) {
    for (int p = 0; p < kPorts; p++) {
      const PortQueues& q = switches[sw].port[p];
      size_t left = 0;
      for (const auto& f : q.flushed) left += f.size();
      if (left && q.flush_drop_at + 1 < cycle)
        mismatch(cycle, "switch %d input %d: %zu packets of its last buffer flush were never dropped", sw, p, left);
    }
    QueueCounts total;
    for (const auto& q : switches[sw].port) {
      const QueueCounts& c = q.count;
      total.commits += c.commits;
      total.grants += c.grants;
      total.out_saq_grants += c.out_saq_grants;
      total.departures += c.departures;
      total.allocations += c.allocations;
      total.releases += c.releases;
      total.out_allocations += c.out_allocations;
      total.out_releases += c.out_releases;
      total.markers += c.markers;
      total.drops += c.drops;
      total.credit_checks += c.credit_checks;
    }
    if (!total.grants && !total.commits && !total.credit_checks) continue;
    const CornerCounts& seen = switches[sw].corners;
    granted |= total.grants > 0;
    printf("Queue model, switch %d: %llu commits, %llu grants (%llu into output SAQs), %llu departures, allocations "
           "%llu in and %llu out, releases %llu in and %llu out, %llu markers cleared, %llu drops, %llu credit words\n",
           sw,
           (unsigned long long)total.commits, (unsigned long long)total.grants,
           (unsigned long long)total.out_saq_grants, (unsigned long long)total.departures,
           (unsigned long long)total.allocations, (unsigned long long)total.out_allocations,
           (unsigned long long)total.releases, (unsigned long long)total.out_releases,
           (unsigned long long)total.markers, (unsigned long long)total.drops,
           (unsigned long long)total.credit_checks);
    uint64_t flushes = 0;
    uint64_t cut = 0;
    uint64_t chain_cut = 0;
    for (const auto& q : switches[sw].port) {
      flushes += q.flushes;
      cut += q.flush_lost;
      chain_cut += q.chain_cut;
    }
    if (flushes)
      printf("Queue model, switch %d: %llu input buffer flushes with drops, %llu transfers running at them\n", sw,
             (unsigned long long)flushes, (unsigned long long)cut);
    if (chain_cut)
      printf("Queue model, switch %d: %llu reads ended by a failed chain check\n", sw,
             (unsigned long long)chain_cut);
    if (switches[sw].lost_entries)
      printf("Queue model, switch %d: %llu lost entries, the lost flag at most %llu cycles after the prefix changed "
             "(bound %llu)\n", sw, (unsigned long long)switches[sw].lost_entries,
             (unsigned long long)switches[sw].lost_delay, (unsigned long long)kLostWindow);
    if (seen.marker_bounds)
      printf("Queue model, switch %d: %llu output markers whose last packet left, each gone by its bound\n", sw,
             (unsigned long long)seen.marker_bounds);
  }
  if (!queue_model_ran() && granted)
    printf("Queue model: the monitors reported no commit, so the input queues, input CAMs and markers were not "
           "checked, and the output side ran from the allocator's view\n");
  for (auto& flow : flows_) {
    for (uint64_t id : flow) {
      Packet& k = packets_[id];
      if (k.done) continue;
      k.done = true;
      if (k.excused) {
        written_off++;
        continue;
      }
      lost++;
      mismatch(cycle, "packet %llu (node %d to %d, flow sequence %d, %s) was never delivered", (unsigned long long)id,
               k.src, k.dst, k.fseq, k.was_sent ? "sent" : "never sent");
    }
    flow.clear();
  }
}

// CHECKS

bool Checks::check(bool ok, const char* fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("%s: %s\n", ok ? "PASS" : "FAIL", text);
  (ok ? passed : failed)++;
  return ok;
}

void Checks::summary() const { printf("%d passed, %d failed\n", passed, failed); }

}  // namespace pc

namespace pc {

// HEADER LATENCY

void HeaderLatency::header_in(uint64_t id, uint64_t cycle) {
  in[id] = cycle;
  pair(id);
}

void HeaderLatency::header_out(uint64_t id, uint64_t cycle) {
  out[id] = cycle;
  pair(id);
}

void HeaderLatency::pair(uint64_t id) {
  auto rx = in.find(id);
  auto tx = out.find(id);
  if (rx == in.end() || tx == out.end()) return;
  if (tx->second < rx->second) {
    out.erase(tx);
    return;
  }
  uint64_t cycles = tx->second - rx->second;
  max = std::max(max, cycles);
  sum += cycles;
  count++;
  in.erase(rx);
  out.erase(tx);
}

void HeaderLatency::clear() {
  in.clear();
  out.clear();
}

// QUEUE MODEL

namespace {

constexpr uint64_t kHeldLag = 0;       // cycles after a port reset ends that still show its decisions
constexpr size_t kFencesKept = 4;

// The input queues see PORT_CTRL.FENCE a cycle late and drop a head for the reason it
// had in the cycle before the drop, so a fenced drop at an input in cycle d needs the
// register set in d - 2. An output head is picked for the fence in a cycle in which the
// register holds 1, dropped in the next and reported two or more cycles after the drop.
constexpr uint64_t kInFenceLag = 2;
constexpr uint64_t kOutPickToReport = 3;
constexpr uint64_t kDiscardGrantLag = 1;  // the allocator sends the discard flag on the fence of the cycle before
constexpr uint64_t kOutResetLag = 1;    // the output queues of a port leave its reset a cycle after the other units
constexpr uint64_t kHeaderWindow = 64;  // headers kept for the commit match
constexpr uint64_t kCommitDelay = 4;    // header on the receive pins to its commit

// An input SAQ is released no earlier than the cycle in which flow control takes
// its XON, and the release shows a cycle later. From the take the XON is on the
// transmit pins within 6 cycles: the word register, skid buffer and output flop,
// and a NAK, an ACK and a CREDIT handed over before it.
constexpr uint64_t kXonSlack = 6 - 1;
constexpr uint64_t kLostCommitSlack = 1;  // a commit in the first cycle of a lost flag took its match a cycle earlier
constexpr uint64_t kFlushSeen = 1;  // the first drop of a flush may show in the cycle after the flush
constexpr size_t kTransfersKept = 16;
constexpr uint64_t kOutMarkerBound = 1;  // header of the last packet ahead on the pins to the output marker clear
constexpr uint64_t kMarkerGiveUp = 1000;  // a late marker is reported when it clears, or after this long

// An output entry shown in cycle s was allocated in s - 1. Its parent is found in s and
// its tag taken in s + 1, so s + 2 is the first cycle that can start with the dequeue
// count equal to the tag, and the marker is gone at the latest from s + 3.
constexpr uint64_t kOutTagCompare = 3;

uint64_t prefix_key(uint32_t prefix, int len) { return (uint64_t(len) << 32) | (prefix & prefix_mask(len)); }

// An output prefix as its internal notification names it at the inputs.
uint64_t extended_key(int out, uint32_t prefix, int len) {
  int n = std::min(len + 1, kTurns);
  return prefix_key((prefix << kTurnBits) | uint32_t(out), n);
}

bool covers(const QueueEntry& parent, const QueueEntry& child) {
  return parent.valid && !parent.lost && parent.len < child.len && prefix_match(child.prefix, parent.prefix, parent.len);
}

int longest(const QueueEntry* entry, uint32_t route) {
  int best = -1;
  for (int k = 0; k < kSaqs; k++) {
    const QueueEntry& e = entry[k];
    if (e.valid && !e.lost && prefix_match(route, e.prefix, e.len) && (best < 0 || e.len > entry[best].len)) best = k;
  }
  return best;
}

bool outstanding(std::vector<CopyRef>& ahead, bool output) {
  while (!ahead.empty() && (output ? ahead.back()->out_gone : ahead.back()->in_gone)) ahead.pop_back();
  for (const auto& c : ahead)
    if (!(output ? c->out_gone : c->in_gone)) return true;
  return false;
}

const char* side_name(int side) { return side == kSideIn ? "input" : side == kSideOut ? "output" : "overflow"; }

}  // namespace

bool Model::queue_model_ran() const {
  for (const auto& s : switches)
    if (s.observed) return true;
  return false;
}

void Model::obs_config(int sw, const SwitchConfig& config) {
  SwitchModel& s = switches[sw];
  uint32_t rising = (config.port_rst | config.port_fence) & ~(s.config.port_rst | s.config.port_fence);

  // A port in reset is flushed without a report of each packet, so its own events are
  // not checked while it is held, nor in the extra cycle of reset of its output queues.
  for (int p = 0; p < kPorts; p++) {
    if ((config.port_rst >> p) & 1)
      s.quiet_until[p] = UINT64_MAX;
    else if ((s.config.port_rst >> p) & 1)
      s.quiet_until[p] = now + kOutResetLag;
  }

  // FENCES
  // The monitor reports the register in its own cycle, so the cycles kept are the
  // first with the bit set and C, the first with it clear again.
  for (int p = 0; p < kPorts; p++) {
    bool was = (s.config.port_fence >> p) & 1;
    bool is = (config.port_fence >> p) & 1;
    auto& fences = s.fences[p];
    if (is && !was) {
      fences.push_back({now, UINT64_MAX});
      if (fences.size() > kFencesKept) fences.pop_front();
    }
    if (!is && was && !fences.empty()) fences.back().to = now;
  }
  uint32_t ended = s.config.port_rst & ~config.port_rst;
  for (int p = 0; p < kPorts; p++)
    if ((ended >> p) & 1) s.held_until[p] = now + kHeldLag;
  s.iso_was_on = s.config.iso_en;
  s.config = config;

  // A port reset flushes its queues, CAMs and markers without reporting each packet.
  for (int p = 0; p < kPorts; p++) {
    if (!((rising >> p) & 1) || !((config.port_rst >> p) & 1)) continue;
    PortQueues& q = s.port[p];
    q.was_reset = true;
    for (auto& queue : q.in_q) {
      for (auto& c : queue) {
        c->in_gone = true;
        write_off(s, *c);
      }
      queue.clear();
    }
    for (auto& queue : q.out_q) {
      for (auto& c : queue) {
        c->out_gone = true;
        write_off(s, *c);
      }
      queue.clear();
    }
    for (auto& d : q.detect) d = false;
    for (auto& f : q.flushed) f.clear();
    q.internal.clear();

    // Grants from the reset input whose last beat had not left are either cancelled,
    // and leave their output queue with a free, or end with a bad trailer. Either way
    // they no longer hold back a marker. Those that had left are intact.
    for (const auto& t : q.transfers) {
      if (!t.copy) continue;
      t.copy->cut = true;
      t.copy->out_gone = true;
      if (t.copy->id != UINT64_MAX) excuse(t.copy->id, now);
    }
    for (int o = 0; o < kPorts; o++)
      s.granted[o].erase(std::remove_if(s.granted[o].begin(), s.granted[o].end(),
                                        [p](const SwitchModel::Placed& g) { return g.src == p; }),
                         s.granted[o].end());
    q.tx_xoff.clear();
    q.xon_due.clear();
    q.transfers.clear();
    q.finished.clear();
  }
}

void Model::write_off(SwitchModel& s, Copy& c) {
  c.dropped = true;
  if (c.id == UINT64_MAX) return;
  excuse(c.id, now);
  s.inflight.erase(c.id);
}

uint32_t Model::reset_ports(const SwitchModel& s) const {
  uint32_t held = s.config.port_rst;
  for (int p = 0; p < kPorts; p++)
    if (now <= s.held_until[p] && s.held_until[p]) held |= 1u << p;
  return held;
}

// Ports in reset, or fenced in this cycle or the one before, for the checks that
// follow the configuration of their own cycle.
uint32_t Model::held_ports(const SwitchModel& s) const {
  uint32_t held = reset_ports(s);
  for (int p = 0; p < kPorts; p++)
    if (fenced_at(s, p, 0) || fenced_at(s, p, 1)) held |= 1u << p;
  return held;
}

// PORT_CTRL.FENCE of the port as it stood back cycles ago.
bool Model::fenced_at(const SwitchModel& s, int port, uint64_t back) const {
  if (back > now) return false;
  uint64_t cycle = now - back;
  for (const auto& f : s.fences[port])
    if (f.from <= cycle && cycle < f.to) return true;
  return false;
}

// A head picked for the fence was fully arrived at its pick, which fell in a cycle in
// which the register held 1, three or more cycles before the report. A report after
// the clear C waits only for the reader: C + 2 with nothing ahead, the cycle after the
// previous discard ends (its cells and one cycle), or the cycle after the END of a
// packet that was queued before the fence and read ahead of the discards.
bool Model::out_fence_drop(const SwitchModel& s, const Copy& c, int out) const {
  if (c.arrived == UINT64_MAX || now < kOutPickToReport) return false;
  const PortQueues& q = s.port[out];
  for (const auto& f : s.fences[out]) {
    uint64_t last_pick = std::min(f.to - 1, now - kOutPickToReport);
    if (std::max(f.from, c.arrived) > last_pick) continue;
    if (now <= f.to) return true;
    uint64_t bound = f.to + kOutPickToReport - 1;
    if (q.out_drop_at) bound = std::max(bound, q.out_drop_at + uint64_t(q.out_drop_cells) + 1);
    if (q.sending && q.sending->queued_at < f.from) {
      if (q.send_open) return true;
      bound = std::max(bound, q.send_end + 1);
    }
    if (now <= bound) return true;
  }
  return false;
}

bool Model::drop_allowed(SwitchModel& s, const Copy& c, bool input, int out, const char** why) {
  const SwitchConfig& cfg = s.config;
  *why = "";
  if (c.id == UINT64_MAX) return true;  // a copy whose trailer was not seen intact
  if (packets_[c.id].excused) return true;
  if (quiet(s, c.in, out) || c.cut) return true;
  if (input && (fenced_at(s, c.in, kInFenceLag) || fenced_at(s, out, kInFenceLag))) return true;
  if (!input && out_fence_drop(s, c, out)) return true;
  bool head = c.head_since != UINT64_MAX;
  if (cfg.hol_timeout && head && now + 2 >= c.head_since + uint64_t(cfg.hol_timeout)) return true;
  *why = input ? "the packet arrived intact, its ports are not in reset, neither was fenced two cycles before the drop "
                 "and its head timer has not expired"
               : "the packet arrived intact, its ports are not in reset, no fence of the output covers a pick of it "
                 "three or more cycles before the drop, with the reader's wait after the clear, and its head timer "
                 "has not expired";
  return false;
}

// ENTRIES

void Model::obs_entry(int sw, int port, int side, int entry, bool set, uint32_t prefix, int len, bool blocked,
                      bool xoff, int cells, bool lost, int extra) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  if (side == kSideOverflow) {
    QueueEntry& e = q.overflow[entry];
    if (set && !quiet(s, port)) {
      if (!heard_xoff(q, prefix_key(prefix, len), now))
        mismatch(now, "switch %d output %d: overflow entry %d set for prefix %x/%d without a link XOFF for it", sw, port,
                 entry, prefix, len);
    }
    int used = 0;
    for (const auto& oe : q.out_entry) used += oe.valid;
    if (set && !e.valid && used == kSaqs) s.corners.overflow_cam_full++;
    if (!set && e.valid) s.corners.overflow_freed++;
    e.valid = set;
    e.prefix = prefix;
    e.len = len;
    return;
  }

  // Until the observation interface is live, the output CAM is taken from what
  // the output queues offer the allocator, whose flags and counts are not known.
  bool room = side == kSideRoom;
  if (room == s.observed) return;
  if (room) side = kSideOut;
  trace(sw, port, "%s entry %d %s, prefix %x/%d, blocked %d, Xoff %d, cells %d", side_name(side), entry,
        set ? "set" : "freed", prefix, len, blocked, xoff, cells);
  if (!set) {
    release(sw, port, side, entry, blocked, xoff, cells, !room);
    return;
  }
  allocate(sw, port, side, entry, prefix, len, blocked, xoff, extra, !room);
  (side == kSideIn ? q.in_entry : q.out_entry)[entry].lost = lost;
}

void Model::allocate(int sw, int port, int side, int entry, uint32_t prefix, int len, bool blocked, bool xoff,
                     int extra, bool flags_known) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  bool input = side == kSideIn;
  QueueEntry* table = input ? q.in_entry : q.out_entry;
  char where[64];
  snprintf(where, sizeof where, "switch %d %s %d entry %d, prefix %x/%d", sw, side_name(side), port, entry, prefix, len);
  uint64_t key = prefix_key(prefix, len);
  bool checked = (s.observed || !flags_known) && !quiet(s, port);
  (input ? q.count.allocations : q.count.out_allocations)++;

  // TRIGGER
  if (checked) {
    if (!s.config.iso_en && !s.iso_was_on) mismatch(now, "%s: allocated while ISO_EN is clear", where);
    uint64_t& last = input ? q.in_alloc_cycle : q.out_alloc_cycle;
    if (last == now) mismatch(now, "%s: a second allocation on this side in one cycle", where);
    last = now;
    for (int k = 0; k < kSaqs; k++)
      if (k != entry && table[k].valid && !table[k].lost && prefix_key(table[k].prefix, table[k].len) == key)
        mismatch(now, "%s: entry %d already holds this prefix", where, k);
    if (input) {
      if (len == 1) {
        if (!q.detect[prefix & 7])
          mismatch(now, "%s: detection entry without a commit that left DQ[%u] at or above IN_XOFF", where, prefix & 7);
        if (xoff) mismatch(now, "%s: a detection entry starts in Xoff", where);
      } else {
        if (!q.internal.count(key))
          mismatch(now, "%s: no internal XOFF naming this input carried this prefix", where);
        if (!xoff) mismatch(now, "%s: an entry made from an internal XOFF starts in Xon", where);
      }

      // Buffer space: A is at most the cells not committed to DQs and not reserved,
      // and L - R is at least what the link words show.
      int reserved = 0;
      for (int k = 0; k < kSaqs; k++) reserved += (k != entry && table[k].valid) ? kSaqBound : 0;
      int promised = q.sent_limit_valid ? std::max(0, int(cred_diff(q.sent_limit, q.received))) : 0;
      int space = kInCells - extra - reserved - promised;
      if (space < kSaqBound)
        mismatch(now, "%s: allocated with at most %d cells of unpromised, unreserved space (DQ cells %d, reserved %d, "
                 "promised %d)", where, space, extra, reserved, promised);
    } else {
      if (!heard_xoff(q, key, now))
        mismatch(now, "%s: output entry allocated without a link XOFF for its prefix", where);
      if (!xoff && flags_known) mismatch(now, "%s: an output entry made from a link XOFF starts in Xon", where);
    }
  }
  if (input) {
    if (len == 1) q.detect[prefix & 7] = false;
    q.internal.erase(key);
  }

  // MARKER
  QueueEntry& e = table[entry];
  e = QueueEntry{};
  e.valid = true;
  e.prefix = prefix & prefix_mask(len);
  e.len = len;
  e.blocked = blocked;
  e.xoff = xoff;
  e.xoff_since = now;
  // The parent is chosen from the entries at the start of the cycle, so one
  // released in this cycle still counts. Its queue is empty by then.
  QueueEntry start[kSaqs];
  for (int k = 0; k < kSaqs; k++) {
    bool released_now = q.released_at[side][k] == now && q.released[side][k].valid;
    start[k] = released_now && !table[k].valid ? q.released[side][k] : table[k];
  }
  int parent = -1;
  for (int k = 0; k < kSaqs; k++)
    if (k != entry && covers(start[k], e) && (parent < 0 || start[k].len > start[parent].len)) parent = k;
  std::deque<CopyRef>* from;
  if (input)
    from = parent >= 0 ? &q.in_q[kPorts + parent] : &q.in_q[prefix & 7];
  else
    from = parent >= 0 ? &q.out_q[1 + parent] : &q.out_q[0];
  e.parent_queue = input ? (parent >= 0 ? kPorts + parent : int(prefix & 7)) : (parent >= 0 ? 1 + parent : 0);
  e.allocated = now;
  bool nested = false;
  for (const auto& c : *from) {
    if (input ? c->in_gone : c->out_gone) continue;
    e.ahead.push_back(c);
    nested |= parent >= 0 && prefix_match(input ? c->route : c->route >> kTurnBits, e.prefix, e.len);
  }
  if (nested) (input ? s.corners.in_nested : s.corners.out_nested)++;
  if (parent >= 0)
    for (const auto& c : start[parent].ahead)
      if (!(input ? c->in_gone : c->out_gone)) e.ahead.push_back(c);
  std::reverse(e.ahead.begin(), e.ahead.end());
  if (checked && flags_known && !blocked && !e.ahead.empty())
    mismatch(now, "%s: starts unblocked while %zu packets of its parent queue committed before it have not left",
             where, e.ahead.size());
  if (!input) {
    q.out_internal[entry] = false;
    q.out_xon_owed[entry] = false;
  }
}

void Model::release(int sw, int port, int side, int entry, bool blocked, bool xoff, int cells, bool flags_known) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  bool input = side == kSideIn;
  QueueEntry& e = input ? q.in_entry[entry] : q.out_entry[entry];
  char where[64];
  snprintf(where, sizeof where, "switch %d %s %d entry %d, prefix %x/%d", sw, side_name(side), port, entry, e.prefix,
           e.len);
  bool reset = ((s.config.port_rst >> port) & 1) != 0;
  bool checked = (s.observed || !flags_known) && !reset && !quiet(s, port) && e.valid;
  (input ? q.count.releases : q.count.out_releases)++;

  if (checked) {
    auto& queue = input ? q.in_q[kPorts + entry] : q.out_q[1 + entry];
    if (input && !queue.empty())
      mismatch(now, "%s: released with %zu packets committed to it", where, queue.size());
    if (!input && q.out_cells[1 + entry] != 0)
      mismatch(now, "%s: released with %d cells granted and not freed", where, q.out_cells[1 + entry]);
    if (cells) mismatch(now, "%s: released while its count shows %d cells", where, cells);
    if (blocked) mismatch(now, "%s: released while blocked", where);
    if (xoff) mismatch(now, "%s: released with its Xoff flag set", where);
    auto named = s.bcast.find(prefix_key(e.prefix, e.len));
    if (input && named != s.bcast.end() && named->second.xoff && named->second.cycle == now - 1)
      mismatch(now, "%s: released in the cycle an internal XOFF named it", where);
    if (input) {
      auto sent = q.tx_xoff.find(prefix_key(e.prefix, e.len));
      if (sent != q.tx_xoff.end() && sent->second) q.xon_due[prefix_key(e.prefix, e.len)] = now + kXonSlack;
    } else {
      if (q.out_internal[entry]) mismatch(now, "%s: released in internal Xoff", where);
      if (q.out_xon_owed[entry]) mismatch(now, "%s: released before its internal XON went out", where);
    }
  }
  if (e.valid) {
    uint64_t key = prefix_key(e.prefix, e.len);
    uint64_t xon = 0;
    if (input) {
      auto sent = q.tx_xon_at.find(key);
      if (sent != q.tx_xon_at.end() && sent->second >= e.allocated) xon = sent->second;
    } else if (q.out_xon_sent[entry] >= e.allocated) {
      xon = q.out_xon_sent[entry];
    }
    release_log.push_back({now, sw, port, side, entry, e.prefix, e.len, e.allocated, e.emptied, e.unblocked_at,
                           e.xoff_cleared, e.xoff_aged, xon});
  }
  if (!input) {
    for (auto& c : q.out_q[1 + entry]) c->out_gone = true;
    q.out_q[1 + entry].clear();
    q.out_internal[entry] = false;
    q.out_xon_owed[entry] = false;
  } else if (reset) {
    q.in_q[kPorts + entry].clear();
  }
  q.released[side][entry] = e;
  q.released_at[side][entry] = now;
  e = QueueEntry{};
}

// The prefix of an entry in use changes only when both of its copies fail. The
// model keeps the prefix the entry was allocated with, which names its SAQ and
// its owed notifications, and expects the lost flag to follow.
void Model::obs_prefix(int sw, int port, int side, int entry, uint32_t prefix, int len) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  bool room = side == kSideRoom;
  if (room == s.observed) return;
  QueueEntry& e = side == kSideIn ? q.in_entry[entry] : q.out_entry[entry];
  if (!e.valid || e.lost || e.garbled) return;
  e.garbled = !room;
  e.garbled_since = now;
  e.shown_prefix = prefix;
  e.shown_len = len;
}

// Every release condition met at the start of the cycle, apart from the request
// that meets it. The internal Xoff state follows the SAQ count, and an XON taken by
// the bus in the cycle itself was still owed at its start.
bool Model::out_releasable(const PortQueues& q, int entry, uint64_t cycle) const {
  const QueueEntry& e = q.out_entry[entry];
  return e.valid && !e.lost && !e.blocked && !e.xoff && q.out_cells[1 + entry] == 0 && q.out_cells_shown[entry] == 0 &&
         q.out_q[1 + entry].empty() && !q.out_internal[entry] && !q.out_xon_owed[entry] &&
         q.out_xon_sent[entry] < cycle;
}

// Link Xoff is not visible, so only SAQs that never reached IN_XOFF are counted. A
// granted packet keeps its cells in the buffer until its last beat has left.
bool Model::in_releasable(const SwitchModel& s, const PortQueues& q, int entry) const {
  const QueueEntry& e = q.in_entry[entry];
  for (const auto& t : q.transfers)
    if (t.queue == kPorts + entry) return false;
  return e.valid && !e.lost && !e.blocked && !e.xoff && q.in_cells_shown[entry] == 0 &&
         q.in_q[kPorts + entry].empty() && e.peak_cells < s.config.xoff_cells;
}

void Model::obs_xfer(int sw, int port) {
  PortQueues& q = switches[sw].port[port];
  if (q.transfers.empty()) return;
  if (q.transfers.front().copy) q.transfers.front().copy->arrived = now;
  q.finished.push_back(q.transfers.front());
  q.finished.back().cycle = now;
  q.transfers.pop_front();
  if (q.finished.size() > kTransfersKept) q.finished.pop_front();
}

// A failed chain check ends the packet being read with a bad trailer. The input reads its
// grants in order, and the event shows at the input queues' error output two cycles after the
// check. By then every earlier transfer has reported its last beat, and the packet being read
// reports its own no earlier than in the cycle of the event, which the monitor passes on
// first. It is therefore the oldest transfer still running. The event does not say whether
// the reader was discarding, which cuts no transfer, so that transfer is written off either way.
void Model::obs_audit_link(int sw, int port) {
  PortQueues& q = switches[sw].port[port];
  if (q.transfers.empty() || !q.transfers.front().copy) return;
  Copy& c = *q.transfers.front().copy;
  c.cut = true;
  q.chain_cut++;
  if (c.id != UINT64_MAX) excuse(c.id, now);
}

void Model::obs_flag(int sw, int port, int side, int entry, int kind, int value) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  bool input = side == kSideIn;
  QueueEntry& e = input ? q.in_entry[entry] : q.out_entry[entry];
  char where[64];
  snprintf(where, sizeof where, "switch %d %s %d entry %d, prefix %x/%d", sw, side_name(side), port, entry, e.prefix,
           e.len);
  bool checked = s.observed && !quiet(s, port);
  uint64_t key = prefix_key(e.prefix, e.len);

  static const char* kind_name[] = {"blocked", "Xoff", "cells", "lost"};
  trace(sw, port, "%s entry %d %s %d", side_name(side), entry, kind_name[kind & 3], value);
  switch (kind) {
    case kFlagCells:
      if (input && value > kSaqBound) mismatch(now, "%s: input SAQ holds %d cells, past its bound of 40", where, value);
      if (!input && value > kOutSaqAllowance)
        mismatch(now, "%s: output SAQ holds %d cells, past its allowance of 16", where, value);
      e.peak_cells = std::max(e.peak_cells, value);
      if (!value) e.emptied = now;
      if (input) q.in_cells_shown[entry] = value;

      // The internal Xoff state of an output SAQ follows its own count, which the
      // frees to the allocator can trail.
      if (!input) {
        int& shown = q.out_cells_shown[entry];
        if (s.observed && value > shown && value >= s.config.out_xoff_cells) {
          q.out_internal[entry] = true;
          q.out_xon_owed[entry] = false;
        }
        if (s.observed && value < shown && q.out_internal[entry] && value <= s.config.out_xon_cells) {
          q.out_internal[entry] = false;
          q.out_xon_owed[entry] = true;
          q.out_internal_end[entry] = now;
        }
        shown = value;
      }
      return;

    case kFlagLost:
      if (!value && checked) mismatch(now, "%s: lost flag cleared while the entry is still in use", where);
      if (value && !e.lost) e.lost_since = now;
      if (value && !e.lost && e.garbled) {
        s.lost_entries++;
        s.lost_delay = std::max(s.lost_delay, now - e.garbled_since);
      }
      e.lost = value;
      e.garbled = false;
      return;

    case kFlagBlocked:
      if (value && checked) mismatch(now, "%s: marker set on an entry already in use", where);
      if (!value && input && checked && outstanding(e.ahead, false))
        mismatch(now, "%s: unblocked while %zu packets ahead of its marker have not left", where, e.ahead.size());

      // At an output a packet counts as gone only once its first payload word shows
      // on the link, and the transmitter may hold several packets that it has taken
      // from the queue, so an early clear shows only as a reorder at departure.
      if (!value) {
        if (!input && e.unblock_due != UINT64_MAX && now > e.unblock_due && !quiet(s, port))
          mismatch(now, "%s: marker cleared in cycle %llu, %llu cycles after the header of the last packet ahead of "
                   "it left in cycle %llu", where, (unsigned long long)now,
                   (unsigned long long)(now - (e.unblock_due - kOutMarkerBound)),
                   (unsigned long long)(e.unblock_due - kOutMarkerBound));
        q.count.markers++;
        e.unblock_due = UINT64_MAX;
        e.unblocked_at = now;

        // Children whose packets ahead have all left wait for this clear alone.
        for (int k = 0; !input && k < kSaqs; k++) {
          QueueEntry& child = q.out_entry[k];
          if (k == entry || !child.valid || !child.blocked || child.parent_queue != 1 + entry ||
              child.unblock_due != UINT64_MAX || outstanding(child.ahead, true))
            continue;
          child.unblock_due = std::max(now + 1, child.allocated + kOutTagCompare);
        }
      }
      e.blocked = value;
      return;

    case kFlagXoff:
      if (checked && input) {
        auto last = s.bcast.find(key);
        bool by_xoff = last != s.bcast.end() && last->second.xoff;
        int out = int(e.prefix & 7);
        // The flag reads clear from the first cycle in which the input queues see the
        // fence, a cycle after it is set, and up to C, when they still see it. Its change
        // shows in that cycle or the next.
        bool out_held = ((reset_ports(s) >> out) & 1) || fenced_at(s, out, 1) || fenced_at(s, out, kInFenceLag);
        for (const auto& oe : s.port[out].out_entry) out_held |= oe.valid && oe.lost;
        if (value && e.lost) mismatch(now, "%s: Xoff flag set on a lost entry", where);
        if (value && !by_xoff) mismatch(now, "%s: Xoff flag set without an internal XOFF for its prefix", where);
        if (!value && by_xoff && !out_held && !e.lost)
          mismatch(now, "%s: Xoff flag cleared without an internal XON, and output %d is neither reset, fenced nor "
                   "faulty", where, out);
      }
      if (checked && !input) {
        if (value && !heard_xoff(q, key, now))
          mismatch(now, "%s: Xoff flag set without a link XOFF for its prefix", where);

        // The clear was decided in the cycle before this report. A word that reached
        // the pins less than kXoffDecode cycles before that had not been decoded, so
        // the age runs from the last XOFF decoded by then, and an XOFF decoded in the
        // cycle of the third tick wins over the tick.
        auto last = q.rx_xoff.find(key);
        uint64_t decided = now - 1;
        const std::pair<uint64_t, bool>* word = nullptr;
        if (last != q.rx_xoff.end())
          for (const auto& w : last->second.words)
            if (w.first + kXoffDecode <= decided) word = &w;
        bool held = (held_ports(s) >> port) & 1;
        if (!value && word && word->second && !e.lost && !held) {
          uint64_t age = decided - (word->first + kXoffDecode);
          if (!s.config.refresh || age <= 2 * uint64_t(s.config.refresh))
            mismatch(now, "%s: Xoff flag cleared in cycle %llu, %llu cycles after the XOFF of cycle %llu was decoded, "
                     "without an XON (refresh %d)", where, (unsigned long long)decided, (unsigned long long)age,
                     (unsigned long long)word->first, s.config.refresh);
        }
        if (value && !e.xoff && out_releasable(q, entry, now - 1)) s.corners.out_release_vs_xoff++;
      }
      if (!value) {
        e.xoff_cleared = now;
        if (input) {
          auto last = s.bcast.find(key);
          e.xoff_aged = last != s.bcast.end() && last->second.xoff;
        } else {
          auto last = q.rx_xoff.find(key);
          e.xoff_aged = last != q.rx_xoff.end() && last->second.xoff;
        }
      }
      e.xoff = value;
      e.xoff_since = now;
      return;

    default:
      return;
  }
}

// PACKETS

// The queue checks of a switch start with its first commit that matches a
// header accepted at its pins, so an observation interface that is not driven
// yet stays silent instead of reporting noise.
void Model::header_seen(int sw, int port, uint64_t header, uint64_t cycle) {
  auto& headers = switches[sw].port[port].headers;
  headers.push_back({0, header_route(header), header_fseq(header), cycle});
  while (headers.size() > 16 || (!headers.empty() && headers.front().header_cycle + kHeaderWindow < cycle))
    headers.pop_front();
}

void Model::obs_commit(int sw, int port, int queue, uint32_t route, int fseq, int len, int cells_before) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  auto header = std::find_if(q.headers.begin(), q.headers.end(), [&](const PortQueues::Arrival& h) {
    return h.route == route && h.fseq == fseq && h.header_cycle + kCommitDelay >= now;
  });
  uint64_t header_cycle = header == q.headers.end() ? UINT64_MAX : header->header_cycle;
  if (header == q.headers.end()) {
    if (s.observed && !quiet(s, port))
      mismatch(now, "switch %d input %d: commit of route %08x flow sequence %d, which the port did not receive", sw,
               port, route, fseq);
    if (!s.observed) return;
  } else {
    q.headers.erase(q.headers.begin(), header + 1);
  }
  s.observed = true;
  q.count.commits++;
  int cells = cells_of(len);

  // LOST ENTRIES
  // A header that commits in the first cycle of an entry's lost flag was matched in
  // its first lookup cycle, the cycle before, so it is judged on the entries of that
  // cycle. Every later header is refused while the entry is lost.
  QueueEntry matched[kSaqs];
  for (int e = 0; e < kSaqs; e++) {
    matched[e] = q.in_entry[e];
    if (!matched[e].valid || !matched[e].lost) continue;
    if (now < matched[e].lost_since + kLostCommitSlack)
      matched[e].lost = false;
    else if (!quiet(s, port))
      mismatch(now, "switch %d input %d: route %08x, flow sequence %d committed while entry %d is lost", sw, port,
               route, fseq, e);
  }

  // QUEUE CHOICE
  int k = longest(matched, route);
  int expected = k >= 0 ? kPorts + k : int(route & 7);
  if (queue != expected)
    mismatch(now, "switch %d input %d: route %08x, flow sequence %d committed to queue %d, the CAM gives %s%d", sw,
             port, route, fseq, queue, k >= 0 ? "SAQ " : "DQ ", k >= 0 ? k : int(route & 7));
  if (queue >= kPorts && cells_before + cells > kSaqBound)
    mismatch(now, "switch %d input %d: commit of %d cells takes SAQ %d from %d past 40 cells", sw, port, cells,
             queue - kPorts, cells_before);

  // A header in either lookup cycle keeps a SAQ that meets the release conditions.
  // The cells of a transfer may be freed a cycle after its last beat, so the model
  // can see an input SAQ releasable one cycle early, and the earlier cycle is used.
  if (queue >= kPorts && queue < kInQueues) {
    QueueEntry& e = q.in_entry[queue - kPorts];
    if (e.valid && e.releasable == now - 1) s.corners.in_release_vs_packet++;
  }

  // DETECTION REQUEST
  if (queue < kPorts && s.config.iso_en && cells_before + cells >= s.config.xoff_cells) {
    bool held = false;
    for (const auto& e : q.in_entry) held |= e.valid && e.len == 1 && e.prefix == uint32_t(queue);
    if (!held) q.detect[queue] = true;
  }

  auto c = std::make_shared<Copy>();
  c->route = route;
  c->fseq = fseq;
  c->len = len;
  c->in = port;
  c->out = int(route & 7);
  c->committed = now;
  c->head_since = now;
  auto& fifo = q.in_q[queue < kInQueues ? queue : 0];
  if (!fifo.empty()) c->head_since = UINT64_MAX;
  fifo.push_back(c);

  // The intact END may already have passed the pins for a short packet.
  for (auto it = q.arrivals.begin(); it != q.arrivals.end(); ++it) {
    if (it->route == route && it->fseq == fseq && it->header_cycle < now) {
      c->id = it->id;
      q.arrivals.erase(it);
      break;
    }
  }
  q.last_commit = c;
  if (on_commit) on_commit(sw, port, queue, header_cycle, cells_before, cells);
}

void Model::obs_refuse(int sw, int port) {
  auto& headers = switches[sw].port[port].headers;
  if (!headers.empty()) headers.pop_front();
}

void Model::in_dequeue(PortQueues& q, int queue) {
  auto& fifo = q.in_q[queue];
  fifo.front()->in_gone = true;
  fifo.pop_front();
  if (!fifo.empty()) fifo.front()->head_since = now;
}

void Model::obs_drop(int sw, int port, int side, int queue, uint32_t route, int fseq) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  if (!s.observed) return;
  q.count.drops++;
  char where[64];
  snprintf(where, sizeof where, "switch %d %s %d queue %d", sw, side_name(side), port, queue);
  bool input = side == kSideIn;
  auto& fifo = input ? q.in_q[queue % kInQueues] : q.out_q[queue % kOutQueues];
  auto match = [&](const CopyRef& c) {
    return c->fseq == fseq && (input ? c->route : c->route >> kTurnBits) == route;
  };
  auto it = std::find_if(fifo.begin(), fifo.end(), match);

  // Packets of different sources can share a route and flow sequence, and a drop
  // names no source, so a later copy that may be dropped is taken before an intact one.
  const char* why;
  for (auto other = it; it != fifo.end() && other != fifo.end(); ++other) {
    if (!match(*other)) continue;
    if (drop_allowed(s, **other, input, input ? (*other)->out : port, &why)) {
      it = other;
      break;
    }
  }

  // A buffer flush at an input drops every queued packet in one cycle, and its first drop
  // shows in the cycle after it. The drops that follow name only the queue, oldest packet
  // first, with route and flow sequence 0, so the whole buffer is written off at the first.
  bool flush_drop = input && route == 0 && fseq == 0;
  bool walking = q.flush_drop_at != UINT64_MAX && q.flush_drop_at + 1 >= now;
  if (flush_drop && !walking && it == fifo.end() && !fifo.empty()) {
    for (int k = 0; k < kInQueues; k++) {
      if (!q.flushed[k].empty() && !quiet(s, port))
        mismatch(now, "switch %d input %d queue %d: %zu packets of the last buffer flush were never dropped", sw, port,
                 k, q.flushed[k].size());
      q.flushed[k].clear();
      for (auto& c : q.in_q[k]) {
        c->in_gone = true;
        write_off(s, *c);
        q.flushed[k].push_back(c);
      }
      q.in_q[k].clear();
    }
    q.flushes++;

    // Transfers still running at the flush end with a bad trailer, so they may be lost
    // downstream. They may also arrive.
    auto cut = [&](const PortQueues::Transfer& t) {
      if (!t.copy) return;
      t.copy->cut = true;
      q.flush_lost++;
      if (t.copy->id != UINT64_MAX) excuse(t.copy->id, now);
    };
    for (const auto& t : q.transfers) cut(t);
    for (const auto& t : q.finished)
      if (t.cycle + kFlushSeen >= now) cut(t);
    walking = true;
  }
  if (flush_drop && walking && !q.flushed[queue % kInQueues].empty()) {
    q.count.flush_drops++;
    q.flush_drop_at = now;
    q.flushed[queue % kInQueues].pop_front();
    return;
  }
  if (it == fifo.end()) {
    if (input) {
      auto d = std::find_if(q.discarded.begin(), q.discarded.end(), match);
      if (d != q.discarded.end()) {
        q.discarded.erase(d);
        return;
      }
    }
    if (!quiet(s, port)) mismatch(now, "%s: dropped route %08x flow sequence %d, which the queue does not hold", where, route, fseq);
    return;
  }
  CopyRef c = *it;
  if (!drop_allowed(s, *c, input, input ? c->out : port, &why))
    mismatch(now, "%s: dropped packet %llu (route %08x, flow sequence %d): %s", where, (unsigned long long)c->id, route,
             fseq, why);
  write_off(s, *c);
  if (input) {
    if (it == fifo.begin()) {
      in_dequeue(q, queue);
    } else {
      c->in_gone = true;
      fifo.erase(it);
    }
  } else {
    out_dequeue(sw, port, c, false);
    q.out_drop_at = now;
    q.out_drop_cells = cells_of(c->len);
  }
}

void Model::obs_grant(int sw, int port, int queue, bool discard, int head_out, uint32_t head_route, int head_len,
                      int busy_cycles) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  q.count.grants++;
  if (!discard) q.transfers.push_back({now, queue, nullptr});
  if (q.transfers.size() > kTransfersKept) q.transfers.pop_front();
  char where[64];
  snprintf(where, sizeof where, "switch %d input %d queue %d", sw, port, queue);

  // Without commits the granted packet is known only from the head the input offers.
  if (!s.observed) {
    auto c = std::make_shared<Copy>();
    c->route = (head_route << kTurnBits) | uint32_t(head_out & 7);
    c->fseq = -1;
    c->len = head_len;
    c->in = port;
    c->out = head_out & 7;
      c->committed = now;
    c->in_gone = true;
    if (!discard) q.transfers.back().copy = c;
    place(sw, port, c);
    return;
  }

  if (queue >= kInQueues || q.in_q[queue].empty()) {
    if (!quiet(s, port)) mismatch(now, "%s: granted with no packet committed to it", where);
    return;
  }
  CopyRef c = q.in_q[queue].front();
  if (!quiet(s, port) && ((c->route >> kTurnBits) != head_route || c->out != head_out || c->len != head_len))
    mismatch(now, "%s: granted head has route %08x and length %d, the first packet committed to the queue has route "
             "%08x and length %d", where, (head_route << kTurnBits) | uint32_t(head_out), head_len, c->route, c->len);

  // MARKERS AND FLAGS
  if (queue >= kPorts && !quiet(s, port)) {
    QueueEntry& e = q.in_entry[queue - kPorts];
    if (!e.valid) mismatch(now, "%s: granted from a SAQ whose entry is free", where);
    if (e.blocked) mismatch(now, "%s: granted while its marker is outstanding", where);
    if (outstanding(e.ahead, false))
      mismatch(now, "%s: granted route %08x before the packets ahead of its marker left", where, c->route);
    // Eligibility is sampled at the pick, the cycle before the request shows busy. The
    // flag shown in a cycle is the flag at its start, so a pick in that cycle sees it.
    // Back-to-back grants of one queue keep it busy throughout, and the next head is
    // offered only in the cycle after the last grant, so it cannot be picked earlier.
    uint64_t pick = now - std::min<uint64_t>(now, uint64_t(busy_cycles) + 1);
    pick = std::max(pick, q.next_head[queue]);
    if (e.xoff && e.xoff_since <= pick)
      mismatch(now, "%s: granted while in Xoff since cycle %llu, picked in cycle %llu", where,
               (unsigned long long)e.xoff_since, (unsigned long long)pick);
    if (e.xoff && e.xoff_since == pick + 1) s.corners.xoff_at_pick++;
  }
  in_dequeue(q, queue);
  q.next_head[queue] = now + 1;
  if (!discard) q.transfers.back().copy = c;

  if (discard) {
    bool fenced = fenced_at(s, c->out, kDiscardGrantLag);
    bool refusing = false;
    for (const auto& e : s.port[c->out].out_entry) refusing |= e.valid && e.lost;
    if (!fenced && !refusing && !quiet(s, port, c->out))
      mismatch(now, "%s: head discarded for output %d, which is neither fenced nor refusing grants", where, c->out);
    write_off(s, *c);
    q.discarded.push_back(c);
    if (q.discarded.size() > 16) q.discarded.pop_front();
    return;
  }

  place(sw, port, c);
}

void Model::place(int sw, int port, const CopyRef& c) {
  SwitchModel& s = switches[sw];
  auto& waiting = s.room_waiting[c->out];
  for (auto it = waiting.begin(); it != waiting.end(); ++it) {
    if (it->src == port) {
      SwitchModel::RoomGrant g = *it;
      waiting.erase(it);
      out_enqueue(sw, c->out, g.queue, port, g.cells, c);
      return;
    }
  }
  s.granted[c->out].push_back({port, c, now});
}

void Model::obs_room(int sw, int port, bool free, int queue, int src, int cells) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  queue %= kOutQueues;
  if (free) trace(sw, port, "queue %d frees %d cells", queue, cells);
  if (free) {
    q.out_cells[queue] -= cells;
    if (q.out_cells[queue] < 0) {
      if (!quiet(s, port))
        mismatch(now, "switch %d output %d queue %d: %d cells freed, more than were granted", sw, port, queue, cells);
      q.out_cells[queue] = 0;
    }
    if (!s.observed && queue > 0 && q.out_internal[queue - 1] && q.out_cells[queue] <= s.config.out_xon_cells) {
      q.out_internal[queue - 1] = false;
      q.out_xon_owed[queue - 1] = true;
    }
    // With every cell freed, whatever the model still lists has left without a
    // new START, for example into the replay buffer while the link was down.
    if (q.out_cells[queue] == 0) {
      for (auto& c : q.out_q[queue]) c->out_gone = true;
      q.out_q[queue].clear();
    }
    return;
  }

  // The discard flag is not trusted before the observation interface is live,
  // so an input grant with no output grant in its own cycle is forgotten.
  auto& granted = s.granted[port];
  if (!s.observed)
    while (!granted.empty() && granted.front().cycle + 1 < now) granted.pop_front();
  for (auto it = granted.begin(); it != granted.end(); ++it) {
    if (it->src == src) {
      CopyRef c = it->copy;
      granted.erase(it);
      out_enqueue(sw, port, queue, src, cells, c);
      return;
    }
  }
  s.room_waiting[port].push_back({queue, src, cells});
  if (s.room_waiting[port].size() > 8) {
    if (!quiet(s, port))
      mismatch(now, "switch %d output %d: grant from input %d has no matching grant at the input", sw, port, src);
    s.room_waiting[port].pop_front();
  }
}

void Model::out_enqueue(int sw, int out, int queue, int src, int cells, const CopyRef& c) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[out];
  char where[64];
  snprintf(where, sizeof where, "switch %d output %d", sw, out);
  uint32_t key = c->route >> kTurnBits;
  int k = longest(q.out_entry, key);
  int expected = k >= 0 ? 1 + k : 0;
  bool checked = !quiet(s, out, src);
  if (checked && queue != expected)
    mismatch(now, "%s: grant from input %d (route %08x, flow sequence %d) into queue %d, the output CAM gives %d", where,
             src, c->route, c->fseq, queue, expected);
  if (checked && cells != cells_of(c->len))
    mismatch(now, "%s: grant of %d cells for a packet of %d", where, cells, cells_of(c->len));
  for (int e = 0; e < kSaqs; e++)
    if (checked && q.out_entry[e].valid && q.out_entry[e].lost)
      mismatch(now, "%s: grant from input %d while entry %d is lost", where, src, e);
  int allowance = queue == 0 ? kOutNormalAllowance : kOutSaqAllowance;
  if (checked && q.out_cells[queue] + cells > allowance)
    mismatch(now, "%s: grant of %d cells into queue %d, which already holds %d of its %d", where, cells, queue,
             q.out_cells[queue], allowance);
  if (queue > 0 && out_releasable(q, queue - 1, now)) s.corners.out_release_vs_grant++;

  // A grant in the allocation cycle of an entry is counted in its tag, and the
  // monitor reports entries before grants.
  for (auto& e : q.out_entry)
    if (e.valid && e.allocated == now && e.parent_queue == queue) e.ahead.insert(e.ahead.begin(), c);

  trace(sw, out, "grant from input %d into queue %d, %d cells, route %08x", src, queue, cells, c->route);
  c->out_queue = queue;
  c->granted = ++q.grant_order;
  c->queued_at = now;
  if (queue > 0) q.count.out_saq_grants++;
  q.out_cells[queue] += cells;
  q.out_q[queue].push_back(c);
  if (!s.observed && queue > 0 && q.out_cells[queue] >= s.config.out_xoff_cells) {
    q.out_internal[queue - 1] = true;
    q.out_xon_owed[queue - 1] = false;
  }
}

void Model::out_dequeue(int sw, int out, const CopyRef& c, bool departed) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[out];
  if (c->out_queue < 0) return;
  auto& fifo = q.out_q[c->out_queue];
  auto it = std::find(fifo.begin(), fifo.end(), c);
  if (it == fifo.end()) return;
  if (departed) {
    for (auto ahead = fifo.begin(); ahead != it; ++ahead) {
      (*ahead)->out_gone = true;
      q.overtaken.push_back(*ahead);
    }
    while (q.overtaken.size() > 64) q.overtaken.pop_front();
    fifo.erase(fifo.begin(), it + 1);
  } else {
    fifo.erase(it);
  }
  c->out_gone = true;
}

// A new packet's first payload word left the switch on this port.
void Model::tx_packet(int sw, int port, uint64_t id, uint64_t header, uint64_t header_cycle) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  q.last_sent = id;
  uint32_t route = header_route(header);
  int fseq = header_fseq(header);
  CopyRef found;
  for (auto& fifo : q.out_q) {
    for (auto& c : fifo) {
      if ((c->fseq == fseq || c->fseq < 0) && (c->route >> kTurnBits) == route &&
          (c->id == id || c->id == UINT64_MAX) && (!found || c->granted < found->granted)) {
        found = c;
        break;
      }
    }
  }
  if (!found) {
    for (auto it = q.overtaken.begin(); it != q.overtaken.end(); ++it) {
      const Copy& c = **it;
      if ((c.fseq == fseq || c.fseq < 0) && (c.route >> kTurnBits) == route && (c.id == id || c.id == UINT64_MAX)) {
        if (!quiet(s, port))
          mismatch(now, "switch %d output %d queue %d: packet %llu left after a later packet of its queue", sw, port,
                   c.out_queue, (unsigned long long)id);
        q.overtaken.erase(it);
        break;
      }
    }
    return;
  }
  q.count.departures++;
  q.sending = found;
  q.send_open = true;
  trace(sw, port, "queue %d packet %llu started, header in cycle %llu", found->out_queue, (unsigned long long)id,
        (unsigned long long)header_cycle);
  char where[64];
  snprintf(where, sizeof where, "switch %d output %d queue %d", sw, port, found->out_queue);
  if (found->out_queue > 0 && !quiet(s, port)) {
    QueueEntry& e = q.out_entry[found->out_queue - 1];
    if (e.valid && outstanding(e.ahead, true))
      mismatch(now, "%s: packet %llu left before the packets ahead of its marker", where, (unsigned long long)id);
  }
  out_dequeue(sw, port, found, true);

  // MARKER BOUND
  // A packet is dequeued before its header is on the pins, so a marker that waited
  // for it must be gone in the cycle after that header, and not before its tag can
  // be compared. A marker whose parent SAQ is still blocked is timed from the
  // parent's clear.
  if (header_cycle == UINT64_MAX) header_cycle = now - 1;
  for (auto& e : q.out_entry) {
    if (!e.valid || e.unblock_due != UINT64_MAX) continue;
    if (std::find(e.ahead.begin(), e.ahead.end(), found) == e.ahead.end() || outstanding(e.ahead, true)) continue;
    s.corners.marker_bounds++;
    bool parent_blocked = e.parent_queue > 0 && q.out_entry[e.parent_queue - 1].valid &&
                          q.out_entry[e.parent_queue - 1].blocked;
    if (e.blocked && !parent_blocked)
      e.unblock_due = std::max(header_cycle + kOutMarkerBound, e.allocated + kOutTagCompare);
  }
}

void Model::obs_notify(int sw, int port, bool xon, uint32_t prefix, int len, int sender) {
  SwitchModel& s = switches[sw];
  uint64_t key = prefix_key(prefix, len);

  // An owed XON counts as sent once the notification bus takes it.
  auto clear_owed = [&](int out) {
    PortQueues& q = s.port[out];
    for (int k = 0; k < kSaqs; k++)
      if (q.out_entry[k].valid && extended_key(out, q.out_entry[k].prefix, q.out_entry[k].len) == key) {
        q.out_xon_owed[k] = false;
        q.out_xon_sent[k] = now;
      }
  };
  if (port != kBroadcast) {
    if (xon) clear_owed(port);
    return;
  }
  if (xon) clear_owed(int(prefix & 7));
  s.bcast[key] = {!xon, now};
  if (xon || sender < 0 || sender >= kPorts || !s.config.iso_en) return;
  PortQueues& q = s.port[sender];
  int used = 0;
  for (const auto& e : q.in_entry) {
    if (e.valid && prefix_key(e.prefix, e.len) == key) return;
    used += e.valid;
  }
  if (used == kSaqs) s.corners.in_xoff_cam_full++;
  q.internal[key] = now;
}

// LINK WORDS

void Model::link_restart(int sw, int port) {
  PortQueues& q = switches[sw].port[port];
  q.sent_limit = 0;
  q.sent_limit_valid = false;
  q.heard_limit = 0;
  q.heard_limit_valid = false;
  q.received = 0;
  q.rx_after_start = false;
  q.tx_after_start = false;
}

void Model::link_rx(int sw, int port, const Word& w) {
  PortQueues& q = switches[sw].port[port];
  if (!w.valid) return;
  if (!w.ctrl) {
    if (q.rx_after_start && header_crc_ok(w.data)) {
      uint16_t r = uint16_t(q.rx_start_charge + cells_of(header_len(w.data)));
      if (cred_diff(r, q.received) > 0) q.received = r;
    }
    q.rx_after_start = false;
    return;
  }
  if (!ctrl_crc_ok(w.data)) return;
  uint64_t body = ctrl_body(w.data);
  switch (ctrl_type(w.data)) {
    case kStart:
      q.rx_after_start = true;
      q.rx_start_charge = body_charge(body);
      return;
    case kCharge:
      if (cred_diff(body_charge(body), q.received) > 0) q.received = body_charge(body);
      return;
    case kAck:
      if (!body_credit_valid(body)) return;
      [[fallthrough]];
    case kCredit:
      if (!q.heard_limit_valid || cred_diff(body_limit(body), q.heard_limit) > 0) q.heard_limit = body_limit(body);
      q.heard_limit_valid = true;
      return;
    case kXoff:
    case kXon: {
      int len = body_prefix_len(body);
      if (len < 1 || len > kTurns) return;
      auto& heard = q.rx_xoff[prefix_key(body_prefix(body), len)];
      heard.xoff = ctrl_type(w.data) == kXoff;
      heard.cycle = now;
      if (heard.xoff) {
        heard.xoff_cycle = now;
        q.xoff_decode.push_back({now, body_prefix(body) & prefix_mask(len), len});
      }
      heard.words.push_back({now, heard.xoff});
      if (heard.words.size() > kWordsKept) heard.words.pop_front();
      return;
    }
    default:
      return;
  }
}

void Model::link_tx(int sw, int port, const Word& w) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  if (!w.valid) return;
  char where[48];
  snprintf(where, sizeof where, "switch %d port %d", sw, port);
  if (!w.ctrl) {
    if (q.tx_after_start && header_crc_ok(w.data)) {
      q.count.credit_checks++;
      uint16_t end = uint16_t(q.tx_start_charge + cells_of(header_len(w.data)));
      if (!q.heard_limit_valid || cred_diff(end, q.heard_limit) > 0)
        mismatch(now, "%s: START with charge %u and %d cells passes the partner's limit %u", where, q.tx_start_charge,
                 cells_of(header_len(w.data)), q.heard_limit);
    }
    q.tx_after_start = false;
    return;
  }
  if (!ctrl_crc_ok(w.data)) return;
  uint64_t body = ctrl_body(w.data);
  switch (ctrl_type(w.data)) {
    case kStart:
      q.tx_after_start = true;
      q.tx_start_charge = body_charge(body);
      return;
    case kEnd:
    case kEndNull:
      if (q.send_open) q.send_end = now;
      q.send_open = false;
      return;
    case kAck:
      if (!body_credit_valid(body)) return;
      [[fallthrough]];
    case kCredit:
      q.count.credit_checks++;
      if (q.sent_limit_valid && cred_diff(body_limit(body), q.sent_limit) < 0)
        mismatch(now, "%s: advertised limit went back from %u to %u", where, q.sent_limit, body_limit(body));
      q.sent_limit = body_limit(body);
      q.sent_limit_valid = true;
      return;
    case kXoff:
    case kXon: {
      int len = body_prefix_len(body);
      if (len < 1 || len > kTurns) return;
      uint64_t key = prefix_key(body_prefix(body), len);
      bool xoff = ctrl_type(w.data) == kXoff;
      q.tx_xoff[key] = xoff;
      if (!xoff) {
        q.xon_due.erase(key);
        q.tx_xon_at[key] = now;
      }
      return;
    }
    default:
      return;
  }
}

// A link XOFF whose prefix an overflow entry holds takes a free output entry, if
// there is one, and frees the overflow entry in the same cycle. It is decided at the
// end of cycle a + 4 on the entries shown in that cycle, and the change shows in a + 5.
void Model::check_overflow_take(int sw, int port) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  char where[48];
  snprintf(where, sizeof where, "switch %d output %d", sw, port);

  // DECISION
  while (!q.xoff_decode.empty() && q.xoff_decode.front().heard + kXoffDecode <= now) {
    PortQueues::XoffWord w = q.xoff_decode.front();
    q.xoff_decode.pop_front();
    bool held = ((held_ports(s) >> port) & 1) != 0;
    if (w.heard + kXoffDecode < now || !s.observed || quiet(s, port) || held || q.was_reset || !s.config.iso_en) continue;
    uint64_t key = prefix_key(w.prefix, w.len);
    for (int k = 0; k < kOverflow && w.overflow < 0; k++)
      if (q.overflow[k].valid && prefix_key(q.overflow[k].prefix, q.overflow[k].len) == key) w.overflow = k;
    for (int k = 0; k < kSaqs && w.free_entry < 0; k++)
      if (!q.out_entry[k].valid) w.free_entry = k;
    if (w.overflow >= 0 && w.free_entry >= 0) q.xoff_takes.push_back(w);
  }

  // OUTCOME
  while (!q.xoff_takes.empty() && q.xoff_takes.front().heard + kXoffDecode < now) {
    PortQueues::XoffWord w = q.xoff_takes.front();
    q.xoff_takes.pop_front();
    uint64_t key = prefix_key(w.prefix, w.len);
    bool entry = false;
    bool overflow = false;
    for (const auto& e : q.out_entry) entry |= e.valid && !e.lost && prefix_key(e.prefix, e.len) == key;
    for (const auto& e : q.overflow) overflow |= e.valid && prefix_key(e.prefix, e.len) == key;
    if (!entry || overflow)
      mismatch(now, "%s: the XOFF for %x/%d on the pins in cycle %llu matched overflow entry %d while entry %d was "
               "free, so it must take an entry and free the overflow entry at the end of cycle %llu, but %s", where,
               w.prefix, w.len, (unsigned long long)w.heard, w.overflow, w.free_entry,
               (unsigned long long)(w.heard + kXoffDecode),
               entry ? "the overflow entry is still held" : overflow ? "only the overflow entry holds the prefix"
                                                                     : "no entry holds the prefix");
  }
}

// An Xoff flag or overflow entry must be gone at the third refresh tick after the
// last XOFF for its prefix, so that a lost XON cannot stall the output.
void Model::check_ageing(int sw, int port) {
  SwitchModel& s = switches[sw];
  PortQueues& q = s.port[port];
  bool held = (held_ports(s) >> port) & 1;
  if (!s.observed || !s.config.refresh || held || quiet(s, port)) return;
  uint64_t limit = kXoffDecode + 3 * uint64_t(s.config.refresh) + 1;
  auto overdue = [&](QueueEntry& e, const char* what, int index) {
    auto heard = q.rx_xoff.find(prefix_key(e.prefix, e.len));
    if (heard == q.rx_xoff.end() || heard->second.words.empty()) return;
    const auto& last = heard->second.words.back();
    if (!last.second || now <= last.first + limit || e.age_reported == last.first) return;
    e.age_reported = last.first;
    mismatch(now, "switch %d output %d %s %d, prefix %x/%d: still in Xoff %llu cycles after its last XOFF (cycle "
             "%llu) with refresh %d", sw, port, what, index, e.prefix, e.len, (unsigned long long)(now - last.first),
             (unsigned long long)last.first, s.config.refresh);
  };
  for (int k = 0; k < kSaqs; k++)
    if (q.out_entry[k].valid && q.out_entry[k].xoff && !q.out_entry[k].lost) overdue(q.out_entry[k], "entry", k);
  for (int k = 0; k < kOverflow; k++)
    if (q.overflow[k].valid) overdue(q.overflow[k], "overflow entry", k);
}

void Model::tick() {
  for (int sw = 0; sw < int(switches.size()); sw++) {
    for (int p = 0; p < kPorts; p++) {
      PortQueues& q = switches[sw].port[p];
      for (int side = kSideIn; side <= kSideOut; side++) {
        for (int k = 0; k < kSaqs; k++) {
          QueueEntry& e = side == kSideIn ? q.in_entry[k] : q.out_entry[k];
          if (!e.valid || !e.garbled || now < e.garbled_since + kLostWindow) continue;
          if (!quiet(switches[sw], p))
            mismatch(now, "switch %d %s %d entry %d: prefix %x/%d shown as %x/%d from cycle %llu, and the entry is "
                     "not lost", sw, side_name(side), p, k, e.prefix, e.len, e.shown_prefix, e.shown_len,
                     (unsigned long long)e.garbled_since);
          e.garbled = false;
        }
      }

      // An internal XOFF keeps an input SAQ that meets the release conditions in its
      // cycle. The monitor reports the bus ahead of the transfers of that cycle, so
      // the case is counted here, once every observation of the cycle is in.
      SwitchModel& s = switches[sw];
      for (int k = 0; k < kSaqs; k++) {
        QueueEntry& e = q.in_entry[k];
        if (in_releasable(s, q, k)) {
          auto named = s.bcast.find(prefix_key(e.prefix, e.len));
          if (named != s.bcast.end() && named->second.xoff && named->second.cycle == now)
            s.corners.in_release_vs_xoff++;
          e.releasable = now;
        }
        QueueEntry& out = q.out_entry[k];
        if (out.valid && out.blocked && out.unblock_due != UINT64_MAX && now >= out.unblock_due + kMarkerGiveUp) {
          if (!quiet(s, p))
            mismatch(now, "switch %d output %d entry %d, prefix %x/%d: marker still shown in cycle %llu, after the "
                     "header of the last packet ahead of it left in cycle %llu", sw, p, k, out.prefix, out.len,
                     (unsigned long long)now, (unsigned long long)(out.unblock_due - kOutMarkerBound));
          out.unblock_due = UINT64_MAX;
        }
      }
      check_ageing(sw, p);
      check_overflow_take(sw, p);

      auto& due = switches[sw].port[p].xon_due;
      for (auto it = due.begin(); it != due.end();) {
        if (now <= it->second) {
          ++it;
          continue;
        }
        if (!quiet(switches[sw], p))
          mismatch(now, "switch %d input %d: SAQ for prefix %llx/%llu released before its XON went upstream", sw, p,
                   (unsigned long long)(it->first & 0x3FFFFFFFull), (unsigned long long)(it->first >> 32));
        it = due.erase(it);
      }
    }
  }
}

}  // namespace pc
