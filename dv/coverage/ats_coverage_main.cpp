// Coverage build main

#include <memory>

#include "verilated.h"
#include "verilated_cov.h"

// Model class and header, from ATS_MODEL (the top's V-prefixed name)
#define ATS_QUOTE(text) #text
#define ATS_HEADER(model) ATS_QUOTE(model.h)
#include ATS_HEADER(ATS_MODEL)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);
    const std::unique_ptr<ATS_MODEL> model{new ATS_MODEL{context.get(), ""}};

    // Run to $finish or until no event is left
    while (!context->gotFinish()) {
        model->eval();
        if (!model->eventsPending()) break;
        context->time(model->nextTimeSlot());
    }

    // Write the coverage before the final processes. The final step of a
    // hierarchical model deletes its blocks, and with them the counters
    // that the write would read.
    context->coveragep()->write();
    model->final();
    context->statsPrintSummary();
    return 0;
}
