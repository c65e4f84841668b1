#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <deque>
#include <map>
#include <random>

#include "link.h"
#include "model.h"
#include "proto.h"

using namespace pc;

namespace {

// CRC REFERENCES
// Bit-serial forms written straight from the polynomials, to check the
// table-driven ones and the standard check values.
uint16_t crc16_serial(const uint8_t* bytes, int n) {
  uint16_t crc = 0xFFFF;
  for (int i = 0; i < n; i++) {
    crc ^= uint16_t(bytes[i] << 8);
    for (int b = 0; b < 8; b++) crc = (crc & 0x8000) ? uint16_t((crc << 1) ^ 0x1021) : uint16_t(crc << 1);
  }
  return crc;
}

uint32_t crc32_serial(const uint8_t* bytes, int n) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < n; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) crc = (crc & 1) ? (crc >> 1) ^ 0xEDB88320u : (crc >> 1);
  }
  return crc ^ 0xFFFFFFFFu;
}

void test_crc(Checks& checks) {
  const uint8_t text[] = "123456789";
  checks.check(crc16_serial(text, 9) == 0x29B1, "CRC-16 check value 0x29B1");
  checks.check(crc32_serial(text, 9) == 0xCBF43926u, "CRC-32 check value 0xCBF43926");

  std::mt19937_64 rng(1);
  bool crc16_same = true;
  bool crc32_same = true;
  for (int i = 0; i < 1000; i++) {
    uint64_t v = rng() & 0xFFFFFFFFFFFFull;
    uint8_t bytes[8];
    for (int b = 0; b < 6; b++) bytes[b] = uint8_t(v >> (8 * (5 - b)));
    crc16_same &= crc16_48(v) == crc16_serial(bytes, 6);

    uint64_t words[3] = {rng(), rng(), rng()};
    uint8_t stream[24];
    uint32_t state = 0xFFFFFFFFu;
    for (int w = 0; w < 3; w++) {
      for (int b = 0; b < 8; b++) stream[8 * w + b] = uint8_t(words[w] >> (8 * b));
      state = crc32_update(state, words[w]);
    }
    crc32_same &= crc32_final(state) == crc32_serial(stream, 24);
  }
  checks.check(crc16_same, "CRC-16 over header bits [47:0], most significant byte first");
  checks.check(crc32_same, "CRC-32 over payload words, byte [7:0] first");

  uint64_t header = make_header(0x12345678 & 0x3FFFFFFF, 17, 0xABC);
  checks.check(header_crc_ok(header) && header_len(header) == 17 && header_fseq(header) == 0xABC &&
                   header_route(header) == (0x12345678u & 0x3FFFFFFFu),
               "header fields round trip");
  checks.check(!header_crc_ok(header ^ (1ull << 20)), "a flipped header bit fails its CRC-16");
  uint64_t cw = make_ctrl(kStart, start_body(200, 0xBEEF));
  checks.check(ctrl_crc_ok(cw) && ctrl_type(cw) == kStart && body_seq(ctrl_body(cw)) == 200 &&
                   body_charge(ctrl_body(cw)) == 0xBEEF,
               "START body round trip");
  uint32_t crc = 0xFFFFFFFFu;
  for (uint64_t word : {0x0706050403020100ull, 0x0F0E0D0C0B0A0908ull, 0x1716151413121110ull})
    crc = crc32_update(crc, word);
  checks.check(make_ctrl(kIdle, 0) == 0xF1EF000000000000ull && make_ctrl(kInit, init_body(false, false)) == 0x3F4B900000000000ull &&
                   make_ctrl(kStart, start_body(5, 0x123)) == 0xCD33105012300000ull &&
                   make_header(5 | (2 << 3) | (7 << 6), 3, 0xABC) == 0x046FABC0C00001D5ull &&
                   make_header(2 | (7 << 3), 3, 0xABC) == 0x3B9FABC0C000003Aull &&
                   make_ctrl(kEnd, (5ull << 36) | crc32_final(crc)) == 0x26EB20508295A696ull,
               "reference words of the interface specification");
  checks.check(prefix_match(0x1D5, 0x15, 2) && !prefix_match(0x1D5, 0x15, 3) && prefix_match(0x1D5, 0x1D5, 3),
               "prefix match by turns");
}

// REFERENCE MODEL
// A made-up switch 0 with inputs 0 and 1, the model fed by hand.
int one_switch_route(int src, int dst, Hop* path, uint32_t* route) {
  path[0] = Hop{0, src, dst};
  *route = uint32_t(dst);
  return 1;
}

RxPacket rx_of(const Packet& k, int hop) {
  RxPacket p;
  p.header = make_header(k.route >> (kTurnBits * hop), k.len, k.fseq);
  for (int i = 0; i < k.len; i++) p.payload.push_back(payload_word(k.id, i));
  return p;
}

uint64_t mismatches_of(const std::function<void(Model&)>& steps) {
  Model model(8, 1, one_switch_route);
  model.max_messages = 0;
  steps(model);
  return model.mismatches;
}

void pass_through(Model& m, uint64_t id, uint64_t cycle) {
  const Packet& k = m.packet(id);
  m.sent(id, k.src, cycle);
  m.arrive(0, k.src, rx_of(k, 0), cycle + 1);
}

void leave(Model& m, uint64_t id, uint64_t cycle) {
  const Packet& k = m.packet(id);
  m.depart(0, k.dst, rx_of(k, 1), cycle);
  m.deliver(k.dst, rx_of(k, 1), cycle);
}

void test_model(Checks& checks) {
  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 uint64_t b = m.create(0, 3, 9, 0);
                 uint64_t c = m.create(1, 3, 1, 0);
                 pass_through(m, a, 1);
                 pass_through(m, b, 2);
                 pass_through(m, c, 3);
                 leave(m, c, 10);
                 leave(m, a, 11);
                 leave(m, b, 12);
                 m.finish(20);
               }) == 0,
               "model: in-order delivery across two inputs is clean");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 uint64_t b = m.create(2, 3, 4, 0);
                 uint64_t c = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 pass_through(m, b, 2);
                 pass_through(m, c, 3);
                 leave(m, c, 10);
                 leave(m, a, 11);
                 leave(m, b, 12);
                 m.finish(20);
               }) >= 2,
               "model: an overtake in one detection queue and in one flow is flagged");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 leave(m, a, 10);
                 m.deliver(3, rx_of(m.packet(a), 1), 11);
                 m.finish(20);
               }) == 1,
               "model: a duplicate delivery is flagged");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 m.finish(20);
               }) == 1,
               "model: a lost packet is flagged at the end");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 uint64_t b = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 pass_through(m, b, 2);
                 m.excuse_port(0, 3, 5);
                 leave(m, b, 10);
                 m.finish(20);
               }) == 0,
               "model: a packet excused by a port reset may be lost");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 const Packet& k = m.packet(a);
                 m.depart(0, 5, rx_of(k, 1), 10);
                 m.deliver(3, rx_of(k, 0), 10);
                 m.finish(20);
               }) == 2,
               "model: a wrong output and an unconsumed route are flagged");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 6, 0);
                 pass_through(m, a, 1);
                 RxPacket p = rx_of(m.packet(a), 1);
                 p.payload[4] ^= 1;
                 m.depart(0, 3, p, 10);
                 m.finish(20);
               }) >= 2,
               "model: a changed payload word is flagged");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 6, 0);
                 pass_through(m, a, 1);
                 m.reset_switch(0, 5);
                 leave(m, a, 8);
                 uint64_t b = m.create(0, 3, 6, 0);
                 pass_through(m, b, 600);
                 m.reset_switch(0, 601);
                 leave(m, b, 1000);
                 m.finish(1100);
               }) == 1,
               "model: after a chip reset only words already on the wire may still leave");

  auto leave_after_reset = [](uint64_t after) {
    return mismatches_of([after](Model& m) {
      uint64_t a = m.create(0, 3, 6, 0);
      pass_through(m, a, 1);
      m.reset_switch(0, 10);
      leave(m, a, 10 + after);
      m.finish(1000);
    });
  };
  checks.check(leave_after_reset(16) == 0 && leave_after_reset(17) == 1,
               "model: a packet held at a chip reset may leave 16 cycles after it, the 14-cycle PHY bound with two "
               "cycles, and not later");

  checks.check(mismatches_of([](Model& m) {
                 uint64_t a = m.create(0, 3, 4, 0);
                 pass_through(m, a, 1);
                 m.take_back(0, a);
                 pass_through(m, a, 40);
                 leave(m, a, 50);
                 m.finish(60);
               }) == 0,
               "model: an arrival taken back after a refusal may arrive again");

  Cam cam;
  cam.entry[0] = {true, 0x5, 1};
  cam.entry[2] = {true, 0x1D, 2};
  checks.check(cam.lookup(0x1DD) == 2 && cam.lookup(0x0D) == 0 && cam.lookup(0x6) == -1,
               "model: CAM lookup takes the longest matching prefix");
}


