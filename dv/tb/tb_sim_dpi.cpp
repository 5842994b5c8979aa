// Simulator hooks for the testbench
#include "verilated.h"

// A failing design assertion normally ends the run at once. We raise the
// error limit so the testbench sees the count and ends with its own verdict.
extern "C" void tb_sim_keep_running(void)
{
    Verilated::threadContextp()->errorLimit(1000);
}

extern "C" int tb_sim_error_count(void)
{
    return Verilated::threadContextp()->errorCount();
}
