#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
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

// QUEUE MODEL
// Mirrors of the queues, CAMs, markers and Xoff state of one switch, fed by
// the monitor bound into pc_switch and by the link words at its pins.
constexpr int kSaqs = 4;
constexpr int kInQueues = kPorts + kSaqs;  // 0..7 DQ, 8..11 SAQ
constexpr int kOutQueues = 1 + kSaqs;      // 0 normal, 1..4 SAQ
constexpr int kOverflow = 8;
constexpr int kSaqBound = 40;
constexpr int kOutSaqAllowance = 16;
constexpr int kOutNormalAllowance = 64;
constexpr int kInCells = 256;

enum Side { kSideIn = 0, kSideOut = 1, kSideOverflow = 2, kSideRoom = 3 };  // room: output CAM as the allocator sees it
enum Flag { kFlagBlocked = 0, kFlagXoff = 1, kFlagCells = 2, kFlagLost = 3 };
constexpr int kBroadcast = -1;

struct SwitchConfig {
  bool iso_en = false;
  int xoff_cells = 16;
  int xon_cells = 8;
  int out_xoff_cells = 8;
  int out_xon_cells = 4;
  int hol_timeout = 0;
  int refresh = kDefaultRefresh;
  uint32_t port_rst = 0;
  uint32_t port_fence = 0;
};

// One committed copy of a packet. A replay brings a new copy of the same packet.
struct Copy {
  uint32_t route = 0;  // as received, the input CAM key
  int fseq = 0;
  int len = 0;
  int in = 0;
  int out = 0;
  int out_queue = -1;
  uint64_t committed = 0;
  uint64_t head_since = 0;
  uint64_t granted = 0;  // order of the grants into its output
  uint64_t queued_at = 0;         // cycle of its grant into the output queue
  uint64_t arrived = UINT64_MAX;  // cycle in which its last beat left the input
  uint64_t id = UINT64_MAX;  // known once its END arrived intact
  bool in_gone = false;      // granted or dropped at the input
  bool out_gone = false;     // started on the link or dropped at the output
  bool dropped = false;      // written off by a drop or a reset
  bool cut = false;          // its transfer was running at an input buffer flush
};
using CopyRef = std::shared_ptr<Copy>;

struct QueueEntry {
  bool valid = false;
  int parent_queue = -1;  // queue its marker waits on
  uint64_t allocated = 0;
  int peak_cells = 0;
  uint64_t unblock_due = UINT64_MAX;  // output: last cycle its marker may still be shown
  uint64_t releasable = UINT64_MAX;   // last cycle that started with every release condition met
  uint64_t age_reported = UINT64_MAX;
  uint32_t prefix = 0;
  int len = 0;
  bool blocked = false;
  bool xoff = false;
  bool lost = false;
  uint64_t lost_since = 0;
  bool garbled = false;  // prefix shown changed and the entry is not lost yet
  uint64_t garbled_since = 0;
  uint32_t shown_prefix = 0;
  int shown_len = 0;
  uint64_t xoff_since = 0;
  std::vector<CopyRef> ahead;  // packets that must leave before any of this SAQ

  // last cycle each release condition was met, for the release log
  uint64_t emptied = 0;
  uint64_t unblocked_at = 0;
  uint64_t xoff_cleared = 0;
  bool xoff_aged = false;  // the last clear came without an XON
};

// One SAQ release, with the cycles at which its conditions were last met.
struct ReleaseRecord {
  uint64_t cycle;
  int sw;
  int port;
  int side;
  int entry;
  uint32_t prefix;
  int len;
  uint64_t allocated;
  uint64_t emptied;
  uint64_t unblocked;
  uint64_t xoff_cleared;
  bool xoff_aged;
  uint64_t xon;  // input: XON sent upstream, output: internal XON taken by the bus, 0 for none
};

// Events checked, per port.
struct QueueCounts {
  uint64_t commits = 0;
  uint64_t grants = 0;
  uint64_t out_saq_grants = 0;
  uint64_t departures = 0;  // new STARTs matched to an output queue
  uint64_t allocations = 0;
  uint64_t releases = 0;
  uint64_t out_allocations = 0;
  uint64_t out_releases = 0;
  uint64_t markers = 0;
  uint64_t drops = 0;
  uint64_t flush_drops = 0;  // drops of a flush, which name only the queue
  uint64_t credit_checks = 0;
};

