// Main loop of the coverage models

#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

#define FZ_STRING(text) #text
#define FZ_HEADER(top) FZ_STRING(top.h)
#include FZ_HEADER(FZ_TOP)

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<FZ_TOP> top{new FZ_TOP{context.get(), ""}};

  // Simulate until $finish or until no event is left
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // Write the counts of each instance apart, so that each can be held against the
  // run's cycles. Write them before the final blocks, because a library's wrapper
  // deletes its model in its final block and its counters with it.
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write();
  top->final();

  context->statsPrintSummary();
  return 0;
}
