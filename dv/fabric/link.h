#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "proto.h"

namespace pc {

class Model;

// PHY
// One direction of a link: a fixed delay line that damages words on the way.
class Channel {
 public:
  void configure(int latency, double corrupt_rate, double drop_rate, uint64_t seed);
  Word transfer(const Word& in);  // returns the word that arrives this cycle
  const Word& peek() const { return pipe_[head_]; }
  const Word& ahead(size_t n) const { return pipe_[(head_ + n) % pipe_.size()]; }  // arrives n cycles after peek()
  size_t latency() const { return pipe_.size(); }
  void damage(size_t n, int bit);  // flips one bit of the word ahead(n), as a PHY error would
  void flush();

  uint64_t corrupted = 0;
  uint64_t dropped = 0;
  uint64_t words = 0;

 private:
  std::vector<Word> pipe_;
  size_t head_ = 0;
  double corrupt_rate_ = 0;
  double drop_rate_ = 0;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
};

// RECEIVER
struct RxPacket {
  uint64_t header = 0;
  std::vector<uint64_t> payload;
  uint8_t seq = 0;
  uint16_t charge = 0;
  bool corrupt = false;  // a damaged word was seen in it
  uint64_t start_cycle = 0;
  uint64_t header_cycle = 0;
  uint64_t end_cycle = 0;
};

struct RxCounters {
  uint64_t headers = 0;  // accepted headers, the receiver's start_valid
  uint64_t accepted = 0;
  uint64_t payload_words = 0;
  uint64_t ctrl_crc = 0;
  uint64_t header_crc = 0;
  uint64_t payload_crc = 0;
  uint64_t framing = 0;
  uint64_t seq_gap = 0;
  uint64_t seq_dup = 0;
  uint64_t null_ends = 0;
  uint64_t unexplained = 0;  // CRC failures on words the PHY did not damage
  uint64_t errors() const { return ctrl_crc + header_crc + payload_crc + framing + seq_gap; }
};

// Receive side of the link protocol. It serves the endnode and, fed with
// what a switch port receives, mirrors that port's receiver.
class LinkRx {
 public:
  void receive(const Word& w, uint64_t cycle);
  void restart();
  void abort();

  std::function<void(const RxPacket&)> on_header;
  std::function<void(const RxPacket&)> on_packet;
  std::function<void(int type, uint64_t body, uint64_t cycle)> on_control;

  bool inside() const { return state_ == kHeader || state_ == kPayload || state_ == kEndWait; }
  uint64_t opened() const { return packet_.start_cycle; }

  bool up = false;  // packets are ignored while the link is not up
  uint8_t expected = 0;
  bool ack_owed = false;
  bool nak_owed = false;
  bool nak_wait = false;  // discarding until the expected START
  uint64_t last_id = 0;   // packet number of the last packet accepted
  RxCounters count;

 private:
  enum State { kWait, kHeader, kPayload, kEndWait, kSkip };  // kSkip: rest of a duplicate

  void error_nak();
  void end_packet_early();

  State state_ = kWait;
  RxPacket packet_;
  int length_ = 0;
  uint32_t crc_ = 0;
};

// ENDNODE
struct EndnodeConfig {
  int window = kDefaultWindow;
  int refresh = kDefaultRefresh;
  int ack_timeout = kDefaultAckTimeout;
  int retrain_limit = kDefaultRetrainLimit;
  int init_resend = 64;
  int settle = 16;  // cycles after link up before the first packet
};

struct EndnodeCounters {
  uint64_t starts = 0;
  uint64_t packets = 0;
  uint64_t replays = 0;
  uint64_t ack_timeouts = 0;
  uint64_t naks_sent = 0;
  uint64_t naks_received = 0;
  uint64_t acks_sent = 0;
  uint64_t credits_sent = 0;
  uint64_t charges_sent = 0;
  uint64_t xoff_received = 0;
  uint64_t xon_received = 0;
  uint64_t xoff_held_cycles = 0;
  uint64_t retrain_requests = 0;
  uint64_t restarts = 0;
  uint64_t resumes = 0;
  uint64_t credit_violations = 0;
};

class Endnode {
 public:
  Endnode(int id, Model* model, const EndnodeConfig& config);

  void enqueue(uint64_t packet_id);
  size_t queued() const { return queued_; }
  size_t unacked() const { return unacked_.size(); }

  void set_phy_up(bool up, uint64_t cycle);
  Word transmit(uint64_t cycle);
  void receive(const Word& w, uint64_t cycle);
  bool retrain_request() const { return retrain_req_; }
  void reset_link();  // this end's link logic restarts, its queues stay
  bool link_up() const { return state_ == kLinkUp; }

  // The endnode asks its switch port to hold a prefix, resending the XOFF every
  // refresh period, and sends XON once when it lets go.
  void hold_xoff(uint32_t prefix, int len);
  void release_xoff(uint32_t prefix, int len);

  // Words sent ahead of everything else, one per cycle in order, for scenarios
  // that need an exact word sequence on the link.
  void send_control(int type, uint64_t body) { scripted_.push_back(ctrl_word(type, body)); }
  void send_word(const Word& w) { scripted_.push_back(w); }

  // A new bring-up with the PHY up, as after a restart of the partner's link
  // logic that kept its session.
  void restart_bring_up(uint64_t cycle) { begin_bring_up(cycle); }
  uint8_t next_seq() const { return tx_seq_; }
  uint16_t charge() const { return charge_; }

  bool freeze_credit = false;  // stop raising the advertised limit
  bool hold_acks = false;      // owed ACKs wait, NAKs still go
  std::function<void(int node, const RxPacket&, uint64_t cycle)> on_delivery;

