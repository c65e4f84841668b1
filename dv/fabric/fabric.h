#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "link.h"
#include "model.h"
#include "proto.h"

class Vpc_switch;
class VerilatedContext;

namespace pc {

extern Model* monitor_model;  // receives the events of the monitors bound into every switch
void set_monitor_model(Model* model);

struct Options {
  std::string topo = "single";
  std::string scenario = "uniform";
  uint64_t seed = 1;
  int packets = 0;  // 0 takes the scenario default
  int port = 5;
  uint64_t cycles = 0;  // 0 takes the scenario default
  double load = 0.6;
  int phy_latency = 8;
  uint64_t watchdog = 20000;
  int trace_switch = -1;  // print the control words and queue events of one switch port
  int trace_port = -1;
  std::string reference = "on";  // linkerr: "on" runs both parts, "off" the link-error part, "only" the error-free one
};

struct LinkEnd {
  bool node;
  int index;  // endnode or switch
  int port;
};

struct PhyLink {
  LinkEnd a;
  LinkEnd b;
  Channel ab;
  Channel ba;
  bool up = true;
  int down = 0;
  uint64_t retrains = 0;
  int retrain_delay = 0;  // cycles the PHY stays up after a retrain request
  int requested = 0;      // cycles a retrain request has been seen with the PHY up
};

struct Apb {
  bool busy = false;
  bool write = false;
  int phase = 0;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint32_t rdata = 0;
  bool error = false;
  uint64_t setup_cycle = 0;
};

struct Source {
  double load = 0;
  int dst = -1;  // -1 uniform over the other endnodes
  int tag = 0;
  double tokens = 0;
  int next_len = 1;
  size_t queue_limit = 256;  // packets waiting at the endnode before the source pauses
};

class Fabric {
 public:
  Fabric(const Options& options, VerilatedContext* context, double corrupt, double drop);
  ~Fabric();

  void step();
  bool run(uint64_t cycles, const std::function<bool()>& done);
  uint32_t apb_read(int sw, uint32_t addr, bool* error = nullptr);
  void apb_write(int sw, uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool* error = nullptr);
  void queue_apb(int sw, bool write, uint32_t addr, uint32_t data);
  void set_reset(int sw, bool on);
  bool all_links_up() const;
  PhyLink& link_of(int sw, int port);
  void take_phy_down(PhyLink& link, int cycles);  // from the next cycle on
  bool flip_ram_bit(int sw, const std::string& instance, int address, int bit);

  // ISOLATION STATUS
  struct IsoSample {
    uint64_t cycle;
    std::vector<uint32_t> status;  // ISO_STATUS per switch and port
  };
  bool sample_isolation();
  uint64_t iso_period = 0;  // sample every iso_period cycles inside run(), 0 for never
  bool iso_readable = true;
  std::vector<IsoSample> iso_history;
  int route(int src, int dst, Hop* path, uint32_t* route) const;

  uint64_t cycle = 0;
  int node_count = 0;
  int switch_count = 0;
  bool watchdog_fired = false;
  uint64_t first_assertion = 0;  // cycle of the first failed assertion, 0 for none
  bool assertion_stop = false;
  bool mismatch_stop = false;
  std::function<void()> on_step;  // after every cycle, also those spent in APB accesses and samples
  // After the PHYs and before the switches are clocked. A word written into a
  // switch's rx here bypasses its port monitor, as a word that must not count.
  std::function<void()> on_links;
  Options options;
  Model model;
  std::vector<std::unique_ptr<Endnode>> nodes;
  std::vector<Source> sources;
  std::vector<PhyLink> links;
  uint64_t packet_limit = 0;

  struct Switch {
    Vpc_switch* top = nullptr;
    bool in_reset = true;
    Apb apb;
    PortMonitor monitor[kPorts];
    Word rx[kPorts];
    Word tx[kPorts];
    bool retrain[kPorts] = {};
    LinkEnd peer[kPorts];
    HeaderLatency header_latency;
    uint64_t latency_max = 0;
    uint64_t latency_sum = 0;
    uint64_t latency_count = 0;
  };
  std::vector<Switch> switches;

 private:
  void build_single();
  void build_leaf_spine();
  void connect(LinkEnd a, LinkEnd b);
  void wire_events();
  void generate();
  void latency(int sw);
  Word word_from(const LinkEnd& end, bool up);
  void word_to(const LinkEnd& end, const Word& w, bool counts);
  void phy_down(PhyLink& link);
  void clock_switch(int sw);

  VerilatedContext* context_;
  std::mt19937_64 rng_;
};

}  // namespace pc
