#include <cstdint>
#include <cstdio>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vpc_switch.h"
#include "faults.h"
#include "pc_switch_regs.h"
#include "scenario.h"

namespace pc {

namespace {

constexpr int kFirstEnd = 24;  // c, the first cycle with the fence clear, counted from the START
constexpr int kLastEnd = 52;
constexpr uint64_t kApbAccessCycles = 3;  // setup, wait state and access of one transfer

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

struct FenceTrial {
  int input;
  int output;
  int fenced;
  int from;  // PORT_CTRL.FENCE of the fenced port reads 1 from cycle S + from to S + until - 1
  int until;
};

enum Outcome { kDelivered, kInputDrop, kOutputDrop, kWrong };

struct TrialResult {
  Outcome outcome = kWrong;
  bool timed = false;  // both writes took effect at their planned edges
  bool seen = false;   // the model saw the register set in S + from and clear in S + c
  uint64_t start = 0;
  int64_t drop = -1;   // first drop on the observation interface, from the START like those below
  int64_t end = -1;    // last END on rx_data_i of the input
  int64_t grant = -1;  // grant of the packet at its input
  int64_t xfer = -1;   // its last beat left the input
};

uint64_t model_drops(Fabric& f) {
  uint64_t drops = 0;
  for (const auto& q : f.model.switches[0].port) drops += q.count.drops;
  return drops;
}

// REGISTERS AFTER A TRIAL
struct Seen {
  bool delivered;
  uint32_t in_drops;
  uint32_t out_drops;
  uint32_t in_errors;
  uint32_t out_errors;
  uint32_t discards;
  uint32_t cap;
  uint32_t info;
  uint32_t irq;
  bool irq_line;
};

Outcome judge(const FenceTrial& t, const Seen& s, bool output_mode) {
  bool captured = s.cap & PC_SW_ERR_CAP_VALID;
  uint32_t code = field(s.cap, PC_SW_ERR_CAP_CODE_MASK, PC_SW_ERR_CAP_CODE_SHIFT);
  uint32_t unit = field(s.cap, PC_SW_ERR_CAP_UNIT_MASK, PC_SW_ERR_CAP_UNIT_SHIFT);
  uint32_t port = field(s.cap, PC_SW_ERR_CAP_PORT_MASK, PC_SW_ERR_CAP_PORT_SHIFT);
  uint32_t address = field(s.info, PC_SW_ERR_INFO_ADDR_MASK, PC_SW_ERR_INFO_ADDR_SHIFT);
  bool error_bit = s.irq & PC_SW_IRQ_ERROR;
  bool reported = captured && code == PC_SW_ERR_FENCED_DROP && error_bit && s.irq_line;

  if (s.delivered)
    return s.in_drops == 0 && s.out_drops == 0 && s.in_errors == 0 && s.out_errors == 0 && !captured && !error_bit &&
                   !s.irq_line
               ? kDelivered
               : kWrong;

  // The idle switch allocates no SAQ, so the packet waits in DQ[output] at its
  // input and in the normal queue (0) at its output.
  if (s.in_drops == 1 && s.out_drops == 0 && s.in_errors == 1 && s.out_errors == 0 && reported &&
      unit == PC_SW_UNIT_INQ && port == uint32_t(t.input) && address == uint32_t(t.output))
    return kInputDrop;
  if (output_mode && s.out_drops == 1 && s.in_drops == 0 && s.out_errors == 1 && s.in_errors == 0 && reported &&
      unit == PC_SW_UNIT_OUTQ && port == uint32_t(t.output) && address == 0)
    return kOutputDrop;
  return kWrong;
}

// ONE TRIAL
// The writes are queued from on_links, in the cycle whose words the switch is
// about to take, so the setup cycle of the first can be the START cycle itself.
TrialResult run_trial(Fabric& f, const FenceTrial& t, bool output_mode, Seen* seen) {
  TrialResult r;
  clear_counts(f);
  uint64_t delivered_before = f.model.delivered;
  f.nodes[t.input]->enqueue(f.model.create(t.input, t.output, kMaxLen, f.cycle));

  uint64_t start = 0, set_edge = 0, clear_edge = 0, drop = 0, end = 0, grant = 0, xfer = 0;
  uint64_t drops_before = model_drops(f);
  bool set_queued = false, clear_queued = false;
  auto& apb = f.switches[0].apb;
  const auto& transfers = f.model.switches[0].port[t.input].transfers;
  const auto& finished = f.model.switches[0].port[t.input].finished;
  uint64_t grant_before = transfers.empty() ? 0 : transfers.back().cycle;
  uint64_t xfer_before = finished.empty() ? 0 : finished.back().cycle;
  f.on_links = [&] {
    const Word& w = f.switches[0].rx[t.input];
    if (!start && w.valid && w.ctrl && ctrl_type(w.data) == kStart) start = f.cycle;
    if (!start) return;
    if (w.valid && w.ctrl && ctrl_type(w.data) == kEnd) end = f.cycle;
    if (!set_queued && f.cycle + kApbAccessCycles == start + uint64_t(t.from)) {
      f.queue_apb(0, true, PC_SW_PORT_CTRL(t.fenced), PC_SW_PORT_CTRL_FENCE);
      set_queued = true;
    } else if (!clear_queued && f.cycle + kApbAccessCycles == start + uint64_t(t.until)) {
      f.queue_apb(0, true, PC_SW_PORT_CTRL(t.fenced), 0);
      clear_queued = true;
    }
  };
  f.on_step = [&] {
    if (set_queued && !set_edge && !apb.busy) set_edge = f.cycle - 1;
    if (clear_queued && !clear_edge && !apb.busy) clear_edge = f.cycle - 1;
    if (!drop && model_drops(f) != drops_before) drop = f.cycle - 1;
    if (!transfers.empty() && transfers.back().cycle > grant_before) grant = transfers.back().cycle;
    if (!finished.empty() && finished.back().cycle > xfer_before) xfer = finished.back().cycle;
  };
  f.run(400, [&] { return clear_edge != 0; });
  r.start = start;
  r.timed = start && set_edge == start + uint64_t(t.from) - 1 && clear_edge == start + uint64_t(t.until) - 1;

  // A drop writes the packet off in the model, so an empty switch with the
  // packet acknowledged ends the trial as surely as its delivery.
  f.run(2000, [&] {
    if (f.model.delivered != delivered_before) return true;
    const Endnode& node = *f.nodes[t.input];
    return node.queued() == 0 && node.unacked() == 0 && f.model.switches[0].inflight.empty();
  });
  f.run(32, nullptr);
  f.on_links = nullptr;
  f.on_step = nullptr;
  auto relative = [start](uint64_t cycle) { return cycle ? int64_t(cycle) - int64_t(start) : -1; };
  r.drop = relative(drop);
  r.end = relative(end);
  r.grant = relative(grant);
  r.xfer = relative(xfer);
  const auto& fences = f.model.switches[0].fences[t.fenced];
  r.seen = start && !fences.empty() && fences.back().from == start + uint64_t(t.from) &&
           fences.back().to == start + uint64_t(t.until);

  seen->delivered = f.model.delivered != delivered_before;
  seen->in_drops = f.apb_read(0, PC_SW_IN_DROPS(t.input));
  seen->out_drops = f.apb_read(0, PC_SW_OUT_DROPS(t.output));
  seen->in_errors = f.apb_read(0, PC_SW_ERRORS(t.input));
  seen->out_errors = f.apb_read(0, PC_SW_ERRORS(t.output));
  seen->discards = f.apb_read(0, PC_SW_RX_DISCARDS(t.input));
  seen->cap = f.apb_read(0, PC_SW_ERR_CAP);
  seen->info = f.apb_read(0, PC_SW_ERR_INFO);
  seen->irq = f.apb_read(0, PC_SW_IRQ_STATUS);
  seen->irq_line = f.switches[0].top->irq_o;
  r.outcome = judge(t, *seen, output_mode);
  return r;
}

// DROP TIMING
// Counted from S, the register holds 1 from `from` to c - 1, so c is the clear
// cycle C. The input queues see the fence a cycle late and drop for the reason of
// the cycle before, so their drops fall from from + 2 to c + 1. An idle output
// reports a drop three cycles after its pick, from from + 3 to c + 2. Every drop
// of one side must keep one latency from the packet's END at the input (input
// side) or from its last beat leaving the input (output side). A packet that
// waited through the fence at its input, or reached the output before it, and
// was delivered must then have been due after those last cycles.
void check_timing(Checks& checks, const std::vector<std::pair<FenceTrial, TrialResult>>& runs, bool output_mode) {
  std::set<int64_t> in_latency, out_latency;
  std::string early, late;
  bool in_last = false, out_last = false;
  for (const auto& [t, r] : runs) {
    std::string trial = " " + std::to_string(t.from) + "/" + std::to_string(t.until);
    if (r.outcome == kInputDrop) {
      if (r.drop < t.from + 2) early += trial;
      if (r.drop > t.until + 1) late += trial;
      in_last |= r.drop == t.until + 1;
      in_latency.insert(r.drop - r.end);
    } else if (r.outcome == kOutputDrop) {
      if (r.drop < t.from + 3) early += trial;
      if (r.drop > t.until + 2) late += trial;
      out_last |= r.drop == t.until + 2;
      out_latency.insert(r.drop - r.xfer);
    }
  }
  checks.check(early.empty() && late.empty(),
               "every input drop falls from START + from + 2 to C + 1 and every output drop from START + from + 3 "
               "to C + 2 (early at from/c%s, late at%s)",
               early.empty() ? " none" : early.c_str(), late.empty() ? " none" : late.c_str());
  checks.check(in_last, "an input drop fell in C + 1, the last cycle for a cleared fence");
  if (output_mode) checks.check(out_last, "an output drop picked in the last fenced cycle was reported in C + 2");

  checks.check(in_latency.size() <= 1 && out_latency.size() <= 1,
               "each side drops with one latency, END to input drop (%zu values) and last beat to output drop (%zu "
               "values)",
               in_latency.size(), out_latency.size());
  if (in_latency.size() != 1 || (output_mode && out_latency.size() != 1)) return;
  int64_t in_lag = *in_latency.begin();
  int64_t out_lag = output_mode ? *out_latency.begin() : 0;
  std::string missed;
  int waited = 0, queued = 0;
  for (const auto& [t, r] : runs) {
    if (r.outcome != kDelivered) continue;
    bool at_input = r.grant > t.until && r.end >= 0;
    bool at_output = output_mode && r.grant >= 0 && r.grant <= t.from;
    waited += at_input;
    queued += at_output;
    if ((at_input && r.end + in_lag <= t.until + 1) || (at_output && r.xfer + out_lag <= t.until + 2))
      missed += " " + std::to_string(t.from) + "/" + std::to_string(t.until);
  }
  printf("END to input drop %lld cycles", (long long)in_lag);
  if (output_mode) printf(", last beat to output drop %lld cycles", (long long)out_lag);
  printf("\n");
  checks.check(missed.empty(),
               "no packet delivered that was due for a drop by C + 1 at its input or reported by C + 2 at its "
               "output (%d delivered after waiting at the input, %d after reaching the output before the fence, "
               "wrong at from/c%s)",
               waited, queued, missed.empty() ? " none" : missed.c_str());
}

const char* outcome_name(Outcome o, const Seen& s) {
  switch (o) {
    case kDelivered:
      return "delivered";
    case kInputDrop:
      return "dropped at the input";
    case kOutputDrop:
      return "dropped at the output";
    default:
      return s.delivered ? "delivered, WRONG" : s.in_drops || s.out_drops ? "dropped, WRONG" : "not seen, WRONG";
  }
}

}  // namespace

// FENCE CLEARED AROUND A DROP
// One packet of 32 words crosses the idle switch per trial. The fence is set
// from cycle S + from to S + c - 1, S being the cycle of the START on
// rx_data_i, for every c from 24 to 52. The fenced port is the packet's input
// or, with output set, its output. At the input the starts bracket the header
// response: from S + 3 the header can be refused and the packet replayed, and
// from S + 5 to S + 7 the packet is taken and waits at its queue head. At the
// output, starts from S + 3 to S + 12 meet the packet at its input head, at its
// grant and in the output queues. Each packet must be delivered with no
// event, or discarded and counted once in the drop counter and in ERRORS of the
// unit that discarded it, captured as FENCED_DROP with its queue and shown in
// IRQ_STATUS.ERROR and irq_o. The cycle of each drop is then held to the fence
// timing (see check_timing).
void fence_clear_drop(Fabric& f, Checks& checks, const Options& o, bool output) {
  if (!bring_up(f, checks, 16)) return;
  follow_refusals(f);
  std::mt19937_64 rng(o.seed * 613 + (output ? 11 : 5));
  const int fenced = o.port & 7;
  const std::vector<int> offsets = output ? std::vector<int>{3, 6, 9, 12} : std::vector<int>{3, 5, 6, 7};

  // The queue model checks a switch from its first commit, so one packet
  // crosses before the sweep. APB samples of ISO_STATUS would meet the writes.
  int other = (fenced + 1) % kPorts;
  f.nodes[other]->enqueue(f.model.create(other, (other + 1) % kPorts, 1, f.cycle));
  drain(f, 2000);
  f.iso_period = 0;
  f.apb_write(0, PC_SW_IRQ_ENABLE, PC_SW_IRQ_ERROR);

  int trials = 0, delivered = 0, input_drops = 0, output_drops = 0;
  bool timed = true, seen = true;
  std::string wrong;
  std::vector<std::pair<FenceTrial, TrialResult>> runs;
  for (int from : offsets) {
    for (int until = kFirstEnd; until <= kLastEnd; until++) {
      int peer = int(rng() % (kPorts - 1));
      if (peer >= fenced) peer++;
      FenceTrial t{output ? peer : fenced, output ? fenced : peer, fenced, from, until};
      Seen s{};
      TrialResult r = run_trial(f, t, output, &s);
      runs.push_back({t, r});
      trials++;
      timed &= r.timed;
      seen &= r.seen;
      delivered += r.outcome == kDelivered;
      input_drops += r.outcome == kInputDrop;
      output_drops += r.outcome == kOutputDrop;
      char drop[32] = "no drop";
      if (r.drop >= 0) snprintf(drop, sizeof drop, "drop shown at S + %lld", (long long)r.drop);
      printf("S %6llu, from %2d, c %2d, %d to %d: %-22s %-22s END %3lld, grant %3lld, last beat %3lld, IN_DROPS %u, "
             "OUT_DROPS %u, ERRORS %u/%u, RX_DISCARDS %u, ERR_CAP %08x, ERR_INFO %08x, IRQ_STATUS %08x, irq_o %d%s\n",
             (unsigned long long)r.start, from, until, t.input, t.output, outcome_name(r.outcome, s), drop,
             (long long)r.end, (long long)r.grant, (long long)r.xfer, s.in_drops, s.out_drops, s.in_errors,
             s.out_errors, s.discards, s.cap, s.info, s.irq, s.irq_line, r.timed ? "" : ", writes off their edges");
      if (r.outcome == kWrong)
        wrong += " " + std::to_string(from) + "/" + std::to_string(until);
    }
  }
  printf("%d trials: %d delivered, %d dropped at the input, %d at the output\n", trials, delivered, input_drops,
         output_drops);
  checks.check(timed, "every fence write took effect at its planned edge, START + from - 1 and START + c - 1");
  checks.check(seen, "the monitor saw PORT_CTRL.FENCE set from START + from and clear from START + c in every trial");
  check_timing(checks, runs, output);
  checks.check(delivered > 0 && input_drops + output_drops > 0, "the sweep saw packets delivered and packets dropped");
  checks.check(wrong.empty(),
               "every packet delivered with no event, or dropped and counted once in %s and ERRORS, captured as "
               "FENCED_DROP of its queue and shown in IRQ_STATUS.ERROR and irq_o (wrong at from/c%s)",
               output ? "IN_DROPS or OUT_DROPS" : "IN_DROPS", wrong.empty() ? " none" : wrong.c_str());

  // Later packets of the same flows show the discarded ones as written off.
  uint64_t start = f.cycle;
  f.iso_period = 1000;
  f.packet_limit = f.model.created() + 500;
  set_sources(f, o.load);
  bool done = drain(f, 200000);
  checks.check(done, "traffic after the sweep delivered");
  report(f, checks, start, f.cycle, false);
}

}  // namespace pc
