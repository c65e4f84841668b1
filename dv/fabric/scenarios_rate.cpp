#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "scenario.h"

namespace pc {

namespace {

// ACK and CREDIT may each take one word in 16 cycles on top of the three
// framing words (START, header, END) of every packet.
constexpr double kControlShare = 2.0 / kCtrlMinGap;
constexpr uint64_t kIdleLatency = 24;
constexpr uint64_t kDecodeCycles = 8;  // a received ACK or credit limit is surely in effect after this
constexpr double kLinkGbps = 6.144;

struct OutputTally {
  uint64_t payload = 0;
  uint64_t ends = 0;
  uint64_t framing = 0;
  uint64_t control = 0;
  uint64_t idle_inside = 0;
  uint64_t idle_between = 0;
  uint64_t waits = 0;        // idle words between packets while a whole packet waited for this output
  uint64_t gaps_inside = 0;  // idle words inside a packet that was whole at its input before its START
};

struct Waiting {
  uint64_t cycle;  // its END at the input
  int len;
};

struct Sent {
  uint8_t seq;
  int words;
};

// The transmitter's replay and credit state is followed from the words at the
// pins, so that an output that waits for replay room or credit is not taken
// for one that leaves a gap.
struct OutputState {
  bool inside = false;
  bool whole = false;
  bool header_next = false;
  std::vector<Waiting> received;  // packets for this output, whole at their input
  size_t started = 0;
  uint8_t start_seq = 0;
  uint16_t start_charge = 0;
  std::deque<Sent> unacked;
  int replay_words = 0;
  uint16_t charge = 0;
  uint16_t limit = 0;
  std::deque<std::pair<uint64_t, Word>> heard;
};

void retire(OutputState& s, uint8_t next) {
  while (!s.unacked.empty()) {
    int d = seq_diff(next, s.unacked.front().seq);
    if (d == 0 || d >= 128) break;
    s.replay_words -= s.unacked.front().words;
    s.unacked.pop_front();
  }
}

void hear(OutputState& s, const Word& w) {
  if (!w.valid || !w.ctrl || !ctrl_crc_ok(w.data)) return;
  uint64_t body = ctrl_body(w.data);
  int type = ctrl_type(w.data);
  if (type == kAck || type == kNak) retire(s, body_seq(body));
  if (type == kCredit || (type == kAck && body_credit_valid(body)))
    if (cred_diff(body_limit(body), s.limit) > 0) s.limit = body_limit(body);
}

std::vector<int> derangement(std::mt19937_64& rng, const std::vector<int>& avoid) {
  std::vector<int> perm(kPorts);
  for (int p = 0; p < kPorts; p++) perm[p] = p;
  for (;;) {
    std::shuffle(perm.begin(), perm.end(), rng);
    bool ok = true;
    for (int p = 0; p < kPorts; p++) ok &= perm[p] != p && perm[p] != avoid[p];
    if (ok) return perm;
  }
}

}  // namespace

// Every endnode keeps a short queue of packets to its partner in a
// permutation, so every input and every output link runs at full load.
void line_rate(Fabric& f, Checks& checks, const Options& o) {
  if (!bring_up(f, checks, 16)) return;
  Fabric::Switch& sw = f.switches[0];
  std::mt19937_64 rng(o.seed * 31 + 5);
  const uint64_t window = o.cycles ? o.cycles : 4000;
  const size_t depth = 8;

  std::vector<int> shift(kPorts);
  for (int p = 0; p < kPorts; p++) shift[p] = (p + 1) % kPorts;
  std::vector<int> shuffled = derangement(rng, shift);
  const std::vector<std::vector<int>> perms = {shift, shuffled};

  // OUTPUT LINK OBSERVATION
  std::vector<OutputState> state(kPorts);
  std::vector<OutputTally> tally(kPorts);
  bool counting = false;
  for (int p = 0; p < kPorts; p++) {
    auto previous = sw.monitor[p].rx.on_packet;
    sw.monitor[p].rx.on_packet = [previous, &state](const RxPacket& pkt) {
      if (previous) previous(pkt);
      state[header_route(pkt.header) & 7].received.push_back({pkt.end_cycle, header_len(pkt.header)});
    };
  }
  auto observe = [&] {
    for (int p = 0; p < kPorts; p++) {
      const Word& w = sw.tx[p];
      OutputState& s = state[p];
      OutputTally& t = tally[p];
      s.heard.push_back({f.cycle, sw.rx[p]});
      while (!s.heard.empty() && s.heard.front().first + kDecodeCycles <= f.cycle) {
        hear(s, s.heard.front().second);
        s.heard.pop_front();
      }
      if (!w.ctrl) {
        if (counting) (s.header_next ? t.framing : t.payload)++;
        if (s.header_next) {
          int len = header_len(w.data);
          s.unacked.push_back({s.start_seq, len + 1});
          s.replay_words += len + 1;
          s.charge = uint16_t(s.start_charge + cells_of(len));
        }
        s.header_next = false;
        continue;
      }
      int type = ctrl_type(w.data);
      if (type == kStart) {
        s.inside = true;
        s.header_next = true;
        s.whole = s.started < s.received.size() && f.cycle > s.received[s.started].cycle + kIdleLatency;
        s.started++;
        s.start_seq = body_seq(ctrl_body(w.data));
        s.start_charge = body_charge(ctrl_body(w.data));
        if (counting) t.framing++;
      } else if (type == kEnd || type == kEndNull) {
        s.inside = false;
        if (counting) {
          t.framing++;
          t.ends++;
        }
      } else if (type == kIdle) {
        if (!counting) continue;
        if (s.inside) {
          t.idle_inside++;
          if (s.whole) t.gaps_inside++;
          continue;
        }
        t.idle_between++;
        if (s.started >= s.received.size()) continue;
        const Waiting& next = s.received[s.started];
        bool room = s.replay_words + next.len + 1 <= kReplayWords && cred_diff(s.limit, s.charge) >= cells_of(next.len);
        if (room && f.cycle > next.cycle + kIdleLatency) t.waits++;
      } else if (counting) {
        t.control++;
      }
    }
  };

  // TRAFFIC
  int size = 1;
  std::vector<int> partner = shift;
  std::vector<uint64_t> phase_ids;
  auto feed = [&] {
    for (int n = 0; n < kPorts; n++) {
      while (f.nodes[n]->queued() < depth) {
        int len = size ? size : 1 + int(rng() % kMaxLen);
        uint64_t id = f.model.create(n, partner[n], len, f.cycle);
        f.nodes[n]->enqueue(id);
        phase_ids.push_back(id);
      }
    }
  };
  // The words are observed in every cycle, also in those that the isolation
  // samples spend in APB reads, or the goodput would come out short.
  f.on_step = observe;
  auto step = [&] {
    feed();
    return false;
  };

  struct Row {
    std::string name;
    int perm;
    double low;
    double mean;
    double target;
    uint64_t idle;
    uint64_t waits;
    uint64_t gaps;
  };
  std::vector<Row> rows;
  uint64_t start = f.cycle;
  for (int s : {1, kMaxLen, 0}) {
    for (size_t k = 0; k < perms.size(); k++) {
      std::vector<uint64_t> earlier;
      earlier.swap(phase_ids);
      size = s;
      partner = perms[k];

      // Packets of the previous phase leave first, then the links settle.
      bool clear = f.run(40000, [&] {
        step();
        for (uint64_t id : earlier)
          if (!f.model.packet(id).done) return false;
        return true;
      });
      f.run(1000, step);
      const char* name = s == 1 ? "1 word" : s == kMaxLen ? "32 words" : "1 to 32 words";
      checks.check(clear, "packets of the previous phase delivered before %s, permutation %zu", name, k + 1);

      for (auto& t : tally) t = OutputTally{};
      counting = true;
      f.run(window, step);
      counting = false;

      Row row{name, int(k) + 1, 1.0, 0, 0, 0, 0, 0};
      double target_low = 1.0;
      bool met = true;
      for (int p = 0; p < kPorts; p++) {
        const OutputTally& t = tally[p];
        double goodput = double(t.payload) / double(window);
        double share = t.payload ? double(t.payload) / double(t.payload + 3 * t.ends) : 0;
        double target = (1.0 - kControlShare) * share;
        met &= goodput >= target;
        row.low = std::min(row.low, goodput);
        row.mean += goodput / kPorts;
        target_low = std::min(target_low, target);
        row.idle += t.idle_between;
        row.waits += t.waits;
        row.gaps += t.gaps_inside;
      }
      row.target = target_low;
      rows.push_back(row);
      printf("Line rate, %s, permutation %d:", row.name.c_str(), row.perm);
      for (int p = 0; p < kPorts; p++) printf(" %d>%d", p, partner[p]);
      printf("\n  output  payload/cycle  target   control  idle in packet  of them whole  idle between  waited\n");
      for (int p = 0; p < kPorts; p++) {
        const OutputTally& t = tally[p];
        double share = t.payload ? double(t.payload) / double(t.payload + 3 * t.ends) : 0;
        printf("  %6d  %13.3f  %6.3f  %8llu  %14llu  %13llu  %12llu  %6llu\n", p, double(t.payload) / double(window),
               (1.0 - kControlShare) * share, (unsigned long long)t.control, (unsigned long long)t.idle_inside,
               (unsigned long long)t.gaps_inside, (unsigned long long)t.idle_between, (unsigned long long)t.waits);
      }
      checks.check(met, "%s, permutation %d: goodput of every output at least its target (lowest %.3f of %.3f words per cycle)",
                   row.name.c_str(), row.perm, row.low, row.target);
      checks.check(row.waits == 0,
                   "%s, permutation %d: no output idle between packets while a packet that credits and replay room cover "
                   "had waited whole for it over %llu cycles (%llu idle words)",
                   row.name.c_str(), row.perm, (unsigned long long)kIdleLatency, (unsigned long long)row.waits);
      checks.check(row.gaps == 0,
                   "%s, permutation %d: no IDLE inside a packet that was whole at its input over %llu cycles before "
                   "its START (%llu idle words)",
                   row.name.c_str(), row.perm, (unsigned long long)kIdleLatency, (unsigned long long)row.gaps);
    }
  }

  printf("\nGoodput per output link over %llu cycles of each phase:\n", (unsigned long long)window);
  printf("  packet size     perm  lowest  mean   target  Gb/s (lowest)\n");
  for (const auto& row : rows)
    printf("  %-14s  %4d  %.3f  %.3f  %.3f   %.2f\n", row.name.c_str(), row.perm, row.low, row.mean, row.target,
           row.low * kLinkGbps);

  size = 1;
  bool done = f.run(40000, [&] {
    for (uint64_t id : phase_ids)
      if (!f.model.packet(id).done) return false;
    return true;
  });
  f.on_step = nullptr;
  checks.check(done, "every packet delivered after the last phase");
  report(f, checks, start, f.cycle, true);
}

}  // namespace pc
