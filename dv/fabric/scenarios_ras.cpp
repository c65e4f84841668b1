#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr uint32_t kHolTimeout = 2000;
constexpr uint64_t kInLostBound = 17;  // both copies failed to the lost flag of an input entry

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

int lowest_bit(uint32_t bits) { return bits ? __builtin_ctz(bits) : -1; }

bool has_event(const std::vector<ErrorEvent>& events, uint32_t code, uint32_t unit, int port) {
  for (const auto& e : events)
    if (e.code == code && e.unit == unit && (port < 0 || e.port == uint32_t(port))) return true;
  return false;
}

void print_events(const char* title, const std::vector<ErrorEvent>& events) {
  printf("%s: %zu captured\n", title, events.size());
  size_t shown = 0;
  for (const auto& e : events) {
    if (++shown > 12) break;
    printf("  cycle %llu  %s  unit %u  port %u  address %u\n", (unsigned long long)e.cycle, error_name(e.code), e.unit,
           e.port, e.address);
  }
  if (events.size() > shown) printf("  (%zu more)\n", events.size() - shown);
}

uint64_t words_to_others(Fabric& f, int skip) {
  uint64_t words = 0;
  for (int n = 0; n < f.node_count; n++)
    if (n != skip) words += f.model.delivered_words[n];
  return words;
}

// Marks every packet for one endnode as one the switch may drop.
void excuse_destination(Fabric& f, int node) {
  for (uint64_t id = 0; id < f.model.created(); id++)
    if (f.model.packet(id).dst == node && !f.model.packet(id).done) f.model.excuse(id, f.cycle);
}

// Runs until every packet that is not for the given endnode is done.
bool drain_except(Fabric& f, int node, uint64_t cycles) {
  std::vector<uint64_t> open;
  for (uint64_t id = 0; id < f.model.created(); id++)
    if (f.model.packet(id).dst != node && !f.model.packet(id).done) open.push_back(id);
  size_t next = 0;
  return f.run(cycles, [&] {
    while (next < open.size() && f.model.packet(open[next]).done) next++;
    return next == open.size();
  });
}

void hot_sources(Fabric& f, int hot, int count) {
  int made = 0;
  for (int n = 0; n < f.node_count && made < count; n++) {
    if (n == hot) continue;
    f.sources[n].load = 1.0;
    f.sources[n].dst = hot;
    f.sources[n].queue_limit = 16;
    made++;
  }
}

// The input SAQ of port p, among the ports that send to the hot endnode, with
// an entry in use.
bool busy_input_saq(Fabric& f, int hot, int* port, int* entry) {
  for (int p = 0; p < kPorts; p++) {
    if (p == hot) continue;
    uint32_t status = f.apb_read(0, PC_SW_ISO_STATUS(p));
    uint32_t in = field(status, PC_SW_ISO_STATUS_IN_MASK, PC_SW_ISO_STATUS_IN_SHIFT);
    if (in) {
      *port = p;
      *entry = lowest_bit(in);
      return true;
    }
  }
  return false;
}

}  // namespace

