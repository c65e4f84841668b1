#include <verilated.h>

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
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  context->statsPrintSummary();
  return 0;
}