// QUEUE MODEL
// Synthetic monitor streams for one switch, each one clean or breaking one rule.
struct Stream {
  Model m{8, 1, one_switch_route};

  Stream() {
    m.max_messages = getenv("STREAM_DEBUG") ? 20 : 0;
    SwitchConfig c;
    c.iso_en = true;
    m.now = 1;
    m.obs_config(0, c);
  }
  Stream& at(uint64_t cycle) {
    m.now = cycle;
    return *this;
  }
  std::map<int, std::deque<std::pair<uint32_t, int>>> heads;  // per input and queue

  void commit(int in, int queue, uint32_t route, int len, int before = 0, int fseq = 1) {
    heads[in * 16 + queue].push_back({route, len});
    m.header_seen(0, in, make_header(route, len, fseq), m.now - 4);
    m.obs_commit(0, in, queue, route, fseq, len, before);
  }
  void grant(int in, int queue, int out, int out_queue, int cells) {
    auto& fifo = heads[in * 16 + queue];
    std::pair<uint32_t, int> head = fifo.empty() ? std::make_pair(uint32_t(out), 1) : fifo.front();
    if (!fifo.empty()) fifo.pop_front();
    m.obs_grant(0, in, queue, false, int(head.first & 7), head.first >> kTurnBits, head.second);
    m.obs_room(0, out, false, out_queue, in, cells);
  }
  void entry(int port, int side, int k, bool set, uint32_t prefix, int len, bool blocked, bool xoff, int extra = 0) {
    m.obs_entry(0, port, side, k, set, prefix, len, blocked, xoff, 0, false, extra);
  }
  void link_in(int port, int type, uint64_t body) { m.link_rx(0, port, ctrl_word(type, body)); }
  void link_out(int port, int type, uint64_t body) { m.link_tx(0, port, ctrl_word(type, body)); }
  void header_out(int port, int len) { m.link_tx(0, port, Word{make_header(0, len, 0), false, true, false}); }
  uint64_t mismatches() const { return m.mismatches; }
};

// Input 0 fills DQ[5] past IN_XOFF, which allocates SAQ 0 for prefix 5. The
// next packet for output 5 goes to the SAQ and leaves after the DQ packet.
void detection_flow(Stream& s, bool unblock = true) {
  s.at(10).commit(0, 5, 0x5, 32, 14);
  s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
  s.at(15).commit(0, 8, 0x2D, 4);
  s.at(20).grant(0, 5, 5, 0, 8);
  if (unblock) s.at(22).m.obs_flag(0, 0, kSideIn, 0, kFlagBlocked, 0);
}

void internal_entry(Stream& s);

