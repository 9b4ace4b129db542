// Verilator main for the unit testbenches, built with --prefix Vtop
#include <cstdio>
#include <memory>

#include "verilated.h"
#include "Vtop.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtop> top{new Vtop{context.get(), ""}};

    // Event loop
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

    // Errors below the error limit do not stop the run, so count them here
    if (!context->gotFinish()) {
        std::fprintf(stderr, "%%Error: simulation ended without $finish\n");
        return 1;
    }
    if (context->errorCount() > 0) {
        std::fprintf(stderr, "%%Error: %d errors\n", context->errorCount());
        return 1;
    }
    return 0;
}
