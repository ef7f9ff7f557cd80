// ============================================================================
// ring_model.cpp : reference model of the fuse image broadcast
// ============================================================================
#include "ring_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace ring {

namespace {

constexpr int kAttempts = 4;
constexpr int kFramesMax = 255;

int saturate(int frames) { return std::min(frames, kFramesMax); }

}  // namespace

// ============================================================================
// Link words
// ============================================================================
uint64_t link_word(int kind, uint32_t data) { return uint64_t(kind & 3) << 32 | data; }

uint64_t ctrl_word(int op, int tile, bool ready, int count) {
    return link_word(kCtrl, uint32_t(op & 0xF) << 28 | uint32_t(tile & 0xF) << 24 | uint32_t(ready) << 23 |
                                uint32_t(count & 0x1FF));
}

int word_kind(uint64_t word) { return int((word >> 32) & 3u); }
uint32_t word_data(uint64_t word) { return uint32_t(word); }
int ctrl_op(uint64_t word) { return int((word >> 28) & 0xFu); }
int ctrl_tile(uint64_t word) { return int((word >> 24) & 0xFu); }
bool ctrl_ready(uint64_t word) { return (word >> 23) & 1u; }
int ctrl_count(uint64_t word) { return int(word & 0x1FFu); }

bool ctrl_well_formed(uint64_t word) {
    if (word_kind(word) != kCtrl) return false;
    const uint32_t data = word_data(word);
    const bool status = ctrl_op(word) == kStatus;
    const uint32_t allowed = 0xFF000000u | (status ? 0x008001FFu : 0u);
    return (data & ~allowed) == 0;
}

bool frame_start(uint64_t word) {
    return word_kind(word) == kStart || (word_kind(word) == kCtrl && ctrl_op(word) == kInvalid);
}

std::string word_text(uint64_t word) {
    static const char* const kinds[] = {"FRAME", "START", "CTRL", "RECORD"};
    static const char* const ops[] = {"op0",     "REQUEST", "INVALID", "POLL",  "STATUS", "COLLECT",
                                      "ABORT",   "RELEASE", "op8",     "op9",   "op10",   "op11",
                                      "op12",    "op13",    "op14",    "op15"};
    char text[96];
    if (word_kind(word) == kCtrl)
        std::snprintf(text, sizeof text, "CTRL %s tile %d%s count %d (0x%08x)", ops[ctrl_op(word)], ctrl_tile(word),
                      ctrl_ready(word) ? " ready" : "", ctrl_count(word), word_data(word));
    else
        std::snprintf(text, sizeof text, "%s 0x%08x", kinds[word_kind(word)], word_data(word));
    return text;
}

// ============================================================================
// Ring description
// ============================================================================
Role role_of(int code) {
    switch (code & 3) {
        case 1: return Role::Primary;
        case 2: return Role::Secondary;
        default: return Role::Standalone;
    }
}

const char* role_name(Role role) {
    switch (role) {
        case Role::Primary: return "primary";
        case Role::Secondary: return "secondary";
        default: return "standalone";
    }
}

uint64_t LinkFault::apply(uint64_t word) const {
    if (stuck_bit < 0) return word;
    const uint64_t bit = 1ull << stuck_bit;
    return stuck_value ? word | bit : word & ~bit;
}

// ============================================================================
// Construction
// ============================================================================
RingModel::RingModel(const FuseLayout& layout, const std::vector<TileSpec>& ring)
    : layout_(layout),
      ring_(ring),
      arrays_(ring.size(), std::vector<uint32_t>(size_t(kFuseWords), 0u)),
      faults_(ring.size()),
      held_(ring.size(), false),
      tiles_(ring.size()),
      holds_image_(ring.size(), false) {
    if (ring.empty()) throw std::invalid_argument("ring without tiles");
    for (size_t pos = 0; pos < ring.size(); ++pos) {
        tiles_[pos].in_reset = true;
        tiles_[pos].fields = no_repair();
    }
}

int RingModel::primary() const {
    for (int pos = 0; pos < size(); ++pos)
        if (role(pos) == Role::Primary) return pos;
    return -1;
}

void RingModel::set_array(int pos, const std::vector<uint32_t>& words) {
    std::vector<uint32_t>& array = arrays_.at(size_t(pos));
    std::fill(array.begin(), array.end(), 0u);
    std::copy_n(words.begin(), std::min(words.size(), array.size()), array.begin());
}

void RingModel::set_link_fault(int link, const LinkFault& fault) { faults_.at(size_t(link)) = fault; }

std::vector<RepairFields> RingModel::no_repair() const { return std::vector<RepairFields>(size_t(layout_.repairable())); }

int RingModel::record_count(const std::vector<RepairFields>& fields) const {
    return int(fuse_records(layout_, fields).size());
}

