// ============================================================================
// ring.h : several Verilated tiles on one fuse link ring
// ============================================================================
#ifndef SMB_RING_H
#define SMB_RING_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "fuse_image.h"
#include "tb.h"

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
struct RingTileOptions {
    int role = 2;                   // fuse_role code
    int tile_id = 0;
    uint64_t period_ps = 1876;
    uint64_t phase_ps = 0;          // time of the first rising edge
};

struct RingOptions {
    uint64_t seed = 1;
    std::vector<RingTileOptions> tiles;     // ring order, tile k feeds tile k+1
    std::string trace_stem;                 // one FST per tile when not empty
    int apb_idle_max = 2;
};

// primary (id 0, 533 MHz), a secondary four times slower (id 1) and one
// in between (id 2)
RingOptions ring_standard(uint64_t seed);

// ----------------------------------------------------------------------------
// Ring
// ----------------------------------------------------------------------------
// Link k runs from ring position k to position k+1. Time advances to the
// next rising edge of any tile, and each Tb's own tick() goes through the
// ring, so the blocking APB and run helpers of one tile keep the others
// running.
class Ring {
 public:
    explicit Ring(const RingOptions& options);
    ~Ring();
    Ring(const Ring&) = delete;
    Ring& operator=(const Ring&) = delete;

    int size() const { return int(tiles_.size()); }
    Tb& tile(int pos) { return *tiles_.at(size_t(pos))->tb; }
    const RingTileOptions& options(int pos) const { return tiles_.at(size_t(pos))->options; }
    int primary() const;
    // fuse array of the primary
    FuseModel& fuse();
    FuseLayout layout() const;

    // ------------------------------------------------------------------------
    // Time
    // ------------------------------------------------------------------------
    uint64_t now_ps() const { return now_ps_; }
    void step();
    void run_ps(uint64_t ps);
    // steps until done() holds; false when max_ps passed first
    bool run_until(const std::function<bool()>& done, uint64_t max_ps);
    uint64_t period_ps(int pos) const { return options(pos).period_ps; }
    // time of the rising edge that ends cycle `cycle` of the tile
    uint64_t cycle_end_ps(int pos, uint64_t cycle) const { return options(pos).phase_ps + cycle * period_ps(pos); }
    uint64_t slowest_period_ps() const;

    // ------------------------------------------------------------------------
    // Resets
    // ------------------------------------------------------------------------
    // The pin acts at once, so a secondary's bypass follows it between edges.
    void set_rst_n(int pos, bool value);
    bool rst_n(int pos) const { return tiles_.at(size_t(pos))->tb->rst_n(); }
    // every tile low for `cycles` of the slowest clock, then released except
    // those held
    void reset_all(int cycles = 4);
    void hold_reset(int pos, bool held) { tiles_.at(size_t(pos))->held = held; }
    // rst_n low for `cycles` of the tile's own clock, then high
    void pulse_reset(int pos, int cycles);
    // the clk domain of the tile left reset and repair_ready is high
    bool ready(int pos) const;
    bool all_ready() const;

    // ------------------------------------------------------------------------
    // Links
    // ------------------------------------------------------------------------
    // Data of link k reaches the receiver `ps` after it leaves the sender,
    // the request and acknowledge at once.
    void set_data_skew(int link, uint64_t ps);
    // bit of the 34-bit word as the receiver sees it; bit -1 clears
    void set_stuck_bit(int link, int bit, int value);

    // a word handed over: the request rose with `sent` on the sender's
    // pins, and the receiver raised the acknowledge while it saw `seen`
    struct Transfer {
        uint64_t req_ps;
        uint64_t ack_ps;
        uint64_t sent;
        uint64_t seen;
    };
    const std::vector<Transfer>& transfers(int link) const { return links_.at(size_t(link)).transfers; }
    void clear_transfers();

    // ------------------------------------------------------------------------
    // Monitors
    // ------------------------------------------------------------------------
    // repair_ready rise of the tile since its last reset, 0 when none
    uint64_t ready_rise_ps(int pos) const { return tiles_.at(size_t(pos))->ready_rise_ps; }
    // repair pins of the tile whenever they change, with the time of the edge
    struct PinChange {
        uint64_t time_ps;
        bool repair_ready;
        std::vector<RepairFields> fields;
    };
    const std::vector<PinChange>& pin_changes(int pos) const { return tiles_.at(size_t(pos))->pin_changes; }

    // the harness errors of every tile and the link checks
    std::vector<std::string> errors() const;
    void error(const std::string& message);

 private:
    class LinkAgent;

    struct Tile {
        RingTileOptions options;
        std::unique_ptr<Tb> tb;
        std::shared_ptr<LinkAgent> agent;
        uint64_t next_edge_ps = 0;
        bool held = false;
        bool armed = false;                  // the first reset was seen
        // outputs as published on the wires
        bool req_out = false;
        bool ack_out = false;
        uint64_t data_out = 0;
        uint64_t ready_rise_ps = 0;
        bool prev_ready = false;
        std::vector<PinChange> pin_changes;
    };

    struct Link {
        uint64_t skew_ps = 0;
        int stuck_bit = -1;
        int stuck_value = 0;
        std::vector<std::pair<uint64_t, uint64_t>> history;   // sender data changes
        // monitor
        bool req = false;
        bool ack = false;
        bool checked = false;               // both ends active and the link seen idle
        uint64_t data = 0;
        uint64_t data_change_ps = 0;
        uint64_t req_rise_ps = 0;
        uint64_t req_word = 0;
        std::vector<Transfer> transfers;
    };

    void advance(int pos);
    void drive_links(int pos);
    void publish(int pos);
    void settle();
    void watch_link(int link);
    void watch_tile(int pos);
    uint64_t seen_data(int link) const;
    bool bypassed(int pos) const;
    bool sender_active(int pos) const;

    std::vector<std::unique_ptr<Tile>> tiles_;
    std::vector<Link> links_;
    uint64_t now_ps_ = 0;
    std::vector<std::string> errors_;
};

#endif
