// ============================================================================
// collar_shape_b.cpp : collar bench for the single-port SRAM of shape B
// ============================================================================
#define KIND_SRAM
#define BENCH_NS   shape_b
#define SHAPE_NAME "b"
#define PORT(name) b_##name
#define DATA_W     144
#define SPARE_IO   2
#define SPARE_ROWS 1
#define ADDR_W     11
#define ROW_BITS   9
#define COL_BITS   2
#define IO_IDX_W   8
#define MACRO_W    146

#include "collar_bench.h"
