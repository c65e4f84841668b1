#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "link.h"
#include "proto.h"

namespace pc {

constexpr int kMaxHops = 4;

struct Hop {
  int sw;
  int in;
  int out;
};

struct Packet {
  uint64_t id = 0;
  int src = 0;
  int dst = 0;
  int len = 0;
  int fseq = 0;
  uint32_t route = 0;
  uint32_t crc = 0;
  int hops = 0;
  Hop path[kMaxHops];
  int next_hop = 0;  // switches the packet has arrived at
  uint64_t created = 0;
  uint64_t sent = 0;
  uint64_t delivered = 0;
  bool was_sent = false;
  bool excused = false;  // may be lost to a reset
  bool done = false;     // delivered or written off
  int tag = 0;           // scenario traffic class
};

// Four-entry longest-prefix-match CAM. Entries are made from the XOFF words and
// detection events that the monitors see once isolation is in the design.
struct Cam {
  struct Entry {
    bool valid = false;
    uint32_t prefix = 0;
    int len = 0;
  };
  Entry entry[4];
  int lookup(uint32_t route) const;  // index or -1
  int used() const;
};

struct SwitchModel {
  struct InFlight {
    int in;
    int out;
    int in_queue;   // 0..7 DQ, 8..11 SAQ
    int out_queue;  // 0 normal, 1..4 SAQ
    uint32_t route;
    uint64_t arrived;
  };

  Cam in_cam[kPorts];
  Cam out_cam[kPorts];
  std::unordered_map<uint64_t, InFlight> inflight;
  std::unordered_map<uint64_t, uint64_t> ghosts;  // dropped by a chip reset, with its cycle
  std::unordered_map<uint64_t, std::deque<uint64_t>> order;  // per input and route, in arrival order
};

class Model {
 public:
  using RouteFn = std::function<int(int src, int dst, Hop* path, uint32_t* route)>;

  Model(int nodes, int switches, RouteFn route);

  int nodes() const { return nodes_; }
  uint64_t create(int src, int dst, int len, uint64_t cycle, int tag = 0);
  const Packet& packet(uint64_t id) const { return packets_[id]; }
  size_t created() const { return packets_.size(); }

  // observations
  void sent(uint64_t id, int node, uint64_t cycle);
  void arrive(int sw, int port, const RxPacket& p, uint64_t cycle);
  void depart(int sw, int port, const RxPacket& p, uint64_t cycle);
  void deliver(int node, const RxPacket& p, uint64_t cycle);

  // resets
  void excuse(uint64_t id, uint64_t cycle);
  void excuse_port(int sw, int port, uint64_t cycle);
  void reset_switch(int sw, uint64_t cycle);

  void finish(uint64_t cycle);
  void mismatch(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));

  // results
  uint64_t mismatches = 0;
  uint64_t delivered = 0;
  uint64_t lost = 0;          // not delivered and not excused
  uint64_t written_off = 0;   // excused and never delivered
  uint64_t last_delivery = 0;
  uint64_t created_tag[2] = {};    // per traffic class
  uint64_t delivered_tag[2] = {};
  uint64_t last_delivery_tag[2] = {};
  uint64_t pending() const { return packets_.size() - delivered - written_off - lost; }
  std::vector<uint64_t> delivered_words;  // per destination
  std::vector<uint64_t> delivered_packets;
  uint64_t latency_sum = 0;
  uint64_t latency_max = 0;
  int max_messages = 20;

  std::vector<SwitchModel> switches;

 private:
  uint64_t packet_id(const RxPacket& p, uint64_t cycle, const char* where);
  bool check_payload(const Packet& k, const RxPacket& p, uint64_t cycle, const char* where);
  void close_flow(const Packet& k, uint64_t cycle);

  int nodes_;
  RouteFn route_;
  std::vector<Packet> packets_;
  std::vector<int> flow_seq_;                 // next flow sequence per source and destination
  std::vector<std::deque<uint64_t>> flows_;   // undelivered packets per flow, in send order
};

// CHECK TALLY
class Checks {
 public:
  bool check(bool ok, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  void summary() const;
  int passed = 0;
  int failed = 0;
};

}  // namespace pc
