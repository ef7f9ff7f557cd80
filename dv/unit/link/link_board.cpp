// ============================================================================
// link_board.cpp : scoreboard of the fuse link bench
// ============================================================================
#include "link_board.h"

#include <cstdio>

namespace fuse_link {

namespace {

uint32_t check_field(int origin, uint32_t seq) {
  uint32_t x = (uint32_t(origin) << 16 | seq) * 0x9E3779B1u;
  x ^= x >> 15;
  x *= 0x85EBCA77u;
  x ^= x >> 13;
  return (x & 0xFFFFu) ^ 0x5A5Au;
}

std::string hex(uint64_t word) {
  char text[24];
  snprintf(text, sizeof text, "%09llx", static_cast<unsigned long long>(word));
  return text;
}

std::string name(uint64_t word) {
  const WordId id = decode_word(word);
  if (!id.valid()) return hex(word);
  return hex(word) + " (unit " + std::to_string(id.origin) + " #" + std::to_string(id.seq) + ")";
}

}  // namespace

uint64_t make_word(int origin, uint32_t seq) {
  return uint64_t(origin) << 32 | uint64_t(seq & 0xFFFFu) << 16 | check_field(origin, seq & 0xFFFFu);
}

WordId decode_word(uint64_t word) {
  WordId id;
  const int origin = int(word >> 32) & 3;
  const uint32_t seq = uint32_t(word >> 16) & 0xFFFFu;
  if (origin < kUnits && (word & 0xFFFFu) == check_field(origin, seq)) {
    id.origin = origin;
    id.seq = seq;
  }
  return id;
}

Board::Board(const std::vector<Role>& roles, const std::vector<int>& upstream, bool strict)
    : roles_(roles),
      upstream_(upstream),
      strict_(strict),
      expected_(kUnits),
      forward_pending_(kUnits, false),
      forward_word_(kUnits, 0),
      out_word_(kUnits, 0),
      out_busy_(kUnits, false),
      next_load_edge_(kUnits, -1),
      next_loads_left_(kUnits, 0),
      last_taken_(kUnits, std::vector<int64_t>(kUnits, -1)),
      inserted_(kUnits, 0) {}

void Board::error(const std::string& text) {
  if (errors_.size() < 20) errors_.push_back(text);
}

void Board::freed(int unit) { out_busy_[unit] = false; }

// ----------------------------------------------------------------------------
// Takes
// ----------------------------------------------------------------------------
// A forward loads the model's word in the strict mode and the word taken
// otherwise.
void Board::taken(int unit, uint64_t word, bool forward, Time shown, Time window) {
  const std::string where = "unit " + std::to_string(unit) + " took ";
  uint64_t model = word;

  if (strict_) {
    auto& queue = expected_[unit];
    if (queue.empty()) {
      error(where + name(word) + " with no word sent to it");
    } else {
      model = queue.front();
      queue.pop_front();
      if (word != model) error(where + name(word) + ", expected " + name(model));
    }
  }

  forward_pending_[unit] = forward;
  forward_word_[unit] = model;

  const WordId id = decode_word(model);
  if (!id.valid() || id.seq >= inserted_[id.origin]) {
    auto junk = junk_.find(word);
    if (!strict_ && junk != junk_.end()) {
      junk_.erase(junk);
      return;
    }
    // a mix of the words in flight at one reset edge of this unit or of the
    // tile that feeds it
    const int feeder = upstream_[unit];
    for (auto& edge : edges_) {
      if (strict_ || edge.used || (edge.tile != feeder && edge.tile != unit)) continue;
      if (shown < edge.time || shown - edge.time > window || (word & ~edge.mix) != 0) continue;
      edge.used = true;
      anomalies_.mixed++;
      return;
    }
    error(where + "corrupted word " + hex(word));
    return;
  }

  int64_t& last = last_taken_[unit][id.origin];
  if (int64_t(id.seq) < last) {
    error(where + name(model) + " after #" + std::to_string(last) + " of the same unit");
  } else if (int64_t(id.seq) == last) {
    if (strict_ || !candidate(model)) error(where + name(model) + " twice");
    anomalies_.repeated++;
  }
  last = id.seq;

  if (roles_[unit] == Role::kSink) {
    fates_[model]++;
    at_sink_++;
  } else if (!forward) {
    fates_[model]++;
  }
}

// ----------------------------------------------------------------------------
// Loads
// ----------------------------------------------------------------------------
void Board::loaded(int unit, uint64_t word) {
  uint64_t model = word;
  if (forward_pending_[unit]) {
    model = forward_word_[unit];
    forward_pending_[unit] = false;
    const WordId id = decode_word(model);
    if (!strict_ && (!id.valid() || id.seq >= inserted_[id.origin])) junk_.insert(model);
  } else {
    const WordId id = decode_word(word);
    if (!id.valid() || id.origin != unit || id.seq != inserted_[unit]) {
      error("unit " + std::to_string(unit) + " inserted " + name(word) + " out of sequence");
    }
    inserted_[unit]++;
  }

  if (next_loads_left_[unit] > 0) {
    in_flight(model, next_load_edge_[unit]);
    edges_[next_load_edge_[unit]].mix |= model;
    next_loads_left_[unit]--;
  }
  out_word_[unit] = model;
  out_busy_[unit] = true;

  if (!strict_) return;
  for (int other = 0; other < kUnits; ++other) {
    if (upstream_[other] == unit && roles_[other] != Role::kIdle) {
      expected_[other].push_back(model);
    }
  }
}

// The word that the synchronized reset clears is in flight as well.
void Board::reset_applied(int unit) {
  if (out_busy_[unit] && !strict_) {
    for (int edge = int(edges_.size()) - 1; edge >= 0; --edge) {
      if (edges_[edge].tile == unit) {
        in_flight(out_word_[unit], edge);
        edges_[edge].mix |= out_word_[unit];
        break;
      }
    }
  }
  out_word_[unit] = 0;
  out_busy_[unit] = false;
  forward_pending_[unit] = false;
}

// ----------------------------------------------------------------------------
// Reset edges
// ----------------------------------------------------------------------------
void Board::reset_edge(int tile, Time now) {
  const int feeder = upstream_[tile];
  uint64_t mix = 0;
  for (int unit : {tile, feeder}) {
    if (unit < 0) continue;
    in_flight(out_word_[unit], int(edges_.size()));
    next_load_edge_[unit] = int(edges_.size());
    next_loads_left_[unit] = next_loads_;
    mix |= out_word_[unit];
  }
  edges_.push_back({tile, now, mix, false});
}

int Board::edges_of(uint64_t word) const {
  auto it = flights_.find(word);
  return it == flights_.end() ? 0 : int(it->second.size());
}

// ----------------------------------------------------------------------------
// Accounting
// ----------------------------------------------------------------------------
// Every inserted word must end exactly once, at the sink or dropped by a
// relay. A word in flight at reset edges may end never, or once more for
// each of those edges.
void Board::finish() {
  for (int unit = 0; unit < kUnits; ++unit) {
    if (strict_ && !expected_[unit].empty()) {
      error("unit " + std::to_string(unit) + " never took " + name(expected_[unit].front()) + " and " +
            std::to_string(expected_[unit].size() - 1) + " more");
    }
  }
  for (int origin = 0; origin < kUnits; ++origin) {
    for (uint32_t seq = 0; seq < inserted_[origin]; ++seq) {
      const uint64_t word = make_word(origin, seq);
      auto it = fates_.find(word);
      const int ends = it == fates_.end() ? 0 : it->second;
      if (ends == 1) continue;
      if (!strict_ && candidate(word) && ends <= 1 + edges_of(word)) {
        if (ends == 0) anomalies_.lost++;
        continue;
      }
      error(name(word) + (ends == 0 ? " was lost" : " ended " + std::to_string(ends) + " times"));
    }
  }
}

}  // namespace fuse_link
