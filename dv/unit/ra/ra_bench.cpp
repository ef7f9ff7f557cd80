// ============================================================================
// ra_bench.cpp : clocking and per-slice drivers of the RA bench
// ============================================================================
#include "ra_bench.h"

#include "Vtb_ra_top.h"
#include "verilated.h"

namespace {

// ports of one slice, with rows in 16-bit and I/Os in 8-bit fields
struct SlicePins {
  CData* clear;
  CData* group_end;
  CData* abort;
  CData* rep_row_en;
  IData* rep_row;
  CData* rep_col_en;
  SData* rep_col;
  CData* fail_valid;
  VlWide<6>* fail_vec;
  CData* fail_pass;
  SData* fail_addr;
  CData* busy;
  CData* result_state;
  CData* result_row_en;
  IData* result_row;
  CData* result_col_en;
  SData* result_col;
  CData* row_bad;
  CData* col_bad;
};

#define SLICE_PINS(top, p)                                                              \
  SlicePins {                                                                           \
    &top.p##_clear, &top.p##_group_end, &top.p##_abort, &top.p##_rep_row_en,            \
        &top.p##_rep_row, &top.p##_rep_col_en, &top.p##_rep_col, &top.p##_fail_valid,   \
        &top.p##_fail_vec, &top.p##_fail_pass, &top.p##_fail_addr, &top.p##_busy,       \
        &top.p##_result_state, &top.p##_result_row_en, &top.p##_result_row,             \
        &top.p##_result_col_en, &top.p##_result_col, &top.p##_row_bad, &top.p##_col_bad \
  }

SlicePins pins(Vtb_ra_top& top, Shape shape) {
  return shape == Shape::A ? SLICE_PINS(top, a) : SLICE_PINS(top, b);
}

}  // namespace

// ----------------------------------------------------------------------------
// Slice driver
// ----------------------------------------------------------------------------
void SliceDriver::idle(int cycles) {
  for (int i = 0; i < cycles; ++i) cycle(SliceCycle());
}

void SliceDriver::await(std::function<void(const GroupEnd&)> done) {
  actions_.push_back({true, SliceCycle(), rep_, std::move(done)});
}

ra::RaResult SliceDriver::outputs() const {
  const SlicePins p = pins(bench_.top(), shape_);
  ra::RaResult r;
  r.state = static_cast<ra::RaState>(*p.result_state & 3);
  r.row_en = *p.result_row_en;
  r.col_en = *p.result_col_en;
  for (int k = 0; k < ra::kMaxSpareRows; ++k) r.row[k] = (*p.result_row >> (16 * k)) & 0xffff;
  for (int k = 0; k < ra::kMaxSpareCols; ++k) r.col[k] = (*p.result_col >> (8 * k)) & 0xff;
  r.row_bad = *p.row_bad;
  r.col_bad = *p.col_bad;
  return r;
}

bool SliceDriver::busy() const { return *pins(bench_.top(), shape_).busy != 0; }

void SliceDriver::apply() {
  const SlicePins p = pins(bench_.top(), shape_);
  SliceCycle now;
  waiting_ = !actions_.empty() && actions_.front().wait;
  if (!actions_.empty() && !waiting_) {
    now = actions_.front().inputs;
    pins_rep_ = actions_.front().rep;
    actions_.pop_front();
  }

  *p.clear = now.clear;
  *p.group_end = now.group_end;
  *p.abort = now.abort;
  *p.rep_row_en = CData(pins_rep_.row_en);
  *p.rep_row = (pins_rep_.row[0] & 0xffff) | ((pins_rep_.row[1] & 0xffff) << 16);
  *p.rep_col_en = CData(pins_rep_.col_en);
  *p.rep_col = SData((pins_rep_.col[0] & 0xff) | ((pins_rep_.col[1] & 0xff) << 8));
  *p.fail_valid = now.valid;
  *p.fail_pass = now.main;
  *p.fail_addr = SData(now.addr);
  const Bits vec = now.valid ? now.vec : Bits();
  for (int w = 0; w < 6; ++w) (*p.fail_vec)[w] = uint32_t(vec.w[w / 2] >> (32 * (w % 2)));
}

// The first cycle of a wait is the cycle after group_end.
void SliceDriver::observe() {
  if (!waiting_) return;
  const bool high = busy();
  if (waited_ == 0) {
    pending_ = GroupEnd();
    pending_.busy_at_first = high;
  }
  ++waited_;
  if (high) {
    ++pending_.busy_cycles;
    if (pending_.busy_cycles <= ra::kFinalMax) return;
    pending_.timed_out = true;
  }
  pending_.result = outputs();
  auto done = std::move(actions_.front().done);
  actions_.pop_front();
  waited_ = 0;
  if (done) done(pending_);
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
RaBench::RaBench() : top_(new Vtb_ra_top), a_(*this, Shape::A), b_(*this, Shape::B) {
  top_->clk = 0;
  top_->rst_n = 0;
  a_.apply();
  b_.apply();
  top_->eval();
}

RaBench::~RaBench() { top_->final(); }

void RaBench::reset() {
  top_->rst_n = 0;
  for (int i = 0; i < 4; ++i) tick();
  top_->rst_n = 1;
  tick();
}

void RaBench::tick() {
  a_.apply();
  b_.apply();
  top_->eval();
  a_.observe();
  b_.observe();
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycle_;
}

bool RaBench::run(uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (a_.done() && b_.done()) return true;
    tick();
  }
  return a_.done() && b_.done();
}
