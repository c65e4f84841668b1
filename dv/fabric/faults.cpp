#include "faults.h"

#include <map>

#include <svdpi.h>

#include "Vpc_switch.h"
#include "Vpc_switch__Dpi.h"
#include "Vpc_switch___024root.h"
#include "pc_switch_regs.h"

namespace pc {

namespace {

std::map<std::pair<int, int>, uint64_t> refused;

using CamStorage = decltype(Vpc_switch___024root::pc_switch__DOT__g_port__BRA__0__KET____DOT__u_inq__DOT__u_cam__DOT__copy_q);

CamStorage& cam_storage(Fabric& f, int sw, int port, bool output) {
  Vpc_switch___024root* root = f.switches[sw].top->rootp;
#define PC_CAM(p, unit) &root->pc_switch__DOT__g_port__BRA__##p##__KET____DOT__##unit##__DOT__u_cam__DOT__copy_q
  CamStorage* input[kPorts] = {PC_CAM(0, u_inq), PC_CAM(1, u_inq), PC_CAM(2, u_inq), PC_CAM(3, u_inq),
                               PC_CAM(4, u_inq), PC_CAM(5, u_inq), PC_CAM(6, u_inq), PC_CAM(7, u_inq)};
  CamStorage* outputs[kPorts] = {
      PC_CAM(0, u_outq__DOT__u_saq), PC_CAM(1, u_outq__DOT__u_saq), PC_CAM(2, u_outq__DOT__u_saq),
      PC_CAM(3, u_outq__DOT__u_saq), PC_CAM(4, u_outq__DOT__u_saq), PC_CAM(5, u_outq__DOT__u_saq),
      PC_CAM(6, u_outq__DOT__u_saq), PC_CAM(7, u_outq__DOT__u_saq)};
#undef PC_CAM
  return output ? *outputs[port & 7] : *input[port & 7];
}

// Copies are packed as copy_q[copy][entry], copy 1 in the upper half.
int cam_bit(int copy, int entry, int bit) { return (copy * kCamEntries + entry) * kCamEntryBits + bit; }

}  // namespace

// ERROR CAPTURE

const char* error_name(uint32_t code) {
  static const char* names[34] = {"NONE",         "CW_CRC",     "CW_TYPE",    "HDR_CRC",      "PAY_CRC",
                                  "FRAMING",      "SEQ_GAP",    "SEQ_DUP",    "DATA_SBE",     "DATA_DBE",
                                  "PTR_SBE",      "PTR_DBE",    "DESC_SBE",   "DESC_DBE",     "CAM_PARITY",
                                  "HOL_TIMEOUT",  "ACK_TIMEOUT", "NAK_RX",    "RETRAIN",      "RETRAIN_FAIL",
                                  "CREDIT",       "BOUND",      "ALLOC_REFUSED", "FENCED_DROP", "REPLAY_SBE",
                                  "REPLAY_DBE",   "CAM_LOST",   "AUDIT_POP",  "AUDIT_PUSH",   "AUDIT_LOST",
                                  "FREE_LINK",    "FLUSH_DROP", "AUDIT_LINK", "AUDIT_AGE"};
  return code < 34 ? names[code] : "UNKNOWN";
}

bool take_error(Fabric& f, int sw, ErrorEvent* event) {
  uint64_t cycle = f.cycle;
  uint32_t cap = f.apb_read(sw, PC_SW_ERR_CAP);
  if (!(cap & PC_SW_ERR_CAP_VALID)) return false;
  uint32_t info = f.apb_read(sw, PC_SW_ERR_INFO);
  f.apb_write(sw, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  event->cycle = cycle;
  event->code = (cap & PC_SW_ERR_CAP_CODE_MASK) >> PC_SW_ERR_CAP_CODE_SHIFT;
  event->unit = (cap & PC_SW_ERR_CAP_UNIT_MASK) >> PC_SW_ERR_CAP_UNIT_SHIFT;
  event->port = (cap & PC_SW_ERR_CAP_PORT_MASK) >> PC_SW_ERR_CAP_PORT_SHIFT;
  event->address = (info & PC_SW_ERR_INFO_ADDR_MASK) >> PC_SW_ERR_INFO_ADDR_SHIFT;
  return true;
}

void collect_errors(Fabric& f, int sw, uint64_t cycles, std::vector<ErrorEvent>* events) {
  uint64_t end = f.cycle + cycles;
  while (f.cycle < end && !f.watchdog_fired && !f.assertion_stop && !f.mismatch_stop) {
    ErrorEvent event;
    if (take_error(f, sw, &event)) events->push_back(event);
  }
}

// REFUSED PACKETS

void follow_refusals(Fabric& f) {
  for (int sw = 0; sw < f.switch_count; sw++) {
    for (int p = 0; p < kPorts; p++) {
      if (!f.switches[sw].peer[p].node) continue;
      f.switches[sw].monitor[p].on_refused = [&f, sw, p](uint64_t id, uint64_t) {
        refused[{sw, p}]++;
        f.model.take_back(sw, id);
      };
    }
  }
}

uint64_t refusals(int sw, int port) {
  auto it = refused.find({sw, port});
  return it == refused.end() ? 0 : it->second;
}

// BUFFER ENTRIES

uint32_t cell_code(int sw, uint32_t cell) {
  std::string scope = "sw" + std::to_string(sw) + ".pc_switch.u_fault_code";
  svScope handle = svGetScopeFromName(scope.c_str());
  if (!handle) return 0;
  svSetScope(handle);
  return uint32_t(pc_cell_code(int(cell)));
}

int cell_back(int sw, int port, uint32_t cell) {
  std::string scope = "sw" + std::to_string(sw) + ".pc_switch.u_fault_code";
  svScope handle = svGetScopeFromName(scope.c_str());
  if (!handle) return -1;
  svSetScope(handle);
  return pc_cell_back(port, int(cell));
}

bool rewrite_entry(Fabric& f, int sw, const std::string& ram, int address, uint32_t from, uint32_t to) {
  uint32_t mask = cell_code(sw, from) ^ cell_code(sw, to);
  bool ok = mask != 0;
  for (int bit = 0; bit < 32; bit++)
    if ((mask >> bit) & 1) ok &= f.flip_ram_bit(sw, ram, address, bit);
  return ok;
}

// CAM COPIES

uint64_t cam_copy(Fabric& f, int sw, int port, bool output, int copy, int entry) {
  const CamStorage& storage = cam_storage(f, sw, port, output);
  uint64_t value = 0;
  for (int b = 0; b < kCamEntryBits; b++) {
    int index = cam_bit(copy, entry, b);
    value |= uint64_t((storage[index / 32] >> (index % 32)) & 1) << b;
  }
  return value;
}

void flip_cam_bit(Fabric& f, int sw, int port, bool output, int copy, int entry, int bit) {
  CamStorage& storage = cam_storage(f, sw, port, output);
  int index = cam_bit(copy, entry, bit);
  storage[index / 32] ^= 1u << (index % 32);
}

}  // namespace pc