struct PortQueues {
  QueueEntry in_entry[kSaqs];
  QueueEntry out_entry[kSaqs];
  QueueEntry overflow[kOverflow];
  QueueEntry released[2][kSaqs];  // per side, as it stood when released
  uint64_t released_at[2][kSaqs] = {};
  std::deque<CopyRef> in_q[kInQueues];
  std::deque<CopyRef> out_q[kOutQueues];
  int out_cells[kOutQueues] = {};  // granted and not yet freed, from the grants and frees
  bool out_internal[kSaqs] = {};   // in internal Xoff
  bool out_xon_owed[kSaqs] = {};
  int out_cells_shown[kSaqs] = {};  // output SAQ counts from the observation interface
  int in_cells_shown[kSaqs] = {};
  uint64_t out_xon_sent[kSaqs] = {};  // cycle the bus took the last internal XON
  uint64_t out_internal_end[kSaqs] = {};  // cycle the SAQ last left internal Xoff
  bool detect[kPorts] = {};        // detection requests not yet served
  std::map<uint64_t, uint64_t> internal;  // internal XOFFs naming this input, by prefix key
  uint64_t grant_order = 0;
  uint64_t in_alloc_cycle = UINT64_MAX;
  uint64_t out_alloc_cycle = UINT64_MAX;

  // link words at the pins
  struct Heard {
    bool xoff;
    uint64_t cycle;
    uint64_t xoff_cycle = UINT64_MAX;  // last XOFF, which a quick XON may already follow
    std::deque<std::pair<uint64_t, bool>> words;  // the last few XOFF (true) and XON words, oldest first
  };
  std::map<uint64_t, Heard> rx_xoff;   // last XOFF or XON received per prefix key
  std::map<uint64_t, bool> tx_xoff;    // an XOFF sent and not yet followed by its XON
  std::map<uint64_t, uint64_t> tx_xon_at;  // cycle of the last XON sent per prefix key
  std::map<uint64_t, uint64_t> xon_due;  // released input SAQs whose XON has not been seen, with a deadline

  // link XOFFs on their way to the output decision, and those that must take a free entry
  struct XoffWord {
    uint64_t heard;
    uint32_t prefix;
    int len;
    int overflow = -1;  // overflow entry that held the prefix at the decision
    int free_entry = -1;
  };
  std::deque<XoffWord> xoff_decode;
  std::deque<XoffWord> xoff_takes;
  bool was_reset = false;  // owed internal XONs of a port reset may still keep free entries
  uint64_t last_sent = UINT64_MAX;  // header sent last on the link, its packet may still be arriving
  uint16_t sent_limit = 0;
  bool sent_limit_valid = false;
  uint16_t heard_limit = 0;
  bool heard_limit_valid = false;
  uint16_t received = 0;  // R as the pins show it
  bool rx_after_start = false;
  uint16_t rx_start_charge = 0;
  bool tx_after_start = false;
  uint16_t tx_start_charge = 0;

  // intact arrivals not yet matched to a commit
  struct Arrival {
    uint64_t id;
    uint32_t route;
    int fseq;
    uint64_t header_cycle;
  };
  std::deque<Arrival> arrivals;
  std::deque<Arrival> headers;  // accepted at the pins and not yet committed or refused
  CopyRef last_commit;
  std::deque<CopyRef> discarded;  // heads discarded by a fenced grant
  std::deque<CopyRef> overtaken;  // passed in their output queue by a later packet
  struct Transfer {
    uint64_t cycle;  // of the grant, or of the last beat once it has left
    int queue;
    CopyRef copy;
  };
  std::deque<Transfer> transfers;  // grants whose last beat has not left the input
  std::deque<Transfer> finished;   // the last few whose last beat has left
  uint64_t next_head[kInQueues] = {};  // cycle after the last grant of each input queue, its next head's first offer
  uint64_t flush_drop_at = UINT64_MAX;  // last drop of an input buffer flush
  std::deque<CopyRef> flushed[kInQueues];  // dropped by a flush and not yet reported
  uint64_t flushes = 0;
  uint64_t flush_lost = 0;  // transfers that a flush may have cut
  uint64_t chain_cut = 0;   // reads ended bad by a failed chain check

