#include <memory>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

#define LUP_STRING(text) #text
#define LUP_HEADER(model) LUP_STRING(model.h)
#include LUP_HEADER(LUP_MODEL)

int main(int argc, char** argv) {
    Verilated::debug(0);
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);
    const std::unique_ptr<LUP_MODEL> top{new LUP_MODEL{context.get(), ""}};

    // one count per instance instead of one per source point
    const std::string per_instance = context->commandArgsPlusMatch("coverage_per_instance");
    if (!per_instance.empty()) context->coveragep()->forcePerInstance(true);

    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    // The wrapper of a hierarchical block deletes its model in its final block, and the
    // counters of that model go with it, so the file is written first.
    context->coveragep()->write();
    top->final();
    context->statsPrintSummary();
    return 0;
}
