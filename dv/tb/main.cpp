#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#define PC_STRING(x) PC_STRING_(x)
#define PC_STRING_(x) #x
#include PC_STRING(PC_TB_TOP.h)

#if VM_COVERAGE
#include <verilated_cov.h>
#endif
#if VM_VPI
#include <verilated_vpi.h>
extern "C" void (*vlog_startup_routines[])() VL_ATTR_WEAK;
#endif

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);

  // Every flop without a reset starts from a random value drawn from the test's own +seed, so
  // a failing row reruns exactly. The testbench takes 1 when +seed is absent, and so does this.
  int seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::atoi(argv[i] + 6);
  context->randReset(2);
  context->randSeed(seed);
  context->commandArgs(argc, argv);
  if (context->randReset() == 2)
    std::printf("initial state random, seed %d\n", context->randSeed());
  else
    std::printf("initial state fixed (%d)\n", context->randReset());

  const std::unique_ptr<PC_TB_TOP> top{new PC_TB_TOP{context.get(), ""}};
#if VM_VPI
  if (vlog_startup_routines)
    for (auto routine = &vlog_startup_routines[0]; *routine; routine++) (*routine)();
  VerilatedVpi::callCbs(cbStartOfSimulation);
#endif

  // MAIN LOOP
  // Every unit registers rst_n, so the first clock edge after power-up, at time 5 in every
  // testbench, still acts on the unit's own random reset flop. Its assertions are not checked.
  constexpr uint64_t kFirstEdge = 5;
  while (!context->gotFinish()) {
    context->assertOn(context->time() > kFirstEdge);
#if VM_VPI
    VerilatedVpi::callTimedCbs();
    VerilatedVpi::callCbs(cbNextSimTime);
    VerilatedVpi::callCbs(cbAtStartOfSimTime);
#endif
    top->eval();
#if VM_VPI
    VerilatedVpi::callValueCbs();
    VerilatedVpi::callCbs(cbAtEndOfSimTime);
    VerilatedVpi::callCbs(cbReadWriteSynch);
    VerilatedVpi::callCbs(cbReadOnlySynch);
#endif
    if (!top->eventsPending()) break;
#if VM_VPI
    context->time(std::min(top->nextTimeSlot(), VerilatedVpi::cbNextDeadline()));
#else
    context->time(top->nextTimeSlot());
#endif
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
#if VM_VPI
  VerilatedVpi::callCbs(cbEndOfSimulation);
#endif
  context->statsPrintSummary();
  return 0;
}