  // output buffer reader, as the pins and the drops show it
  CopyRef sending;          // packet whose payload the port sends or sent last
  bool send_open = false;   // its END has not been on the pins yet
  uint64_t send_end = 0;
  uint64_t out_drop_at = 0;  // last output drop and the cells of its discard
  int out_drop_cells = 0;

  QueueCounts count;
};

// Corner cases that the queue model saw happen, from the observation interface.
struct CornerCounts {
  uint64_t out_release_vs_grant = 0;  // grant into an output SAQ that met every release condition
  uint64_t out_release_vs_xoff = 0;
  uint64_t in_release_vs_packet = 0;  // header in lookup for an input SAQ that met every release condition
  uint64_t in_release_vs_xoff = 0;
  uint64_t in_nested = 0;  // allocation under a shorter-prefix SAQ holding packets of the new prefix
  uint64_t out_nested = 0;
  uint64_t overflow_cam_full = 0;  // overflow entry set with every output entry valid
  uint64_t overflow_freed = 0;
  uint64_t in_xoff_cam_full = 0;  // internal XOFF naming an input whose four entries are valid
  uint64_t marker_bounds = 0;     // output markers whose last packet left by the link
  uint64_t xoff_at_pick = 0;      // SAQ grant picked in the cycle before its Xoff flag showed
  CornerCounts& operator+=(const CornerCounts& o) {
    out_release_vs_grant += o.out_release_vs_grant;
    out_release_vs_xoff += o.out_release_vs_xoff;
    in_release_vs_packet += o.in_release_vs_packet;
    in_release_vs_xoff += o.in_release_vs_xoff;
    in_nested += o.in_nested;
    out_nested += o.out_nested;
    overflow_cam_full += o.overflow_cam_full;
    overflow_freed += o.overflow_freed;
    in_xoff_cam_full += o.in_xoff_cam_full;
    marker_bounds += o.marker_bounds;
    xoff_at_pick += o.xoff_at_pick;
    return *this;
  }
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

  PortQueues port[kPorts];
  SwitchConfig config;
  bool iso_was_on = false;
  bool observed = false;             // the monitor has reported a commit
  uint64_t quiet_until[kPorts] = {};  // the port is held in soft reset, or its output queues still are
  uint64_t held_until[kPorts] = {};  // last cycle whose decisions may still show the port in reset
  struct Fence {
    uint64_t from;  // first cycle in which PORT_CTRL.FENCE holds 1
    uint64_t to;    // first cycle in which it holds 0 again, C
  };
  std::deque<Fence> fences[kPorts];  // the last few, oldest first
  std::map<uint64_t, PortQueues::Heard> bcast;  // last internal XOFF or XON per prefix key
  CornerCounts corners;
  uint64_t lost_entries = 0;  // lost flags that followed a changed prefix
  uint64_t lost_delay = 0;    // longest wait for such a flag
  struct Placed {
    int src;
    CopyRef copy;
    uint64_t cycle;
  };
  std::deque<Placed> granted[kPorts];  // input grants waiting for their output grant, per output
  struct RoomGrant {
    int queue;
    int src;
    int cells;
  };
  std::deque<RoomGrant> room_waiting[kPorts];
};

// Header in to header out of one packet at one switch. A replay can send a
// copy's header out before the harness sees the header of the intact copy
// arrive, so a header out that precedes the header in is dropped and the
// next one is used.
struct HeaderLatency {
  std::unordered_map<uint64_t, uint64_t> in;
  std::unordered_map<uint64_t, uint64_t> out;
  uint64_t max = 0;
  uint64_t sum = 0;
  uint64_t count = 0;
  void header_in(uint64_t id, uint64_t cycle);
  void header_out(uint64_t id, uint64_t cycle);
  void clear();

 private:
  void pair(uint64_t id);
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
  void take_back(int sw, uint64_t id);  // an arrival that the input queues refused after its END

