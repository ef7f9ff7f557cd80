// ============================================================================
// coverage_dump.h : write Verilator coverage at the end of a test
// ============================================================================
#ifndef SMB_COVERAGE_DUMP_H
#define SMB_COVERAGE_DUMP_H

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Each test runs in its own process, so every process writes its own file
// into the folder named by SMB_COVERAGE_DIR and make coverage merges them.
inline void smb_write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
    const char* folder = std::getenv("SMB_COVERAGE_DIR");
    if (folder == nullptr || context == nullptr) return;
    static int count = 0;
    context->coveragep()->write(std::string(folder) + "/" + std::to_string(getpid()) + "_" +
                                std::to_string(count++) + ".dat");
#else
    (void)context;
#endif
}

#endif
