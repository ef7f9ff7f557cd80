// ============================================================================
// fuse_model.cpp : one-time programmable fuse array model
// ============================================================================
#include "fuse_model.h"

#include <cstdio>
#include <stdexcept>
#include <string>

#include "Vsmb_top.h"
#include "tb.h"

namespace {

std::string hex(uint64_t v) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)v);
    return text;
}

void check_addr(int addr) {
    if (addr < 0 || addr >= FuseModel::kWords) throw std::out_of_range("fuse word " + std::to_string(addr));
}

}  // namespace

FuseModel::FuseModel(Tb& tb) : tb_(tb), words_(kWords, 0), silent_(kWords, false) {}

// ============================================================================
// Array
// ============================================================================
std::vector<uint32_t> FuseModel::words(int first, int count) const {
    std::vector<uint32_t> out;
    for (int k = 0; k < count; ++k) out.push_back(word(first + k));
    return out;
}

void FuseModel::preload(int addr, uint32_t value) {
    check_addr(addr);
    words_[size_t(addr)] = value;
}

void FuseModel::preload(int first, const std::vector<uint32_t>& values) {
    for (size_t k = 0; k < values.size(); ++k) preload(first + int(k), values[k]);
}

void FuseModel::blank() {
    for (uint32_t& w : words_) w = 0;
    strikes_.clear();
}

bool FuseModel::is_blank() const {
    for (uint32_t w : words_)
        if (w != 0) return false;
    return true;
}

void FuseModel::set_weak_bit(int addr, int bit, int strobes) {
    check_addr(addr);
    if (bit < 0 || bit > 31 || strobes < 0) throw std::invalid_argument("weak fuse bit");
    weak_[BitKey(addr, bit)] = strobes;
}

// ============================================================================
// Timing
// ============================================================================
void FuseModel::set_latency(int cycles) {
    if (cycles < kLatencyMin || cycles > kLatencyMax) throw std::invalid_argument("fuse read latency");
    latency_ = cycles;
}

void FuseModel::set_silent(int addr, bool on) {
    check_addr(addr);
    silent_[size_t(addr)] = on;
}

void FuseModel::set_silent_reads(int addr, int count) {
    check_addr(addr);
    if (count < 0) throw std::invalid_argument("silent fuse read count");
    if (count == 0)
        silent_reads_.erase(addr);
    else
        silent_reads_[addr] = count;
}

int FuseModel::silent_reads_left(int addr) const {
    auto it = silent_reads_.find(addr);
    return it == silent_reads_.end() ? 0 : it->second;
}

void FuseModel::set_min_pulse(int cycles) {
    if (cycles < 1) throw std::invalid_argument("fuse strobe length");
    min_pulse_ = cycles;
}

// ============================================================================
// Activity
// ============================================================================
int FuseModel::strobes_at(int addr) const {
    int count = 0;
    for (const Strobe& s : strobes_)
        if (s.addr == addr) ++count;
    return count;
}

int FuseModel::bit_strikes(int addr, int bit) const {
    auto it = strikes_.find(BitKey(addr, bit));
    return it == strikes_.end() ? 0 : it->second;
}

void FuseModel::clear_activity() {
    reads_.clear();
    strobes_.clear();
    pending_index_ = size_t(-1);
}

// ============================================================================
// Pins
// ============================================================================
void FuseModel::drive(Vsmb_top& top, uint64_t cycle) {
    bool answer = pending_ && pending_cycle_ == cycle;
    top.m_fuse_rvalid = answer;
    top.m_fuse_rdata = answer ? pending_data_ : 0u;
    if (answer && pending_index_ < reads_.size()) reads_[pending_index_].answered = true;
}

void FuseModel::sample(const Vsmb_top& top, uint64_t cycle) {
    // The first cycle of a reset still shows the old outputs, the later ones
    // the reset values, and before the first reset they are random.
    if (tb_.in_reset(cycle)) {
        armed_ = true;
        if (prog_active_) finish_strobe(cycle, true);
        if (reset_cancels_read_) pending_ = false;
        prev_valid_ = false;
        return;
    }
    if (!armed_) return;

    const bool rd = top.m_fuse_rd;
    const bool prog = top.m_fuse_prog;
    const int addr = int(top.m_fuse_addr) & (kWords - 1);
    const uint32_t wdata = top.m_fuse_wdata;

    // read request
    if (rd) {
        if (pending_ && pending_cycle_ >= cycle)
            tb_.error("fuse: read of word " + std::to_string(addr) + " while the read of word " +
                      std::to_string(pending_addr_) + " is outstanding");
        if (prog || prog_active_) tb_.error("fuse: read of word " + std::to_string(addr) + " while programming");
    }
    if (pending_ && pending_cycle_ <= cycle) pending_ = false;
    bool unanswered = rd && !pending_ && silent_[size_t(addr)];
    if (rd && !pending_) {
        auto counted = silent_reads_.find(addr);
        if (counted != silent_reads_.end()) {
            unanswered = true;
            if (--counted->second == 0) silent_reads_.erase(counted);
        }
    }
    if (unanswered) {
        reads_.push_back(Read{cycle, addr, 0, false});
    } else if (rd && !pending_) {
        pending_ = true;
        pending_cycle_ = cycle + uint64_t(latency_);
        pending_data_ = words_[size_t(addr)];
        pending_addr_ = addr;
        pending_index_ = reads_.size();
        reads_.push_back(Read{cycle, addr, pending_cycle_, false});
    }

    // strobe
    if (prog && !prog_active_) {
        if (pending_) tb_.error("fuse: strobe on word " + std::to_string(addr) + " while a read is outstanding");
        prog_active_ = true;
        prog_rise_ = cycle;
        prog_addr_ = addr;
        prog_data_ = wdata;
        prog_stable_ = prev_valid_ && prev_addr_ == addr && prev_wdata_ == wdata;
        if (!prog_stable_)
            tb_.error("fuse: address or data changed in the cycle before the strobe on word " +
                      std::to_string(addr));
    } else if (prog_active_) {
        if (addr != prog_addr_ || wdata != prog_data_) {
            if (prog_stable_)
                tb_.error("fuse: strobe on word " + std::to_string(prog_addr_) + " data " + hex(prog_data_) +
                          " saw word " + std::to_string(addr) + " data " + hex(wdata) +
                          (prog ? " during the strobe" : " in the cycle after it"));
            prog_stable_ = false;
        }
        if (!prog) finish_strobe(cycle, false);
    }

    prev_valid_ = true;
    prev_addr_ = addr;
    prev_wdata_ = wdata;
}

void FuseModel::finish_strobe(uint64_t cycle, bool interrupted) {
    prog_active_ = false;
    bool full = !interrupted && prog_stable_ && cycle - prog_rise_ >= uint64_t(min_pulse_);
    strobes_.push_back(Strobe{prog_rise_, cycle, prog_addr_, prog_data_, full, interrupted});
    if (full) strike(prog_addr_, prog_data_);
}

void FuseModel::strike(int addr, uint32_t data) {
    for (int bit = 0; bit < 32; ++bit) {
        if (!((data >> bit) & 1u)) continue;
        BitKey key(addr, bit);
        int count = ++strikes_[key];
        auto weak = weak_.find(key);
        bool blows = weak == weak_.end() || (weak->second != kNeverBlows && count >= weak->second);
        if (blows) words_[size_t(addr)] |= 1u << bit;
    }
}
