#include "fabric.h"

#include <svdpi.h>
#include <verilated.h>

#include "Vpc_switch.h"
#include "Vpc_switch__Dpi.h"
#include "pc_switch_regs.h"

namespace pc {

namespace {

constexpr int kRetrainCycles = 48;
constexpr int kAssertionLimit = 200;
constexpr uint64_t kMismatchLimit = 200;

uint64_t get_word(const VlWide<16>& bus, int port) {
  return uint64_t(bus[2 * port]) | (uint64_t(bus[2 * port + 1]) << 32);
}

void set_word(VlWide<16>& bus, int port, uint64_t value) {
  bus[2 * port] = uint32_t(value);
  bus[2 * port + 1] = uint32_t(value >> 32);
}

void trace(uint64_t cycle, int sw, int port, const char* direction, const Word& w) {
  if (!w.valid || !w.ctrl || ctrl_type(w.data) == kIdle) return;
  uint64_t body = ctrl_body(w.data);
  printf("trace %llu switch %d port %d %s %s seq %u limit/crc %llx charge %u%s\n", (unsigned long long)cycle, sw, port,
         direction, cw_name(ctrl_type(w.data)), body_seq(body), (unsigned long long)(body & 0xFFFFFFFFull),
         body_charge(body), ctrl_crc_ok(w.data) ? "" : " bad CRC");
}

}  // namespace

// TOPOLOGY

Fabric::Fabric(const Options& opts, VerilatedContext* context, double corrupt, double drop)
    : options(opts),
      model(opts.topo == "single" ? kPorts : 16, opts.topo == "single" ? 1 : 6,
            [this](int src, int dst, Hop* path, uint32_t* r) { return route(src, dst, path, r); }),
      context_(context),
      rng_(opts.seed * 7919 + 17) {
  node_count = model.nodes();
  switch_count = int(model.switches.size());
  switches.resize(switch_count);
  for (int s = 0; s < switch_count; s++) {
    char name[16];
    snprintf(name, sizeof name, "sw%d", s);
    switches[s].top = new Vpc_switch(context, name);
  }

  EndnodeConfig config;
  for (int n = 0; n < node_count; n++) nodes.push_back(std::make_unique<Endnode>(n, &model, config));
  sources.resize(node_count);
  for (auto& src : sources) src.next_len = 1 + int(rng_() % kMaxLen);

  links.reserve(64);
  if (options.topo == "single")
    build_single();
  else
    build_leaf_spine();
  uint64_t seed = opts.seed * 1000;
  for (auto& link : links) {
    link.ab.configure(options.phy_latency, corrupt, drop, ++seed);
    link.ba.configure(options.phy_latency, corrupt, drop, ++seed);
  }
  model.trace_sw = options.trace_switch;
  model.trace_port = options.trace_port;
  wire_events();
  set_monitor_model(&model);
}

Fabric::~Fabric() {
  if (monitor_model == &model) set_monitor_model(nullptr);
  for (auto& s : switches) {
    s.top->final();
    delete s.top;
  }
}

void Fabric::connect(LinkEnd a, LinkEnd b) {
  links.emplace_back();
  links.back().a = a;
  links.back().b = b;
  if (!a.node) switches[a.index].peer[a.port] = b;
  if (!b.node) switches[b.index].peer[b.port] = a;
}

void Fabric::build_single() {
  for (int p = 0; p < kPorts; p++) connect({true, p, 0}, {false, 0, p});
}

// Leaf l has endnodes 4l to 4l+3 on ports 0 to 3. Its ports 4 and 5 go to
// spine 0 (switch 4) and ports 6 and 7 to spine 1 (switch 5), on spine
// ports 2l and 2l+1.
void Fabric::build_leaf_spine() {
  for (int n = 0; n < 16; n++) connect({true, n, 0}, {false, n / 4, n % 4});
  for (int leaf = 0; leaf < 4; leaf++) {
    for (int k = 0; k < 4; k++) connect({false, leaf, 4 + k}, {false, 4 + k / 2, 2 * leaf + k % 2});
  }
}

// A flow keeps one path: its uplink and spine downlink come from a fixed hash
// of source and destination.
int Fabric::route(int src, int dst, Hop* path, uint32_t* r) const {
  if (options.topo == "single") {
    path[0] = Hop{0, src, dst};
    *r = uint32_t(dst);
    return 1;
  }
  int src_leaf = src / 4;
  int dst_leaf = dst / 4;
  if (src_leaf == dst_leaf) {
    path[0] = Hop{src_leaf, src % 4, dst % 4};
    *r = uint32_t(dst % 4);
    return 1;
  }
  uint64_t hash = mix64(uint64_t(src) * 64 + dst);
  int up = 4 + int(hash & 3);
  int spine = (up - 4) / 2;
  int down = int((hash >> 2) & 1);
  int spine_in = 2 * src_leaf + (up - 4) % 2;
  int spine_out = 2 * dst_leaf + down;
  int leaf_in = 4 + 2 * spine + down;
  path[0] = Hop{src_leaf, src % 4, up};
  path[1] = Hop{4 + spine, spine_in, spine_out};
  path[2] = Hop{dst_leaf, leaf_in, dst % 4};
  *r = uint32_t(up) | (uint32_t(spine_out) << 3) | (uint32_t(dst % 4) << 6);
  return 3;
}

// EVENTS

void Fabric::latency(int sw) {
  Switch& s = switches[sw];
  s.latency_max = s.header_latency.max;
  s.latency_sum = s.header_latency.sum;
  s.latency_count = s.header_latency.count;
}

void Fabric::wire_events() {
  for (int sw = 0; sw < switch_count; sw++) {
    for (int p = 0; p < kPorts; p++) {
      PortMonitor& mon = switches[sw].monitor[p];
      LinkEnd peer = switches[sw].peer[p];

      mon.rx.on_packet = [this, sw, p, peer](const RxPacket& pkt) {
        if (!peer.node) model.depart(peer.index, peer.port, pkt, pkt.end_cycle);
        model.arrive(sw, p, pkt, pkt.end_cycle);
        if (!pkt.payload.empty()) {
          switches[sw].header_latency.header_in(payload_id(pkt.payload[0]), pkt.header_cycle);
          latency(sw);
        }
      };

      auto header = mon.rx.on_header;
      mon.rx.on_header = [this, sw, p, header](const RxPacket& pkt) {
        if (header) header(pkt);
        model.header_seen(sw, p, pkt.header, pkt.header_cycle);
      };

      mon.on_tx_packet = [this, sw, p](uint64_t id, uint64_t header, uint64_t header_cycle) {
        model.tx_packet(sw, p, id, header, header_cycle);
        switches[sw].header_latency.header_out(id, header_cycle);
        latency(sw);
      };

      mon.on_violation = [this, sw, p](const char* what, uint64_t at) {
        model.mismatch(at, "switch %d port %d: %s", sw, p, what);
      };

      mon.on_restart = [this, sw, p](uint64_t at) { model.excuse_port(sw, p, at); };
    }
  }

  for (auto& link : links) {
    if (!link.a.node) continue;
    int n = link.a.index;
    LinkEnd sw = link.b;
    nodes[n]->on_delivery = [this, sw](int node, const RxPacket& pkt, uint64_t at) {
      model.depart(sw.index, sw.port, pkt, at);
      model.deliver(node, pkt, at);
    };
  }
}

// CYCLE

Word Fabric::word_from(const LinkEnd& end, bool up) {
  if (end.node) {
    Endnode& node = *nodes[end.index];
    node.set_phy_up(up, cycle);
    return up ? node.transmit(cycle) : Word{};
  }
  Switch& s = switches[end.index];
  Word w = s.tx[end.port];
  if (end.index == options.trace_switch && end.port == options.trace_port) trace(cycle, end.index, end.port, "sends", w);
  PortMonitor& mon = s.monitor[end.port];
  mon.observe_tx(w, cycle);
  if (up && mon.up()) model.link_tx(end.index, end.port, w);
  return up ? w : Word{};
}

void Fabric::word_to(const LinkEnd& end, const Word& w, bool counts) {
  if (end.node) {
    nodes[end.index]->receive(w, cycle);
    return;
  }
  Switch& s = switches[end.index];
  if (end.index == options.trace_switch && end.port == options.trace_port) trace(cycle, end.index, end.port, "gets", w);
  s.rx[end.port] = w;
  if (!counts) return;
  PortMonitor& mon = s.monitor[end.port];
  uint64_t restarts = mon.restarts;
  mon.observe_rx(w, cycle);
  if (mon.restarts != restarts) model.link_restart(end.index, end.port);
  if (mon.up()) model.link_rx(end.index, end.port, w);
}

void Fabric::generate() {
  if (packet_limit && model.created() >= packet_limit) return;
  for (int n = 0; n < node_count; n++) {
    Source& src = sources[n];
    if (src.load <= 0) continue;
    if (nodes[n]->queued() > src.queue_limit) {
      src.tokens = 0;
      continue;
    }
    src.tokens += src.load;
    if (src.tokens < src.next_len + 3) continue;
    int dst = src.dst;
    if (dst < 0) {
      dst = int(rng_() % (node_count - 1));
      if (dst >= n) dst++;
    }
    nodes[n]->enqueue(model.create(n, dst, src.next_len, cycle, src.tag));
    src.tokens -= src.next_len + 3;
    src.next_len = 1 + int(rng_() % kMaxLen);
    if (packet_limit && model.created() >= packet_limit) return;
  }
}

void Fabric::clock_switch(int sw) {
  Switch& s = switches[sw];
  Vpc_switch* top = s.top;

  // INPUTS
  top->rst_n = !s.in_reset;
  for (int p = 0; p < kPorts; p++) {
    const Word& w = s.rx[p];
    set_word(top->rx_data_i, p, w.data);
    top->rx_ctrl_i = (top->rx_ctrl_i & ~(1u << p)) | (uint32_t(w.ctrl) << p);
    top->rx_valid_i = (top->rx_valid_i & ~(1u << p)) | (uint32_t(w.valid) << p);
  }
  uint32_t link_up = 0;
  for (auto& link : links) {
    if (!link.a.node && link.a.index == sw) link_up |= uint32_t(link.up) << link.a.port;
    if (!link.b.node && link.b.index == sw) link_up |= uint32_t(link.up) << link.b.port;
  }
  top->phy_link_up_i = link_up;

  // APB
  Apb& apb = s.apb;
  bool access = apb.busy && !s.in_reset;
  top->psel_i = access;
  top->penable_i = access && apb.phase == 1;
  top->pwrite_i = apb.write;
  top->paddr_i = apb.addr;
  top->pwdata_i = apb.data;
  top->pstrb_i = apb.strb;
  top->pprot_i = 0;

  top->clk = 0;
  top->eval();
  if (access && apb.phase == 1 && top->pready_o) {
    apb.rdata = top->prdata_o;
    apb.error = top->pslverr_o;
    apb.busy = false;

    // A soft reset restarts the port's link, which its monitor cannot see at the pins.
    bool port_ctrl = apb.addr >= PC_SW_PORT_CTRL(0) && apb.addr <= PC_SW_PORT_CTRL(kPorts - 1);
    if (apb.write && port_ctrl && !apb.error && (apb.strb & 1)) {
      PortMonitor& mon = s.monitor[(apb.addr - PC_SW_PORT_CTRL(0)) / 4];
      bool reset = apb.data & PC_SW_PORT_CTRL_RESET;
      if (reset) mon.link_down(true);
      mon.hold(reset);
    }
  }
  top->clk = 1;
  top->eval();
  if (access && apb.phase == 0) {
    apb.phase = 1;
    apb.setup_cycle = cycle;
  }

  // OUTPUTS
  for (int p = 0; p < kPorts; p++) {
    s.tx[p] = Word{get_word(top->tx_data_o, p), bool((top->tx_ctrl_o >> p) & 1), cycle != 0, false};
    s.retrain[p] = cycle != 0 && ((top->phy_retrain_o >> p) & 1);
  }
}

void Fabric::step() {
  model.now = cycle;
  generate();

  // LINKS
  for (auto& link : links) {
    bool request = false;
    for (const LinkEnd* end : {&link.a, &link.b}) {
      request |= end->node ? nodes[end->index]->retrain_request() : switches[end->index].retrain[end->port];
    }
    // A port leaves the up state as it raises phy_retrain_o, which may come
    // before its PHY drops the link.
    bool retraining[2] = {};
    for (int k = 0; k < 2; k++) {
      const LinkEnd& end = k ? link.b : link.a;
      if (end.node || !switches[end.index].retrain[end.port]) continue;
      retraining[k] = true;
      PortMonitor& mon = switches[end.index].monitor[end.port];
      if (mon.up()) mon.link_down(false, cycle);
    }
    if (!request) link.requested = 0;
    if (!link.up) {
      link.requested = 0;
      if (--link.down <= 0) link.up = true;
    } else if (request && link.requested++ >= link.retrain_delay) {
      link.requested = 0;
      link.down = kRetrainCycles;
      link.retrains++;
      phy_down(link);
    }
    Word from_a = word_from(link.a, link.up);
    Word from_b = word_from(link.b, link.up);
    Word to_b = link.ab.transfer(from_a);
    Word to_a = link.ba.transfer(from_b);
    if (!link.up) {
      to_a = Word{};
      to_b = Word{};
    }
    word_to(link.b, to_b, link.up && !retraining[1]);
    word_to(link.a, to_a, link.up && !retraining[0]);
  }
  if (on_links) on_links();

  // SWITCHES
  // Every unit registers rst_n, so the first edge after power-up still acts on the unit's own
  // power-up reset flop and its random state. Its assertions and outputs are not checked.
  bool power_up = cycle == 0;
  context_->time(cycle);
  if (power_up) context_->assertOn(false);
  for (int sw = 0; sw < switch_count; sw++) clock_switch(sw);
  if (power_up) context_->assertOn(true);
  model.tick();
  if (!first_assertion && context_->errorCount()) {
    first_assertion = cycle;
    printf("ASSERTION cycle %llu: first assertion failure, see the simulator message above\n",
           (unsigned long long)cycle);
  }
  cycle++;
  if (on_step) on_step();
}

bool Fabric::run(uint64_t cycles, const std::function<bool()>& done) {
  uint64_t end = cycle + cycles;
  uint64_t progress = cycle;
  uint64_t delivered = model.delivered;
  if (assertion_stop || mismatch_stop) return false;
  while (cycle < end) {
    if (done && done()) return true;
    if (model.mismatches >= kMismatchLimit) {
      printf("MISMATCH cycle %llu: run ended after %llu mismatches\n", (unsigned long long)cycle,
             (unsigned long long)model.mismatches);
      mismatch_stop = true;
      return false;
    }
    if (iso_period && iso_readable && cycle % iso_period == 0) sample_isolation();
    step();
    if (model.delivered != delivered || model.pending() == 0) {
      delivered = model.delivered;
      progress = cycle;
    }
    if (context_->errorCount() >= kAssertionLimit) {
      printf("ASSERTION cycle %llu: run ended after %d assertion failures\n", (unsigned long long)cycle,
             context_->errorCount());
      assertion_stop = true;
      return false;
    }
    if (cycle - progress > options.watchdog) {
      printf("WATCHDOG cycle %llu: no delivery for %llu cycles with %llu packets pending\n",
             (unsigned long long)cycle, (unsigned long long)options.watchdog,
             (unsigned long long)model.pending());
      watchdog_fired = true;
      return false;
    }
  }
  return done ? done() : true;
}

// APB

void Fabric::queue_apb(int sw, bool write, uint32_t addr, uint32_t data) {
  Apb& apb = switches[sw].apb;
  apb.busy = true;
  apb.write = write;
  apb.addr = addr;
  apb.data = data;
  apb.phase = 0;
  apb.error = false;
}

uint32_t Fabric::apb_read(int sw, uint32_t addr, bool* error) {
  queue_apb(sw, false, addr, 0);
  switches[sw].apb.strb = 0xF;
  for (int i = 0; i < 64 && switches[sw].apb.busy; i++) step();
  if (error) *error = switches[sw].apb.error;
  return switches[sw].apb.rdata;
}

void Fabric::apb_write(int sw, uint32_t addr, uint32_t data, uint8_t strb, bool* error) {
  queue_apb(sw, true, addr, data);
  switches[sw].apb.strb = strb;
  for (int i = 0; i < 64 && switches[sw].apb.busy; i++) step();
  if (error) *error = switches[sw].apb.error;
}

// ISOLATION STATUS
// Every switch reads one port's ISO_STATUS at a time, all switches together, so
// a sample takes about 24 cycles.
bool Fabric::sample_isolation() {
  for (auto& s : switches)
    if (s.apb.busy || s.in_reset) return false;
  IsoSample sample{cycle, std::vector<uint32_t>(switch_count * kPorts, 0)};
  for (int p = 0; p < kPorts; p++) {
    for (int sw = 0; sw < switch_count; sw++) queue_apb(sw, false, PC_SW_ISO_STATUS(p), 0);
    for (int i = 0; i < 64; i++) {
      bool busy = false;
      for (auto& s : switches) busy |= s.apb.busy;
      if (!busy) break;
      step();
    }
    for (int sw = 0; sw < switch_count; sw++) {
      if (switches[sw].apb.error || switches[sw].apb.busy) iso_readable = false;
      sample.status[sw * kPorts + p] = switches[sw].apb.rdata;
    }
  }
  if (!iso_readable) return false;
  iso_history.push_back(std::move(sample));
  return true;
}

// RESET

void Fabric::set_reset(int sw, bool on) {
  Switch& s = switches[sw];
  if (on && !s.in_reset) model.reset_switch(sw, cycle);
  s.in_reset = on;
  for (auto& mon : s.monitor) mon.hold(on);
  if (on) {
    for (auto& mon : s.monitor) mon.link_down(true);
    s.header_latency.clear();
  }
}

// PHY DROPS

void Fabric::phy_down(PhyLink& link) {
  link.up = false;
  link.ab.flush();
  link.ba.flush();
  for (const LinkEnd* end : {&link.a, &link.b})
    if (!end->node) switches[end->index].monitor[end->port].link_down(false, cycle);
}

// The count starts at the next step, which decrements it before its words.
void Fabric::take_phy_down(PhyLink& link, int cycles) {
  link.down = cycles + 1;
  link.requested = 0;
  phy_down(link);
}

PhyLink& Fabric::link_of(int sw, int port) {
  for (auto& link : links) {
    if (!link.a.node && link.a.index == sw && link.a.port == port) return link;
    if (!link.b.node && link.b.index == sw && link.b.port == port) return link;
  }
  return links.front();
}

bool Fabric::all_links_up() const {
  for (const auto& link : links) {
    for (const LinkEnd* end : {&link.a, &link.b}) {
      if (end->node ? !nodes[end->index]->link_up() : !switches[end->index].monitor[end->port].up()) return false;
    }
  }
  return true;
}

// SRAM FAULTS
// The instance is the path of a pc_ram_2p below pc_switch, such as
// "g_port[2].u_inq.u_cbuf.u_data". Address and bit are the wrapper's word and
// code bit. The flip is made by the fault module bound into the wrapper.
bool Fabric::flip_ram_bit(int sw, const std::string& instance, int address, int bit) {
  std::string scope = "sw" + std::to_string(sw) + ".pc_switch." + instance + ".u_fault";
  svScope handle = svGetScopeFromName(scope.c_str());
  if (!handle) return false;
  svSetScope(handle);
  return pc_ram_flip(address, bit) == 0;
}

}  // namespace pc
