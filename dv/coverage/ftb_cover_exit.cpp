#include "verilated.h"
#include "verilated_cov.h"

// A run that ends in $fatal or a failed assertion leaves through vl_fatal, which skips the
// coverage write at the end of the main loop, so the data is written from an exit callback too.
// The coverage rule keeps the data of a listed known failure only and discards every other.
static void write_coverage(void*) { Verilated::threadContextp()->coveragep()->write(); }

extern "C" void ftb_cover_write_on_exit() { Verilated::addExitCb(write_coverage, nullptr); }
