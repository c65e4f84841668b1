#include "proto.h"

namespace pc {

namespace {

struct Tables {
  uint16_t crc16[256];
  uint32_t crc32[256];
  Tables() {
    for (int b = 0; b < 256; b++) {
      uint16_t c = uint16_t(b << 8);
      for (int i = 0; i < 8; i++) c = (c & 0x8000) ? uint16_t((c << 1) ^ 0x1021) : uint16_t(c << 1);
      crc16[b] = c;
      uint32_t r = uint32_t(b);
      for (int i = 0; i < 8; i++) r = (r & 1) ? (r >> 1) ^ 0xEDB88320u : (r >> 1);
      crc32[b] = r;
    }
  }
};

const Tables tables;

}  // namespace

uint16_t crc16_48(uint64_t bits) {
  uint16_t crc = 0xFFFF;
  for (int i = 5; i >= 0; i--) {
    uint8_t byte = uint8_t(bits >> (8 * i));
    crc = uint16_t((crc << 8) ^ tables.crc16[((crc >> 8) ^ byte) & 0xFF]);
  }
  return crc;
}

uint32_t crc32_update(uint32_t state, uint64_t word) {
  for (int i = 0; i < 8; i++) {
    uint8_t byte = uint8_t(word >> (8 * i));
    state = (state >> 8) ^ tables.crc32[(state ^ byte) & 0xFF];
  }
  return state;
}

const char* cw_name(int type) {
  static const char* names[] = {"IDLE", "START", "END", "END_NULL", "ACK",    "NAK",    "CREDIT",
                                "XOFF", "XON",   "INIT", "CHARGE",  "TYPE11", "TYPE12", "TYPE13",
                                "TYPE14", "TYPE15"};
  return names[type & 0xF];
}

}  // namespace pc