void test_queue_model(Checks& checks) {
  {
    Stream s;
    detection_flow(s);
    s.at(25).grant(0, 8, 5, 0, 1);
    s.at(40).m.obs_room(0, 5, true, 0, 0, 8);
    s.at(41).m.obs_room(0, 5, true, 0, 0, 1);
    s.at(50).entry(0, kSideIn, 0, false, 0x5, 1, false, false);
    checks.check(s.mismatches() == 0, "queue model: detection, marker, SAQ grant and release are clean");
  }
  {
    Stream s;
    detection_flow(s);
    s.at(24).commit(0, 5, 0x2D, 4);
    checks.check(s.mismatches() == 1, "queue model: a packet that skips its longest CAM match is flagged");
  }
  {
    Stream s;
    s.at(10).commit(0, 6, 0x6, 4, 0);
    s.at(14).entry(0, kSideIn, 0, true, 0x6, 1, true, false);
    checks.check(s.mismatches() == 1, "queue model: a detection entry without a DQ at IN_XOFF is flagged");
  }
  {
    Stream s, t;
    s.at(10).commit(0, 2, 0x2, 4);
    s.at(12).entry(0, kSideIn, 1, true, 0x1A, 2, true, true);
    t.at(10).commit(0, 2, 0x2, 4);
    t.at(11).m.obs_notify(0, kBroadcast, false, 0x1A, 2, 0);
    t.at(12).entry(0, kSideIn, 1, true, 0x1A, 2, true, true);
    checks.check(s.mismatches() == 1 && t.mismatches() == 0,
                 "queue model: an internal allocation needs an internal XOFF naming its input");
  }
  {
    Stream s;
    s.at(10).commit(0, 5, 0x5, 32, 14);
    s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 230);
    checks.check(s.mismatches() == 1, "queue model: an allocation without its 40-cell reserve is flagged");
  }
  {
    Stream s, t;
    s.at(10).commit(0, 5, 0x5, 32, 14);
    s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
    s.at(15).commit(0, 8, 0x2D, 4);
    s.at(18).grant(0, 8, 5, 0, 1);
    t.at(10).commit(0, 5, 0x5, 32, 14);
    t.at(14).entry(0, kSideIn, 0, true, 0x5, 1, false, false, 16);
    checks.check(s.mismatches() == 2 && t.mismatches() == 1,
                 "queue model: a SAQ granted ahead of its marker, or starting unblocked, is flagged");
  }
  {
    Stream s;
    detection_flow(s);
    s.at(30).commit(0, 8, 0x2D, 32, 36);
    s.at(31).m.obs_flag(0, 0, kSideIn, 0, kFlagCells, 41);
    s.at(31).m.obs_flag(0, 3, kSideOut, 1, kFlagCells, 17);
    checks.check(s.mismatches() == 3, "queue model: input SAQ past 40 cells and output SAQ past 16 are flagged");
  }
  {
    Stream s, t;
    s.at(4).commit(0, 3, 0x13, 4);
    s.at(3).link_in(3, kXoff, xoff_body(0x2, 1));
    s.at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    s.at(12).grant(0, 3, 3, 0, 1);
    t.at(10).commit(0, 3, 0x13, 4);
    t.at(11).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    checks.check(s.mismatches() == 1 && t.mismatches() == 1,
                 "queue model: a grant past the output CAM match and an output entry without a link XOFF are flagged");
  }
  {
    // A link XOFF on the pins in cycle 5 sets the output entry at the end of cycle 9,
    // so the entry shows in 10 at the earliest. An XON decoded before the decision
    // leaves no XOFF to allocate from.
    Stream s, t, u;
    for (Stream* x : {&s, &t, &u}) {
      x->at(4).commit(0, 3, 0x13, 4);
      x->at(5).link_in(3, kXoff, xoff_body(0x2, 1));
    }
    s.at(10).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    t.at(9).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    u.at(6).link_in(3, kXon, xoff_body(0x2, 1));
    u.at(11).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1 && u.mismatches() == 1,
                 "queue model: an output entry shows five cycles after its link XOFF on the pins, not sooner, and "
                 "not after a decoded XON");
  }
  {
    Stream s;
    for (int i = 0; i < 9; i++) {
      s.at(10 + 2 * i).commit(i % 8, 3, 0x3, 32);
      s.at(11 + 2 * i).grant(i % 8, 3, 3, 0, 8);
    }
    checks.check(s.mismatches() == 1, "queue model: a grant past the normal queue allowance is flagged");
  }
  {
    Stream s, t, u;
    detection_flow(s);
    s.at(30).entry(0, kSideIn, 0, false, 0x5, 1, false, true);
    detection_flow(t);
    t.at(21).link_out(0, kXoff, xoff_body(0x5, 1));
    t.at(25).grant(0, 8, 5, 0, 1);
    t.at(30).entry(0, kSideIn, 0, false, 0x5, 1, false, false);
    t.at(60).m.tick();
    detection_flow(u);
    u.at(21).link_out(0, kXoff, xoff_body(0x5, 1));
    u.at(25).grant(0, 8, 5, 0, 1);
    u.at(30).entry(0, kSideIn, 0, false, 0x5, 1, false, false);
    u.at(32).link_out(0, kXon, xoff_body(0x5, 1));
    u.at(60).m.tick();
    checks.check(s.mismatches() == 2 && t.mismatches() == 1 && u.mismatches() == 0,
                 "queue model: input release with a packet, in Xoff or before its XON is flagged");

    Stream v, w;
    for (Stream* x : {&v, &w}) {
      detection_flow(*x);
      x->at(21).link_out(0, kXoff, xoff_body(0x5, 1));
      x->at(25).grant(0, 8, 5, 0, 1);
      x->at(30).entry(0, kSideIn, 0, false, 0x5, 1, false, false);
    }
    v.at(35).m.tick();
    v.at(35).link_out(0, kXon, xoff_body(0x5, 1));
    w.at(36).m.tick();
    w.at(36).link_out(0, kXon, xoff_body(0x5, 1));
    checks.check(v.mismatches() == 0 && w.mismatches() == 1,
                 "queue model: an input SAQ's XON may follow the release by five cycles, and not six");
  }
  {
    Stream s, t;
    for (Stream* x : {&s, &t}) x->at(10).commit(0, 3, 0x13, 4);
    s.at(20).commit(0, 3, 0x13, 4, 0, 2);
    t.at(20).m.header_seen(0, 0, make_header(0x13, 4, 2), 15);
    t.at(20).m.obs_commit(0, 0, 3, 0x13, 2, 4, 0);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: a commit four cycles after its header on the pins is taken, one five cycles after is "
                 "flagged");
  }
  {
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x13, 32);
      x->at(3).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
      x->at(10).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
      x->at(12).grant(0, 3, 3, 1, 8);
      x->at(13).m.obs_flag(0, 3, kSideOut, 0, kFlagCells, 8);
      x->at(30).m.obs_room(0, 3, true, 1, 0, 8);
      x->at(31).m.obs_flag(0, 3, kSideOut, 0, kFlagCells, 0);
    }
    s.at(9).link_in(3, kXon, xoff_body(0x2, 1));
    t.at(9).link_in(3, kXon, xoff_body(0x2, 1));
    t.at(35).m.obs_notify(0, 3, true, 0x13, 2, 0);
    s.at(40).entry(3, kSideOut, 0, false, 0x2, 1, false, false);
    t.at(40).entry(3, kSideOut, 0, false, 0x2, 1, false, false);
    checks.check(s.mismatches() == 2 && t.mismatches() == 1,
                 "queue model: an output SAQ released before its internal XON is flagged, and so is an Xoff flag "
                 "cleared without an XON");
  }
  {
    Stream s, t;
    s.at(5).link_out(2, kCredit, 40);
    s.at(25).link_out(2, kCredit, 30);
    t.at(5).link_in(2, kCredit, 10);
    t.at(8).link_out(2, kStart, start_body(0, 8));
    t.at(9).header_out(2, 8);
    t.at(20).link_out(2, kStart, start_body(1, 10));
    t.at(21).header_out(2, 1);
    checks.check(s.mismatches() == 1 && t.mismatches() == 1,
                 "queue model: a falling credit limit and a START past the partner's limit are flagged");
  }
  {
    uint64_t lost = 0;
    auto drop = [&lost](bool fenced) {
      Stream s;
      uint64_t a = s.m.create(0, 3, 4, 0);
      s.m.sent(a, 0, 0);
      s.at(3).m.arrive(0, 0, rx_of(s.m.packet(a), 0), 3);
      s.at(5).commit(0, 3, 0x3, 4, 0, s.m.packet(a).fseq);
      if (fenced) {
        SwitchConfig c;
        c.iso_en = true;
        c.port_fence = 1u << 3;
        s.at(6).m.obs_config(0, c);
      }
      s.at(700).m.obs_drop(0, 0, kSideIn, 3, 0x3, s.m.packet(a).fseq);
      s.m.finish(800);
      lost += s.m.lost;
      return s.mismatches();
    };
    uint64_t plain = drop(false);
    uint64_t fenced = drop(true);
    checks.check(plain == 1 && fenced == 0 && lost == 0,
                 "queue model: dropping an intact packet is flagged unless its output is fenced, and the drop is "
                 "written off");
  }
  {
    // The fence is set at 6 and cleared at 700. The input queues see both a cycle
    // late and drop for the reason of the cycle before, so 8 to 701 are fenced drops.
    auto drop_at = [](uint64_t at) {
      Stream s;
      uint64_t a = s.m.create(0, 3, 4, 0);
      s.m.sent(a, 0, 0);
      s.at(3).m.arrive(0, 0, rx_of(s.m.packet(a), 0), 3);
      s.at(5).commit(0, 3, 0x3, 4, 0, s.m.packet(a).fseq);
      SwitchConfig c;
      c.iso_en = true;
      c.port_fence = 1u << 3;
      s.at(6).m.obs_config(0, c);
      if (at < 700) s.at(at).m.obs_drop(0, 0, kSideIn, 3, 0x3, s.m.packet(a).fseq);
      c.port_fence = 0;
      s.at(700).m.obs_config(0, c);
      if (at >= 700) s.at(at).m.obs_drop(0, 0, kSideIn, 3, 0x3, s.m.packet(a).fseq);
      s.m.finish(800);
      return s.mismatches();
    };
    checks.check(drop_at(7) == 1 && drop_at(8) == 0 && drop_at(701) == 0 && drop_at(702) == 1,
                 "queue model: a fenced input drop is allowed from the second cycle of the fence to the cycle after "
                 "its clear and flagged a cycle earlier or later");
  }
  {
    // Output 3 is fenced from 30 to 49, so C is 50, and the allocator sends the
    // discard flag on the fence of the cycle before, from 31 to 50.
    auto discard_at = [](uint64_t at) {
      Stream s;
      uint64_t a = s.m.create(0, 3, 4, 0);
      s.m.sent(a, 0, 0);
      s.at(3).m.arrive(0, 0, rx_of(s.m.packet(a), 0), 3);
      s.at(5).commit(0, 3, 0x3, 4, 0, s.m.packet(a).fseq);
      SwitchConfig c;
      c.iso_en = true;
      for (uint64_t cycle = 29; cycle <= 52; cycle++) {
        s.at(cycle);
        if (cycle == 30 || cycle == 50) {
          c.port_fence = cycle == 30 ? 1u << 3 : 0;
          s.m.obs_config(0, c);
        }
        if (cycle == at) s.m.obs_grant(0, 0, 3, true, 3, 0, 4);
      }
      return s.mismatches();
    };
    checks.check(discard_at(30) == 1 && discard_at(31) == 0 && discard_at(50) == 0 && discard_at(51) == 1,
                 "queue model: a grant with the discard flag is allowed from the cycle after the fence is set to C "
                 "and flagged in the cycle of the set and after C");
  }
  {
    // Input 0 holds SAQ 1 for 0x1A/2 in Xoff, whose turn 0 is output 2. Output 2 is
    // fenced from 30 to 49, and the input queues see it from 31 to 50.
    auto xoff_clear_at = [](uint64_t at) {
      Stream s;
      internal_entry(s);
      SwitchConfig c;
      c.iso_en = true;
      for (uint64_t cycle = 29; cycle <= 53; cycle++) {
        s.at(cycle);
        if (cycle == at) s.m.obs_flag(0, 0, kSideIn, 1, kFlagXoff, 0);
        if (cycle == 30 || cycle == 50) {
          c.port_fence = cycle == 30 ? 1u << 2 : 0;
          s.m.obs_config(0, c);
        }
      }
      return s.mismatches();
    };
    checks.check(xoff_clear_at(30) == 1 && xoff_clear_at(31) == 0 && xoff_clear_at(51) == 0 &&
                     xoff_clear_at(52) == 1,
                 "queue model: an input Xoff flag for a fenced output may clear from the cycle after the set to the "
                 "cycle after C and is flagged outside");
  }
  {
    // Packets a and b (32 words) are granted into the normal queue of output 3 in
    // cycles 20 and 22, and packet d (4 words) ahead of them in cycle 18. Output 3 is
    // fenced from 30 to 49, C is 50. The last beats leave input 0 in the cycles given,
    // 0 for never. With sent, d's payload leaves in cycle 28 and its END is on the pins
    // in cycle 60, so the reader is busy with it until then.
    struct OutFence {
      uint64_t xfer_a = 25;
      uint64_t drop_a = 0;
      uint64_t xfer_b = 0;
      uint64_t drop_b = 0;
      bool sent = false;
    };
    auto run = [](const OutFence& o) {
      Stream s;
      uint64_t d = s.m.create(0, 3, 4, 0);
      uint64_t a = s.m.create(0, 3, 32, 0);
      uint64_t b = s.m.create(0, 3, 32, 0);
      for (uint64_t id : {d, a, b}) s.m.sent(id, 0, 0);
      SwitchConfig c;
      c.iso_en = true;
      for (uint64_t cycle = 2; cycle <= 100; cycle++) {
        s.at(cycle);
        if (cycle == 2) s.m.arrive(0, 0, rx_of(s.m.packet(d), 0), 2);
        if (cycle == 3) s.m.arrive(0, 0, rx_of(s.m.packet(a), 0), 3);
        if (cycle == 4) s.m.arrive(0, 0, rx_of(s.m.packet(b), 0), 4);
        if (cycle == 6) s.commit(0, 3, 0x3, 4, 0, s.m.packet(d).fseq);
        if (cycle == 7) s.commit(0, 3, 0x3, 32, 1, s.m.packet(a).fseq);
        if (cycle == 8) s.commit(0, 3, 0x3, 32, 9, s.m.packet(b).fseq);
        if (cycle == 18) s.grant(0, 3, 3, 0, 1);
        if (cycle == 19) s.m.obs_xfer(0, 0);
        if (cycle == 20) s.grant(0, 3, 3, 0, 8);
        if (cycle == 22) s.grant(0, 3, 3, 0, 8);
        if (o.sent && cycle == 28) s.m.tx_packet(0, 3, d, rx_of(s.m.packet(d), 1).header);
        if (o.sent && cycle == 60) s.link_out(3, kEnd, 0);
        if (cycle == 30 || cycle == 50) {
          c.port_fence = cycle == 30 ? 1u << 3 : 0;
          s.m.obs_config(0, c);
        }
        if (cycle == o.xfer_a) s.m.obs_xfer(0, 0);
        if (cycle == o.xfer_b) s.m.obs_xfer(0, 0);
        if (cycle == o.drop_a) s.m.obs_drop(0, 3, kSideOut, 0, 0, s.m.packet(a).fseq);
        if (cycle == o.drop_b) s.m.obs_drop(0, 3, kSideOut, 0, 0, s.m.packet(b).fseq);
      }
      return s.mismatches();
    };
    auto drop_a = [&run](uint64_t xfer, uint64_t at) {
      OutFence o;
      o.xfer_a = xfer;
      o.drop_a = at;
      return run(o);
    };
    checks.check(drop_a(25, 32) == 1 && drop_a(25, 33) == 0 && drop_a(40, 42) == 1 && drop_a(40, 43) == 0,
                 "queue model: a fenced output drop is reported no earlier than three cycles after the first cycle "
                 "in which it could be picked, fenced and fully arrived");
    checks.check(drop_a(25, 52) == 0 && drop_a(25, 53) == 1 && drop_a(49, 52) == 0 && drop_a(50, 52) == 1,
                 "queue model: at an idle output a fenced drop is reported in C + 2 at the latest, and only for a "
                 "packet that had fully arrived by C - 1");
    auto chain = [&run](uint64_t at) {
      OutFence o;
      o.drop_a = 52;
      o.xfer_b = 27;
      o.drop_b = at;
      return run(o);
    };
    checks.check(chain(61) == 0 && chain(62) == 1,
                 "queue model: a fenced drop that waits behind a discard of 8 cells is reported at most 9 cycles "
                 "after it and flagged later");
    auto behind_send = [&run](uint64_t at) {
      OutFence o;
      o.drop_a = at;
      o.sent = true;
      return run(o);
    };
    checks.check(behind_send(61) == 0 && behind_send(62) == 1,
                 "queue model: a fenced drop that waits behind a packet queued before the fence is reported at most "
                 "a cycle after its END on the pins and flagged later");
  }
  {
    // One rule broken per stream, each flagged exactly once.
    struct Broken {
      const char* rule;
      std::function<void(Stream&)> steps;
    };
    const Broken broken[] = {
        {"allocation with ISO_EN clear",
         [](Stream& s) {
           s.at(10).commit(0, 5, 0x5, 32, 14);
           s.at(11).m.obs_config(0, SwitchConfig{});
           s.at(12).m.obs_config(0, SwitchConfig{});
           s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
         }},
        {"second entry for one prefix",
         [](Stream& s) {
           s.at(4).commit(0, 3, 0x13, 4);
           s.at(3).link_in(3, kXoff, xoff_body(0x2, 1));
           s.at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
           s.at(9).entry(3, kSideOut, 1, true, 0x2, 1, false, true);
         }},
        {"two input allocations in one cycle",
         [](Stream& s) {
           s.at(10).commit(0, 5, 0x5, 32, 14);
           s.at(11).commit(0, 6, 0x6, 32, 14);
           s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
           s.at(14).entry(0, kSideIn, 1, true, 0x6, 1, true, false, 16);
         }},
        {"marker cleared with a packet ahead",
         [](Stream& s) {
           s.at(10).commit(0, 5, 0x5, 32, 14);
           s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
           s.at(16).m.obs_flag(0, 0, kSideIn, 0, kFlagBlocked, 0);
         }},
        {"marker set on an entry in use",
         [](Stream& s) {
           detection_flow(s);
           s.at(30).m.obs_flag(0, 0, kSideIn, 0, kFlagBlocked, 1);
         }},
        {"input Xoff flag without an internal XOFF",
         [](Stream& s) {
           detection_flow(s);
           s.at(30).m.obs_flag(0, 0, kSideIn, 0, kFlagXoff, 1);
         }},
        {"grant from an empty queue", [](Stream& s) { s.at(10).commit(0, 3, 0x3, 4); s.at(12).grant(0, 4, 4, 0, 1); }},
        {"grant of a packet that is not the head",
         [](Stream& s) {
           s.at(10).commit(0, 3, 0x3, 4);
           s.at(12).m.obs_grant(0, 0, 3, false, 3, 0, 9);
         }},
        {"discard for an output that is not fenced",
         [](Stream& s) {
           s.at(10).commit(0, 3, 0x3, 4);
           s.at(12).m.obs_grant(0, 0, 3, true, 3, 0, 4);
         }},
        {"output grant of the wrong size", [](Stream& s) { s.at(10).commit(0, 3, 0x3, 4); s.at(12).grant(0, 3, 3, 0, 2); }},
        {"more cells freed than granted",
         [](Stream& s) {
           s.at(10).commit(0, 3, 0x3, 4);
           s.at(12).grant(0, 3, 3, 0, 1);
           s.at(20).m.obs_room(0, 3, true, 0, 0, 2);
         }},
        {"packet leaves after a later one of its queue",
         [](Stream& s) {
           s.at(10).commit(0, 3, 0x3, 4, 0, 1);
           s.at(11).commit(1, 3, 0x3, 4, 0, 2);
           s.at(12).grant(0, 3, 3, 0, 1);
           s.at(13).grant(1, 3, 3, 0, 1);
           s.at(20).m.tx_packet(0, 3, 7, make_header(0, 4, 2));
           s.at(25).m.tx_packet(0, 3, 8, make_header(0, 4, 1));
         }},
        {"output SAQ packet leaves ahead of its marker",
         [](Stream& s) {
           s.at(4).commit(0, 3, 0x13, 4, 0, 1);
           s.at(5).grant(0, 3, 3, 0, 1);
           s.at(3).link_in(3, kXoff, xoff_body(0x2, 1));
           s.at(8).entry(3, kSideOut, 0, true, 0x2, 1, true, true);
           s.at(10).commit(0, 3, 0x13, 4, 0, 2);
           s.at(12).grant(0, 3, 3, 1, 1);
           s.at(20).m.tx_packet(0, 3, 7, make_header(0x2, 4, 2));
         }},
        {"overflow entry without a link XOFF",
         [](Stream& s) {
           s.at(10).commit(0, 3, 0x3, 4);
           s.at(12).entry(3, kSideOverflow, 0, true, 0x2, 1, false, false);
         }},
        {"input release while blocked",
         [](Stream& s) {
           s.at(10).commit(0, 5, 0x5, 32, 14);
           s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
           s.at(20).entry(0, kSideIn, 0, false, 0x5, 1, true, false);
         }},
    };
    int flagged = 0;
    for (const auto& b : broken) {
      Stream s;
      b.steps(s);
      if (s.mismatches() == 1)
        flagged++;
      else
        printf("  %s: %llu mismatches\n", b.rule, (unsigned long long)s.mismatches());
    }
    int total = int(sizeof broken / sizeof broken[0]);
    checks.check(flagged == total, "queue model: %d of %d streams that break one rule flagged exactly once", flagged,
                 total);
  }
  {
    // The allocator's view alone: output CAM from the room interface, packets
    // from the heads the inputs offer.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(3).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(8).entry(3, kSideRoom, 0, true, 0x2, 1, false, false);
      x->at(12).m.obs_grant(0, 0, 3, false, 3, 0x2, 32);
      x->at(12).m.obs_room(0, 3, false, 1, 0, 8);
      x->at(30).m.obs_room(0, 3, true, 1, 0, 8);
    }
    s.at(13).m.obs_grant(0, 1, 3, false, 3, 0x2, 4);
    s.at(13).m.obs_room(0, 3, false, 0, 1, 1);
    t.at(35).m.obs_notify(0, 3, true, 0x13, 2, 0);
    s.at(40).entry(3, kSideRoom, 0, false, 0x2, 1, false, false);
    t.at(40).entry(3, kSideRoom, 0, false, 0x2, 1, false, false);
    checks.check(s.mismatches() == 2 && t.mismatches() == 0,
                 "queue model: without commits, the output side still checks queue choice and release before XON");
  }
  {
    Stream s, t;
    s.at(10).m.obs_commit(0, 0, 3, 0x3, 1, 4, 0);
    s.at(11).grant(0, 3, 3, 0, 1);
    t.at(10).commit(0, 3, 0x3, 4);
    t.at(12).m.obs_commit(0, 0, 3, 0x3, 2, 4, 0);
    checks.check(s.mismatches() == 0 && !s.m.queue_model_ran() && t.mismatches() == 1 && t.m.queue_model_ran(),
                 "queue model: silent until a commit matches a received header, then a commit without one is "
                 "flagged");
  }
  {
    HeaderLatency l;
    l.header_out(1, 100);
    l.header_in(1, 150);
    l.header_out(1, 171);
    l.header_in(2, 200);
    l.header_out(2, 215);
    checks.check(l.count == 2 && l.max == 21 && l.sum == 36,
                 "header latency: a copy's header out ahead of the intact header in is not measured (max %llu)",
                 (unsigned long long)l.max);
  }
}