  // resets
  void excuse(uint64_t id, uint64_t cycle);
  void excuse_port(int sw, int port, uint64_t cycle);
  void reset_switch(int sw, uint64_t cycle);

  void finish(uint64_t cycle);  // once per run, later calls do nothing

  // QUEUE OBSERVATIONS, at cycle now
  void obs_entry(int sw, int port, int side, int entry, bool set, uint32_t prefix, int len, bool blocked, bool xoff,
                 int cells, bool lost, int extra);
  void obs_prefix(int sw, int port, int side, int entry, uint32_t prefix, int len);
  void obs_flag(int sw, int port, int side, int entry, int kind, int value);
  void obs_commit(int sw, int port, int queue, uint32_t route, int fseq, int len, int cells_before);
  std::function<void(int sw, int port, int queue, uint64_t header_cycle, int cells_before, int cells)> on_commit;
  void obs_refuse(int sw, int port);
  void obs_drop(int sw, int port, int side, int queue, uint32_t route, int fseq);
  void obs_grant(int sw, int port, int queue, bool discard, int head_out, uint32_t head_route, int head_len,
                 int busy_cycles = 0);  // cycles its request was in the allocator before the grant
  void obs_room(int sw, int port, bool free, int queue, int src, int cells);
  void obs_xfer(int sw, int port);  // the last beat of a granted packet left the input
  void obs_audit_link(int sw, int port);  // the input buffer's chain check failed
  void obs_notify(int sw, int port, bool xon, uint32_t prefix, int len, int sender);
  void obs_config(int sw, const SwitchConfig& config);

  // LINK WORDS AT A SWITCH PORT
  void link_rx(int sw, int port, const Word& w);
  void link_tx(int sw, int port, const Word& w);
  void link_restart(int sw, int port);
  void tx_packet(int sw, int port, uint64_t id, uint64_t header, uint64_t header_cycle = UINT64_MAX);
  void header_seen(int sw, int port, uint64_t header, uint64_t cycle);
  void tick();
  bool queue_model_ran() const;
  uint64_t now = 0;
  void mismatch(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  int trace_sw = -1;  // queue events of one switch port are printed
  int trace_port = -1;
  void trace(int sw, int port, const char* fmt, ...) __attribute__((format(printf, 4, 5)));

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
  std::vector<ReleaseRecord> release_log;

 private:
  uint64_t packet_id(const RxPacket& p, uint64_t cycle, const char* where);
  bool check_payload(const Packet& k, const RxPacket& p, uint64_t cycle, const char* where);
  void close_flow(const Packet& k, uint64_t cycle);
  bool quiet(const SwitchModel& s, int port) const { return now < s.quiet_until[port]; }
  bool quiet(const SwitchModel& s, int port, int other) const { return quiet(s, port) || quiet(s, other); }
  uint32_t reset_ports(const SwitchModel& s) const;
  uint32_t held_ports(const SwitchModel& s) const;
  bool fenced_at(const SwitchModel& s, int port, uint64_t back) const;
  bool out_fence_drop(const SwitchModel& s, const Copy& c, int out) const;
  bool drop_allowed(SwitchModel& s, const Copy& c, bool input, int out, const char** why);
  void write_off(SwitchModel& s, Copy& c);
  void out_enqueue(int sw, int out, int queue, int src, int cells, const CopyRef& copy);
  void out_dequeue(int sw, int out, const CopyRef& copy, bool departed);
  void in_dequeue(PortQueues& q, int queue);
  void place(int sw, int port, const CopyRef& copy);
  void allocate(int sw, int port, int side, int entry, uint32_t prefix, int len, bool blocked, bool xoff, int extra,
                bool flags_known);
  void release(int sw, int port, int side, int entry, bool blocked, bool xoff, int cells, bool flags_known);
  bool out_releasable(const PortQueues& q, int entry, uint64_t cycle) const;
  bool in_releasable(const SwitchModel& s, const PortQueues& q, int entry) const;
  void check_ageing(int sw, int port);
  void check_overflow_take(int sw, int port);

  int nodes_;
  bool finished_ = false;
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