// ============================================================================
// Paths
// ============================================================================
bool RingModel::path_open(int from, int to) const {
    for (int pos = from;;) {
        if (faults_[size_t(pos)].cut) return false;
        pos = next(pos);
        if (pos == to) return true;
        if (role(pos) != Role::Secondary) return false;
    }
}

std::vector<uint64_t> RingModel::carry(int from, int to, const std::vector<uint64_t>& words) const {
    if (!path_open(from, to)) return {};
    std::vector<uint64_t> out = words;
    for (int pos = from;;) {
        for (uint64_t& word : out) word = faults_[size_t(pos)].apply(word);
        pos = next(pos);
        if (pos == to) return out;
    }
}

std::vector<uint64_t> RingModel::broadcast() const {
    const int pos = primary();
    if (pos < 0) return {};
    const std::vector<uint32_t>& array = arrays_[size_t(pos)];
    if (array[0] == 0) return {link_word(kStart, 0)};
    if (primary_image_.check != FuseCheck::Valid) return {ctrl_word(kInvalid, spec(pos).tile_id)};
    std::vector<uint64_t> frame{link_word(kStart, array[0])};
    const int words = fuse_image_words(array[0]);
    for (int k = 1; k < words; ++k) frame.push_back(link_word(kFrame, array[size_t(k)]));
    return frame;
}

// The primary compares the count and the 34-bit exclusive OR of the
// returned frame with those it sent, so a stuck bit that flips an even
// number of words is not seen. A changed kind is left open, because the
// count then depends on which words the primary takes as its frame.
std::optional<bool> RingModel::returned_frame_error(const std::vector<uint64_t>& frame) const {
    const int pos = primary();
    const std::vector<uint64_t> back = carry(pos, pos, frame);
    if (back.empty()) return true;
    uint64_t sent = 0, seen = 0;
    for (size_t k = 0; k < frame.size(); ++k) {
        if (word_kind(back[k]) != word_kind(frame[k])) return std::nullopt;
        sent ^= frame[k];
        seen ^= back[k];
    }
    return sent != seen;
}

// ============================================================================
// Boot
// ============================================================================
void RingModel::boot() {
    const int pos = primary();
    primary_image_ = pos >= 0 ? fuse_parse(layout_, arrays_[size_t(pos)], FuseRules::MultiTile) : FuseParsed();
    for (int q = 0; q < size(); ++q) {
        if (held_[size_t(q)]) {
            hold(q);
            continue;
        }
        switch (role(q)) {
            case Role::Primary:
                if (q == pos)
                    boot_primary(q);
                else
                    boot_standalone(q);
                break;
            case Role::Secondary: load_secondary(q); break;
            default: boot_standalone(q); break;
        }
    }
    if (pos >= 0 && !held_[size_t(pos)]) {
        TileExpect& p = tiles_[size_t(pos)];
        const int extra = broadcasts_for_retries();
        p.frames.reset();
        p.frames_at_least = saturate(1 + extra);
        if (extra == 0 && requests_first_) p.frames = 1;
    }
}

void RingModel::boot_primary(int pos) {
    primary_image_ = fuse_parse(layout_, arrays_[size_t(pos)], FuseRules::MultiTile);
    const FuseParsed& parsed = primary_image_;
    const bool valid = parsed.check == FuseCheck::Valid;
    TileExpect t;
    t.ready = true;
    t.error = parsed.check != FuseCheck::Valid && parsed.check != FuseCheck::Blank;
    t.fields = valid ? parsed.fields_of(layout_, spec(pos).tile_id) : no_repair();
    t.link_regs = true;
    t.busy = false;
    t.image = arrays_[size_t(pos)][0] != 0;
    t.boot_err = t.error;
    t.records = valid ? parsed.records_of(spec(pos).tile_id) : 0;
    t.frames = 1;
    t.frames_at_least = 1;
    t.attempts = 0;
    t.waiting = false;
    t.locked = false;
    t.pending = false;
    t.link_err = returned_frame_error(broadcast());
    holds_image_[size_t(pos)] = arrays_[size_t(pos)][0] != 0;
    tiles_[size_t(pos)] = t;
}

void RingModel::boot_standalone(int pos) {
    const FuseParsed parsed = fuse_parse(layout_, arrays_[size_t(pos)], FuseRules::Standalone);
    TileExpect t;
    t.ready = true;
    t.error = parsed.check != FuseCheck::Valid && parsed.check != FuseCheck::Blank;
    t.fields = parsed.check == FuseCheck::Valid ? parsed.fields_of(layout_, 0) : no_repair();
    t.link_regs = false;
    t.busy = false;
    t.image = arrays_[size_t(pos)][0] != 0;
    t.boot_err = t.error;
    t.link_err = false;
    t.records = parsed.count;
    holds_image_[size_t(pos)] = arrays_[size_t(pos)][0] != 0;
    tiles_[size_t(pos)] = t;
}