  const int id;
  LinkRx rx;
  EndnodeCounters count;

 private:
  enum State { kLinkDown, kLinkInit, kLinkUp };

  struct TxEntry {
    uint64_t id;
    uint8_t seq;
    int len;
    int cells;
  };

  struct XoffEntry {
    uint32_t prefix;
    int len;
    uint64_t refreshed;
  };

  struct HeldPrefix {
    uint32_t prefix;
    int len;
    bool held;  // XOFF while held, one XON after
    bool owed;
    uint64_t sent;
  };

  void control(int type, uint64_t body, uint64_t cycle);
  void begin_bring_up(uint64_t cycle);
  void come_up(uint64_t cycle);
  void restart_session(uint64_t cycle);
  void resume_session(uint64_t cycle);
  void retire(uint8_t next, uint64_t cycle);
  void go_back(size_t index, uint64_t cycle, bool counted);
  bool xoff_holds(uint32_t route, uint64_t cycle);
  bool start_packet(Word& w, uint64_t cycle);
  Word packet_word();
  uint16_t advertised_limit();

  Model* model_;
  EndnodeConfig config_;

  // link state
  State state_ = kLinkDown;
  bool session_ = false;  // up since the last reset, our resume flag
  bool heard_ = false;    // partner INIT heard in this bring-up, our reply bit
  bool sent_reply_ = false;
  bool partner_resume_ = false;
  bool reply_owed_ = false;
  uint64_t last_init_ = 0;
  uint64_t up_cycle_ = 0;
  bool retrain_req_ = false;

  // transmit
  std::vector<std::deque<uint64_t>> queues_;
  size_t queued_ = 0;
  int next_dest_ = 0;
  std::deque<TxEntry> unacked_;
  size_t next_send_ = 0;
  int replay_words_ = 0;
  uint8_t tx_seq_ = 0;
  uint16_t charge_ = 0;
  uint16_t heard_limit_ = 0;
  bool in_packet_ = false;
  TxEntry current_{};
  int position_ = 0;
  uint32_t current_crc_ = 0;
  uint64_t last_progress_ = 0;
  int replays_without_progress_ = 0;
  bool charge_owed_ = false;
  uint64_t credit_wait_ = 0;
  std::vector<XoffEntry> xoff_;
  std::vector<HeldPrefix> held_;
  std::deque<Word> scripted_;

  // receive credits and control word timing
  uint16_t received_ = 0;
  uint16_t limit_ = 0;
  uint16_t sent_limit_ = 0;
  bool credit_owed_ = false;
  uint64_t last_ack_ = 0;
  uint64_t last_nak_ = 0;
  uint64_t last_credit_ = 0;
  uint64_t last_charge_ = 0;
};

// SWITCH PORT MONITOR
// Watches one switch port at its pins: what it receives after the PHY and
// what it sends before the PHY.
class PortMonitor {
 public:
  PortMonitor();
  void observe_rx(const Word& w, uint64_t cycle);
  void observe_tx(const Word& w, uint64_t cycle);
  void link_down(bool reset, uint64_t cycle = 0);
  void hold(bool on);  // the port ignores its receive link while in reset
  bool up() const { return up_; }

  // events
  std::function<void(uint64_t id, uint64_t header, uint64_t cycle)> on_tx_packet;
  std::function<void(const char* what, uint64_t cycle)> on_violation;
  std::function<void(uint64_t cycle)> on_restart;
  std::function<void(uint64_t id, uint64_t cycle)> on_refused;  // taken whole at the pins, then NAKed

  LinkRx rx;
  int window = kDefaultWindow;
  int refresh = kDefaultRefresh;
  int xoff_slack = 16;
  uint64_t tx_ends = 0;
  uint64_t tx_payload_words = 0;
  uint64_t tx_replayed_starts = 0;
  uint64_t tx_xoff = 0;
  uint64_t tx_xon = 0;
  uint64_t tx_naks = 0;
  uint64_t restarts = 0;

 private:
  struct XoffEntry {
    uint32_t prefix;
    int len;
    uint64_t heard;
    uint64_t refreshed;
  };

  void come_up(uint64_t cycle);
  void link_control(int type, uint64_t body, uint64_t cycle);

  bool up_ = false;
  bool been_up_ = false;  // the port's own resume flag
  bool held_ = false;
  bool heard_ = false;
  uint64_t heard_at_ = 0;
  bool sent_reply_ = false;
  bool partner_resume_ = false;
  uint64_t down_at_ = 0;
  uint16_t received_ = 0;
  uint16_t sent_limit_ = 0;
  bool limit_valid_ = false;
  uint8_t next_new_seq_ = 0;
  int tx_state_ = 0;  // 0 outside, 1 header next, 2 first payload word next, 3 in payload
  int tx_length_ = 0;
  int tx_words_ = 0;  // payload words of the current packet
  bool tx_replay_ = false;
  bool replay_since_new_ = false;
  uint64_t new_end_ = 0;   // END of the last new packet
  uint64_t tx_taken_ = 0;  // earliest cycle the current header can have been taken
  uint64_t tx_header_ = 0;
  uint64_t last_ack_ = 0;
  uint64_t last_credit_ = 0;
  bool ack_seen_ = false;
  bool credit_seen_ = false;
  std::vector<XoffEntry> xoff_;
  uint64_t accepted_at_[256] = {};  // cycle each link sequence was accepted
  uint64_t accepted_id_[256] = {};
};

}  // namespace pc
