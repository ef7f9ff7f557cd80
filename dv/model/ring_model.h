// ============================================================================
// ring_model.h : reference model of the fuse image broadcast
// ============================================================================
#ifndef RING_MODEL_H
#define RING_MODEL_H

#include <cstdint>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "fuse_image.h"

namespace ring {

// ----------------------------------------------------------------------------
// Link words
// ----------------------------------------------------------------------------
constexpr int kWordBits = 34;

enum Kind { kFrame = 0, kStart = 1, kCtrl = 2, kRecord = 3 };

enum Op { kRequest = 1, kInvalid = 2, kPoll = 3, kStatus = 4, kCollect = 5, kAbort = 6, kRelease = 7 };

uint64_t link_word(int kind, uint32_t data);
uint64_t ctrl_word(int op, int tile, bool ready = false, int count = 0);
int word_kind(uint64_t word);
uint32_t word_data(uint64_t word);
int ctrl_op(uint64_t word);
int ctrl_tile(uint64_t word);
bool ctrl_ready(uint64_t word);
int ctrl_count(uint64_t word);
// a control word with every field outside opcode, tile, ready and count zero
bool ctrl_well_formed(uint64_t word);
bool frame_start(uint64_t word);
std::string word_text(uint64_t word);

// ----------------------------------------------------------------------------
// Ring description
// ----------------------------------------------------------------------------
enum class Role { Standalone, Primary, Secondary };

Role role_of(int code);
const char* role_name(Role role);

struct TileSpec {
    int role_code = 0;
    int tile_id = 0;
};

// A fault on the link from ring position k to position k+1. A cut link
// passes no word.
struct LinkFault {
    int stuck_bit = -1;          // bit of the 34-bit word, -1 for none
    int stuck_value = 0;
    bool cut = false;

    bool any() const { return cut || stuck_bit >= 0; }
    uint64_t apply(uint64_t word) const;
};

// ----------------------------------------------------------------------------
// Expected tile state
// ----------------------------------------------------------------------------
// Values the specification leaves open are empty.
struct TileExpect {
    bool in_reset = false;
    bool known = true;                       // false when the model cannot tell the outcome
    bool ready = false;                      // repair_ready
    bool error = false;                      // repair_error
    std::vector<RepairFields> fields;        // repair registers
    bool link_regs = false;                  // FUSE_TILES and FUSE_LINK mapped

    // FUSE_STATUS
    std::optional<bool> busy, image, boot_err, link_err;
    std::optional<int> records;

    // FUSE_LINK
    std::optional<int> frames, attempts;
    int frames_at_least = 0;
    std::optional<bool> waiting, locked, pending;
};

// ----------------------------------------------------------------------------
// Programming
// ----------------------------------------------------------------------------
struct ProgramRequest {
    uint16_t fuse_tiles = 0;
    // repair fields each tile captures from its RA slices, by ring position
    std::map<int, std::vector<RepairFields>> captured;
    // ring positions of secondaries that are not ready at the poll
    std::set<int> not_ready;
    // end code of a failure after the checks that the model cannot derive
    // (ABORT, COUNT or TIMEOUT from a reset or a link fault during the run)
    std::optional<int> late_error;
};

struct ProgramExpect {
    bool accepted = false;                   // FUSE_CMD write not refused
    int prog_err = 0;                        // FUSE_STATUS.PROG_ERR
    bool prog_done = false;
    bool link_err = false;
    int words = 0;                           // FUSE_STATUS.WORDS
    bool header_written = false;
    std::vector<int> status_tiles;           // tile numbers of the STATUS words, in ring order
    std::vector<int> status_counts;          // record counts of the STATUS words
    int own_records = 0;                     // primary's own records
    std::vector<uint32_t> image;             // the image as a successful run writes it
    std::vector<uint64_t> poll_words;        // words back at the primary after the poll
    std::vector<uint64_t> collect_words;     // words back at the primary after the collect word
};

// ----------------------------------------------------------------------------
// Ring model
// ----------------------------------------------------------------------------
// Events are applied one at a time, each after the ring has settled: every
// frame delivered, every retry made and every programming ended.
class RingModel {
 public:
    RingModel(const FuseLayout& layout, const std::vector<TileSpec>& ring);

    int size() const { return int(ring_.size()); }
    const TileSpec& spec(int pos) const { return ring_.at(size_t(pos)); }
    Role role(int pos) const { return role_of(spec(pos).role_code); }
    int primary() const;                     // ring position of the primary, -1 when none
    int next(int pos) const { return (pos + 1) % size(); }

    // fuse array of a primary or standalone tile, blank by default
    void set_array(int pos, const std::vector<uint32_t>& words);
    const std::vector<uint32_t>& array(int pos) const { return arrays_.at(size_t(pos)); }
    void set_link_fault(int link, const LinkFault& fault);
    const LinkFault& link_fault(int link) const { return faults_.at(size_t(link)); }

    // every tile not held leaves reset together
    void boot();
    // Whether the chip boot takes one broadcast depends on the requests of
    // the secondaries reaching the primary before its first frame word. A
    // test that makes sure of it sets this, and the primary's FRAMES is then 1.
    void assume_requests_first(bool on) { requests_first_ = on; }
    // a held tile stays in reset and is bypassed when it is a secondary
    void hold(int pos);
    // one tile is reset alone, or released from a hold, and reloads
    void reset(int pos);
    // RA_CMD.APPLY on one tile
    void soft_repair(int pos, const std::vector<RepairFields>& fields);

    const TileExpect& tile(int pos) const { return tiles_.at(size_t(pos)); }

    // frame the primary broadcasts after its boot load
    std::vector<uint64_t> broadcast() const;
    // words as they arrive at ring position `to` after leaving `from`, through
    // the links and bypassed tiles between; empty when the path is broken
    std::vector<uint64_t> carry(int from, int to, const std::vector<uint64_t>& words) const;
    // a word from `from` reaches `to` through secondaries only
    bool path_open(int from, int to) const;

    // FUSE_CMD.PROGRAM written to ring position `pos`; a successful run
    // updates the primary's array
    ProgramExpect program(int pos, const ProgramRequest& request);

    // the record count a tile reports for its captured fields
    int record_count(const std::vector<RepairFields>& fields) const;

 private:
    struct Load {
        bool known = true;
        bool error = false;
        bool blank = false;
        bool image = false;
        int attempts = 0;
        int frames = 0;
        std::vector<RepairFields> fields;
        int records = 0;
    };

    void boot_primary(int pos);
    void boot_standalone(int pos);
    void load_secondary(int pos);
    Load secondary_load(int pos) const;
    std::optional<bool> returned_frame_error(const std::vector<uint64_t>& frame) const;
    int broadcasts_for_retries() const;
    std::vector<RepairFields> no_repair() const;

    FuseLayout layout_;
    std::vector<TileSpec> ring_;
    std::vector<std::vector<uint32_t>> arrays_;
    std::vector<LinkFault> faults_;
    std::vector<bool> held_;
    std::vector<TileExpect> tiles_;
    std::vector<bool> holds_image_;          // PROGRAM refused, section 24.6
    FuseParsed primary_image_;
    bool requests_first_ = false;
};

}  // namespace ring

#endif