// What one secondary makes of the frames that reach it. Link faults are
// fixed, so every retry sees the same words as the first attempt.
RingModel::Load RingModel::secondary_load(int pos) const {
    Load load;
    load.fields = no_repair();
    const int source = primary();
    const std::vector<uint64_t> frame =
        source >= 0 && !held_[size_t(source)] ? carry(source, pos, broadcast()) : std::vector<uint64_t>();

    auto give_up = [&](bool frames_taken) {
        load.error = true;
        load.attempts = kAttempts;
        load.frames = frames_taken ? kAttempts : 0;
        return load;
    };
    if (frame.empty() || !frame_start(frame[0])) return give_up(false);

    // IMAGE follows the last frame start taken: set unless a START of zero
    load.image = frame[0] != link_word(kStart, 0);
    if (word_kind(frame[0]) == kCtrl) {
        if (frame[0] != ctrl_word(kInvalid, spec(source).tile_id)) load.known = false;
        load.error = true;
        load.frames = 1;
        return load;
    }
    const uint32_t header = word_data(frame[0]);
    load.frames = 1;
    if (header == 0) {
        load.blank = true;
        return load;
    }
    const int words = fuse_image_words(header);
    if (int(frame.size()) < words) return give_up(true);
    std::vector<uint32_t> data;
    for (int k = 0; k < words; ++k) {
        if (k > 0 && word_kind(frame[size_t(k)]) != kFrame) load.known = false;
        data.push_back(word_data(frame[size_t(k)]));
    }
    const FuseParsed parsed = fuse_parse(layout_, data, FuseRules::MultiTile);
    if (parsed.check != FuseCheck::Valid) return give_up(true);
    load.fields = parsed.fields_of(layout_, spec(pos).tile_id);
    load.records = parsed.records_of(spec(pos).tile_id);
    return load;
}

void RingModel::load_secondary(int pos) {
    const Load load = secondary_load(pos);
    TileExpect t;
    t.known = load.known;
    t.ready = true;
    t.error = load.error;
    t.fields = load.fields;
    t.link_regs = true;
    t.busy = false;
    t.boot_err = load.error;
    t.link_err = false;
    t.image = load.image;
    t.records = load.records;
    t.frames = load.frames;
    t.frames_at_least = load.frames;
    t.attempts = load.error && load.attempts ? load.attempts : 0;
    t.waiting = false;
    t.locked = false;
    tiles_[size_t(pos)] = t;
}

// Broadcasts beyond the first that the failed attempts of the secondaries
// ask for: three more requests from a tile that takes four frames, when
// those requests reach the primary unchanged.
int RingModel::broadcasts_for_retries() const {
    const int source = primary();
    int extra = 0;
    for (int q = 0; q < size(); ++q) {
        if (role(q) != Role::Secondary || held_[size_t(q)]) continue;
        const TileExpect& t = tiles_[size_t(q)];
        if (!t.error || !t.frames || *t.frames != kAttempts) continue;
        const uint64_t request = ctrl_word(kRequest, spec(q).tile_id);
        const std::vector<uint64_t> back = carry(q, source, {request});
        if (!back.empty() && back[0] == request) extra = std::max(extra, kAttempts - 1);
    }
    return extra;
}

void RingModel::hold(int pos) {
    held_[size_t(pos)] = true;
    TileExpect t;
    t.in_reset = true;
    t.fields = no_repair();
    tiles_[size_t(pos)] = t;
}

void RingModel::reset(int pos) {
    held_[size_t(pos)] = false;
    const int source = primary();
    switch (role(pos)) {
        case Role::Primary:
            if (pos == source)
                boot_primary(pos);
            else
                boot_standalone(pos);
            break;
        case Role::Secondary: {
            load_secondary(pos);
            if (source < 0 || held_[size_t(source)]) break;
            TileExpect& p = tiles_[size_t(source)];
            const uint64_t request = ctrl_word(kRequest, spec(pos).tile_id);
            const std::vector<uint64_t> back = carry(pos, source, {request});
            if (back.empty() || back[0] != request) break;
            const TileExpect& t = tiles_[size_t(pos)];
            const int more = t.error && t.frames && *t.frames == kAttempts ? kAttempts : 1;
            if (p.frames && more == 1) {
                p.frames = saturate(*p.frames + 1);
                p.frames_at_least = *p.frames;
            } else {
                p.frames_at_least = saturate(p.frames_at_least + more);
                p.frames.reset();
            }
            p.link_err = returned_frame_error(broadcast());
            p.pending = false;
            break;
        }
        default: boot_standalone(pos); break;
    }
}

