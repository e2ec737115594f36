// Clock driver for the unit testbenches

#include <memory>

#include "Vtb_unit.h"
#include "verilated.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtb_unit> top{new Vtb_unit{context.get()}};

    // Toggle the clock until the testbench finishes
    top->clk = 0;
    top->eval();
    while (!context->gotFinish()) {
        context->timeInc(5);
        top->clk = !top->clk;
        top->eval();
    }
    top->final();
    return context->gotError() ? 1 : 0;
}
