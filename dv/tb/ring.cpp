// ============================================================================
// ring.cpp : several Verilated tiles on one fuse link ring
// ============================================================================
#include "ring.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>

#include "Vsmb_top.h"
#include "ring_model.h"

namespace {

constexpr uint64_t kWordMask = (1ull << ring::kWordBits) - 1;

uint64_t mix_seed(uint64_t seed, uint64_t salt) {
    uint64_t z = seed + 0x9E3779B97F4A7C15ull * (salt + 1);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

std::string tile_text(int pos) { return "tile " + std::to_string(pos); }

}  // namespace

// ============================================================================
// Link agent
// ============================================================================
// Drives the static role inputs and the link inputs of one tile from the
// wires of its neighbours, after the harness defaults.
class Ring::LinkAgent : public PinAgent {
 public:
    LinkAgent(Ring& ring, int pos) : ring_(ring), pos_(pos) {}
    void drive(Vsmb_top& top, uint64_t cycle) override {
        (void)top, (void)cycle;
        ring_.drive_links(pos_);
    }

 private:
    Ring& ring_;
    int pos_;
};

RingOptions ring_standard(uint64_t seed) {
    RingOptions options;
    options.seed = seed;
    options.tiles = {
        {1, 0, 1876, 0},
        {2, 1, 7504, 500},
        {2, 2, 2813, 1200},
    };
    return options;
}

// ============================================================================
// Construction
// ============================================================================
Ring::Ring(const RingOptions& options) {
    if (options.tiles.size() < 2) throw std::invalid_argument("a ring needs two tiles");
    for (size_t pos = 0; pos < options.tiles.size(); ++pos) {
        auto tile = std::make_unique<Tile>();
        tile->options = options.tiles[pos];
        if (tile->options.period_ps == 0) throw std::invalid_argument("clock period of zero");
        TbOptions tb_options;
        tb_options.seed = mix_seed(options.seed, pos);
        tb_options.initial_reset = false;
        tb_options.apb_idle_max = options.apb_idle_max;
        // SMB_RING_TRACE names the traces of a test's own ring from the shell
        const char* env_stem = std::getenv("SMB_RING_TRACE");
        const std::string stem = !options.trace_stem.empty() ? options.trace_stem : env_stem ? env_stem : "";
        if (!stem.empty()) {
            tb_options.trace = true;
            tb_options.trace_file = stem + "_" + std::to_string(pos) + ".fst";
        }
        tile->tb = std::make_unique<Tb>(tb_options);
        tile->next_edge_ps = tile->options.phase_ps;
        tiles_.push_back(std::move(tile));
    }
    links_.resize(tiles_.size());

    for (int pos = 0; pos < size(); ++pos) {
        Tile& t = *tiles_[size_t(pos)];
        t.agent = std::make_shared<LinkAgent>(*this, pos);
        t.tb->add_agent(t.agent);
        t.tb->set_clock_owner([this, pos]() { advance(pos); });
        drive_links(pos);
        t.tb->dut().eval();
    }
    for (int pos = 0; pos < size(); ++pos) publish(pos);
}

Ring::~Ring() = default;

int Ring::primary() const {
    for (int pos = 0; pos < size(); ++pos)
        if (ring::role_of(options(pos).role) == ring::Role::Primary) return pos;
    return -1;
}

FuseModel& Ring::fuse() {
    const int pos = primary();
    if (pos < 0) throw std::logic_error("ring without a primary");
    return tile(pos).fuse();
}

FuseLayout Ring::layout() const { return FuseLayout{NUM_A, NUM_B}; }

uint64_t Ring::slowest_period_ps() const {
    uint64_t slowest = 0;
    for (const auto& t : tiles_) slowest = std::max(slowest, t->options.period_ps);
    return slowest;
}

void Ring::error(const std::string& message) {
    if (errors_.size() < 20) errors_.push_back(std::to_string(now_ps_) + " ps: " + message);
}

std::vector<std::string> Ring::errors() const {
    std::vector<std::string> out = errors_;
    for (int pos = 0; pos < size(); ++pos)
        for (const std::string& e : tiles_[size_t(pos)]->tb->errors()) out.push_back(tile_text(pos) + ": " + e);
    return out;
}

// ============================================================================
// Time
// ============================================================================
void Ring::step() {
    size_t pos = 0;
    for (size_t k = 1; k < tiles_.size(); ++k)
        if (tiles_[k]->next_edge_ps < tiles_[pos]->next_edge_ps) pos = k;
    Tile& t = *tiles_[pos];
    now_ps_ = t.next_edge_ps;
    t.tb->edge();
    t.next_edge_ps += t.options.period_ps;
    watch_tile(int(pos));
    publish(int(pos));
    settle();
    watch_link(int(pos));
    watch_link((int(pos) + size() - 1) % size());
}

void Ring::advance(int pos) {
    const uint64_t start = tile(pos).cycle();
    while (tile(pos).cycle() == start) step();
}

void Ring::run_ps(uint64_t ps) {
    const uint64_t end = now_ps_ + ps;
    while (now_ps_ < end) step();
}

bool Ring::run_until(const std::function<bool()>& done, uint64_t max_ps) {
    const uint64_t end = now_ps_ + max_ps;
    while (!done()) {
        if (now_ps_ >= end) return false;
        step();
    }
    return true;
}

// ============================================================================
// Resets
// ============================================================================
void Ring::set_rst_n(int pos, bool value) {
    Tile& t = *tiles_.at(size_t(pos));
    if (t.tb->rst_n() == value) return;
    t.tb->set_rst_n(value);
    t.tb->dut().rst_n = value;
    drive_links(pos);
    t.tb->dut().eval();
    publish(pos);
    settle();
}

void Ring::reset_all(int cycles) {
    for (int pos = 0; pos < size(); ++pos) set_rst_n(pos, false);
    run_ps(uint64_t(std::max(cycles, 1)) * slowest_period_ps());
    for (int pos = 0; pos < size(); ++pos)
        if (!tiles_[size_t(pos)]->held) set_rst_n(pos, true);
}

void Ring::pulse_reset(int pos, int cycles) {
    set_rst_n(pos, false);
    const uint64_t start = tile(pos).cycle();
    while (tile(pos).cycle() < start + uint64_t(std::max(cycles, 1))) step();
    set_rst_n(pos, true);
}

bool Ring::ready(int pos) const {
    const Tile& t = *tiles_.at(size_t(pos));
    return t.tb->rst_n() && !t.tb->in_reset(t.tb->cycle()) && t.tb->dut().repair_ready;
}

bool Ring::all_ready() const {
    for (int pos = 0; pos < size(); ++pos)
        if (!tiles_[size_t(pos)]->held && !ready(pos)) return false;
    return true;
}

bool Ring::bypassed(int pos) const {
    const Tile& t = *tiles_[size_t(pos)];
    return !t.tb->rst_n() && ring::role_of(t.options.role) == ring::Role::Secondary;
}

// A tile whose domain has been out of reset for a few cycles and whose pin
// is high, so its link rules apply.
bool Ring::sender_active(int pos) const {
    const Tile& t = *tiles_[size_t(pos)];
    const Tb& tb = *t.tb;
    return t.armed && tb.rst_n() && tb.cycle() >= 2 && !tb.in_reset(tb.cycle()) && !tb.in_reset(tb.cycle() - 1) &&
           tb.cycle() >= tb.reset_exit_cycle() + 1;
}

// ============================================================================
// Links
// ============================================================================
void Ring::set_data_skew(int link, uint64_t ps) { links_.at(size_t(link)).skew_ps = ps; }

void Ring::set_stuck_bit(int link, int bit, int value) {
    if (bit >= ring::kWordBits) throw std::invalid_argument("stuck bit outside the link word");
    Link& l = links_.at(size_t(link));
    l.stuck_bit = bit;
    l.stuck_value = value;
}

void Ring::clear_transfers() {
    for (Link& l : links_) l.transfers.clear();
}

uint64_t Ring::seen_data(int link) const {
    const Link& l = links_[size_t(link)];
    uint64_t value = 0;
    const uint64_t at = now_ps_ >= l.skew_ps ? now_ps_ - l.skew_ps : 0;
    for (auto it = l.history.rbegin(); it != l.history.rend(); ++it)
        if (it->first <= at) {
            value = it->second;
            break;
        }
    if (l.stuck_bit >= 0) {
        const uint64_t bit = 1ull << l.stuck_bit;
        value = l.stuck_value ? value | bit : value & ~bit;
    }
    return value & kWordMask;
}

void Ring::drive_links(int pos) {
    Tile& t = *tiles_[size_t(pos)];
    const int prev = (pos + size() - 1) % size();
    const int next = (pos + 1) % size();
    Vsmb_top& top = t.tb->dut();
    top.fuse_role = uint8_t(t.options.role & 3);
    top.tile_id = uint8_t(t.options.tile_id & 15);
    top.s_link_req = tiles_[size_t(prev)]->req_out;
    top.s_link_data = seen_data(prev);
    top.m_link_ack = tiles_[size_t(next)]->ack_out;
}

// Reads the link outputs of a tile onto its wires and records data changes
// for the skew of the outgoing link.
void Ring::publish(int pos) {
    Tile& t = *tiles_[size_t(pos)];
    const Vsmb_top& top = t.tb->dut();
    const bool req = top.m_link_req;
    const bool ack = top.s_link_ack;
    const uint64_t data = uint64_t(top.m_link_data) & kWordMask;

    Link& out = links_[size_t(pos)];
    if (out.history.empty() || out.history.back().second != data) {
        out.history.emplace_back(now_ps_, data);
        // keep the newest change at or before the skewed time, and those after
        const uint64_t at = now_ps_ >= out.skew_ps ? now_ps_ - out.skew_ps : 0;
        size_t keep = 0;
        for (size_t k = 0; k < out.history.size(); ++k)
            if (out.history[k].first <= at) keep = k;
        if (keep > 0) out.history.erase(out.history.begin(), out.history.begin() + long(keep));
    }
    const bool changed = req != t.req_out || ack != t.ack_out || data != t.data_out;
    t.req_out = req;
    t.ack_out = ack;
    t.data_out = data;
    if (changed) {
        watch_link(pos);
        watch_link((pos + size() - 1) % size());
    }
}

// Bypassed secondaries pass the link on without a clock, so they are
// evaluated again until no wire changes. The primary never bypasses, which
// bounds the passes.
void Ring::settle() {
    for (int pass = 0; pass <= size(); ++pass) {
        bool changed = false;
        for (int pos = 0; pos < size(); ++pos) {
            if (!bypassed(pos)) continue;
            Tile& t = *tiles_[size_t(pos)];
            const bool req = t.req_out, ack = t.ack_out;
            const uint64_t data = t.data_out;
            drive_links(pos);
            t.tb->dut().eval();
            publish(pos);
            changed |= req != t.req_out || ack != t.ack_out || data != t.data_out;
        }
        if (!changed) return;
    }
    error("bypassed secondaries do not settle");
}

// ============================================================================
// Monitors
// ============================================================================
// Handshake of link k from the sender's pins and the receiver's acknowledge.
// The rules are checked only while both ends are active and after the link
// has been seen idle, because a reset or a bypass switch can cut a
// handshake short.
void Ring::watch_link(int link) {
    Link& l = links_[size_t(link)];
    const Tile& s = *tiles_[size_t(link)];
    const int receiver = (link + 1) % size();
    const bool req = s.req_out;
    const bool ack = tiles_[size_t(receiver)]->ack_out;
    const uint64_t data = s.data_out;
    const bool active = sender_active(link) && sender_active(receiver);
    const bool check = active && l.checked;
    const std::string name = "link " + std::to_string(link);

    if (data != l.data) {
        if (check && (l.req || req)) error(name + ": data changed while the request was high");
        l.data = data;
        l.data_change_ps = now_ps_;
    }
    if (req && !l.req) {
        if (check && ack) error(name + ": request rose while the acknowledge was high");
        if (check && l.data_change_ps + s.options.period_ps > now_ps_)
            error(name + ": request rose less than one sender cycle after the data changed");
        l.req_rise_ps = now_ps_;
        l.req_word = data;
    }
    if (ack && !l.ack) {
        if (check && !req) error(name + ": acknowledge rose with the request low");
        l.transfers.push_back(Transfer{l.req_rise_ps, now_ps_, l.req_word, seen_data(link)});
    }
    if (check && !ack && l.ack && req) error(name + ": acknowledge fell with the request high");
    if (check && !req && l.req && !ack) error(name + ": request fell before the acknowledge rose");

    l.req = req;
    l.ack = ack;
    l.checked = active && (l.checked || (!req && !ack));
}

// Reset, repair_ready and repair pins of one tile after its own edge, and
// the ports a role must leave at zero.
void Ring::watch_tile(int pos) {
    Tile& t = *tiles_[size_t(pos)];
    Tb& tb = *t.tb;
    const uint64_t cyc = tb.cycle() - 1;
    if (tb.in_reset(cyc)) {
        t.armed = true;
        t.ready_rise_ps = 0;
        t.prev_ready = false;
    }
    if (!t.armed) return;

    const bool ready = tb.repair_ready();
    if (ready && !t.prev_ready) t.ready_rise_ps = now_ps_;
    std::vector<RepairFields> fields;
    for (int inst = 0; inst < NUM_A + NUM_B; ++inst) {
        MacroModel& mem = tb.mem(inst);
        RepairFields f;
        for (int k = 0; k < mem.spare_rows(); ++k) {
            f.row_en[k] = mem.repair_row_en(k);
            f.row[k] = mem.repair_row(k);
        }
        for (int k = 0; k < mem.spare_io(); ++k) {
            f.col_en[k] = mem.repair_col_en(k);
            f.col[k] = mem.repair_col(k);
        }
        fields.push_back(f.canonical());
    }
    if (t.pin_changes.empty() || t.pin_changes.back().fields != fields || ready != t.prev_ready)
        t.pin_changes.push_back(PinChange{now_ps_, ready, fields});
    t.prev_ready = ready;

    const Vsmb_top& top = tb.dut();
    const ring::Role role = ring::role_of(t.options.role);
    if (role == ring::Role::Secondary && (top.m_fuse_rd || top.m_fuse_prog || top.m_fuse_addr || top.m_fuse_wdata))
        error(tile_text(pos) + ": secondary drives its fuse port");
    if (role == ring::Role::Standalone && (top.m_link_req || top.m_link_data || top.s_link_ack))
        error(tile_text(pos) + ": standalone tile drives its link outputs");
}
