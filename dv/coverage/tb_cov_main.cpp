// Simulation loop for coverage builds, model class named by -DCOV_TOP
#include "verilated.h"
#include "verilated_cov.h"

#define COV_STRING(x) #x
#define COV_HEADER(x) COV_STRING(x)
#include COV_HEADER(COV_TOP.h)

#include <memory>

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);

    // A failing check would exit before the data file is written, so a $fatal
    // only ends the run here and the exit code still reports the failure.
    contextp->fatalOnError(false);

    const std::unique_ptr<COV_TOP> topp{new COV_TOP{contextp.get(), ""}};
    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }
    topp->final();
    contextp->coveragep()->write();
    return contextp->gotError() ? 1 : 0;
}
