// ============================================================================
// fuse_model.h : one-time programmable fuse array model
// ============================================================================
#ifndef SMB_FUSE_MODEL_H
#define SMB_FUSE_MODEL_H

#include <cstddef>
#include <cstdint>
#include <map>
#include <vector>

#include "pin_agent.h"

class Tb;

// The array keeps its contents across rst_n. A read still in flight when the
// clk domain enters reset is dropped, because the read port is reset with the
// tile; set_reset_cancels_read(false) keeps it.
class FuseModel : public PinAgent {
 public:
    static constexpr int kWords       = 1024;
    static constexpr int kLatencyMin  = 1;
    static constexpr int kLatencyMax  = 16;
    static constexpr int kPulseReset  = 200;
    static constexpr int kNeverBlows  = 0;

    explicit FuseModel(Tb& tb);

    // ------------------------------------------------------------------------
    // Array
    // ------------------------------------------------------------------------
    uint32_t word(int addr) const { return words_.at(std::size_t(addr)); }
    std::vector<uint32_t> words(int first, int count) const;
    void preload(int addr, uint32_t value);
    void preload(int first, const std::vector<uint32_t>& values);
    void blank();
    bool is_blank() const;

    // A weak bit blows at the strobe that brings its count of full strobes to
    // `strobes`. kNeverBlows keeps it at zero for good.
    void set_weak_bit(int addr, int bit, int strobes);
    void clear_weak_bits() { weak_.clear(); }

    // ------------------------------------------------------------------------
    // Timing
    // ------------------------------------------------------------------------
    void set_latency(int cycles);
    int latency() const { return latency_; }
    void set_min_pulse(int cycles);
    int min_pulse() const { return min_pulse_; }
    void set_reset_cancels_read(bool on) { reset_cancels_read_ = on; }
    // reads of a silent word are never answered and do not stay outstanding
    void set_silent(int addr, bool on);
    // the next `count` reads of the word are left unanswered in the same way
    void set_silent_reads(int addr, int count);
    int silent_reads_left(int addr) const;

    // ------------------------------------------------------------------------
    // Activity
    // ------------------------------------------------------------------------
    struct Read {
        uint64_t cycle;         // m_fuse_rd high
        int addr;
        uint64_t answer;        // cycle of m_fuse_rvalid
        bool answered;
    };
    struct Strobe {
        uint64_t rise;          // first cycle with m_fuse_prog high
        uint64_t fall;          // first cycle low again
        int addr;
        uint32_t data;
        bool full;              // long enough and stable, so bits were struck
        bool interrupted;       // cut short by a reset
    };

    const std::vector<Read>& reads() const { return reads_; }
    const std::vector<Strobe>& strobes() const { return strobes_; }
    uint64_t read_count() const { return reads_.size(); }
    uint64_t strobe_count() const { return strobes_.size(); }
    int strobes_at(int addr) const;
    int bit_strikes(int addr, int bit) const;
    bool programming() const { return prog_active_; }
    void clear_activity();

    // ------------------------------------------------------------------------
    // Pin agent
    // ------------------------------------------------------------------------
    void drive(Vsmb_top& top, uint64_t cycle) override;
    void sample(const Vsmb_top& top, uint64_t cycle) override;

 private:
    using BitKey = std::pair<int, int>;

    void finish_strobe(uint64_t cycle, bool interrupted);
    void strike(int addr, uint32_t data);

    Tb& tb_;
    std::vector<uint32_t> words_;
    std::map<BitKey, int> weak_;           // strobes needed per weak bit
    std::map<BitKey, int> strikes_;        // full strobes seen per bit
    std::vector<bool> silent_;
    std::map<int, int> silent_reads_;      // unanswered reads still to come per word

    int latency_ = 2;
    int min_pulse_ = kPulseReset;
    bool reset_cancels_read_ = true;

    // read in flight
    bool pending_ = false;
    uint64_t pending_cycle_ = 0;
    uint32_t pending_data_ = 0;
    int pending_addr_ = 0;
    std::size_t pending_index_ = 0;

    // strobe in progress
    bool prog_active_ = false;
    bool prog_stable_ = true;
    uint64_t prog_rise_ = 0;
    int prog_addr_ = 0;
    uint32_t prog_data_ = 0;

    // pins of the previous cycle, from the first reset on
    bool armed_ = false;
    bool prev_valid_ = false;
    int prev_addr_ = 0;
    uint32_t prev_wdata_ = 0;

    std::vector<Read> reads_;
    std::vector<Strobe> strobes_;
};

#endif
