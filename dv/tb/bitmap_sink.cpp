// ============================================================================
// bitmap_sink.cpp : bitmap stream receiver with backpressure
// ============================================================================
#include "bitmap_sink.h"

#include <cstdio>

#include "Vsmb_top.h"

// ============================================================================
// Backpressure
// ============================================================================
void BitmapSink::always_ready() { mode_ = Mode::Always; }

void BitmapSink::hold_ready(bool ready) {
    mode_ = Mode::Fixed;
    fixed_ready_ = ready;
}

void BitmapSink::random_ready(double p, uint64_t seed, double stretch_p, int stretch_min,
                              int stretch_max) {
    mode_ = Mode::Random;
    ready_p_ = p;
    stretch_p_ = stretch_p;
    stretch_min_ = stretch_min;
    stretch_max_ = stretch_max < stretch_min ? stretch_min : stretch_max;
    stretch_left_ = 0;
    rng_.seed(seed);
}

void BitmapSink::clear() {
    beats_.clear();
    records_.clear();
    partial_.clear();
    valid_cycles_ = 0;
    stall_cycles_ = 0;
    cut_records_ = 0;
}

void BitmapSink::error(uint64_t cycle, const std::string& message) {
    if (report_)
        report_("bitmap stream: " + message);
    else if (errors_.size() < 20)
        errors_.push_back("cycle " + std::to_string(cycle) + ": bitmap stream: " + message);
}

// ============================================================================
// Cycle
// ============================================================================
void BitmapSink::drive(Vsmb_top& top, uint64_t cycle) {
    (void)cycle;
    rst_low_history_ = ((rst_low_history_ << 1) | (top.rst_n ? 0u : 1u)) & 0x7u;

    switch (mode_) {
        case Mode::Always: ready_ = true; break;
        case Mode::Fixed: ready_ = fixed_ready_; break;
        case Mode::Random: {
            std::uniform_real_distribution<double> coin(0.0, 1.0);
            if (stretch_left_ > 0) {
                --stretch_left_;
                ready_ = false;
            } else if (stretch_p_ > 0.0 && coin(rng_) < stretch_p_) {
                std::uniform_int_distribution<int> length(stretch_min_, stretch_max_);
                stretch_left_ = length(rng_) - 1;
                ready_ = false;
            } else {
                ready_ = coin(rng_) < ready_p_;
            }
            break;
        }
    }
    top.m_bitmap_tready = ready_;
}

// The pin of cycle n-2 drives the internal reset in cycle n, and tvalid is
// low from that cycle on.
void BitmapSink::sample(const Vsmb_top& top, uint64_t cycle) {
    const bool in_reset = (rst_low_history_ >> 2) & 1u;
    if (in_reset) armed_ = true;
    valid_ = top.m_bitmap_tvalid;
    if (!armed_) return;

    const bool valid = top.m_bitmap_tvalid;
    const uint64_t data = top.m_bitmap_tdata;
    const bool last = top.m_bitmap_tlast;

    if (in_reset) {
        if (valid) error(cycle, "tvalid high while the clk domain is in reset");
        if (!partial_.empty()) ++cut_records_;
        partial_.clear();
        prev_stalled_ = false;
        return;
    }

    // hold rules while stalled
    if (prev_stalled_) {
        if (!valid)
            error(cycle, "tvalid dropped before the beat was taken");
        else if (data != prev_data_ || last != prev_last_)
            error(cycle, "tdata or tlast changed while stalled");
    }

    if (valid) ++valid_cycles_;
    if (valid && ready_) {
        beats_.push_back(Beat{cycle, data, last});
        partial_.push_back(data);
        const bool third = partial_.size() == 3;
        if (last != third) {
            char text[96];
            std::snprintf(text, sizeof text, "tlast %d on beat %zu of a record", last ? 1 : 0,
                          partial_.size() - 1);
            error(cycle, text);
        }
        if (third || last) {
            if (third) records_.push_back(Record{cycle, {partial_[0], partial_[1], partial_[2]}});
            partial_.clear();
        }
    } else if (valid) {
        ++stall_cycles_;
    }

    prev_stalled_ = valid && !ready_;
    prev_data_ = data;
    prev_last_ = last;
}
