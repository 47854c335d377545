// Simulation loop of the coverage builds
#pragma once

#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

template <class Top>
int run_with_coverage(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failing test ends in $fatal. We let it end the run normally, so the run
    // still writes its coverage and its final blocks run.
    context->fatalOnError(false);

    const std::unique_ptr<Top> top{new Top{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    top->final();

    context->coveragep()->write();
    context->statsPrintSummary();
    return context->gotError() ? 1 : 0;
}