// LOST ENTRIES, DROPS AND FLUSHES
// Input 0 holds SAQ 0 for prefix 5 with two packets when both copies of the
// entry fail. The SAQ drains, its XON goes upstream and the entry is freed.
void lost_input_entry(Stream& s, bool drain = true) {
  detection_flow(s);
  s.at(23).commit(0, 8, 0x2D, 4, 1, 2);
  s.at(24).link_out(0, kXoff, xoff_body(0x5, 1));
  s.at(30).m.obs_prefix(0, 0, kSideIn, 0, 0x7, 1);
  s.at(36).m.obs_flag(0, 0, kSideIn, 0, kFlagLost, 1);
  if (!drain) return;
  s.at(40).grant(0, 8, 5, 0, 1);
  s.at(42).grant(0, 8, 5, 0, 1);
  s.at(50).link_out(0, kXon, xoff_body(0x5, 1));
  s.at(52).entry(0, kSideIn, 0, false, 0x7, 1, false, false);
}

// Input 0 holds SAQ 1 for prefix 0x1A/2, made from an internal XOFF and in Xoff.
void internal_entry(Stream& s) {
  s.at(10).commit(0, 2, 0x2, 4);
  s.at(11).m.obs_notify(0, kBroadcast, false, 0x1A, 2, 0);
  s.at(12).entry(0, kSideIn, 1, true, 0x1A, 2, true, true);
}

