#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <vector>

#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr uint32_t kNoDetection = 511;  // above the input buffer, so only internal XOFFs allocate input SAQs
constexpr int kSinks = 2;
constexpr int kRounds = 3;
constexpr uint64_t kRoundCycles = 1500;
constexpr size_t kQueued = 16;  // packets waiting at an endnode before its source pauses
constexpr uint64_t kSamplePeriod = 200;
constexpr uint64_t kDrainCycles = 60000;
constexpr int kInFlightCells = 2 * kMaxLen / kCellWords;  // two headers can pass the receiver while a limit goes out

int saqs_held(const Fabric& f, int port) {
  int held = 0;
  for (const auto& e : f.model.switches[0].port[port].in_entry) held += e.valid;
  return held;
}

// CREDIT WATCH
// Every START on rx_data_i is checked, with the cells of the header that
// follows it, against the highest limit that the port had put on tx_data_o
// before it. The partner cannot have heard a later one. Every NAK on tx_data_o
// is sorted by its busy bit, and every limit sent is compared with R as the
// pins show it.
struct CreditWatch {
  uint16_t limit[kPorts] = {};
  uint16_t received[kPorts] = {};
  bool start_open[kPorts] = {};
  uint16_t charge[kPorts] = {};
  uint64_t restarts[kPorts] = {};
  uint64_t starts = 0;
  uint64_t beyond = 0;
  uint64_t naks_busy = 0;
  uint64_t naks_plain = 0;
  bool counting = false;             // limits are counted under traffic only, not the zero limit of a new link
  uint64_t low_limits[kPorts] = {};  // sent while A was below the window
  uint64_t low_with_two[kPorts] = {};

  void step(Fabric& f) {
    uint64_t now = f.cycle - 1;
    Fabric::Switch& sw = f.switches[0];
    for (int p = 0; p < kPorts; p++) {
      if (sw.monitor[p].restarts != restarts[p]) {
        restarts[p] = sw.monitor[p].restarts;
        limit[p] = 0;
        received[p] = 0;
        start_open[p] = false;
      }

      // RECEIVED STARTS
      const Word& in = sw.rx[p];
      if (in.valid && in.ctrl && ctrl_crc_ok(in.data)) {
        int type = ctrl_type(in.data);
        uint64_t body = ctrl_body(in.data);
        if (type == kStart) {
          start_open[p] = true;
          charge[p] = body_charge(body);
        } else if (type == kCharge && cred_diff(body_charge(body), received[p]) > 0) {
          received[p] = body_charge(body);
        }
      } else if (in.valid && !in.ctrl && start_open[p]) {
        start_open[p] = false;
        if (header_crc_ok(in.data)) {
          starts++;
          int cells = cells_of(header_len(in.data));
          uint16_t end = uint16_t(charge[p] + cells);
          if (cred_diff(end, received[p]) > 0) received[p] = end;
          if (cred_diff(end, limit[p]) > 0 && ++beyond <= 8)
            printf("CREDIT cycle %llu: port %d received a START with charge %04x for %d cells beyond the limit %04x "
                   "it sent\n",
                   (unsigned long long)now, p, charge[p], cells, limit[p]);
        }
      }

      // SENT LIMITS AND NAKS
      // A limit that R at the pins has come within the window less two packets
      // of was set by A.
      const Word& out = sw.tx[p];
      if (!out.valid || !out.ctrl || !ctrl_crc_ok(out.data)) continue;
      int type = ctrl_type(out.data);
      uint64_t body = ctrl_body(out.data);
      if (type == kCredit || (type == kAck && body_credit_valid(body))) {
        if (cred_diff(body_limit(body), limit[p]) > 0) limit[p] = body_limit(body);
        if (counting && cred_diff(body_limit(body), received[p]) < kDefaultWindow - kInFlightCells) {
          low_limits[p]++;
          low_with_two[p] += saqs_held(f, p) >= 2;
        }
      } else if (type == kNak && body_busy(body)) {
        naks_busy++;
      } else if (type == kNak && ++naks_plain <= 8) {
        printf("NAK cycle %llu: port %d sent NAK %02x without the busy bit, R %04x, last limit sent %04x, %d input "
               "SAQs in use\n",
               (unsigned long long)now, p, body_seq(body), received[p], limit[p], saqs_held(f, p));
      }
    }
  }
};

}  // namespace

