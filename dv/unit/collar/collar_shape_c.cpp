// ============================================================================
// collar_shape_c.cpp : collar bench for the register file of shape C
// ============================================================================
#define KIND_RF
#define BENCH_NS   shape_c
#define SHAPE_NAME "c"
#define PORT(name) c_##name
#define DATA_W     128
#define ADDR_W     9

#include "collar_bench.h"