// Packet a is granted from input 0 and packet b waits behind it when the input
// buffer is flushed. The flush drops b, and a, whose transfer ends bad, is
// dropped at output 3.
// Packet a is granted in cycle 20 and its last beat leaves the input in
// xfer_cycle (0 for not yet). The flush drops packet b in cycle 40, and the
// output then drops a.
uint64_t flush_stream(uint64_t xfer_cycle) {
  const uint64_t flush_cycle = 40;
  Stream s;
  uint64_t a = s.m.create(0, 3, 4, 0);
  uint64_t b = s.m.create(0, 3, 4, 0);
  for (uint64_t id : {a, b}) s.m.sent(id, 0, 0);
  s.at(10).commit(0, 3, 0x3, 4, 0, s.m.packet(a).fseq);
  s.at(12).m.arrive(0, 0, rx_of(s.m.packet(a), 0), 12);
  s.at(14).commit(0, 3, 0x3, 4, 1, s.m.packet(b).fseq);
  s.at(16).m.arrive(0, 0, rx_of(s.m.packet(b), 0), 16);
  s.at(20).grant(0, 3, 3, 0, 1);
  if (xfer_cycle) s.at(xfer_cycle).m.obs_xfer(0, 0);
  s.at(flush_cycle).m.obs_drop(0, 0, kSideIn, 3, 0, 0);
  s.at(flush_cycle + 6).m.obs_drop(0, 3, kSideOut, 0, 0, s.m.packet(a).fseq);
  s.m.finish(flush_cycle + 100);
  return s.mismatches() + s.m.lost;
}

// Input 0 holds two packets in DQ[5] ahead of the marker of SAQ 0 and two in the
// SAQ when its buffer is flushed. The first of the four drops shows in cycle 40,
// and the SAQ is unblocked in unblock_cycle and freed in cycle 43.
uint64_t flush_marker_stream(uint64_t unblock_cycle, int drops) {
  Stream s;
  s.at(10).commit(0, 5, 0x5, 32, 14);
  s.at(12).commit(0, 5, 0x5, 4, 0, 2);
  s.at(14).entry(0, kSideIn, 0, true, 0x5, 1, true, false, 16);
  s.at(15).commit(0, 8, 0x2D, 4);
  s.at(16).commit(0, 8, 0x2D, 4, 1, 2);
  for (int i = 0; i < 4; i++) {
    s.at(40 + i);
    if (40 + uint64_t(i) == unblock_cycle) s.m.obs_flag(0, 0, kSideIn, 0, kFlagBlocked, 0);
    if (i == 3) s.entry(0, kSideIn, 0, false, 0x5, 1, false, false);
    if (i < drops) s.m.obs_drop(0, 0, kSideIn, i < 2 ? 5 : 8, 0, 0);
  }
  s.m.finish(100);
  return s.mismatches();
}

// Packet a is granted from input 0 in cycle 20 and its last beat leaves the
// input in cycle 30. The buffer's chain check fails and its AUDIT_LINK shows in
// event_cycle, the flush drops packet b in cycle 40 and the output then drops a.
uint64_t audit_link_stream(uint64_t event_cycle) {
  const uint64_t flush_cycle = 40;
  Stream s;
  uint64_t a = s.m.create(0, 3, 4, 0);
  uint64_t b = s.m.create(0, 3, 4, 0);
  for (uint64_t id : {a, b}) s.m.sent(id, 0, 0);
  s.at(10).commit(0, 3, 0x3, 4, 0, s.m.packet(a).fseq);
  s.at(12).m.arrive(0, 0, rx_of(s.m.packet(a), 0), 12);
  s.at(14).commit(0, 3, 0x3, 4, 1, s.m.packet(b).fseq);
  s.at(16).m.arrive(0, 0, rx_of(s.m.packet(b), 0), 16);
  s.at(20).grant(0, 3, 3, 0, 1);
  for (uint64_t cycle = 21; cycle <= 31; cycle++) {
    s.at(cycle);
    if (cycle == event_cycle) s.m.obs_audit_link(0, 0);
    if (cycle == 30) s.m.obs_xfer(0, 0);
  }
  s.at(flush_cycle).m.obs_drop(0, 0, kSideIn, 3, 0, 0);
  s.at(flush_cycle + 6).m.obs_drop(0, 3, kSideOut, 0, 0, s.m.packet(a).fseq);
  s.m.finish(flush_cycle + 100);
  return s.mismatches() + s.m.lost;
}

