// ============================================================================
// ring_util.h : repair fields of the ring tests' tiles
// ============================================================================
#ifndef RING_UTIL_H
#define RING_UTIL_H

#include <vector>

#include "../model/fuse_image.h"

// Fields from row and column numbers, where a negative number leaves the
// entry disabled.
RepairFields repair(int row0, int row1, int col0, int col1);

// Different fields for every tile, so a record applied to the wrong tile
// shows. Shape B (instances 4 and 5) has one spare row.
std::vector<RepairFields> tile_fields(const FuseLayout& layout, int tile);

#endif
