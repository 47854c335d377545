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

    // A failing test ends in $fatal. We let $fatal end the run instead of
    // exiting at once, so that the run still writes its coverage and a test
    // listed as a known issue keeps its share of the data. Final blocks then
    // run after a failure too.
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
