// =============================================================================
// verilator_main.cpp : simulation loop of the Verilator testbenches
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"
#include "top_model.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);
    const std::unique_ptr<TOP_MODEL> top{new TOP_MODEL{context.get(), ""}};

    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    // Coverage is written ahead of the final blocks, because the final block
    // of a block library's wrapper deletes the library's model, and with it
    // the counters of its coverage points
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    top->final();
    context->statsPrintSummary();
    return 0;
}
