#pragma once

#include <cstdint>

namespace pc {

// GEOMETRY
constexpr int kPorts = 8;
constexpr int kTurnBits = 3;
constexpr int kTurns = 10;
constexpr int kMaxLen = 32;
constexpr int kCellWords = 4;
constexpr int kReplayWords = 128;
constexpr int kCtrlMinGap = 16;
constexpr int kDefaultWindow = 32;
constexpr int kDefaultRefresh = 256;
constexpr int kDefaultAckTimeout = 512;
constexpr int kDefaultRetrainLimit = 4;

enum CwType : uint8_t {
  kIdle = 0,
  kStart = 1,
  kEnd = 2,
  kEndNull = 3,
  kAck = 4,
  kNak = 5,
  kCredit = 6,
  kXoff = 7,
  kXon = 8,
  kInit = 9,
  kCharge = 10,
};

const char* cw_name(int type);

// A link word as one cycle carries it. The corrupt flag is bookkeeping only:
// the PHY sets it on words it damaged so that a receiver can tell a link
// error from a design error.
struct Word {
  uint64_t data = 0;
  bool ctrl = true;
  bool valid = false;
  bool corrupt = false;
};

// CRC
uint16_t crc16_48(uint64_t bits);
uint32_t crc32_update(uint32_t state, uint64_t word);  // state starts at 0xFFFFFFFF
inline uint32_t crc32_final(uint32_t state) { return state ^ 0xFFFFFFFFu; }

// CONTROL WORDS
inline uint64_t make_ctrl(int type, uint64_t body) {
  uint64_t low = (uint64_t(type & 0xF) << 44) | (body & ((uint64_t(1) << 44) - 1));
  return (uint64_t(crc16_48(low) ^ 0xFFFFu) << 48) | low;
}
inline bool ctrl_crc_ok(uint64_t w) { return uint16_t(crc16_48(w & 0xFFFFFFFFFFFFull) ^ 0xFFFFu) == (w >> 48); }
inline int ctrl_type(uint64_t w) { return int((w >> 44) & 0xF); }
inline uint64_t ctrl_body(uint64_t w) { return w & ((uint64_t(1) << 44) - 1); }
inline Word idle_word() { return Word{make_ctrl(kIdle, 0), true, true, false}; }
inline Word ctrl_word(int type, uint64_t body) { return Word{make_ctrl(type, body), true, true, false}; }

// Body fields
inline uint64_t start_body(uint8_t seq, uint16_t charge) { return (uint64_t(seq) << 36) | (uint64_t(charge) << 20); }
inline uint64_t ack_body(uint8_t seq, bool credit_valid, uint16_t limit) {
  return (uint64_t(seq) << 36) | (uint64_t(credit_valid) << 16) | limit;
}
inline uint64_t xoff_body(uint32_t prefix, int len) { return (uint64_t(len & 0xF) << 30) | (prefix & 0x3FFFFFFFu); }
inline uint64_t init_body(bool resume, bool reply) { return uint64_t(resume) | (uint64_t(reply) << 1); }
inline uint64_t charge_body(uint16_t charge) { return uint64_t(charge) << 20; }
inline uint8_t body_seq(uint64_t b) { return uint8_t(b >> 36); }
inline uint16_t body_charge(uint64_t b) { return uint16_t(b >> 20); }
inline bool body_credit_valid(uint64_t b) { return (b >> 16) & 1; }
inline uint16_t body_limit(uint64_t b) { return uint16_t(b); }
inline uint32_t body_prefix(uint64_t b) { return uint32_t(b & 0x3FFFFFFFu); }
inline int body_prefix_len(uint64_t b) { return int((b >> 30) & 0xF); }
inline bool body_busy(uint64_t b) { return (b >> 17) & 1; }
inline bool body_resume(uint64_t b) { return b & 1; }
inline bool body_reply(uint64_t b) { return (b >> 1) & 1; }

// HEADERS
inline uint64_t make_header(uint32_t route, int len, int fseq) {
  uint64_t low = (uint64_t(fseq & 0xFFF) << 36) | (uint64_t(len & 0x3F) << 30) | (route & 0x3FFFFFFFu);
  return (uint64_t(crc16_48(low)) << 48) | low;
}
inline bool header_crc_ok(uint64_t h) { return crc16_48(h & 0xFFFFFFFFFFFFull) == (h >> 48); }
inline uint32_t header_route(uint64_t h) { return uint32_t(h & 0x3FFFFFFFu); }
inline int header_len(uint64_t h) { return int((h >> 30) & 0x3F); }
inline int header_fseq(uint64_t h) { return int((h >> 36) & 0xFFF); }
inline int cells_of(int len) { return (len + kCellWords - 1) / kCellWords; }

// PREFIXES
inline uint32_t prefix_mask(int len) { return len >= kTurns ? 0x3FFFFFFFu : ((1u << (kTurnBits * len)) - 1); }
inline bool prefix_match(uint32_t route, uint32_t prefix, int len) {
  return len > 0 && (route & prefix_mask(len)) == prefix;
}

// MODULAR COMPARISONS
inline int seq_diff(uint8_t a, uint8_t b) { return uint8_t(a - b); }  // 0..255
inline int16_t cred_diff(uint16_t a, uint16_t b) { return int16_t(uint16_t(a - b)); }

// PAYLOAD
// Word 0 names the packet so that every hop can find it in the reference
// model. The other words are a fixed function of the packet number.
inline uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}
inline uint64_t payload_word(uint64_t id, int k) {
  return k == 0 ? (id ^ 0x5A00000000000000ull) : mix64(id * 64 + k);
}
inline uint64_t payload_id(uint64_t word0) { return word0 ^ 0x5A00000000000000ull; }

}  // namespace pc
