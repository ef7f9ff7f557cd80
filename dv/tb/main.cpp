// ============================================================================
// main.cpp : entry point of the top-level test binary
// ============================================================================
#include "runner.h"

int main(int argc, char** argv) { return run_tests(argc, argv); }
