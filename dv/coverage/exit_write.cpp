// Coverage write at exit

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

namespace {

// Write the coverage file from an exit handler, because a testbench that ends through the C
// library exit() never returns to the write in main. Link this only into such testbenches.
void write_coverage() { Verilated::threadContextp()->coveragep()->write(); }

const int registered = std::atexit(write_coverage);

}  // namespace
