// ============================================================================
// collar_shape_d.cpp : collar bench for the ROM of shape D
// ============================================================================
#define KIND_ROM
#define BENCH_NS   shape_d
#define SHAPE_NAME "d"
#define PORT(name) d_##name
#define DATA_W     64
#define ADDR_W     12

#include "collar_bench.h"
