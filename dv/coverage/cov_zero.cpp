#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mnt_cov_zero() { Verilated::threadContextp()->coveragep()->zero(); }
