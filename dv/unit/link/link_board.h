// ============================================================================
// link_board.h : scoreboard of the fuse link bench
// ============================================================================
#ifndef LINK_BOARD_H
#define LINK_BOARD_H

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace fuse_link {

constexpr int kUnits        = 3;
constexpr int kWordBits     = 34;
constexpr uint64_t kWordMask = (uint64_t(1) << kWordBits) - 1;
constexpr int kSeqLimit     = 1 << 16;

using Time = int64_t;  // picoseconds

// A word carries its origin unit in 33:32, a sequence number in 31:16 and
// a check field in 15:0, so corruption and misrouting are both visible.
uint64_t make_word(int origin, uint32_t seq);

struct WordId {
  int origin   = -1;
  uint32_t seq = 0;
  bool valid() const { return origin >= 0; }
};

WordId decode_word(uint64_t word);

enum class Role { kIdle, kSink, kRelay };

// What the scoreboard tolerates around a reset edge
struct Anomalies {
  int lost     = 0;  // neither taken at the sink nor dropped on the way
  int repeated = 0;  // taken a second time by one unit
  int mixed    = 0;  // taken with bits of two words or of zero
};

// The strict mode expects every word exactly once and in order on every
// link. The reset mode lets every reset edge lose, repeat once or mix each
// word in flight at it, and holds every other word to the strict rules.
// The words in flight at an edge of a tile are the ones in the output
// registers of the tile and of the unit that feeds it, whether or not their
// handshake has ended, the one that the synchronized reset clears, and the
// first next_loads words that each of the two loads after the edge. A mixed
// word holds only bits of these words.
class Board {
 public:
  Board(const std::vector<Role>& roles, const std::vector<int>& upstream, bool strict);

  // the unit whose output reaches each unit while no tile is bypassed
  void set_upstream(const std::vector<int>& upstream) { upstream_ = upstream; }
  // how many words that a unit loads after an edge count as in flight
  void set_next_loads(int loads) { next_loads_ = loads; }

  // events at a unit's clock edge, in this order
  void freed(int unit);
  // shown is when the word came up on rx_valid, and a mixed word must come up
  // within window of its reset edge
  void taken(int unit, uint64_t word, bool forward, Time shown, Time window);
  // the word on tx_word, ignored for a forward
  void loaded(int unit, uint64_t word);
  void reset_applied(int unit);

  // a reset pin edge of a tile, with the unit that feeds it
  void reset_edge(int tile, Time now);

  // accounting once every unit has drained
  void finish();

  uint32_t inserted(int origin) const { return inserted_[origin]; }
  bool busy(int unit) const { return out_busy_[unit]; }
  int words_at_sink() const { return at_sink_; }
  const Anomalies& anomalies() const { return anomalies_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Edge {
    int tile;
    Time time;
    uint64_t mix;  // bits that a mixed word may hold
    bool used;
  };

  void error(const std::string& text);
  void in_flight(uint64_t word, int edge) { flights_[word].insert(edge); }
  bool candidate(uint64_t word) const { return flights_.count(word) != 0; }
  // every edge that a word was in flight at may lose it or repeat it once
  int edges_of(uint64_t word) const;

  std::vector<Role> roles_;
  std::vector<int> upstream_;
  bool strict_;

  // words on their way to each unit, strict mode
  std::vector<std::deque<uint64_t>> expected_;
  // forwarded word from the model, loaded in the same edge
  std::vector<bool> forward_pending_;
  std::vector<uint64_t> forward_word_;

  // output register of each unit as the model knows it
  std::vector<uint64_t> out_word_;
  std::vector<bool> out_busy_;
  // per unit, the edge that its next loads belong to and how many are left
  int next_loads_ = 0;
  std::vector<int> next_load_edge_;
  std::vector<int> next_loads_left_;

  // words in flight at a reset edge, and the edges themselves
  std::map<uint64_t, std::set<int>> flights_;
  std::vector<Edge> edges_;
  std::multiset<uint64_t> junk_;

  // per unit and origin, the last sequence number taken
  std::vector<std::vector<int64_t>> last_taken_;
  std::vector<uint32_t> inserted_;
  std::map<uint64_t, int> fates_;  // takes at the sink plus drops, per word
  int at_sink_ = 0;

  Anomalies anomalies_;
  std::vector<std::string> errors_;
};

}  // namespace fuse_link

#endif
