#include "link.h"

#include <cstdio>

#include "model.h"

namespace pc {

// CHANNEL

void Channel::configure(int latency, double corrupt_rate, double drop_rate, uint64_t seed) {
  pipe_.assign(latency < 1 ? 1 : latency, Word{});
  head_ = 0;
  corrupt_rate_ = corrupt_rate;
  drop_rate_ = drop_rate;
  rng_.seed(seed);
}

Word Channel::transfer(const Word& in) {
  Word out = pipe_[head_];
  Word next = in;
  if (next.valid) {
    words++;
    if (next.ctrl && drop_rate_ > 0 && uniform_(rng_) < drop_rate_) {
      next = Word{};
      dropped++;
    } else if (corrupt_rate_ > 0 && uniform_(rng_) < corrupt_rate_) {
      next.data ^= uint64_t(1) << (rng_() & 63);
      next.corrupt = true;
      corrupted++;
    }
  }
  pipe_[head_] = next;
  head_ = (head_ + 1) % pipe_.size();
  return out;
}

void Channel::damage(size_t n, int bit) {
  Word& w = pipe_[(head_ + n) % pipe_.size()];
  if (!w.valid) return;
  w.data ^= uint64_t(1) << (bit & 63);
  w.corrupt = true;
  corrupted++;
}

void Channel::flush() {
  for (auto& w : pipe_) w = Word{};
}

// RECEIVER

void LinkRx::restart() {
  abort();
  expected = 0;
  ack_owed = false;
  nak_owed = false;
  nak_wait = false;
}

void LinkRx::abort() {
  state_ = kWait;
  packet_ = RxPacket{};
}

void LinkRx::error_nak() {
  if (!nak_wait) nak_owed = true;
  nak_wait = true;
}

// A packet that ends without its END is a framing error.
void LinkRx::end_packet_early() {
  count.framing++;
  error_nak();
  state_ = kWait;
}

void LinkRx::receive(const Word& w, uint64_t cycle) {
  if (!w.valid) return;
  bool inside = state_ == kHeader || state_ == kPayload || state_ == kEndWait;

  // CONTROL WORDS
  if (w.ctrl) {
    if (!ctrl_crc_ok(w.data)) {
      count.ctrl_crc++;
      if (!w.corrupt) count.unexplained++;
      return;
    }
    int type = ctrl_type(w.data);
    uint64_t body = ctrl_body(w.data);
    switch (type) {
      case kIdle:
        return;

      case kStart: {
        if (inside) end_packet_early();
        if (!up) {
          state_ = kWait;
          return;
        }
        uint8_t seq = body_seq(body);
        int d = seq_diff(seq, expected);
        if (d == 0) {
          packet_ = RxPacket{};
          packet_.seq = seq;
          packet_.charge = body_charge(body);
          packet_.start_cycle = cycle;
          state_ = kHeader;
          nak_wait = false;
          nak_owed = false;
        } else if (d >= 128) {
          count.seq_dup++;
          ack_owed = true;
          state_ = nak_wait ? kWait : kSkip;
        } else {
          count.seq_gap++;
          error_nak();
          state_ = kWait;
        }
        return;
      }

      case kEnd:
      case kEndNull:
        if (state_ == kEndWait && body_seq(body) != packet_.seq) {
          end_packet_early();
          return;
        }
        if (state_ == kEndWait) {
          if (type == kEndNull) {
            count.null_ends++;
          } else if (crc32_final(crc_) == uint32_t(body)) {
            packet_.end_cycle = cycle;
            count.accepted++;
            count.payload_words += packet_.payload.size();
            last_id = payload_id(packet_.payload[0]);
            expected++;
            ack_owed = true;
            if (on_packet) on_packet(packet_);
          } else {
            count.payload_crc++;
            if (!packet_.corrupt && !w.corrupt) count.unexplained++;
            error_nak();
          }
          state_ = kWait;
        } else if (inside) {
          end_packet_early();
        } else if (state_ == kSkip) {
          state_ = kWait;
        } else if (up && !nak_wait) {
          count.framing++;
          error_nak();
        }
        return;

      case kCharge:
        if (inside) end_packet_early();
        if (on_control) on_control(type, body, cycle);
        return;

      default:
        if (on_control) on_control(type, body, cycle);
        return;
    }
  }

  // DATA WORDS
  switch (state_) {
    case kWait:
      if (up && !nak_wait) {
        count.framing++;
        error_nak();
      }
      return;

    case kSkip:
      return;

    case kHeader: {
      packet_.corrupt |= w.corrupt;
      if (!header_crc_ok(w.data)) {
        count.header_crc++;
        if (!w.corrupt) count.unexplained++;
        error_nak();
        state_ = kWait;
        return;
      }
      length_ = header_len(w.data);
      if (length_ < 1 || length_ > kMaxLen) {
        end_packet_early();
        return;
      }
      packet_.header = w.data;
      packet_.header_cycle = cycle;
      packet_.payload.clear();
      crc_ = 0xFFFFFFFFu;
      count.headers++;
      state_ = kPayload;
      if (on_header) on_header(packet_);
      return;
    }

    case kPayload:
      packet_.corrupt |= w.corrupt;
      packet_.payload.push_back(w.data);
      crc_ = crc32_update(crc_, w.data);
      if (int(packet_.payload.size()) == length_) state_ = kEndWait;
      return;

    case kEndWait:
      end_packet_early();
      return;
  }
}

// ENDNODE

Endnode::Endnode(int node, Model* model, const EndnodeConfig& config)
    : id(node), model_(model), config_(config), queues_(model->nodes()) {
  rx.on_control = [this](int type, uint64_t body, uint64_t cycle) { control(type, body, cycle); };

  rx.on_header = [this](const RxPacket& p) {
    int cells = cells_of(header_len(p.header));
    received_ = uint16_t(p.charge + cells);
    if (cred_diff(received_, sent_limit_) > 0) {
      count.credit_violations++;
      model_->mismatch(p.header_cycle, "node %d: START charge %u plus %d cells passes the limit %u it advertised",
                       id, p.charge, cells, sent_limit_);
    }
  };

  rx.on_packet = [this](const RxPacket& p) {
    if (on_delivery) on_delivery(id, p, p.end_cycle);
  };
}

void Endnode::enqueue(uint64_t packet_id) {
  queues_[model_->packet(packet_id).dst].push_back(packet_id);
  queued_++;
}

void Endnode::set_phy_up(bool up, uint64_t cycle) {
  if (!up) {
    if (state_ != kLinkDown) {
      state_ = kLinkDown;
      rx.up = false;
      rx.abort();
      in_packet_ = false;
      reply_owed_ = false;
    }
    retrain_req_ = false;
    return;
  }
  if (state_ == kLinkDown) begin_bring_up(cycle);
}

void Endnode::begin_bring_up(uint64_t cycle) {
  state_ = kLinkInit;
  rx.up = false;
  rx.abort();
  in_packet_ = false;
  heard_ = false;
  sent_reply_ = false;
  reply_owed_ = false;
  last_init_ = cycle - config_.init_resend;
}

void Endnode::hold_xoff(uint32_t prefix, int len) {
  prefix &= prefix_mask(len);
  for (auto& h : held_) {
    if (h.prefix == prefix && h.len == len) {
      h.held = true;
      h.owed = true;
      return;
    }
  }
  held_.push_back({prefix, len, true, true, 0});
}

void Endnode::release_xoff(uint32_t prefix, int len) {
  prefix &= prefix_mask(len);
  for (auto& h : held_) {
    if (h.prefix == prefix && h.len == len) {
      h.held = false;
      h.owed = true;
    }
  }
}

void Endnode::reset_link() {
  session_ = false;
  state_ = kLinkDown;
  rx.up = false;
  rx.abort();
  in_packet_ = false;
  reply_owed_ = false;
}

// The link resumes only when both resume flags are 1: ours says the link has
// been up since our last reset, the partner's comes from its last INIT.
void Endnode::come_up(uint64_t cycle) {
  bool resume = session_ && partner_resume_;
  state_ = kLinkUp;
  rx.up = true;
  session_ = true;
  if (resume)
    resume_session(cycle);
  else
    restart_session(cycle);
}

void Endnode::restart_session(uint64_t cycle) {
  count.restarts++;
  for (const auto& e : unacked_) model_->excuse(e.id, cycle);
  unacked_.clear();
  next_send_ = 0;
  replay_words_ = 0;
  tx_seq_ = 0;
  charge_ = 0;
  heard_limit_ = 0;
  in_packet_ = false;
  replays_without_progress_ = 0;
  charge_owed_ = false;
  xoff_.clear();
  rx.restart();
  received_ = 0;
  freed_ = 0;
  limit_ = 0;
  sent_limit_ = 0;
  credit_owed_ = true;
  up_cycle_ = cycle;
  last_progress_ = cycle;
  for (auto& h : held_) h.owed = true;
}

void Endnode::resume_session(uint64_t cycle) {
  count.resumes++;
  in_packet_ = false;
  next_send_ = 0;
  charge_owed_ = !unacked_.empty();
  credit_owed_ = true;
  rx.abort();
  rx.nak_wait = false;
  rx.nak_owed = false;
  up_cycle_ = cycle;
  last_progress_ = cycle;
}

void Endnode::retire(uint8_t next, uint64_t cycle) {
  int retired = 0;
  while (!unacked_.empty()) {
    int d = seq_diff(next, unacked_.front().seq);
    if (d == 0 || d > 128) break;
    replay_words_ -= 1 + unacked_.front().len;
    unacked_.pop_front();
    if (next_send_ > 0) next_send_--;
    retired++;
  }
  if (retired) {
    last_progress_ = cycle;
    replays_without_progress_ = 0;
  }
}

void Endnode::go_back(size_t index, uint64_t cycle, bool counted) {
  next_send_ = index;
  count.replays++;
  charge_owed_ = true;
  last_progress_ = cycle;
  if (!counted) return;
  if (++replays_without_progress_ >= config_.retrain_limit && config_.retrain_limit > 0) {
    if (!retrain_req_) count.retrain_requests++;
    retrain_req_ = true;
    replays_without_progress_ = 0;
  }
}

void Endnode::control(int type, uint64_t body, uint64_t cycle) {
  // BRING-UP
  // Until the link is up only INIT counts, and the first other link word after
  // our reply brings the link up and is then taken as usual.
  if (type == kInit) {
    if (state_ == kLinkUp) {
      if (body_reply(body)) return;
      begin_bring_up(cycle);
    }
    if (state_ != kLinkInit) return;
    if (!heard_) reply_owed_ = true;
    heard_ = true;
    partner_resume_ = body_resume(body);
    if (body_reply(body) && sent_reply_) come_up(cycle);
    return;
  }
  if (state_ == kLinkInit) {
    bool brings_up = type == kAck || type == kNak || type == kCredit || type == kXoff || type == kXon ||
                     type == kCharge;
    if (!brings_up || !sent_reply_) return;
    come_up(cycle);
  }
  if (state_ != kLinkUp) return;

  switch (type) {
    case kAck:
      retire(body_seq(body), cycle);
      if (body_credit_valid(body) && cred_diff(body_limit(body), heard_limit_) > 0) heard_limit_ = body_limit(body);
      return;

    case kNak: {
      count.naks_received++;
      uint8_t seq = body_seq(body);
      retire(seq, cycle);
      for (size_t i = 0; i < unacked_.size(); i++) {
        if (unacked_[i].seq == seq) {
          go_back(i, cycle, !body_busy(body));
          break;
        }
      }
      return;
    }

    case kCredit:
      if (cred_diff(body_limit(body), heard_limit_) > 0) heard_limit_ = body_limit(body);
      return;

    case kXoff: {
      count.xoff_received++;
      uint32_t prefix = body_prefix(body) & prefix_mask(body_prefix_len(body));
      int len = body_prefix_len(body);
      for (auto& e : xoff_) {
        if (e.prefix == prefix && e.len == len) {
          e.refreshed = cycle;
          return;
        }
      }
      xoff_.push_back({prefix, len, cycle});
      return;
    }

    case kXon: {
      count.xon_received++;
      uint32_t prefix = body_prefix(body) & prefix_mask(body_prefix_len(body));
      int len = body_prefix_len(body);
      for (size_t i = 0; i < xoff_.size(); i++) {
        if (xoff_[i].prefix == prefix && xoff_[i].len == len) {
          xoff_.erase(xoff_.begin() + i);
          break;
        }
      }
      return;
    }

    case kCharge:
      if (cred_diff(body_charge(body), received_) > 0) received_ = body_charge(body);
      return;

    default:
      return;
  }
}

bool Endnode::xoff_holds(uint32_t route, uint64_t cycle) {
  uint64_t age_limit = 3 * uint64_t(config_.refresh);
  for (size_t i = 0; i < xoff_.size();) {
    if (cycle - xoff_[i].refreshed > age_limit) {
      xoff_.erase(xoff_.begin() + i);
      continue;
    }
    if (prefix_match(route, xoff_[i].prefix, xoff_[i].len)) return true;
    i++;
  }
  return false;
}

uint16_t Endnode::advertised_limit(uint64_t cycle) {
  if (drain_period <= 0)
    freed_ = received_;
  else if (cycle % uint64_t(drain_period) == 0 && cred_diff(received_, freed_) > 0)
    freed_++;
  if (!freeze_credit) {
    uint16_t target = uint16_t(freed_ + config_.window);
    if (cred_diff(target, limit_) > 0) limit_ = target;
  }
  return limit_;
}

Word Endnode::packet_word() {
  const Packet& p = model_->packet(current_.id);
  Word w{0, false, true, false};
  if (position_ == 0) {
    w.data = make_header(p.route, p.len, p.fseq);
  } else if (position_ <= p.len) {
    w.data = payload_word(p.id, position_ - 1);
  } else {
    w = ctrl_word(kEnd, (uint64_t(current_.seq) << 36) | p.crc);
    in_packet_ = false;
  }
  position_++;
  return w;
}

bool Endnode::start_packet(Word& w, uint64_t cycle) {
  if (cycle - up_cycle_ < uint64_t(config_.settle)) return false;
  int room = cred_diff(heard_limit_, charge_);
  if (room < kMaxLen / kCellWords) {
    if (cycle - credit_wait_ >= uint64_t(config_.refresh)) {
      credit_wait_ = cycle;
      charge_owed_ = true;
    }
  } else {
    credit_wait_ = cycle;
  }

  // replay first
  if (next_send_ < unacked_.size()) {
    const TxEntry& e = unacked_[next_send_];
    if (room < e.cells) return false;
    current_ = e;
    next_send_++;
  } else {
    if (unacked_.size() >= 127) return false;
    int n = int(queues_.size());
    bool held = false;
    bool found = false;
    for (int i = 0; i < n && !found; i++) {
      int d = (next_dest_ + i) % n;
      if (queues_[d].empty()) continue;
      const Packet& p = model_->packet(queues_[d].front());
      if (xoff_holds(p.route, cycle)) {
        held = true;
        continue;
      }
      int cells = cells_of(p.len);
      if (room < cells || replay_words_ + 1 + p.len > kReplayWords) continue;
      current_ = TxEntry{p.id, tx_seq_++, p.len, cells};
      queues_[d].pop_front();
      queued_--;
      next_dest_ = (d + 1) % n;
      if (unacked_.empty()) last_progress_ = cycle;
      unacked_.push_back(current_);
      next_send_ = unacked_.size();
      replay_words_ += 1 + p.len;
      count.packets++;
      model_->sent(p.id, id, cycle);
      found = true;
    }
    if (held) count.xoff_held_cycles++;
    if (!found) return false;
  }

  w = ctrl_word(kStart, start_body(current_.seq, charge_));
  charge_ = uint16_t(charge_ + current_.cells);
  count.starts++;
  in_packet_ = true;
  position_ = 0;
  return true;
}

Word Endnode::transmit(uint64_t cycle) {
  if (state_ == kLinkDown) return Word{};

  // LINK INIT
  // The first INIT heard is answered at once, the rest follow the resend timer.
  if (state_ == kLinkInit) {
    if (reply_owed_ || cycle - last_init_ >= uint64_t(config_.init_resend)) {
      reply_owed_ = false;
      last_init_ = cycle;
      sent_reply_ |= heard_;
      return ctrl_word(kInit, init_body(session_, heard_));
    }
    return idle_word();
  }

  // TIMERS
  if (rx.nak_wait && !rx.nak_owed && cycle - last_nak_ > uint64_t(config_.ack_timeout)) rx.nak_owed = true;
  if (!unacked_.empty() && cycle - last_progress_ > uint64_t(config_.ack_timeout)) {
    count.ack_timeouts++;
    go_back(0, cycle, true);
  }
  uint16_t limit = advertised_limit(cycle);

  // CONTROL WORDS
  if (!scripted_.empty()) {
    Word w = scripted_.front();
    scripted_.pop_front();
    return w;
  }
  if (rx.nak_owed && cycle - last_nak_ >= kCtrlMinGap) {
    rx.nak_owed = false;
    rx.ack_owed = false;
    last_nak_ = cycle;
    count.naks_sent++;
    return ctrl_word(kNak, ack_body(rx.expected, false, 0));
  }
  bool credit_allowed = cycle - last_credit_ >= kCtrlMinGap;
  bool credit_due = credit_owed_ || limit != sent_limit_ || cycle - last_credit_ >= uint64_t(config_.refresh);
  if (rx.ack_owed && !hold_acks && cycle - last_ack_ >= kCtrlMinGap) {
    rx.ack_owed = false;
    last_ack_ = cycle;
    count.acks_sent++;
    if (credit_allowed && credit_due) {
      last_credit_ = cycle;
      sent_limit_ = limit;
      credit_owed_ = false;
      return ctrl_word(kAck, ack_body(rx.expected, true, limit));
    }
    return ctrl_word(kAck, ack_body(rx.expected, false, 0));
  }
  if (credit_allowed && credit_due) {
    last_credit_ = cycle;
    sent_limit_ = limit;
    credit_owed_ = false;
    count.credits_sent++;
    return ctrl_word(kCredit, limit);
  }
  for (size_t i = 0; i < held_.size(); i++) {
    HeldPrefix& h = held_[i];
    if (!h.owed && !(h.held && cycle - h.sent >= uint64_t(config_.refresh))) continue;
    Word w = ctrl_word(h.held ? kXoff : kXon, xoff_body(h.prefix, h.len));
    if (h.held) {
      h.owed = false;
      h.sent = cycle;
    } else {
      held_.erase(held_.begin() + long(i));
    }
    return w;
  }
  if (charge_owed_ && !in_packet_) {
    charge_owed_ = false;
    count.charges_sent++;
    return ctrl_word(kCharge, charge_body(charge_));
  }

  // PACKET DATA
  if (in_packet_) return packet_word();
  Word w;
  if (start_packet(w, cycle)) return w;
  return idle_word();
}

void Endnode::receive(const Word& w, uint64_t cycle) {
  if (state_ == kLinkDown) return;
  rx.receive(w, cycle);
}

// PORT MONITOR

namespace {

constexpr uint64_t kDecodeSlack = 5;

uint64_t bits(int high, int low) { return ((uint64_t(1) << (high + 1)) - 1) & ~((uint64_t(1) << low) - 1); }

uint64_t used_body_bits(int type) {
  switch (type) {
    case kStart:
      return bits(43, 20);
    case kEnd:
      return bits(43, 36) | bits(31, 0);
    case kEndNull:
      return bits(43, 36);
    case kAck:
      return bits(43, 36) | bits(16, 0);
    case kNak:
      return bits(43, 36) | bits(17, 17);
    case kCredit:
      return bits(15, 0);
    case kXoff:
    case kXon:
      return bits(33, 0);
    case kInit:
      return bits(1, 0);
    case kCharge:
      return bits(35, 20);
    default:
      return 0;
  }
}

}  // namespace

PortMonitor::PortMonitor() {
  rx.on_header = [this](const RxPacket& p) {
    int cells = cells_of(header_len(p.header));
    received_ = uint16_t(p.charge + cells);
    if (limit_valid_ && cred_diff(received_, sent_limit_) > 0 && on_violation)
      on_violation("a START charge passes the limit the switch advertised", p.header_cycle);
  };

  rx.on_control = [this](int type, uint64_t body, uint64_t cycle) { link_control(type, body, cycle); };
}

// The port's link state is mirrored from the words at its pins by the
// bring-up rules, with its reply and resume flags checked on the way out.
void PortMonitor::link_control(int type, uint64_t body, uint64_t cycle) {
  if (type == kInit) {
    if (up_) {
      if (body_reply(body)) return;
      up_ = false;
      rx.up = false;
      rx.abort();
      sent_reply_ = false;
      down_at_ = cycle;
      tx_state_ = 0;
    }
    if (!heard_) heard_at_ = cycle;
    heard_ = true;
    partner_resume_ = body_resume(body);
    if (body_reply(body) && sent_reply_) come_up(cycle);
    return;
  }
  if (!up_) {
    bool brings_up = type == kAck || type == kNak || type == kCredit || type == kXoff || type == kXon ||
                     type == kCharge;
    if (!brings_up || !sent_reply_) return;
    come_up(cycle);
  }

  switch (type) {
    case kCharge:
      if (cred_diff(body_charge(body), received_) > 0) received_ = body_charge(body);
      return;
    case kXoff: {
      int len = body_prefix_len(body);
      uint32_t prefix = body_prefix(body) & prefix_mask(len);
      for (auto& e : xoff_) {
        if (e.prefix == prefix && e.len == len) {
          e.refreshed = cycle;
          return;
        }
      }
      xoff_.push_back({prefix, len, cycle, cycle});
      return;
    }
    case kXon:
      for (size_t i = 0; i < xoff_.size(); i++) {
        if (xoff_[i].prefix == (body_prefix(body) & prefix_mask(body_prefix_len(body))) &&
            xoff_[i].len == body_prefix_len(body)) {
          xoff_.erase(xoff_.begin() + i);
          break;
        }
      }
      return;
    default:
      return;
  }
}

void PortMonitor::come_up(uint64_t cycle) {
  bool resume = been_up_ && partner_resume_;
  up_ = true;
  been_up_ = true;
  rx.up = true;
  rx.abort();

  // Up with resume the receiver waits for the START with sequence E, so
  // discarding ends and no NAK is owed.
  if (resume) {
    rx.nak_wait = false;
    rx.nak_owed = false;
    return;
  }
  restarts++;
  rx.restart();
  received_ = 0;
  sent_limit_ = 0;
  limit_valid_ = false;
  next_new_seq_ = 0;
  xoff_.clear();
  if (on_restart) on_restart(cycle);
}

void PortMonitor::link_down(bool reset, uint64_t cycle) {
  up_ = false;
  if (cycle > down_at_) down_at_ = cycle;
  if (reset) been_up_ = false;
  heard_ = false;
  sent_reply_ = false;
  rx.up = false;
  rx.abort();
  tx_state_ = 0;
}

// The word that a reset finds in the output flop still goes out, so framing
// restarts when the hold changes and is not checked while it lasts.
void PortMonitor::hold(bool on) {
  if (on != held_) tx_state_ = 0;
  held_ = on;
}

void PortMonitor::observe_rx(const Word& w, uint64_t cycle) {
  if (held_) return;
  uint8_t before = rx.expected;
  rx.receive(w, cycle);
  if (rx.expected != before) {
    accepted_at_[before] = cycle;
    accepted_id_[before] = rx.last_id;
  }
}

void PortMonitor::observe_tx(const Word& w, uint64_t cycle) {
  if (!w.valid) return;

  // BRING-UP
  // The receiver decode and the output flop take four cycles, so words sent that
  // soon after the port left the up state were already on their way out.
  bool settled = cycle > down_at_ + kDecodeSlack;
  if (!up_ && !held_) {
    int type = w.ctrl ? ctrl_type(w.data) : -1;
    if (type == kInit && ctrl_crc_ok(w.data)) {
      uint64_t body = ctrl_body(w.data);
      if (body_reply(body) && !heard_ && on_violation)
        on_violation("INIT with reply 1 before the partner's INIT was heard", cycle);
      if (!body_reply(body) && heard_ && cycle > heard_at_ + kDecodeSlack && on_violation)
        on_violation("INIT with reply 0 after the partner's INIT was heard", cycle);
      if (body_resume(body) != been_up_ && settled && on_violation)
        on_violation("INIT resume flag differs from whether the link has been up since the port's reset", cycle);
      if (body_reply(body)) sent_reply_ = true;
      return;
    }
    if (type != kIdle && settled && on_violation) {
      char text[96];
      snprintf(text, sizeof text, "the switch sent %s before its link was up", type < 0 ? "a data word" : cw_name(type));
      on_violation(text, cycle);
    }
    if (type != kIdle && !settled) return;
  }

  // FRAMING
  bool framing = on_violation && !held_;
  if (!w.ctrl) {
    if (tx_state_ == 0) {
      if (framing) on_violation("the switch sent a data word outside a packet", cycle);
    } else if (tx_state_ == 1) {
      tx_header_ = w.data;
      tx_length_ = header_len(w.data);
      if (!header_crc_ok(w.data) && on_violation) on_violation("the switch sent a header with a bad CRC-16", cycle);
      tx_state_ = 2;
    } else if (tx_state_ == 2) {
      tx_payload_words++;
      tx_words_ = 1;
      tx_state_ = 3;
      if (tx_replay_) return;
      uint32_t route = header_route(tx_header_);
      // The port may clear an Xoff at the third refresh tick after its last XOFF,
      // which can come just over two refresh periods after it.
      for (size_t i = 0; i < xoff_.size();) {
        if (cycle - xoff_[i].refreshed > 2 * uint64_t(refresh)) {
          xoff_.erase(xoff_.begin() + i);
          continue;
        }
        if (tx_taken_ > xoff_[i].heard + uint64_t(xoff_slack) && prefix_match(route, xoff_[i].prefix, xoff_[i].len) &&
            on_violation)
          on_violation("a packet matching an active Xoff prefix left the port", cycle);
        i++;
      }
      if (on_tx_packet) on_tx_packet(payload_id(w.data), tx_header_, cycle);
    } else if (tx_state_ == 3) {
      tx_payload_words++;
      if (++tx_words_ > tx_length_ && framing)
        on_violation("the switch sent more payload words than the packet's length", cycle);
    }
    return;
  }

  if (!ctrl_crc_ok(w.data)) {
    if (on_violation) on_violation("the switch sent a control word with a bad CRC-16", cycle);
    return;
  }
  uint64_t body = ctrl_body(w.data);
  if ((body & ~used_body_bits(ctrl_type(w.data))) && on_violation) {
    char text[96];
    snprintf(text, sizeof text, "the switch sent %s with unused body bits set (%016llx)", cw_name(ctrl_type(w.data)),
             (unsigned long long)w.data);
    on_violation(text, cycle);
  }
  switch (ctrl_type(w.data)) {
    case kStart: {
      if (tx_state_ != 0 && framing) on_violation("the switch sent START inside a packet", cycle);
      uint8_t seq = body_seq(body);
      int d = seq_diff(seq, next_new_seq_);
      tx_replay_ = d >= 128;
      if (tx_replay_) {
        tx_replayed_starts++;
        replay_since_new_ = true;
      } else {
        if (d != 0 && on_violation) on_violation("the switch skipped a link sequence number", cycle);
        next_new_seq_ = uint8_t(seq + 1);
        // The transmitter finishes its packet before a replay and may already hold the
        // next header, so after a replay that header counts as taken when the last
        // new packet ended.
        tx_taken_ = replay_since_new_ ? new_end_ : cycle;
        replay_since_new_ = false;
      }
      tx_state_ = 1;
      return;
    }

    case kEnd:
    case kEndNull:
      // A packet that fails while its payload is read may end early, with END_NULL.
      if (tx_state_ == 0 && framing)
        on_violation(ctrl_type(w.data) == kEnd ? "the switch sent END outside a packet"
                                               : "the switch sent END_NULL outside a packet",
                     cycle);
      if (ctrl_type(w.data) == kEnd && tx_state_ != 0 && (tx_state_ < 3 || tx_words_ < tx_length_) && framing)
        on_violation("the switch sent END before the packet's last payload word", cycle);
      tx_ends++;
      if (!tx_replay_) new_end_ = cycle;
      if (ctrl_type(w.data) == kEndNull && !tx_replay_ && tx_state_ != 0) next_new_seq_--;
      tx_state_ = 0;
      return;

    case kAck:
      if (ack_seen_ && cycle - last_ack_ < kCtrlMinGap && on_violation)
        on_violation("two ACKs less than 16 cycles apart", cycle);
      ack_seen_ = true;
      last_ack_ = cycle;
      if (!body_credit_valid(body)) return;
      [[fallthrough]];

    case kCredit: {
      uint16_t limit = body_limit(body);
      if (credit_seen_ && cycle - last_credit_ < kCtrlMinGap && on_violation)
        on_violation("two credit limits less than 16 cycles apart", cycle);
      credit_seen_ = true;
      last_credit_ = cycle;
      if (limit_valid_ && cred_diff(limit, sent_limit_) < 0 && on_violation)
        on_violation("the advertised credit limit decreased", cycle);
      if (cred_diff(limit, received_) > window && on_violation)
        on_violation("the advertised limit passes the cells received plus the credit window", cycle);
      sent_limit_ = limit;
      limit_valid_ = true;
      return;
    }

    case kNak: {
      tx_naks++;
      // The receiver takes a few cycles to decode an END, so only a NAK well after the acceptance counts.
      uint8_t seq = body_seq(body);
      int behind = seq_diff(rx.expected, seq);
      if (!body_busy(body) && behind >= 1 && behind < 128 && cycle - accepted_at_[seq] > 8 && on_violation)
        on_violation("the switch NAKed a packet that arrived intact and within credit", cycle);

      // A NAK at or behind the packets taken here means the input queues refused
      // them after a good header, so they are given back and the receiver now
      // discards until the replay. A NAK that left within four cycles of the
      // open packet's START was owed before it, because a refusal needs the
      // header decoded and looked up, at least seven cycles after the START.
      // Without a listener the replay is skipped as a duplicate, which leaves
      // the first copy as the arrival.
      bool refused_open = behind == 0 && rx.inside() && cycle > rx.opened() + 4;
      if (on_refused && ((behind >= 1 && behind < 128) || refused_open)) {
        for (uint8_t s = seq; s != rx.expected; s++)
          if (on_refused) on_refused(accepted_id_[s], cycle);
        rx.expected = seq;
        rx.abort();
        rx.nak_wait = true;
      }
      return;
    }

    case kXoff:
      tx_xoff++;
      return;

    case kXon:
      tx_xon++;
      return;

    default:
      return;
  }
}

}  // namespace pc
