// Verilator main for tb_ane_ofdmrx
#include <cstdio>
#include <memory>

#include "verilated.h"
#include "Vtb_ane_ofdmrx.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtb_ane_ofdmrx> top{new Vtb_ane_ofdmrx{context.get(), ""}};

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

    // The main of --binary exits 0 when the errors stay below the error limit, so
    // a run that only reports its errors would pass. Count them here instead.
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