// POINTER ERROR
// The endnode after the chosen port holds its credit and the endnode on that
// port sends only to it, with isolation off, so the port's input buffer
// fills with its packets. Two bits are then flipped in one cell link entry of
// that buffer, which the reader or the scrub must find. An entry whose cell
// turns out to be free is rewritten by the buffer (FREE_LINK), and the next
// entry is tried.
//
// In the second case a free-list entry of an input buffer that has taken no
// packet since reset, whose slot s still holds cell s, is flipped to hold
// another free cell. Cell s is then neither free nor owned, which the audit
// must report within one sweep.
void pointer_error(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  const int port = o.port & 7;
  const int target = (port + 1) % f.node_count;
  const int quiet = (port + 2) % f.node_count;  // sends nothing until the leak
  const uint64_t recovery_limit = 256 + 64;     // the 256-cell rebuild at one cell per cycle, and the flush
  const uint64_t sweep = 4 * 256;               // scrub and sweep bound of an input buffer
  f.packet_limit = default_packets(o, 4000, 4000);
  uint64_t start = f.cycle;
  set_sources(f, o.load);
  f.sources[quiet].load = 0;
  f.run(2000, nullptr);

  f.apb_write(0, PC_SW_CTRL, f.apb_read(0, PC_SW_CTRL) & ~PC_SW_CTRL_ISO_EN);
  f.nodes[target]->freeze_credit = true;
  f.sources[port].dst = target;
  f.sources[port].load = 1.0;
  f.run(6000, nullptr);
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_ERRORS(port), 0);
  f.apb_write(0, PC_SW_IN_DROPS(port), 0);
  f.apb_write(0, PC_SW_FLUSHES(port), 0);
  const uint64_t drops_before = f.model.switches[0].port[port].count.drops;
  int waiting = 0;
  for (const auto& [id, flight] : f.model.switches[0].inflight) waiting += flight.in == port;
  checks.check(waiting > 0, "packets from input %d wait in the switch before the flip (%d)", port, waiting);

  // FLIP
  std::string ram = "g_port[" + std::to_string(port) + "].u_inq.u_cbuf.u_link";
  std::vector<ErrorEvent> events;
  uint64_t detected = 0;
  uint64_t flip_cycle = 0;
  int free_entries = 0;
  for (int entry = 0x40; entry < 0x48 && !detected; entry++) {
    bool flipped = f.flip_ram_bit(0, ram, entry, 1) && f.flip_ram_bit(0, ram, entry, 6);
    if (!flipped) {
      checks.check(false, "two bits flipped in cell link entry %d of %s", entry, ram.c_str());
      break;
    }
    flip_cycle = f.cycle;
    bool free_cell = false;
    f.run(sweep, [&] {
      ErrorEvent e;
      if (!take_error(f, 0, &e)) return false;
      events.push_back(e);
      if (e.code == PC_SW_ERR_PTR_DBE && !detected) detected = e.cycle;
      free_cell |= e.code == PC_SW_ERR_FREE_LINK && e.address == uint32_t(entry);
      return detected != 0 || free_cell;
    });
    free_entries += free_cell;
    printf("Cell link entry %d of input %d: two bits flipped at cycle %llu, %s\n", entry, port,
           (unsigned long long)flip_cycle,
           detected ? "PTR_DBE" : free_cell ? "FREE_LINK, the cell was free" : "nothing reported");
  }
  checks.check(detected && has_event(events, PC_SW_ERR_PTR_DBE, PC_SW_UNIT_INQ, port),
               "PTR_DBE of the input queues of port %d captured within one sweep (%llu cycles after the flip, %d free "
               "entries tried first)",
               port, detected ? (unsigned long long)(detected - flip_cycle) : 0ull, free_entries);

  // The model writes off what the flush drops and what was crossing to an output
  // at the time. A fence, which the flush must not set, would also lose every
  // packet of the port and for its output.
  bool fenced = f.apb_read(0, PC_SW_PORT_CTRL(port)) & PC_SW_PORT_CTRL_FENCE;
  auto excuse_held = [&] {
    if (!fenced) return;
    for (const auto& [id, flight] : f.model.switches[0].inflight)
      if (flight.in == port || flight.out == port) f.model.excuse(id, f.cycle);
  };
  excuse_held();
  f.nodes[target]->freeze_credit = false;
  f.sources[port].dst = -1;
  f.sources[port].load = o.load;

  // FENCE
  // A fence left in PORT_CTRL is a failure, checked below. It is cleared once
  // the rebuild has had its time so that the rest of the run can go on.
  uint64_t base = detected;
  if (fenced) {
    f.run(recovery_limit, [&] {
      if (f.cycle % 8 == 0) excuse_held();
      return false;
    });
    excuse_held();
    f.apb_write(0, PC_SW_PORT_CTRL(port), 0);
    base = f.cycle;
  }

  // RECOVERY
  uint32_t committed = f.apb_read(0, PC_SW_RX_PKTS(port));
  uint64_t recovered = 0;
  f.run(5000, [&] {
    if (f.cycle % 8 == 0 && f.apb_read(0, PC_SW_RX_PKTS(port)) != committed) recovered = f.cycle;
    return recovered != 0;
  });
  collect_errors(f, 0, 200, &events);
  print_events("Errors after the flip", events);
  uint32_t control = f.apb_read(0, PC_SW_PORT_CTRL(port));
  uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port));
  uint32_t drops = f.apb_read(0, PC_SW_IN_DROPS(port));
  uint32_t flushes = f.apb_read(0, PC_SW_FLUSHES(port));
  uint32_t irq = f.apb_read(0, PC_SW_IRQ_STATUS);
  uint64_t reported = f.model.switches[0].port[port].count.drops - drops_before;
  printf("Port %d: flush detected at cycle %llu, %s, first commit after it at %llu, ERRORS %u, IN_DROPS %u, "
         "FLUSHES %u, PORT_CTRL %08x, IRQ_STATUS %08x, %llu drops on the observation interface\n",
         port, (unsigned long long)detected, fenced ? "fenced and cleared by software" : "not fenced",
         (unsigned long long)recovered, errors, drops, flushes, control, irq, (unsigned long long)reported);
  checks.check(recovered && recovered - base <= recovery_limit,
               "input %d commits packets again within %llu cycles of the %s (%lld)", port,
               (unsigned long long)recovery_limit, fenced ? "fence clear" : "error",
               recovered ? (long long)(recovered - base) : -1ll);
  checks.check(errors >= 1, "ERRORS of port %d counts the event (%u)", port, errors);
  checks.check(drops >= 1 && drops == reported,
               "IN_DROPS of port %d counts every drop that its input queues reported (%u of %llu)", port, drops,
               (unsigned long long)reported);
  checks.check(flushes == 1, "one flush of port %d counted in FLUSHES (%u)", port, flushes);
  checks.check(!fenced, "PTR_DBE fences the input side only while the flush runs, PORT_CTRL.FENCE stays clear");
  f.apb_write(0, PC_SW_CTRL, f.apb_read(0, PC_SW_CTRL) | PC_SW_CTRL_ISO_EN);
  f.run(2000, nullptr);

  // LEAK
  const int slot = 0x20;
  std::string free_ram = "g_port[" + std::to_string(quiet) + "].u_inq.u_cbuf.u_free.u_ram";
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_AUDIT_FAILS(quiet), 0);
  f.apb_write(0, PC_SW_FLUSHES(quiet), 0);
  bool rewritten = rewrite_entry(f, 0, free_ram, slot, slot, slot ^ 1);
  uint64_t leak_cycle = f.cycle;
  checks.check(rewritten, "free-list slot %d of %s rewritten from cell %d to cell %d (bits %03x flipped)", slot,
               free_ram.c_str(), slot, slot ^ 1, cell_code(0, slot) ^ cell_code(0, slot ^ 1));
  std::vector<ErrorEvent> audit;
  uint64_t found = 0;
  f.run(sweep + 64, [&] {
    ErrorEvent e;
    if (!take_error(f, 0, &e)) return false;
    audit.push_back(e);
    bool audit_code = e.code == PC_SW_ERR_AUDIT_LOST || e.code == PC_SW_ERR_AUDIT_POP || e.code == PC_SW_ERR_AUDIT_PUSH;
    if (audit_code && e.unit == PC_SW_UNIT_INQ && e.port == uint32_t(quiet)) found = e.cycle;
    return found != 0;
  });
  collect_errors(f, 0, 400, &audit);
  print_events("Errors after the leak", audit);
  uint32_t audit_fails = f.apb_read(0, PC_SW_AUDIT_FAILS(quiet));
  uint32_t leak_flushes = f.apb_read(0, PC_SW_FLUSHES(quiet));
  checks.check(found && found - leak_cycle <= sweep,
               "the audit of input %d reports the lost cell within one sweep of %llu cycles (%lld)", quiet,
               (unsigned long long)sweep, found ? (long long)(found - leak_cycle) : -1ll);
  checks.check(audit_fails >= 1 && leak_flushes == 1, "AUDIT_FAILS (%u) and FLUSHES (%u) of port %d count it",
               audit_fails, leak_flushes, quiet);

  f.sources[quiet].load = o.load;
  committed = f.apb_read(0, PC_SW_RX_PKTS(quiet));
  f.run(3000, nullptr);
  uint32_t later = f.apb_read(0, PC_SW_RX_PKTS(quiet));
  checks.check(later != committed, "input %d commits packets after the audit flush (%u)", quiet, later - committed);

  // REWRITTEN LINK
  // The port's buffer fills again behind the held credit. The cell link of a
  // waiting packet is rewritten to the valid codeword of a cell of another
  // packet, which the reader must find as AUDIT_LINK before it frees a wrong
  // cell. The port then recovers like after the flip.
  f.apb_write(0, PC_SW_CTRL, f.apb_read(0, PC_SW_CTRL) & ~PC_SW_CTRL_ISO_EN);
  f.nodes[target]->freeze_credit = true;
  f.sources[port].dst = target;
  f.sources[port].load = 1.0;
  f.run(6000, nullptr);
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_FLUSHES(port), 0);
  f.apb_write(0, PC_SW_AUDIT_FAILS(port), 0);
  int from = -1;
  int to = -1;
  int wrong = -1;
  for (uint32_t cell = 0; cell < 256 && from < 0; cell++) {
    int back = cell_back(0, port, cell);
    if (back >= 0 && uint32_t(back) != cell && cell_back(0, port, uint32_t(back)) >= 0) {
      from = back;
      to = int(cell);
    }
  }
  // The first cell of the packet that holds the link, found through the tags, so that the
  // new target is the first cell of another packet.
  int first = from;
  for (int step = 0; step < 8 && first >= 0 && cell_back(0, port, uint32_t(first)) != first; step++)
    first = cell_back(0, port, uint32_t(first));
  for (uint32_t cell = 0; cell < 256 && from >= 0 && wrong < 0; cell++)
    if (cell_back(0, port, cell) == int(cell) && int(cell) != first) wrong = int(cell);
  std::string link_ram = "g_port[" + std::to_string(port) + "].u_inq.u_cbuf.u_link";
  bool relinked = from >= 0 && wrong >= 0 && rewrite_entry(f, 0, link_ram, from, to, wrong);
  uint64_t relink_cycle = f.cycle;
  checks.check(relinked, "cell link of cell %d of input %d rewritten from cell %d to cell %d, which another packet holds",
               from, port, to, wrong);
  f.nodes[target]->freeze_credit = false;
  f.sources[port].dst = -1;
  f.sources[port].load = o.load;
  std::vector<ErrorEvent> chain;
  uint64_t chain_found = 0;
  bool wrong_free = false;
  f.run(20000, [&] {
    ErrorEvent e;
    if (!take_error(f, 0, &e)) return false;
    chain.push_back(e);
    bool here = e.unit == PC_SW_UNIT_INQ && e.port == uint32_t(port);
    if (here && !chain_found && (e.code == PC_SW_ERR_AUDIT_PUSH || e.code == PC_SW_ERR_AUDIT_POP ||
                                 e.code == PC_SW_ERR_AUDIT_LOST))
      wrong_free = true;
    if (here && e.code == PC_SW_ERR_AUDIT_LINK && e.address == uint32_t(from)) chain_found = e.cycle;
    return chain_found != 0;
  });
  collect_errors(f, 0, 400, &chain);
  print_events("Errors after the rewritten link", chain);
  committed = f.apb_read(0, PC_SW_RX_PKTS(port));
  uint64_t relinked_again = 0;
  f.run(5000, [&] {
    if (f.cycle % 8 == 0 && f.apb_read(0, PC_SW_RX_PKTS(port)) != committed) relinked_again = f.cycle;
    return relinked_again != 0;
  });
  uint32_t chain_flushes = f.apb_read(0, PC_SW_FLUSHES(port));
  uint32_t chain_fails = f.apb_read(0, PC_SW_AUDIT_FAILS(port));
  bool chain_fenced = f.apb_read(0, PC_SW_PORT_CTRL(port)) & PC_SW_PORT_CTRL_FENCE;
  printf("Port %d: link rewritten at cycle %llu, AUDIT_LINK at %llu, first commit after it at %llu, FLUSHES %u, "
         "AUDIT_FAILS %u\n",
         port, (unsigned long long)relink_cycle, (unsigned long long)chain_found, (unsigned long long)relinked_again,
         chain_flushes, chain_fails);
  checks.check(chain_found != 0, "AUDIT_LINK of input %d at cell %d captured in ERR_CAP", port, from);
  checks.check(!wrong_free, "no audit event of input %d for a wrong free before AUDIT_LINK", port);
  checks.check(chain_flushes == 1 && chain_fails >= 1, "FLUSHES (%u) and AUDIT_FAILS (%u) of port %d count it",
               chain_flushes, chain_fails, port);
  checks.check(!chain_fenced, "AUDIT_LINK leaves PORT_CTRL.FENCE clear");
  checks.check(relinked_again && relinked_again - chain_found <= 5000, "input %d commits packets again after the flush",
               port);
  f.apb_write(0, PC_SW_CTRL, f.apb_read(0, PC_SW_CTRL) | PC_SW_CTRL_ISO_EN);

  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "every packet delivered or excused after the flush, other ports lose nothing");
  report(f, checks, start, f.cycle, false);
}

