// ============================================================================
// bitmap_sink.h : bitmap stream receiver with backpressure
// ============================================================================
#ifndef SMB_BITMAP_SINK_H
#define SMB_BITMAP_SINK_H

#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "pin_agent.h"

class BitmapSink : public PinAgent {
 public:
    struct Beat {
        uint64_t cycle;
        uint64_t data;
        bool last;
    };

    struct Record {
        uint64_t cycle;                     // transfer of the last beat
        std::array<uint64_t, 3> beats;
    };

    // Rule violations go to report when given, and are kept in errors() otherwise.
    explicit BitmapSink(std::function<void(const std::string&)> report = nullptr)
        : report_(std::move(report)) {}

    // backpressure
    void always_ready();
    void hold_ready(bool ready);
    // ready with probability p each cycle, and with probability stretch_p a
    // low stretch of stretch_min to stretch_max cycles starts instead
    void random_ready(double p, uint64_t seed, double stretch_p = 0.0, int stretch_min = 0,
                      int stretch_max = 0);

    void drive(Vsmb_top& top, uint64_t cycle) override;
    void sample(const Vsmb_top& top, uint64_t cycle) override;

    const std::vector<Beat>& beats() const { return beats_; }
    const std::vector<Record>& records() const { return records_; }
    uint64_t valid_cycles() const { return valid_cycles_; }
    uint64_t stall_cycles() const { return stall_cycles_; }
    uint64_t cut_records() const { return cut_records_; }
    bool valid() const { return valid_; }
    const std::vector<std::string>& errors() const { return errors_; }
    void clear();

 private:
    enum class Mode { Always, Fixed, Random };

    void error(uint64_t cycle, const std::string& message);

    std::function<void(const std::string&)> report_;
    Mode mode_ = Mode::Always;
    bool fixed_ready_ = true;
    double ready_p_ = 1.0;
    double stretch_p_ = 0.0;
    int stretch_min_ = 0, stretch_max_ = 0;
    int stretch_left_ = 0;
    std::mt19937_64 rng_;

    // rst_n pin low in cycle n-k at bit k
    unsigned rst_low_history_ = 0;
    bool armed_ = false;
    bool ready_ = true;

    bool valid_ = false;
    bool prev_stalled_ = false;
    uint64_t prev_data_ = 0;
    bool prev_last_ = false;

    std::vector<Beat> beats_;
    std::vector<Record> records_;
    std::vector<uint64_t> partial_;
    uint64_t valid_cycles_ = 0;
    uint64_t stall_cycles_ = 0;
    uint64_t cut_records_ = 0;
    std::vector<std::string> errors_;
};

#endif
