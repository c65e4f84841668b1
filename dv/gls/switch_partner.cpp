#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "link.h"
#include "model.h"
#include "pc_switch_regs.h"
#include "proto.h"

namespace pc {
namespace {

constexpr int kPhyLatency = 8;
constexpr int kRetrainCycles = 48;
constexpr int kMessageLimit = 20;

struct PortSide {
  Channel to_switch;
  Channel to_node;
  PortMonitor monitor;
  bool up = true;
  int down = 0;
  Word rx;  // on rx_data_i in the next cycle
  Word tx;  // on tx_data_o in this cycle
  bool retrain = false;
  bool header_next = false;
  uint64_t header_out = 0;
};

// Eight endnodes on the eight ports of one switch. Endnode n sits on port n, so the
// route of a packet is its destination, one turn.
class Partner {
 public:
  explicit Partner(uint64_t seed)
      : model(kPorts, 1, [](int src, int dst, Hop* path, uint32_t* route) {
          path[0] = Hop{0, src, dst};
          *route = uint32_t(dst);
          return 1;
        }),
        rng_(seed * 7919 + 17),
        flows_(kPorts * kPorts) {
    EndnodeConfig config;
    uint64_t channel_seed = seed * 1000;
    for (int p = 0; p < kPorts; p++) {
      nodes.push_back(std::make_unique<Endnode>(p, &model, config));
      port[p].to_switch.configure(kPhyLatency, 0.0, 0.0, ++channel_seed);
      port[p].to_node.configure(kPhyLatency, 0.0, 0.0, ++channel_seed);
      next_len_[p] = 1 + int(rng_() % kMaxLen);
    }
    wire();
  }

  uint64_t send(int src, int dst, int len) {
    uint64_t id = model.create(src, dst, len, cycle);
    flows_[src * kPorts + dst].push_back(id);
    delivered_.push_back(false);
    nodes[src]->enqueue(id);
    return id;
  }

  void uniform(double load, uint64_t packets) {
    load_ = load;
    limit_ = model.created() + packets;
  }

  void reset(bool on) {
    for (auto& side : port) {
      side.monitor.hold(on);
      if (on) side.monitor.link_down(true);
      side.header_next = false;
    }
    if (on) latency.clear();
  }

  void step();

  bool links_up() const {
    for (int p = 0; p < kPorts; p++)
      if (!nodes[p]->link_up() || !port[p].monitor.up()) return false;
    return true;
  }

  bool drained() const {
    if (limit_ && model.created() < limit_) return false;
    for (auto& node : nodes)
      if (node->queued() || node->unacked()) return false;
    return delivered == model.created();
  }

  int finish();

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  Model model;
  std::vector<std::unique_ptr<Endnode>> nodes;
  PortSide port[kPorts];
  HeaderLatency latency;
  uint64_t cycle = 0;
  uint64_t delivered = 0;
  uint64_t failures = 0;
  uint64_t passed = 0;

 private:
  void wire();
  void generate();
  void delivery(int node, const RxPacket& packet, uint64_t at);
  void departure(int out, uint64_t id, uint64_t header, uint64_t at);