// HEAD-OF-QUEUE TIMEOUT
// One endnode stops returning credit for good. Its packets wait at the heads
// of their queues until the timeout discards them, and the other destinations
// must keep their throughput.
void hol_timeout(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  const int victim = o.port & 7;
  f.apb_write(0, PC_SW_HOL_TIMEOUT, kHolTimeout);
  set_sources(f, o.load);
  f.run(2000, nullptr);
  uint64_t start = f.cycle;

  // BEFORE
  uint64_t words = words_to_others(f, victim);
  f.run(6000, nullptr);
  double before = double(words_to_others(f, victim) - words) / 6000.0;

  // FROZEN
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  for (int p = 0; p < kPorts; p++) {
    f.apb_write(0, PC_SW_IN_DROPS(p), 0);
    f.apb_write(0, PC_SW_OUT_DROPS(p), 0);
    f.apb_write(0, PC_SW_HOL_TIMEOUTS(p), 0);
  }
  f.nodes[victim]->freeze_credit = true;
  uint64_t frozen = f.cycle;
  std::vector<ErrorEvent> events;
  collect_errors(f, 0, 4 * kHolTimeout, &events);
  words = words_to_others(f, victim);
  uint64_t after_start = f.cycle;
  collect_errors(f, 0, 8000, &events);
  double after = double(words_to_others(f, victim) - words) / double(f.cycle - after_start);
  print_events("Errors after the credit stopped", events);

  uint64_t first_timeout = 0;
  int out_timeouts = 0;
  int in_timeouts = 0;
  for (const auto& e : events) {
    if (e.code != PC_SW_ERR_HOL_TIMEOUT) continue;
    if (!first_timeout) first_timeout = e.cycle;
    out_timeouts += e.unit == PC_SW_UNIT_OUTQ;
    in_timeouts += e.unit == PC_SW_UNIT_INQ;
  }
  uint32_t in_drops = 0;
  uint32_t out_drops = 0;
  for (int p = 0; p < kPorts; p++) {
    in_drops += f.apb_read(0, PC_SW_IN_DROPS(p));
    out_drops += f.apb_read(0, PC_SW_OUT_DROPS(p));
  }
  printf("Endnode %d returns no credit from cycle %llu. First HOL_TIMEOUT captured at %llu, %d from output queues, "
         "%d from input queues. IN_DROPS %u, OUT_DROPS %u (all ports)\n",
         victim, (unsigned long long)frozen, (unsigned long long)first_timeout, out_timeouts, in_timeouts, in_drops,
         out_drops);
  printf("Throughput to the other destinations: %.3f words per cycle before, %.3f after the timeouts began\n", before,
         after);
  checks.check(first_timeout && first_timeout >= frozen + kHolTimeout,
               "heads for endnode %d time out, not before HOL_TIMEOUT (%u cycles) has passed", victim, kHolTimeout);
  checks.check(in_drops + out_drops > 0, "the discarded heads are counted in IN_DROPS or OUT_DROPS (%u)",
               in_drops + out_drops);
  // The heads go on timing out while the registers are read, so the count
  // must lie between the drops read before it and those read after it.
  uint32_t timeouts = 0;
  for (int p = 0; p < kPorts; p++) timeouts += f.apb_read(0, PC_SW_HOL_TIMEOUTS(p));
  uint32_t drops_after = 0;
  for (int p = 0; p < kPorts; p++)
    drops_after += f.apb_read(0, PC_SW_IN_DROPS(p)) + f.apb_read(0, PC_SW_OUT_DROPS(p));
  checks.check(timeouts >= in_drops + out_drops && timeouts <= drops_after,
               "HOL_TIMEOUTS of all ports count every discard (%u, drops %u before and %u after)", timeouts,
               in_drops + out_drops, drops_after);
  checks.check(after >= 0.9 * before, "throughput to the other destinations recovers to within 10%% (%.1f%%)",
               before > 0 ? 100.0 * after / before : 0.0);

  // Packets for the frozen endnode may be discarded. Every other packet must arrive.
  stop_sources(f);
  excuse_destination(f, victim);
  bool done = drain_except(f, victim, 200000);
  checks.check(done, "every packet for the other endnodes delivered");
  report(f, checks, start, f.cycle, false);
}

