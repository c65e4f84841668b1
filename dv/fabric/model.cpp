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
    if (ghost != s.ghosts.end() && cycle - ghost->second < 256) {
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

void Model::excuse_port(int sw, int port, uint64_t cycle) {
  for (const auto& [id, f] : switches[sw].inflight) {
    if (f.in == port || f.out == port) excuse(id, cycle);
  }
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
}

void Model::finish(uint64_t cycle) {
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
