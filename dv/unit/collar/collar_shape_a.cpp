// ============================================================================
// collar_shape_a.cpp : collar bench for the single-port SRAM of shape A
// ============================================================================
#define KIND_SRAM
#define BENCH_NS   shape_a
#define SHAPE_NAME "a"
#define PORT(name) a_##name
#define DATA_W     72
#define SPARE_IO   2
#define SPARE_ROWS 2
#define ADDR_W     13
#define ROW_BITS   10
#define COL_BITS   3
#define IO_IDX_W   7
#define MACRO_W    74

#include "collar_bench.h"