// The frozen endnode holds an XOFF for every packet to it, so its output
// isolates them, the output SAQ notifies the inputs and their new SAQs start in
// Xoff. A head of such a SAQ times out.
void hol_timeout_xoff(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  const int victim = o.port & 7;
  f.apb_write(0, PC_SW_HOL_TIMEOUT, kHolTimeout);
  set_sources(f, o.load);
  hot_sources(f, victim, 3);
  f.run(2000, nullptr);
  uint64_t start = f.cycle;
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);

  f.nodes[victim]->hold_xoff(0, 1);
  std::vector<ErrorEvent> events;
  uint32_t saqs = 0;
  uint64_t end = f.cycle + 6 * kHolTimeout;
  while (f.cycle < end && !f.watchdog_fired) {
    collect_errors(f, 0, 200, &events);
    for (int p = 0; p < kPorts; p++)
      if (p != victim) saqs |= f.apb_read(0, PC_SW_ISO_STATUS(p)) & PC_SW_ISO_STATUS_IN_MASK;
  }
  print_events("Errors while the endnode holds its XOFF", events);
  bool saq_timeout = false;
  for (const auto& e : events)
    saq_timeout |= e.code == PC_SW_ERR_HOL_TIMEOUT && e.unit == PC_SW_UNIT_INQ && e.address >= 8 && e.address < 12;
  checks.check(saqs != 0, "inputs hold SAQs for the held prefix");
  checks.check(saq_timeout, "a head of an input SAQ in Xoff timed out (HOL_TIMEOUT of the input queues, queue 8 to 11)");

  stop_sources(f);
  excuse_destination(f, victim);
  bool done = drain_except(f, victim, 200000);
  checks.check(done, "every packet for the other endnodes delivered");
  report(f, checks, start, f.cycle, false);
}