void RingModel::soft_repair(int pos, const std::vector<RepairFields>& fields) {
    std::vector<RepairFields>& target = tiles_.at(size_t(pos)).fields;
    for (size_t inst = 0; inst < target.size() && inst < fields.size(); ++inst) target[inst] = fields[inst].canonical();
}

// ============================================================================
// Programming
// ============================================================================
ProgramExpect RingModel::program(int pos, const ProgramRequest& request) {
    ProgramExpect out;
    auto captured = [&](int q) {
        auto it = request.captured.find(q);
        return it == request.captured.end() ? no_repair() : it->second;
    };

    // standalone: section 21.4 alone
    if (role(pos) == Role::Standalone) {
        out.accepted = !holds_image_[size_t(pos)];
        if (!out.accepted) return out;
        out.image = fuse_encode(layout_, captured(pos));
        out.own_records = record_count(captured(pos));
        out.header_written = true;
        out.prog_done = true;
        out.words = int(out.image.size());
        holds_image_[size_t(pos)] = true;
        set_array(pos, out.image);
        tiles_[size_t(pos)].image = true;
        return out;
    }
    if (pos != primary() || holds_image_[size_t(pos)]) return out;
    out.accepted = true;

    // poll: every secondary on the way inserts a STATUS word ahead of the poll
    const int own_tile = spec(pos).tile_id;
    out.own_records = record_count(captured(pos));
    bool returned = true;
    for (int q = next(pos); q != pos; q = next(q)) {
        if (!path_open(pos, q)) {
            returned = false;
            break;
        }
        if (role(q) != Role::Secondary || held_[size_t(q)]) continue;
        const bool ready = !request.not_ready.count(q);
        const int count = ready ? record_count(captured(q)) : 0;
        const std::vector<uint64_t> back = carry(q, pos, {ctrl_word(kStatus, spec(q).tile_id, ready, count)});
        if (back.empty()) {
            returned = false;
            break;
        }
        out.poll_words.push_back(back[0]);
    }
    if (returned) {
        const std::vector<uint64_t> poll = carry(pos, pos, {ctrl_word(kPoll, own_tile)});
        returned = !poll.empty();
        if (returned) out.poll_words.push_back(poll[0]);
    }

    TileExpect& p = tiles_[size_t(pos)];
    auto fail = [&](int code) {
        out.prog_err = code;
        out.link_err = code >= 4;
        p.link_err = out.link_err;
        return out;
    };
    if (!returned) return fail(6);

    // checks, lowest code first
    bool ascending = true, all_ready = true;
    int last = own_tile, total = out.own_records;
    uint16_t seen = 0;
    for (size_t k = 0; k + 1 < out.poll_words.size(); ++k) {
        const uint64_t word = out.poll_words[k];
        const int tile = ctrl_tile(word);
        out.status_tiles.push_back(tile);
        out.status_counts.push_back(ctrl_count(word));
        if (tile <= last) ascending = false;
        last = tile;
        seen |= uint16_t(1u << tile);
        all_ready &= ctrl_ready(word);
        total += ctrl_count(word);
    }
    const uint16_t expected = request.fuse_tiles & uint16_t(~(1u << own_tile));
    if (!ascending || seen != expected) return fail(1);
    if (!all_ready) return fail(2);
    if (total > kFuseMaxRecords) return fail(3);

    // own records, then each secondary's records as it inserts them
    std::vector<TileRecord> records;
    for (const FuseRecord& r : fuse_records(layout_, captured(pos))) records.push_back({own_tile, r.inst, r.fields});
    for (int q = next(pos); q != pos; q = next(q)) {
        if (role(q) != Role::Secondary || held_[size_t(q)]) continue;
        std::vector<uint64_t> inserted;
        for (const FuseRecord& r : fuse_records(layout_, captured(q))) {
            records.push_back({spec(q).tile_id, r.inst, r.fields});
            inserted.push_back(link_word(kRecord, fuse_record_word0(r.inst, r.fields, spec(q).tile_id)));
            inserted.push_back(link_word(kRecord, fuse_record_word1(r.fields)));
        }
        const std::vector<uint64_t> back = carry(q, pos, inserted);
        out.collect_words.insert(out.collect_words.end(), back.begin(), back.end());
    }
    const std::vector<uint64_t> collect = carry(pos, pos, {ctrl_word(kCollect, own_tile)});
    out.collect_words.insert(out.collect_words.end(), collect.begin(), collect.end());
    out.image = fuse_encode_tiles(records);
    p.image = true;
    holds_image_[size_t(pos)] = holds_image_[size_t(pos)] || out.own_records > 0;
    if (request.late_error) return fail(*request.late_error);

    out.prog_done = true;
    out.header_written = true;
    out.words = int(out.image.size());
    holds_image_[size_t(pos)] = true;
    set_array(pos, out.image);
    p.link_err = false;
    return out;
}

}  // namespace ring
