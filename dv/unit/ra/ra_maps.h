// ============================================================================
// ra_maps.h : random fault maps and March C+ fail streams
// ============================================================================
#ifndef RA_MAPS_H
#define RA_MAPS_H

#include <cstdint>
#include <vector>

#include "bits.h"
#include "mem_model.h"
#include "repair_model.h"

// Main rows are March rows 0..kMapRows-1, each labelled with a slice row of
// the full row field in ascending order.
constexpr int kMapRowBits = 4;
constexpr int kMapRows    = 1 << kMapRowBits;

struct StuckCell {
  bool spare;                       // row is spare row k
  int  row;
  int  col;
  int  bit;                         // data bit, or DATA_W+k for spare I/O k
  int  value;                       // physical value
};

struct FaultMap {
  Shape        shape = Shape::A;
  ra::RaInputs in;
  std::vector<StuckCell> cells;
  std::vector<uint32_t>  row_label;
  int          background = 0;

  // fail bookkeeping that the faults must produce
  ra::FailMap expected() const;
};

struct FailRead {
  bool     main;
  uint32_t addr;
  Bits     vec;
};

ra::RaInputs ra_inputs(Shape shape);
FaultMap random_map(Shape shape, uint64_t seed);
FaultMap empty_map(Shape shape);

// Reads that mismatch in the March C+ run over the map, in pin order, walked
// over the faulty words alone and by the lane interpreter
std::vector<FailRead> march_stream(const FaultMap& map);
std::vector<FailRead> interpreter_stream(const FaultMap& map);

#endif
