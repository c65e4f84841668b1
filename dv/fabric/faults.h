#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fabric.h"
#include "pc_switch_regs.h"

namespace pc {

// ERROR CAPTURE
struct ErrorEvent {
  uint64_t cycle;  // cycle of the read that found it
  uint32_t code;
  uint32_t unit;
  uint32_t port;
  uint32_t address;
};

const char* error_name(uint32_t code);

// Reads ERR_CAP and, if it holds an error, reads ERR_INFO and clears the capture.
bool take_error(Fabric& f, int sw, ErrorEvent* event);

// Runs for the given cycles, taking every captured error as it comes. Only the
// first error after each clear is captured, so a burst shows its first event.
void collect_errors(Fabric& f, int sw, uint64_t cycles, std::vector<ErrorEvent>* events);

// REFUSED PACKETS
// A packet that the input queues refuse after its whole packet has crossed the
// pins is taken back from the reference model, so that its replay is a new
// arrival. Only links to endnodes are followed.
void follow_refusals(Fabric& f);
uint64_t refusals(int sw, int port);

// BUFFER ENTRIES
// Codeword of a cell index as the input buffer stores it in its cell link and
// free-list entries. The code is linear, so flipping the bits of
// code(a) ^ code(b) turns an entry that holds a into one that holds b.
uint32_t cell_code(int sw, uint32_t cell);
bool rewrite_entry(Fabric& f, int sw, const std::string& ram, int address, uint32_t from, uint32_t to);

// The cell whose link names an owned cell of a port's input buffer (the cell
// itself for the first cell of a packet), or -1 for a free cell.
int cell_back(int sw, int port, uint32_t cell);

// CAM COPIES
// Entry k of copy c of the CAM in a port's input or output queues, as
// {parity, length, prefix}.
constexpr int kCamEntries = 4;
constexpr int kCamEntryBits = 35;
uint64_t cam_copy(Fabric& f, int sw, int port, bool output, int copy, int entry);
void flip_cam_bit(Fabric& f, int sw, int port, bool output, int copy, int entry, int bit);

}  // namespace pc
