// Simulation loop of the coverage builds

#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

#define HB_STRING_OF(text) #text
#define HB_STRING(text) HB_STRING_OF(text)
#include HB_STRING(HB_TOP_CLASS.h)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failing test ends in $fatal. We let $fatal end the run instead of
    // exiting at once, so that the run still writes its coverage and a test
    // listed as a known issue keeps its share of the data. Final blocks then
    // run after a failure too.
    context->fatalOnError(false);

    const std::unique_ptr<HB_TOP_CLASS> top{new HB_TOP_CLASS{context.get(), ""}};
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