  std::mt19937_64 rng_;
  std::vector<std::deque<uint64_t>> flows_;  // sent and not yet delivered, per source and destination
  std::vector<bool> delivered_;
  double load_ = 0;
  uint64_t limit_ = 0;
  double tokens_[kPorts] = {};
  int next_len_[kPorts] = {};
};

void Partner::fail(const char* fmt, ...) {
  failures++;
  if (failures > kMessageLimit) return;
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text);
}

void Partner::wire() {
  for (int p = 0; p < kPorts; p++) {
    PortMonitor& monitor = port[p].monitor;
    monitor.rx.on_packet = [this](const RxPacket& packet) {
      if (!packet.payload.empty()) latency.header_in(payload_id(packet.payload[0]), packet.header_cycle);
    };
    monitor.on_tx_packet = [this, p](uint64_t id, uint64_t header, uint64_t at) { departure(p, id, header, at); };
    monitor.on_violation = [this, p](const char* what, uint64_t) { fail("port %d: %s", p, what); };
    nodes[p]->on_delivery = [this](int node, const RxPacket& packet, uint64_t at) { delivery(node, packet, at); };
  }
}

// OUTPUT PORT
// The route table of the partner names the output: the low turn of the route.
void Partner::departure(int out, uint64_t id, uint64_t header, uint64_t) {
  if (id >= model.created()) {
    fail("port %d: unknown packet %llu left", out, (unsigned long long)id);
    return;
  }
  const Packet& k = model.packet(id);
  if (int(k.route & 7) != out)
    fail("packet %llu from node %d for node %d left on port %d", (unsigned long long)id, k.src, k.dst, out);
  else
    passed++;
  if (header_route(header) != k.route >> kTurnBits)
    fail("packet %llu left with route %08x, expected %08x", (unsigned long long)id, header_route(header),
         k.route >> kTurnBits);
  else
    passed++;
  latency.header_out(id, port[out].header_out);
}

// DELIVERY
void Partner::delivery(int node, const RxPacket& packet, uint64_t) {
  if (packet.payload.empty()) {
    fail("node %d: packet without payload", node);
    return;
  }
  uint64_t id = payload_id(packet.payload[0]);
  if (id >= model.created()) {
    fail("node %d: unknown packet, first payload word %016llx", node, (unsigned long long)packet.payload[0]);
    return;
  }
  const Packet& k = model.packet(id);
  if (delivered_[id]) {
    fail("node %d: packet %llu delivered twice", node, (unsigned long long)id);
    return;
  }
  delivered_[id] = true;
  delivered++;
  passed++;
  if (k.dst != node)
    fail("node %d: packet %llu for node %d arrived here", node, (unsigned long long)id, k.dst);
  else
    passed++;

  bool intact = header_len(packet.header) == k.len && header_fseq(packet.header) == k.fseq &&
                int(packet.payload.size()) == k.len && header_route(packet.header) == k.route >> kTurnBits;
  for (int i = 0; intact && i < k.len; i++) intact = packet.payload[i] == payload_word(id, i);
  if (!intact)
    fail("node %d: packet %llu has header %016llx and %zu payload words, expected length %d flow sequence %d", node,
         (unsigned long long)id, (unsigned long long)packet.header, packet.payload.size(), k.len, k.fseq);
  else
    passed++;

  auto& flow = flows_[k.src * kPorts + k.dst];
  if (!flow.empty() && flow.front() == id) {
    flow.pop_front();
    passed++;
    return;
  }
  fail("node %d: packet %llu from node %d overtook packet %llu of the same pair", node, (unsigned long long)id, k.src,
       flow.empty() ? 0ull : (unsigned long long)flow.front());
  for (auto it = flow.begin(); it != flow.end(); ++it) {
    if (*it == id) {
      flow.erase(it);
      break;
    }
  }
}

// TRAFFIC
void Partner::generate() {
  if (load_ <= 0 || model.created() >= limit_) return;
  for (int n = 0; n < kPorts; n++) {
    if (nodes[n]->queued() > 256) {
      tokens_[n] = 0;
      continue;
    }
    tokens_[n] += load_;
    if (tokens_[n] < next_len_[n] + 3) continue;
    int dst = int(rng_() % (kPorts - 1));
    if (dst >= n) dst++;
    send(n, dst, next_len_[n]);
    tokens_[n] -= next_len_[n] + 3;
    next_len_[n] = 1 + int(rng_() % kMaxLen);
    if (model.created() >= limit_) return;
  }
}

// CYCLE
// The same order as the top-level harness: the links carry this cycle's words, then the
// switch takes the words that reached it at the next clock edge.
void Partner::step() {
  model.now = cycle;
  generate();
  for (int p = 0; p < kPorts; p++) {
    PortSide& side = port[p];
    Endnode& node = *nodes[p];
    bool request = node.retrain_request() || side.retrain;
    if (!side.up) {
      if (--side.down <= 0) side.up = true;
    } else if (request) {
      side.up = false;
      side.down = kRetrainCycles;
      side.to_switch.flush();
      side.to_node.flush();
      side.monitor.link_down(false);
    }

    node.set_phy_up(side.up, cycle);
    Word from_node = side.up ? node.transmit(cycle) : Word{};
    Word from_switch = side.tx;
    if (from_switch.valid && from_switch.ctrl && ctrl_crc_ok(from_switch.data)) {
      int type = ctrl_type(from_switch.data);
      if (type == kStart || type == kEnd || type == kEndNull) side.header_next = type == kStart;
    } else if (from_switch.valid && !from_switch.ctrl && side.header_next) {
      side.header_out = cycle;
      side.header_next = false;
    }
    side.monitor.observe_tx(from_switch, cycle);
    if (!side.up) from_switch = Word{};

    Word to_switch = side.to_switch.transfer(from_node);
    Word to_node = side.to_node.transfer(from_switch);
    if (!side.up) {
      to_switch = Word{};
      to_node = Word{};
    }
    side.rx = to_switch;
    side.monitor.observe_rx(to_switch, cycle);
    node.receive(to_node, cycle);
  }
  cycle++;
}

// SUMMARY
int Partner::finish() {
  uint64_t unexplained = 0;
  uint64_t receive_errors = 0;
  uint64_t credit_violations = 0;
  uint64_t replays = 0;
  for (int p = 0; p < kPorts; p++) {
    unexplained += nodes[p]->rx.count.unexplained + port[p].monitor.rx.count.unexplained;
    receive_errors += nodes[p]->rx.count.errors();
    credit_violations += nodes[p]->count.credit_violations;
    replays += nodes[p]->count.replays;
  }
  uint64_t missing = model.created() - delivered;
  printf("partner: %llu packets sent, %llu delivered, %llu missing, %llu replays by the endnodes\n",
         (unsigned long long)model.created(), (unsigned long long)delivered, (unsigned long long)missing,
         (unsigned long long)replays);
  if (latency.count)
    printf("partner: header in to header out, mean %.1f, worst %llu cycles over %llu packets\n",
           double(latency.sum) / latency.count, (unsigned long long)latency.max, (unsigned long long)latency.count);
  printf("partner: %llu checks passed at the ports\n", (unsigned long long)passed);
  if (missing) fail("%llu packets never delivered", (unsigned long long)missing);
  if (unexplained) fail("%llu CRC errors on words that no PHY damaged", (unsigned long long)unexplained);
  if (receive_errors) fail("%llu receive errors at the endnodes", (unsigned long long)receive_errors);
  if (credit_violations) fail("%llu credit limits passed by the switch", (unsigned long long)credit_violations);
  if (model.mismatches) fail("%llu endnode mismatches", (unsigned long long)model.mismatches);
  return int(failures);
}

std::unique_ptr<Partner> partner;

}  // namespace
}  // namespace pc