// The first copy of a packet ends with a bad trailer and is dropped at its
// input queue head. The replay brings an intact copy, which is delivered.
uint64_t bad_trailer_stream(bool intact_first) {
  Stream s;
  uint64_t a = s.m.create(0, 3, 4, 0);
  const Packet& k = s.m.packet(a);
  s.m.sent(a, 0, 0);
  s.at(5).commit(0, 3, 0x3, 4, 0, k.fseq);
  if (intact_first) s.at(9).m.arrive(0, 0, rx_of(k, 0), 9);
  s.at(30).m.obs_drop(0, 0, kSideIn, 3, 0x3, k.fseq);
  s.at(60).commit(0, 3, 0x3, 4, 0, k.fseq);
  s.at(64).m.arrive(0, 0, rx_of(k, 0), 64);
  s.at(70).grant(0, 3, 3, 0, 1);
  s.at(80).m.tx_packet(0, 3, a, rx_of(k, 1).header);
  leave(s.m, a, 90);
  s.m.finish(200);
  return s.mismatches() + s.m.lost;
}

void test_lost_and_drops(Checks& checks) {
  {
    Stream s;
    lost_input_entry(s);
    s.at(80).m.tick();
    checks.check(s.mismatches() == 0,
                 "queue model: a lost input entry keeps its SAQ, drains, sends its XON and is freed, with no new "
                 "allocation taken from its changed prefix");
  }
  {
    Stream s, t, u;
    detection_flow(s);
    s.at(30).m.obs_prefix(0, 0, kSideIn, 0, 0x7, 1);
    s.at(80).m.tick();
    lost_input_entry(t, false);
    t.at(44).commit(0, 3, 0x3, 4);
    lost_input_entry(u, false);
    u.at(44).entry(0, kSideIn, 0, false, 0x7, 1, false, false);
    checks.check(s.mismatches() == 1 && t.mismatches() == 1 && u.mismatches() >= 1,
                 "queue model: a prefix change of an entry that does not become lost, a commit while an entry is "
                 "lost, and a lost entry freed before its SAQ drains are flagged");
  }
  {
    // The lost flag of entry 0 first shows in cycle 36. A header committed then was
    // matched in cycle 35 and joins the SAQ, which drains with it.
    Stream s, t, u;
    lost_input_entry(s, false);
    s.at(36).commit(0, 8, 0x2D, 4, 2, 3);
    s.at(40).grant(0, 8, 5, 0, 1);
    s.at(42).grant(0, 8, 5, 0, 1);
    s.at(44).grant(0, 8, 5, 0, 1);
    s.at(50).link_out(0, kXon, xoff_body(0x5, 1));
    s.at(52).entry(0, kSideIn, 0, false, 0x7, 1, false, false);
    s.at(80).m.tick();
    lost_input_entry(t, false);
    t.at(36).commit(0, 5, 0x2D, 4, 0, 3);
    lost_input_entry(u, false);
    u.at(37).commit(0, 8, 0x2D, 4, 2, 3);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1 && u.mismatches() == 2,
                 "queue model: a commit in the first cycle of a lost flag goes by the match of the cycle before, into "
                 "the lost entry's SAQ, and a commit a cycle later is flagged (%llu, %llu, %llu)",
                 (unsigned long long)s.mismatches(), (unsigned long long)t.mismatches(),
                 (unsigned long long)u.mismatches());
  }
  {
    Stream s, t;
    internal_entry(s);
    s.at(20).m.obs_prefix(0, 0, kSideIn, 1, 0x3, 2);
    s.at(22).m.obs_flag(0, 0, kSideIn, 1, kFlagLost, 1);
    s.at(22).m.obs_flag(0, 0, kSideIn, 1, kFlagXoff, 0);
    internal_entry(t);
    t.at(22).m.obs_flag(0, 0, kSideIn, 1, kFlagXoff, 0);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: a lost entry's Xoff flag clears without an XON, any other only with one");
  }
  {
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x3, 4);
      x->at(3).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
      x->at(20).m.obs_flag(0, 3, kSideOut, 0, kFlagLost, 1);
      x->at(20).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    }
    s.at(40).entry(3, kSideOut, 0, false, 0x5, 1, false, false);
    s.at(44).grant(0, 3, 3, 0, 1);
    t.at(30).grant(0, 3, 3, 0, 1);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: no grant into an output while its entry is lost, grants again once it is freed");
  }
  {
    // Input 0's SAQ 1 leaves Xoff and sends its one packet, whose last beat leaves
    // in cycle 24. An internal XOFF for 0x1A/2 on the bus in that cycle meets the
    // first cycle of the release conditions, although the monitor reports the bus
    // ahead of the beat. One a cycle earlier sets the flag first.
    auto xoff_at = [](uint64_t xoff_cycle) {
      Stream s;
      internal_entry(s);
      s.at(14).commit(0, 9, 0x1A, 4);
      s.at(16).grant(0, 2, 2, 0, 1);
      s.at(17).m.obs_flag(0, 0, kSideIn, 1, kFlagBlocked, 0);
      s.at(17).m.obs_xfer(0, 0);
      s.at(18).m.obs_notify(0, kBroadcast, true, 0x1A, 2, 0);
      s.at(19).m.obs_flag(0, 0, kSideIn, 1, kFlagXoff, 0);
      s.at(20).grant(0, 9, 2, 0, 1);
      for (uint64_t cycle = 21; cycle <= 26; cycle++) {
        s.at(cycle);
        if (cycle == xoff_cycle) s.m.obs_notify(0, kBroadcast, false, 0x1A, 2, 3);
        if (cycle == 24) s.m.obs_xfer(0, 0);
        if (cycle == xoff_cycle + 1) s.m.obs_flag(0, 0, kSideIn, 1, kFlagXoff, 1);
        s.m.tick();
      }
      return std::make_pair(s.m.switches[0].corners.in_release_vs_xoff, s.mismatches());
    };
    auto first = xoff_at(24);
    auto early = xoff_at(23);
    checks.check(first.first == 1 && first.second == 0 && early.first == 0 && early.second == 0,
                 "queue model: an internal XOFF in the cycle an input SAQ's last beat leaves is counted as meeting "
                 "its release, one a cycle earlier is not");
  }
  {
    // SAQ 0 of input 0 enters Xoff at cycle 30, and its head is granted at 40
    // after a request picked in cycle 23 or in cycle 37.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      detection_flow(*x);
      x->at(28).m.obs_notify(0, kBroadcast, false, 0x5, 1, 1);
      x->at(30).m.obs_flag(0, 0, kSideIn, 0, kFlagXoff, 1);
    }
    s.at(40).m.obs_grant(0, 0, 8, false, 5, 0x5, 4, 16);
    t.at(40).m.obs_grant(0, 0, 8, false, 5, 0x5, 4, 2);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: a SAQ in Xoff is granted only for a request picked before the flag rose");
  }
  {
    // Output 3 releases SAQ 0 (prefix 2/1) in the cycle it allocates SAQ 1 for
    // the longer prefix 0x12/2, with a packet for another prefix in the normal queue.
    Stream s;
    s.at(4).commit(0, 3, 0x1B, 4);
    s.at(3).link_in(3, kXoff, xoff_body(0x2, 1));
    s.at(4).link_in(3, kXon, xoff_body(0x2, 1));
    s.at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    s.at(11).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    s.at(12).grant(0, 3, 3, 0, 1);
    s.at(15).link_in(3, kXoff, xoff_body(0x12, 2));
    s.at(20).entry(3, kSideOut, 0, false, 0x2, 1, false, false);
    s.at(20).entry(3, kSideOut, 1, true, 0x12, 2, false, true);
    checks.check(s.mismatches() == 0,
                 "queue model: an allocation takes its parent from the entries at the start of the cycle, one "
                 "released in that cycle included");
  }
  {
    // Output 3 SAQ 0 holds 7 cells when a grant of 4 and the free of the 7 meet in
    // one cycle. The count goes from 7 to 4, so the SAQ never enters internal Xoff.
    Stream s;
    s.at(4).commit(0, 3, 0x13, 28, 0, 1);
    s.at(3).link_in(3, kXoff, xoff_body(0x2, 1));
    s.at(4).link_in(3, kXon, xoff_body(0x2, 1));
    s.at(8).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    s.at(11).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    s.at(12).grant(0, 3, 3, 1, 7);
    s.at(13).m.obs_flag(0, 3, kSideOut, 0, kFlagCells, 7);
    s.at(20).commit(1, 3, 0x13, 16, 0, 1);
    s.at(30).grant(1, 3, 3, 1, 4);
    s.at(30).m.obs_room(0, 3, true, 1, 0, 7);
    s.at(31).m.obs_flag(0, 3, kSideOut, 0, kFlagCells, 4);
    s.at(40).m.obs_room(0, 3, true, 1, 1, 4);
    s.at(41).m.obs_flag(0, 3, kSideOut, 0, kFlagCells, 0);
    s.at(44).entry(3, kSideOut, 0, false, 0x2, 1, false, false);
    checks.check(s.mismatches() == 0,
                 "queue model: a grant and a free in one cycle count together against OUT_XOFF at an output");
  }
  {
    // Output 3 holds SAQ 0 for 2/1 in Xoff from the XOFF of cycle 5, and the flag
    // ages out at the refresh tick of cycle 530. A refreshing XOFF on the pins in
    // that cycle is not decoded yet, so the clear stands and the XOFF sets the flag
    // again. One on the pins four cycles earlier is decoded in the cycle of the
    // tick and wins over it.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x13, 4);
      x->at(5).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(10).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    }
    s.at(530).link_in(3, kXoff, xoff_body(0x2, 1));
    s.at(531).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    s.at(534).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 1);
    t.at(526).link_in(3, kXoff, xoff_body(0x2, 1));
    t.at(531).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: an output Xoff flag ages from the last XOFF decoded four cycles after the pins, and an "
                 "XOFF decoded in the cycle of the third tick wins over it");
  }
  {
    // The same flag must be gone at the third tick, 4 + 3 x 256 cycles after the
    // pins at the latest.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x13, 4);
      x->at(5).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(10).entry(3, kSideOut, 0, true, 0x2, 1, false, true);
    }
    s.at(700).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
    s.at(779).m.tick();
    t.at(778).m.tick();
    uint64_t in_time = t.mismatches();
    t.at(779).m.tick();
    checks.check(s.mismatches() == 0 && in_time == 0 && t.mismatches() == 1,
                 "queue model: an output Xoff flag still set past the third refresh tick after its last XOFF is "
                 "flagged");
  }
  {
    // Output 3 allocates SAQ 0 for 2/1 behind a packet of its normal queue. That
    // packet's header leaves in cycle 30, so the marker must be gone in cycle 31.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x13, 4);
      x->at(6).grant(0, 3, 3, 0, 1);
      x->at(9).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(14).entry(3, kSideOut, 0, true, 0x2, 1, true, true);
      x->at(31).m.tx_packet(0, 3, 0, make_header(0x2, 4, 1), 30);
    }
    s.at(31).m.obs_flag(0, 3, kSideOut, 0, kFlagBlocked, 0);
    s.at(31).m.tick();
    t.at(31).m.tick();
    t.at(33).m.obs_flag(0, 3, kSideOut, 0, kFlagBlocked, 0);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: an output marker still shown after the cycle that follows the header of the last "
                 "packet ahead of it is flagged");
  }
  {
    // The header of the packet ahead leaves in the cycle the new entry shows (14),
    // before its tag is taken in 15, so the marker may stay until 16 and is gone in 17.
    Stream s, t;
    for (Stream* x : {&s, &t}) {
      x->at(4).commit(0, 3, 0x13, 4);
      x->at(6).grant(0, 3, 3, 0, 1);
      x->at(9).link_in(3, kXoff, xoff_body(0x2, 1));
      x->at(14).entry(3, kSideOut, 0, true, 0x2, 1, true, true);
      x->at(15).m.tx_packet(0, 3, 0, make_header(0x2, 4, 1), 14);
    }
    s.at(17).m.obs_flag(0, 3, kSideOut, 0, kFlagBlocked, 0);
    t.at(18).m.obs_flag(0, 3, kSideOut, 0, kFlagBlocked, 0);
    checks.check(s.mismatches() == 0 && t.mismatches() == 1,
                 "queue model: an output marker whose last packet left before its tag was taken clears three cycles "
                 "after the entry shows, and later is flagged");
  }
  {
    uint64_t running = flush_stream(0);
    uint64_t edge = flush_stream(39);
    uint64_t before = flush_stream(38);
    checks.check(running == 0 && edge == 0 && before == 1,
                 "queue model: a flush writes off what it drops and the transfers still running at its first drop or "
                 "ending in the cycle before, and no transfer that ended earlier");
  }
  {
    uint64_t after = flush_marker_stream(41, 4);
    uint64_t before = flush_marker_stream(40, 4);
    uint64_t short_walk = flush_marker_stream(41, 3);
    checks.check(after == 0 && before == 1 && short_walk == 1,
                 "queue model: a flush drops every queued packet at its first drop, so a marker may clear and its "
                 "SAQ be freed before the rest are reported, and a flushed packet never reported is flagged");
  }
  {
    uint64_t running = audit_link_stream(25);
    uint64_t last = audit_link_stream(30);
    uint64_t after = audit_link_stream(31);
    checks.check(running == 0 && last == 0 && after == 1,
                 "queue model: a failed chain check writes off the read still running at its event, also one whose "
                 "last beat is reported in the same cycle, and no read that ended earlier");
  }
  {
    uint64_t bad = bad_trailer_stream(false);
    uint64_t intact = bad_trailer_stream(true);
    checks.check(bad == 0 && intact >= 1,
                 "queue model: a copy with a bad trailer may be dropped at its input head and its replay is "
                 "delivered, an intact copy may not");
  }
}

