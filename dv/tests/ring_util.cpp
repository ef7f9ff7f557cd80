// ============================================================================
// ring_util.cpp : repair fields of the ring tests' tiles
// ============================================================================
#include "ring_util.h"

#include <algorithm>

RepairFields repair(int row0, int row1, int col0, int col1) {
    RepairFields f;
    f.row_en[0] = row0 >= 0;
    f.row[0] = std::max(row0, 0);
    f.row_en[1] = row1 >= 0;
    f.row[1] = std::max(row1, 0);
    f.col_en[0] = col0 >= 0;
    f.col[0] = std::max(col0, 0);
    f.col_en[1] = col1 >= 0;
    f.col[1] = std::max(col1, 0);
    return f;
}

std::vector<RepairFields> tile_fields(const FuseLayout& layout, int tile) {
    std::vector<RepairFields> fields(size_t(layout.repairable()));
    const int a_last = layout.num_a - 1;
    const int b0 = layout.num_a;
    fields[size_t(tile % layout.num_a)] = repair(3 + tile, 600 + tile, 10 + tile, -1);
    fields[size_t(a_last)] = repair(-1, 1000 - tile, -1, 71 - tile);
    fields[size_t(b0)] = repair(500 + tile, -1, 140 - tile, 2 + tile);
    return fields;
}