using pc::partner;

// DPI
extern "C" {

void partner_init(int seed) {
  partner = std::make_unique<pc::Partner>(uint64_t(seed));
  printf("partner seed %d\n", seed);
}

void partner_reset(unsigned char on) { partner->reset(on); }

// Words the switch put on its outputs at the last clock edge.
void partner_tx(int port, uint64_t data, unsigned char ctrl, unsigned char valid, unsigned char retrain) {
  pc::PortSide& side = partner->port[port];
  side.tx = pc::Word{data, bool(ctrl), bool(valid), false};
  side.retrain = retrain;
}

void partner_step() { partner->step(); }

// Words for the switch inputs at the next clock edge.
void partner_rx(int port, uint64_t* data, unsigned char* ctrl, unsigned char* valid, unsigned char* link_up) {
  const pc::PortSide& side = partner->port[port];
  *data = side.rx.data;
  *ctrl = side.rx.ctrl;
  *valid = side.rx.valid;
  *link_up = side.up;
}

int partner_links_up() { return partner->links_up(); }

long long partner_send(int src, int dst, int len) { return (long long)partner->send(src, dst, len); }

void partner_uniform(double load, int packets) { partner->uniform(load, uint64_t(packets)); }

int partner_drained() { return partner->drained(); }

long long partner_delivered() { return (long long)partner->delivered; }

long long partner_latency_count() { return (long long)partner->latency.count; }

long long partner_latency_max() { return (long long)partner->latency.max; }

void partner_id_register(int* address, int* value) {
  *address = int(PC_SW_ID);
  *value = int(PC_SW_ID_VALUE);
}

int partner_finish() { return partner->finish(); }

long long partner_passed() { return (long long)partner->passed; }
}