// Output 3 has entries for 1/1 to 4/1 and an overflow entry for 0/1. Entry 0 is
// released in cycle 40, and an XOFF for 0/1 reaches the pins in cycle 50. Taken
// says whether entry 0 and the freed overflow entry show in cycle 55.
uint64_t overflow_take_stream(bool taken) {
  Stream s;
  s.at(4).commit(0, 5, 0x15, 4);
  for (uint32_t p = 1; p <= 4; p++) s.at(4 + p).link_in(3, kXoff, xoff_body(p, 1));
  for (uint32_t p = 1; p <= 4; p++) s.at(9 + p).entry(3, kSideOut, int(p - 1), true, p, 1, false, true);
  s.at(20).link_in(3, kXoff, xoff_body(0, 1));
  s.at(25).entry(3, kSideOverflow, 0, true, 0, 1, false, false);
  s.at(40).link_in(3, kXon, xoff_body(1, 1));
  s.at(45).m.obs_flag(0, 3, kSideOut, 0, kFlagXoff, 0);
  s.at(48).entry(3, kSideOut, 0, false, 1, 1, false, false);
  s.at(50).link_in(3, kXoff, xoff_body(0, 1));
  for (uint64_t cycle = 51; cycle <= 60; cycle++) {
    s.at(cycle);
    if (taken && cycle == 55) {
      s.entry(3, kSideOverflow, 0, false, 0, 1, false, false);
      s.entry(3, kSideOut, 0, true, 0, 1, false, true);
    }
    s.m.tick();
  }
  return s.mismatches();
}

// Input 0 holds SAQ 0 for 0x0B/2 with one packet. Its Xoff flag shows set from
// cycle 19, and the packet is granted in cycle 20 after busy_cycles in the allocator.
uint64_t xoff_pick_stream(int busy_cycles) {
  Stream s;
  const uint32_t prefix = 0x0B;
  s.at(4).commit(0, 5, 0x15, 4);
  s.at(8).m.obs_notify(0, kBroadcast, false, prefix, 2, 0);
  s.at(10).entry(0, kSideIn, 0, true, prefix, 2, false, true);
  s.at(12).m.obs_notify(0, kBroadcast, true, prefix, 2, 0);
  s.at(13).m.obs_flag(0, 0, kSideIn, 0, kFlagXoff, 0);
  s.at(14).commit(0, kPorts, prefix, 4);
  s.at(18).m.obs_notify(0, kBroadcast, false, prefix, 2, 1);
  s.at(19).m.obs_flag(0, 0, kSideIn, 0, kFlagXoff, 1);
  s.at(20).m.obs_grant(0, 0, kPorts, false, 3, prefix >> kTurnBits, 4, busy_cycles);
  s.m.obs_room(0, 3, false, 0, 0, 1);
  return s.mismatches();
}

void test_overflow_and_pick(Checks& checks) {
  {
    uint64_t taken = overflow_take_stream(true);
    uint64_t kept = overflow_take_stream(false);
    checks.check(taken == 0 && kept >= 1,
                 "queue model: an XOFF on an overflow entry with a CAM entry free must take the entry and free the "
                 "overflow entry in its decision cycle");
  }
  {
    uint64_t before = xoff_pick_stream(1);
    uint64_t shown = xoff_pick_stream(0);
    checks.check(before == 0 && shown == 1,
                 "queue model: a SAQ grant picked in the cycle before its Xoff flag shows stands, one picked in the "
                 "cycle it shows is flagged");
  }
}

