#include "verilated.h"

#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <string>
#include <unistd.h>

// the --binary main writes every run's coverage to coverage.dat in the working folder, and a test
// can run its binary several times beside other tests. a coverage build therefore links with
// ld --wrap on VerilatedContext::commandArgs, and this wrapper gives each run its own file in
// COVERAGE_DATA.
extern "C" void __real__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* contextp, int argc,
                                                                 const char** argv);

extern "C" void __wrap__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* contextp, int argc,
                                                                 const char** argv) {
    __real__ZN16VerilatedContext11commandArgsEiPPKc(contextp, argc, argv);
    const char* folder = std::getenv("COVERAGE_DATA");
    if (!folder || !*folder || argc < 1) return;
    std::string program = argv[0];
    program = program.substr(program.find_last_of('/') + 1);
    timespec now;
    clock_gettime(CLOCK_REALTIME, &now);
    char suffix[80];
    std::snprintf(suffix, sizeof suffix, ".%ld.%09ld.%d.dat", static_cast<long>(now.tv_sec),
                  static_cast<long>(now.tv_nsec), static_cast<int>(getpid()));
    contextp->coverageFilename(std::string{folder} + "/" + program + suffix);
}
