#include <svdpi.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <unordered_map>

#include "Vpc_switch__Dpi.h"
#include "fabric.h"

namespace pc {

Model* monitor_model = nullptr;

namespace {

std::unordered_map<const void*, int> scope_switch;

// The harness names each switch instance "swN", so the scope of the bound
// monitor begins with that name.
int switch_of_scope() {
  auto& cache = scope_switch;
  svScope scope = svGetScope();
  auto it = cache.find(scope);
  if (it != cache.end()) return it->second;
  const char* name = svGetNameFromScope(scope);
  int sw = -1;
  if (name && !strncmp(name, "sw", 2)) sw = atoi(name + 2);
  cache[scope] = sw;
  return sw;
}

Model* model_for(int* sw) {
  *sw = switch_of_scope();
  if (!monitor_model || *sw < 0 || *sw >= int(monitor_model->switches.size())) return nullptr;
  return monitor_model;
}

}  // namespace

// A later harness may get the addresses of an earlier one's scopes.
void set_monitor_model(Model* model) {
  scope_switch.clear();
  monitor_model = model;
}

}  // namespace pc

using pc::Model;

void pc_mon_entry(int port, int side, int entry, int set, int prefix, int len, int blocked, int xoff, int cells,
                  int lost, int extra) {
  int sw;
  if (Model* m = pc::model_for(&sw))
    m->obs_entry(sw, port, side, entry, set, uint32_t(prefix), len, blocked, xoff, cells, lost, extra);
}

void pc_mon_prefix(int port, int side, int entry, int prefix, int len) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_prefix(sw, port, side, entry, uint32_t(prefix), len);
}

void pc_mon_flag(int port, int side, int entry, int kind, int value) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_flag(sw, port, side, entry, kind, value);
}

void pc_mon_commit(int port, int queue, int route, int fseq, int len, int cells_before) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_commit(sw, port, queue, uint32_t(route), fseq, len, cells_before);
}

void pc_mon_refuse(int port) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_refuse(sw, port);
}

void pc_mon_drop(int port, int side, int queue, int route, int fseq) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_drop(sw, port, side, queue, uint32_t(route), fseq);
}

void pc_mon_grant(int port, int queue, int discard, int head_out, int head_route, int head_len, int busy_cycles) {
  int sw;
  if (Model* m = pc::model_for(&sw))
    m->obs_grant(sw, port, queue, discard, head_out, uint32_t(head_route), head_len, busy_cycles);
}

void pc_mon_xfer(int port) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_xfer(sw, port);
}

void pc_mon_audit_link(int port) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_audit_link(sw, port);
}

void pc_mon_room(int port, int free, int queue, int src, int cells) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_room(sw, port, free, queue, src, cells);
}

void pc_mon_notify(int port, int xon, int prefix, int len, int sender) {
  int sw;
  if (Model* m = pc::model_for(&sw)) m->obs_notify(sw, port, xon, uint32_t(prefix), len, sender);
}

void pc_mon_cfg(int iso_en, int xoff_cells, int xon_cells, int out_xoff_cells, int out_xon_cells, int hol_timeout,
                int refresh_cycles, int port_rst, int port_fence) {
  int sw;
  Model* m = pc::model_for(&sw);
  if (!m) return;
  pc::SwitchConfig c;
  c.iso_en = iso_en;
  c.xoff_cells = xoff_cells;
  c.xon_cells = xon_cells;
  c.out_xoff_cells = out_xoff_cells;
  c.out_xon_cells = out_xon_cells;
  c.hol_timeout = hol_timeout;
  c.refresh = refresh_cycles;
  c.port_rst = uint32_t(port_rst);
  c.port_fence = uint32_t(port_fence);
  m->obs_config(sw, c);
}