// BACK-TO-BACK LINK
struct LinkResult {
  uint64_t cycles = 0;
  uint64_t delivered = 0;
  uint64_t mismatches = 0;
  uint64_t replays = 0;
  uint64_t retrains = 0;
  uint64_t corrupted = 0;
  uint64_t dropped = 0;
  uint64_t lost = 0;
  uint64_t pending = 0;
  uint64_t resumes = 0;
  bool monitor_ok = false;
};

int direct_route(int, int, Hop*, uint32_t* route) {
  *route = 0;
  return 0;
}

// Two endnodes joined by two PHY channels. At restart_at the link logic of
// node 1 is reset, as a switch port reset would do.
LinkResult run_link(uint64_t seed, int packets, double corrupt, double drop, uint64_t restart_at,
                    bool print, uint64_t retrain_at = UINT64_MAX) {
  Model model(2, 0, direct_route);
  model.max_messages = 10;
  EndnodeConfig config;
  std::unique_ptr<Endnode> node[2] = {std::make_unique<Endnode>(0, &model, config),
                                      std::make_unique<Endnode>(1, &model, config)};
  bool finished = false;
  auto deliver = [&](int n, const RxPacket& p, uint64_t cycle) { model.deliver(n, p, cycle); };
  node[0]->on_delivery = deliver;
  node[1]->on_delivery = deliver;

  // A port monitor on node 1's pins checks its transmitter and mirrors its receiver.
  PortMonitor monitor;
  uint64_t violations = 0;
  monitor.on_violation = [&](const char* what, uint64_t at) {
    if (violations++ < 5) printf("monitor, cycle %llu: %s\n", (unsigned long long)at, what);
  };

  Channel channel[2];
  channel[0].configure(8, corrupt, drop, seed * 2 + 1);
  channel[1].configure(8, corrupt, drop, seed * 2 + 2);
  std::mt19937_64 rng(seed);

  bool up = true;
  int down_timer = 0;
  LinkResult r;
  uint64_t cycle = 0;
  uint64_t limit = uint64_t(packets) * 40 + 200000;
  for (; cycle < limit; cycle++) {
    for (int n = 0; n < 2; n++) {
      if (int(model.created()) < 2 * packets && node[n]->queued() < 32 && (rng() & 7) == 0)
        node[n]->enqueue(model.create(n, 1 - n, 1 + int(rng() % kMaxLen), cycle));
    }

    if (cycle == restart_at) {
      node[1]->reset_link();
    }

    // PHY link state and retrain
    if (!up && --down_timer == 0) up = true;
    if (cycle == restart_at) monitor.link_down(true);
    if (up && (node[0]->retrain_request() || node[1]->retrain_request() || cycle == retrain_at)) {
      monitor.link_down(false);
      up = false;
      down_timer = 48;
      r.retrains++;
      channel[0].flush();
      channel[1].flush();
    }
    node[0]->set_phy_up(up, cycle);
    node[1]->set_phy_up(up, cycle);

    Word w0 = up ? node[0]->transmit(cycle) : Word{};
    Word w1 = up ? node[1]->transmit(cycle) : Word{};
    Word r1 = channel[0].transfer(w0);
    Word r0 = channel[1].transfer(w1);
    if (up) {
      node[0]->receive(r0, cycle);
      node[1]->receive(r1, cycle);
      monitor.observe_rx(r1, cycle);
      monitor.observe_tx(w1, cycle);
    }

    bool queues_empty = node[0]->queued() == 0 && node[1]->queued() == 0 && node[0]->unacked() == 0 &&
                        node[1]->unacked() == 0;
    if (int(model.created()) == 2 * packets && queues_empty && (restart_at == UINT64_MAX || cycle > restart_at)) {
      finished = true;
      break;
    }
  }
  model.finish(cycle);
  r.cycles = finished ? cycle : UINT64_MAX / 16;
  r.delivered = model.delivered;
  r.mismatches = model.mismatches;
  r.replays = node[0]->count.replays + node[1]->count.replays;
  r.corrupted = channel[0].corrupted + channel[1].corrupted;
  r.dropped = channel[0].dropped + channel[1].dropped;
  r.lost = model.lost;
  r.resumes = node[0]->count.resumes + node[1]->count.resumes;
  r.monitor_ok = violations == 0 && monitor.rx.count.accepted == node[1]->rx.count.accepted &&
                 monitor.rx.count.headers == node[1]->rx.count.headers;
  if (!r.monitor_ok)
    printf("monitor: %llu violations, %llu accepted against %llu by the node\n", (unsigned long long)violations,
           (unsigned long long)monitor.rx.count.accepted, (unsigned long long)node[1]->rx.count.accepted);
  r.pending = model.written_off;
  if (print)
    printf("link seed %llu: %llu cycles, %llu delivered, %llu written off, %llu replays, %llu retrains, "
           "%llu words damaged, %llu control words dropped, %llu NAKs, %llu unexplained CRC errors\n",
           (unsigned long long)seed, (unsigned long long)r.cycles, (unsigned long long)r.delivered,
           (unsigned long long)model.written_off, (unsigned long long)r.replays, (unsigned long long)r.retrains,
           (unsigned long long)r.corrupted, (unsigned long long)r.dropped,
           (unsigned long long)(node[0]->count.naks_sent + node[1]->count.naks_sent),
           (unsigned long long)(node[0]->rx.count.unexplained + node[1]->rx.count.unexplained));
  return r;
}

void test_link(Checks& checks, uint64_t seed, int packets) {
  LinkResult clean = run_link(seed, packets, 0, 0, UINT64_MAX, true);
  checks.check(clean.monitor_ok, "port monitor: no violation, and it accepts what the receiver accepts");
  checks.check(clean.mismatches == 0 && clean.delivered == uint64_t(2 * packets) && clean.replays == 0,
               "back to back, error free: %d packets each way, no replay", packets);

  LinkResult noisy = run_link(seed, packets, 1e-4, 1e-3, UINT64_MAX, true);
  checks.check(noisy.monitor_ok, "port monitor under link errors: no violation, same acceptances");
  checks.check(noisy.mismatches == 0 && noisy.delivered == uint64_t(2 * packets),
               "back to back at the specified error rates: all delivered once and in order");
  checks.check(noisy.cycles * 9 <= clean.cycles * 10, "goodput with errors at least 90%% of error free (%llu vs %llu cycles)",
               (unsigned long long)noisy.cycles, (unsigned long long)clean.cycles);

  LinkResult harsh = run_link(seed + 1, packets, 3e-3, 2e-2, UINT64_MAX, true);
  checks.check(harsh.mismatches == 0 && harsh.delivered == uint64_t(2 * packets) && harsh.replays > 0,
               "back to back with heavy errors: replays recover every packet");

  LinkResult restart = run_link(seed + 2, packets, 0, 0, 3000, true);
  checks.check(restart.mismatches == 0 && restart.delivered + restart.pending == uint64_t(2 * packets) &&
                   restart.pending <= 16,
               "back to back with one end reset: nothing duplicated or reordered, only excused packets lost");

  LinkResult retrain = run_link(seed + 4, packets, 1e-4, 1e-3, UINT64_MAX, true, 4000);
  checks.check(retrain.monitor_ok && restart.monitor_ok, "port monitor across a retrain and a restart");
  checks.check(retrain.mismatches == 0 && retrain.delivered == uint64_t(2 * packets) && retrain.retrains >= 1 &&
                   retrain.resumes >= 2,
               "back to back with a PHY retrain: the link resumes and loses nothing");

  LinkResult restart_noisy = run_link(seed + 3, packets, 1e-3, 1e-2, 5000, true);
  checks.check(restart_noisy.mismatches == 0 && restart_noisy.delivered + restart_noisy.pending == uint64_t(2 * packets),
               "back to back with errors and one end reset: nothing duplicated or reordered");
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int packets = 3000;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!strcmp(argv[i], "--seed")) seed = strtoull(argv[i + 1], nullptr, 0);
    if (!strcmp(argv[i], "--packets")) packets = atoi(argv[i + 1]);
  }
  Checks checks;
  test_crc(checks);
  test_model(checks);
  test_queue_model(checks);
  test_lost_and_drops(checks);
  test_overflow_and_pick(checks);
  test_link(checks, seed, packets);
  checks.summary();
  return checks.failed ? 1 : 0;
}