// PROMISED CELLS UNDER CONGESTION
// IN_XOFF is 511, so input SAQs come only from internal XOFFs, with OUT_XOFF 1
// to 4 and OUT_XON 0. Every endnode sends at 40% to 90% of the link rate, half
// of its packets to two sinks that free one cell every 4 to 10 cycles, so the
// DQs for the sinks fill the input buffers and the limits follow the free
// cells. The other six endnodes hold an XOFF for 0/1 now and then, so the
// inputs get SAQs for those outputs, which drain as headers commit into the
// full buffers. No sender passes its limit, so no packet may be refused for
// room and no CREDIT event may be raised.
//
// The sinks hold no XOFF. Their own SAQs would take every packet for them,
// which fills the SAQs to their bound and leaves the DQs empty.
void credit_room(Fabric& f, Checks& checks, const Options& o) {
  std::mt19937_64 rng(o.seed * 613 + 11);
  CreditWatch watch;
  bool sending = false;
  f.on_step = [&] { watch.step(f); };
  if (!bring_up(f, checks, 16)) {
    f.on_step = nullptr;
    return;
  }
  follow_refusals(f);

  // SETUP
  int sinks[kSinks];
  sinks[0] = int(rng() % kPorts);
  sinks[1] = (sinks[0] + 1 + int(rng() % (kPorts - 1))) % kPorts;
  uint32_t out_xoff = 1 + uint32_t(rng() % 4);
  f.apb_write(0, PC_SW_IN_XOFF, kNoDetection);
  f.apb_write(0, PC_SW_OUT_XON, 0);
  f.apb_write(0, PC_SW_OUT_XOFF, out_xoff);
  std::vector<double> load(kPorts);
  printf("Sinks on ports %d and %d, OUT_XOFF %u, OUT_XON 0, IN_XOFF %u\n  load per endnode:", sinks[0], sinks[1],
         out_xoff, kNoDetection);
  for (int n = 0; n < kPorts; n++) {
    load[n] = 0.4 + 0.5 * double(rng() % 1001) / 1000.0;
    printf(" %.2f", load[n]);
  }
  printf("\n");
  f.apb_write(0, PC_SW_ERR_CAP, PC_SW_ERR_CAP_VALID);
  f.apb_write(0, PC_SW_IRQ_STATUS, 0xFFFFFFFFu);
  uint32_t replays_before[kPorts];
  for (int p = 0; p < kPorts; p++) {
    f.apb_write(0, PC_SW_ERRORS(p), 0);
    replays_before[p] = f.apb_read(0, PC_SW_TX_REPLAYS(p));
  }

  // TRAFFIC
  std::vector<double> tokens(kPorts, 0);
  std::vector<int> next_len(kPorts);
  for (auto& len : next_len) len = 1 + int(rng() % kMaxLen);
  std::vector<int> holders;
  for (int n = 0; n < kPorts; n++)
    if (n != sinks[0] && n != sinks[1]) holders.push_back(n);
  std::vector<bool> holding(holders.size(), false);
  std::vector<uint64_t> toggle(holders.size());
  for (auto& t : toggle) t = f.cycle + 20 + rng() % 200;
  int xoff_words = 0;
  f.on_step = [&] {
    watch.step(f);
    if (!sending) return;
    for (int n = 0; n < kPorts; n++) {
      if (f.nodes[n]->queued() > kQueued) {
        tokens[n] = 0;
        continue;
      }
      tokens[n] += load[n];
      if (tokens[n] < next_len[n] + 3) continue;
      int dst;
      if (rng() % 2) {
        dst = sinks[rng() % kSinks];
        if (dst == n) dst = sinks[0] == n ? sinks[1] : sinks[0];
      } else {
        dst = int(rng() % (kPorts - 1));
        if (dst >= n) dst++;
      }
      f.nodes[n]->enqueue(f.model.create(n, dst, next_len[n], f.cycle));
      tokens[n] -= next_len[n] + 3;
      next_len[n] = 1 + int(rng() % kMaxLen);
    }
    for (size_t k = 0; k < holders.size(); k++) {
      if (f.cycle < toggle[k]) continue;
      holding[k] = !holding[k];
      xoff_words++;
      if (holding[k]) {
        f.nodes[holders[k]]->hold_xoff(0, 1);
        toggle[k] = f.cycle + 200 + rng() % 1300;
      } else {
        f.nodes[holders[k]]->release_xoff(0, 1);
        toggle[k] = f.cycle + 50 + rng() % 300;
      }
    }
  };

  // Every error is taken from ERR_CAP as it comes, so the capture shows the
  // first event after each clear.
  std::vector<ErrorEvent> events;
  auto poll = [&](uint64_t cycles, const std::function<bool()>& done) {
    uint64_t end = f.cycle + cycles;
    uint64_t next_sample = f.cycle;
    while (f.cycle < end && !f.assertion_stop && f.model.mismatches < 200) {
      if (done && done()) return true;
      if (f.cycle >= next_sample) {
        f.sample_isolation();
        next_sample = f.cycle + kSamplePeriod;
      }
      ErrorEvent event;
      if (take_error(f, 0, &event)) events.push_back(event);
    }
    return done ? done() : true;
  };

  uint64_t start = f.cycle;
  sending = true;
  watch.counting = true;
  for (int round = 0; round < kRounds; round++) {
    int periods[kSinks];
    for (int k = 0; k < kSinks; k++) {
      periods[k] = 4 + int(rng() % 7);
      f.nodes[sinks[k]]->drain_period = periods[k];
    }
    printf("Round %d: sink %d frees a cell every %d cycles, sink %d every %d\n", round, sinks[0], periods[0], sinks[1],
           periods[1]);
    poll(o.cycles ? o.cycles : kRoundCycles, nullptr);
  }
  sending = false;

  // DRAIN
  for (int sink : sinks) f.nodes[sink]->drain_period = 0;
  for (size_t k = 0; k < holders.size(); k++)
    if (holding[k]) f.nodes[holders[k]]->release_xoff(0, 1);
  uint64_t congested_end = f.cycle;
  bool done = poll(kDrainCycles, [&] {
    for (auto& n : f.nodes)
      if (n->queued() || n->unacked()) return false;
    return f.model.pending() == 0;
  });
  f.on_step = nullptr;
  checks.check(done, "every packet delivered within %llu cycles after the congestion (%llu cycles)",
               (unsigned long long)kDrainCycles, (unsigned long long)(f.cycle - congested_end));
  f.run(200, nullptr);
  ErrorEvent last;
  if (take_error(f, 0, &last)) events.push_back(last);

  // RESULTS
  int peak_in[kPorts] = {};
  for (const auto& sample : f.iso_history) {
    if (sample.cycle < start) continue;
    for (int p = 0; p < kPorts; p++)
      peak_in[p] = std::max(peak_in[p], __builtin_popcount(sample.status[p] & PC_SW_ISO_STATUS_IN_MASK));
  }
  uint32_t errors = 0;
  uint32_t replays = 0;
  int nearly_full = 0;
  printf("XOFF and XON words from the endnodes: %d\n  port  peak input SAQs  limits set by A  with two SAQs  ERRORS  "
         "TX_REPLAYS  RX_DISCARDS\n",
         xoff_words);
  for (int p = 0; p < kPorts; p++) {
    uint32_t count = f.apb_read(0, PC_SW_ERRORS(p));
    uint32_t replayed = f.apb_read(0, PC_SW_TX_REPLAYS(p)) - replays_before[p];
    uint32_t discards = f.apb_read(0, PC_SW_RX_DISCARDS(p));
    printf("  %4d %16d %16llu %14llu %7u %11u %12u\n", p, peak_in[p], (unsigned long long)watch.low_limits[p],
           (unsigned long long)watch.low_with_two[p], count, replayed, discards);
    errors += count;
    replays += replayed;
    nearly_full += watch.low_with_two[p] > 0;
  }
  std::map<uint32_t, int> codes;
  int credit_events = 0;
  for (const auto& e : events) {
    codes[e.code]++;
    if (e.code == PC_SW_ERR_CREDIT && ++credit_events <= 8)
      printf("CREDIT event read at cycle %llu: unit %u, port %u, address %04x\n", (unsigned long long)e.cycle, e.unit,
             e.port, e.address);
  }
  printf("Events captured: %zu of the %u counted in ERRORS.", events.size(), errors);
  for (const auto& [code, n] : codes) printf(" %s %d", error_name(code), n);
  printf("\n");
  uint32_t irq = f.apb_read(0, PC_SW_IRQ_STATUS);
  uint64_t ack_timeouts = 0;
  uint64_t node_replays = 0;
  for (auto& n : f.nodes) {
    ack_timeouts += n->count.ack_timeouts;
    node_replays += n->count.replays;
  }
  printf("STARTs checked against the limit %llu, beyond it %llu. NAKs with the busy bit %llu, without it %llu. "
         "Endnode replays %llu, ACK timeouts %llu. IRQ_STATUS %08x\n",
         (unsigned long long)watch.starts, (unsigned long long)watch.beyond, (unsigned long long)watch.naks_busy,
         (unsigned long long)watch.naks_plain, (unsigned long long)node_replays, (unsigned long long)ack_timeouts, irq);

  checks.check(nearly_full > 0,
               "a port advertised limits set by its free cells while it held two input SAQs (%d ports)", nearly_full);
  checks.check(watch.starts > 0 && watch.beyond == 0,
               "every START within the limit that its port had sent (%llu checked, %llu beyond)",
               (unsigned long long)watch.starts, (unsigned long long)watch.beyond);
  checks.check(watch.naks_plain == 0, "no NAK without the busy bit, so no packet refused for room (%llu)",
               (unsigned long long)watch.naks_plain);
  checks.check(credit_events == 0, "no CREDIT event in ERR_CAP, read throughout the run (%d)", credit_events);
  checks.check(bool(irq & PC_SW_IRQ_ERROR) == (errors > 0), "IRQ_STATUS.ERROR set exactly when ERRORS counted events");
  checks.check(replays == 0, "the switch replayed nothing (TX_REPLAYS %u)", replays);
  checks.check(ack_timeouts == 0 && node_replays <= watch.naks_busy,
               "every endnode replay asked for by a busy NAK of the SAQ bound, no ACK timeout (%llu replays, %llu "
               "timeouts)",
               (unsigned long long)node_replays, (unsigned long long)ack_timeouts);
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