// CAM PARITY
// Hot-spot traffic to endnode 0 keeps input SAQs in use. One copy of an input
// entry and one copy of an output entry are flipped and must be repaired in
// place. Then both copies of an input entry are flipped, and the entry must
// drain and be freed while its port goes on.
void cam_parity(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  const int hot = 0;
  f.packet_limit = 0;
  set_sources(f, o.load);
  hot_sources(f, hot, 4);
  f.run(3000, nullptr);
  uint64_t start = f.cycle;

  // INPUT ENTRY, ONE COPY
  int port = -1;
  int entry = -1;
  bool found = busy_input_saq(f, hot, &port, &entry);
  checks.check(found, "an input SAQ in use under the hot spot (port %d, entry %d)", port, entry);
  if (found) {
    uint64_t copy0 = cam_copy(f, 0, port, false, 0, entry);
    uint64_t copy1 = cam_copy(f, 0, port, false, 1, entry);
    printf("Input CAM of port %d, entry %d: copies %09llx and %09llx\n", port, entry, (unsigned long long)copy0,
           (unsigned long long)copy1);
    checks.check(copy0 == copy1 && copy0 != 0, "both copies of the entry agree");
    f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
    f.apb_write(0, PC_SW_ERRORS(port), 0);
    f.apb_write(0, PC_SW_CAM_REPAIRS(port), 0);
    uint64_t naks = f.switches[0].monitor[port].tx_naks;
    uint32_t discards = f.apb_read(0, PC_SW_RX_DISCARDS(port));
    flip_cam_bit(f, 0, port, false, 0, entry, 3);
    uint64_t flip_cycle = f.cycle;
    printf("Copy 0 flipped to %09llx\n", (unsigned long long)cam_copy(f, 0, port, false, 0, entry));

    // Read the copies and ISO_STATUS as soon as the CAM_PARITY event is taken,
    // because the SAQ goes on draining and may be released by the usual rules
    // within the window.
    std::vector<ErrorEvent> events;
    uint64_t end = f.cycle + 200;
    while (f.cycle < end && !f.watchdog_fired && !f.assertion_stop && !f.mismatch_stop &&
           !has_event(events, PC_SW_ERR_CAM_PARITY, PC_SW_UNIT_INQ, port)) {
      ErrorEvent event;
      if (take_error(f, 0, &event)) events.push_back(event);
    }
    uint64_t seen = f.cycle;
    bool repaired = cam_copy(f, 0, port, false, 0, entry) == copy1 && cam_copy(f, 0, port, false, 1, entry) == copy1;
    uint32_t in = field(f.apb_read(0, PC_SW_ISO_STATUS(port)), PC_SW_ISO_STATUS_IN_MASK, PC_SW_ISO_STATUS_IN_SHIFT);
    if (f.cycle < end) collect_errors(f, 0, end - f.cycle, &events);
    print_events("Errors after one input copy flipped", events);
    uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port));
    checks.check(has_event(events, PC_SW_ERR_CAM_PARITY, PC_SW_UNIT_INQ, port) && errors >= 1,
                 "CAM_PARITY of the input queues of port %d captured and counted (ERRORS %u)", port, errors);
    checks.check(repaired && ((in >> entry) & 1),
                 "the flipped copy rewritten from the other, the SAQ still in use when the event was taken "
                 "(%llu cycles after the flip, ISO_STATUS input field %x)",
                 (unsigned long long)(seen - flip_cycle), in);
    uint32_t repairs = f.apb_read(0, PC_SW_CAM_REPAIRS(port));
    checks.check(repairs == 1, "CAM_REPAIRS of port %d counts one repair (%u)", port, repairs);
    checks.check(f.switches[0].monitor[port].tx_naks == naks && f.apb_read(0, PC_SW_RX_DISCARDS(port)) == discards,
                 "no packet refused on port %d", port);
  }

  // OUTPUT ENTRY, ONE COPY
  // Endnode 0 holds an XOFF that every packet to it matches, so output 0
  // allocates a SAQ for it.
  f.nodes[hot]->hold_xoff(0, 1);
  f.run(600, nullptr);
  uint32_t out = field(f.apb_read(0, PC_SW_ISO_STATUS(hot)), PC_SW_ISO_STATUS_OUT_MASK, PC_SW_ISO_STATUS_OUT_SHIFT);
  entry = lowest_bit(out);
  checks.check(entry >= 0, "output %d holds a SAQ for the XOFF of its endnode (ISO_STATUS output field %x)", hot, out);
  if (entry >= 0) {
    uint64_t copy0 = cam_copy(f, 0, hot, true, 0, entry);
    uint64_t copy1 = cam_copy(f, 0, hot, true, 1, entry);
    printf("Output CAM of port %d, entry %d: copies %09llx and %09llx\n", hot, entry, (unsigned long long)copy0,
           (unsigned long long)copy1);
    f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
    f.apb_write(0, PC_SW_ERRORS(hot), 0);
    f.apb_write(0, PC_SW_CAM_REPAIRS(hot), 0);
    flip_cam_bit(f, 0, hot, true, 1, entry, 2);
    printf("Copy 1 flipped to %09llx\n", (unsigned long long)cam_copy(f, 0, hot, true, 1, entry));
    std::vector<ErrorEvent> events;
    collect_errors(f, 0, 200, &events);
    print_events("Errors after one output copy flipped", events);
    uint32_t errors = f.apb_read(0, PC_SW_ERRORS(hot));
    bool repaired = cam_copy(f, 0, hot, true, 0, entry) == copy0 && cam_copy(f, 0, hot, true, 1, entry) == copy0;
    uint32_t still = field(f.apb_read(0, PC_SW_ISO_STATUS(hot)), PC_SW_ISO_STATUS_OUT_MASK, PC_SW_ISO_STATUS_OUT_SHIFT);
    checks.check(has_event(events, PC_SW_ERR_CAM_PARITY, PC_SW_UNIT_OUTQ, hot) && errors >= 1,
                 "CAM_PARITY of the output queues of port %d captured and counted (ERRORS %u)", hot, errors);
    checks.check(repaired && copy0 == copy1, "the flipped output copy rewritten from the other");
    checks.check((still >> entry) & 1, "the output SAQ stays in use");
    uint32_t repairs = f.apb_read(0, PC_SW_CAM_REPAIRS(hot));
    checks.check(repairs == 1, "CAM_REPAIRS of port %d counts one repair (%u)", hot, repairs);
  }
  f.nodes[hot]->release_xoff(0, 1);
  f.run(3000, nullptr);

  // BOTH COPIES
  found = busy_input_saq(f, hot, &port, &entry);
  checks.check(found, "an input SAQ in use before both copies are flipped (port %d, entry %d)", port, entry);
  if (found) {
    f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
    f.apb_write(0, PC_SW_ERRORS(port), 0);
    f.apb_write(0, PC_SW_CAM_LOST(port), 0);
    uint32_t discards_before = f.apb_read(0, PC_SW_RX_DISCARDS(port));
    flip_cam_bit(f, 0, port, false, 0, entry, 4);
    flip_cam_bit(f, 0, port, false, 1, entry, 4);
    printf("Input CAM of port %d, entry %d: copies flipped to %09llx and %09llx\n", port, entry,
           (unsigned long long)cam_copy(f, 0, port, false, 0, entry),
           (unsigned long long)cam_copy(f, 0, port, false, 1, entry));
    uint64_t flip_cycle = f.cycle;

    // LOST WITHIN ONE SCRUB PASS
    // Both copies fail from flip_cycle on, so the scrub checks the entry by flip_cycle + 15 and the entry is lost
    // by the rewrite cycle after it. The lost flag shows a cycle later.
    const QueueEntry& mirrored = f.model.switches[0].port[port].in_entry[entry];
    uint64_t lost_at = 0;
    f.run(64, [&] {
      if (mirrored.valid && mirrored.lost) lost_at = mirrored.lost_since;
      return lost_at != 0;
    });
    checks.check(lost_at && lost_at <= flip_cycle + kInLostBound,
                 "the entry shows lost %lld cycles after both copies failed (at most %llu)",
                 lost_at ? (long long)(lost_at - flip_cycle) : -1ll, (unsigned long long)kInLostBound);

    std::vector<ErrorEvent> events;
    uint64_t freed = 0;
    while (!freed && f.cycle < flip_cycle + 20000 && !f.watchdog_fired) {
      collect_errors(f, 0, 100, &events);
      uint32_t in = field(f.apb_read(0, PC_SW_ISO_STATUS(port)), PC_SW_ISO_STATUS_IN_MASK, PC_SW_ISO_STATUS_IN_SHIFT);
      if (!((in >> entry) & 1)) freed = f.cycle;
    }
    print_events("Errors after both copies flipped", events);
    uint32_t errors = f.apb_read(0, PC_SW_ERRORS(port));
    uint32_t discards = f.apb_read(0, PC_SW_RX_DISCARDS(port)) - discards_before;
    printf("Entry %d of input %d freed %lld cycles after the flip, %u headers refused meanwhile\n", entry, port,
           freed ? (long long)(freed - flip_cycle) : -1ll, discards);
    checks.check(has_event(events, PC_SW_ERR_CAM_LOST, PC_SW_UNIT_INQ, port) && errors >= 1,
                 "CAM_LOST of the input queues of port %d captured and counted (ERRORS %u)", port, errors);
    checks.check(freed != 0, "the lost entry drains and is freed");
    checks.check(discards > 0, "headers on port %d refused while the entry is lost (RX_DISCARDS %u)", port, discards);
    uint32_t lost = f.apb_read(0, PC_SW_CAM_LOST(port));
    checks.check(lost == 1, "CAM_LOST of port %d counts the entry once (%u)", port, lost);

    uint32_t committed = f.apb_read(0, PC_SW_RX_PKTS(port));
    f.run(2000, nullptr);
    uint32_t later = f.apb_read(0, PC_SW_RX_PKTS(port));
    checks.check(later != committed, "input %d commits packets again after the entry is freed (%u)", port,
                 later - committed);
  }

  stop_sources(f);
  bool done = drain(f, o.cycles ? o.cycles : 400000);
  checks.check(done, "every packet delivered once and in order");
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
