#pragma once

#include <cstdint>

#include "fabric.h"

class VerilatedContext;

namespace pc {

// BRING-UP AND TRAFFIC
bool bring_up(Fabric& f, Checks& checks, int reset_cycles);
bool drain(Fabric& f, uint64_t cycles);
void set_sources(Fabric& f, double load);
void stop_sources(Fabric& f);
uint64_t default_packets(const Options& o, uint64_t single, uint64_t fabric);
VerilatedContext* context_of(const Options& o);

// REPORT
int saqs_in_use(uint32_t status);
void report(Fabric& f, Checks& checks, uint64_t start, uint64_t end, bool counters_exact);
void clear_counts(Fabric& f);  // ERR_CAP, IRQ_STATUS and the drop, error and timeout counts of switch 0
bool single_only(Fabric& f, Checks& checks);  // fails the run on any topology but single

// SCENARIOS
void line_rate(Fabric& f, Checks& checks, const Options& o);
void pointer_error(Fabric& f, Checks& checks, const Options& o);
void hol_timeout(Fabric& f, Checks& checks, const Options& o);
void hol_timeout_xoff(Fabric& f, Checks& checks, const Options& o);
void cam_parity(Fabric& f, Checks& checks, const Options& o);
void one_queue(Fabric& f, Checks& checks, const Options& o);
void shared_route_drop(Fabric& f, Checks& checks, const Options& o);
void saq_threshold(Fabric& f, Checks& checks, const Options& o);
void xoff_cam_full(Fabric& f, Checks& checks, const Options& o);
void xoff_ovf_match(Fabric& f, Checks& checks, const Options& o);
void nested_prefix(Fabric& f, Checks& checks, const Options& o);
void release_race(Fabric& f, Checks& checks, const Options& o);
void null_after_header(Fabric& f, Checks& checks, const Options& o);
void port_reset_markers(Fabric& f, Checks& checks, const Options& o);
void xoff_age(Fabric& f, Checks& checks, const Options& o);
void fence(Fabric& f, Checks& checks, const Options& o);
void xoff_round_trip(Fabric& f, Checks& checks, const Options& o);
void xoff_round_trip_queued(Fabric& f, Checks& checks, const Options& o);

// LINK DROPS AND RETRAINS
void retrain_limit(Fabric& f, Checks& checks, const Options& o);
void down_init(Fabric& f, Checks& checks, const Options& o);
void down_error(Fabric& f, Checks& checks, const Options& o);
void retrain_ack(Fabric& f, Checks& checks, const Options& o);
void cut_resume(Fabric& f, Checks& checks, const Options& o);
void cut_restart(Fabric& f, Checks& checks, const Options& o);
void resume_discard(Fabric& f, Checks& checks, const Options& o);

// CONTROL, QUEUE AND RESET CASES
void xoff_gap(Fabric& f, Checks& checks, const Options& o);
void out_fence_drop(Fabric& f, Checks& checks, const Options& o);
void out_hol_report(Fabric& f, Checks& checks, const Options& o);
void fence_clear_race(Fabric& f, Checks& checks, const Options& o);
void retrain_idle(Fabric& f, Checks& checks, const Options& o);
void reset_pulse(Fabric& f, Checks& checks, const Options& o);

// FENCE CLEARED AROUND A DROP
void fence_clear_drop(Fabric& f, Checks& checks, const Options& o, bool output);
// RECEIVER ACK AND NAK
void nak_advance(Fabric& f, Checks& checks, const Options& o);
void nak_advance_random(Fabric& f, Checks& checks, const Options& o);
// CREDIT CASES
void credit_room(Fabric& f, Checks& checks, const Options& o);

}  // namespace pc
