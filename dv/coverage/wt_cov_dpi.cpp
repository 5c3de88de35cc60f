// Coverage data file of one test run
#include "verilated.h"

extern "C" void wt_cov_data_file(const char* name) {
    Verilated::threadContextp()->coverageFilename(name);
}
