// ============================================================================
// tests_tap_pause_states.cpp : TAP pause states and the Select-IR exit
// ============================================================================
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "Vsmb_top.h"
#include "jtag_driver.h"
#include "runner.h"
#include "tb.h"

namespace {

constexpr uint64_t kTckPeriod = 20000;
constexpr int kPauseCycles = 3;

// TCK cycles driven pin by pin. TMS and TDI are set after the falling edge,
// TDO is read just before the rising edge that samples them.
class TapWalk {
 public:
    TapWalk(Tb& tb, JtagDriver& jtag) : tb_(tb), jtag_(jtag) {}

    bool clock(bool tms, bool tdi = false) {
        jtag_.queue_pins(false, tms, tdi, kTckPeriod / 2);
        jtag_.flush();
        tb_.tick(2);
        const bool out = tb_.tdo();
        const bool enabled = tb_.dut().tdo_en;
        jtag_.queue_pins(true, tms, tdi, kTckPeriod / 2);
        jtag_.flush();
        last_enabled_ = enabled;
        return out;
    }

    bool last_enabled() const { return last_enabled_; }

    // shifts bits[from, to) in Shift-xR, TMS high on the last bit when leave
    std::vector<bool> shift(const std::vector<bool>& bits, size_t from, size_t to, bool leave) {
        std::vector<bool> out;
        for (size_t k = from; k < to; ++k) out.push_back(clock(leave && k + 1 == to, bits[k]));
        return out;
    }

    // Exit1 -> Pause (held) -> Exit2
    void pause() {
        clock(false);
        for (int k = 1; k < kPauseCycles; ++k) clock(false);
        clock(true);
    }

 private:
    Tb& tb_;
    JtagDriver& jtag_;
    bool last_enabled_ = false;
};

std::vector<bool> to_bits(uint64_t value, int count) {
    std::vector<bool> bits;
    for (int k = 0; k < count; ++k) bits.push_back((value >> k) & 1u);
    return bits;
}

uint64_t from_bits(const std::vector<bool>& bits) {
    uint64_t value = 0;
    for (size_t k = 0; k < bits.size(); ++k) value |= uint64_t(bits[k]) << k;
    return value;
}

// IR scan from Run-Test/Idle with a pause after the second bit and another
// after the last one, then back to Run-Test/Idle
uint32_t ir_scan_paused(TapWalk& walk, uint32_t code) {
    const std::vector<bool> bits = to_bits(code, tap::IR_BITS);
    walk.clock(true);   // Select-DR
    walk.clock(true);   // Select-IR
    walk.clock(false);  // Capture-IR
    walk.clock(false);  // Shift-IR
    std::vector<bool> out = walk.shift(bits, 0, 2, true);
    walk.pause();
    walk.clock(false);  // Exit2-IR back to Shift-IR
    const std::vector<bool> rest = walk.shift(bits, 2, bits.size(), true);
    out.insert(out.end(), rest.begin(), rest.end());
    walk.pause();
    walk.clock(true);   // Exit2-IR to Update-IR
    walk.clock(false);  // Run-Test/Idle
    return uint32_t(from_bits(out));
}

// DR scan from Run-Test/Idle with a pause half way, then back to Run-Test/Idle
uint64_t dr_scan_paused(TapWalk& walk, uint64_t value, int count) {
    const std::vector<bool> bits = to_bits(value, count);
    walk.clock(true);   // Select-DR
    walk.clock(false);  // Capture-DR
    walk.clock(false);  // Shift-DR
    const size_t half = bits.size() / 2;
    std::vector<bool> out = walk.shift(bits, 0, half, true);
    walk.pause();
    walk.clock(false);  // Exit2-DR back to Shift-DR
    const std::vector<bool> rest = walk.shift(bits, half, bits.size(), true);
    out.insert(out.end(), rest.begin(), rest.end());
    walk.clock(true);   // Update-DR
    walk.clock(false);  // Run-Test/Idle
    return from_bits(out);
}

}  // namespace

// ============================================================================
// Pause-IR, Exit2-IR, Pause-DR and Exit2-DR in both directions, the Select-IR
// exit to Test-Logic-Reset and an IR scan without Shift-IR
// ============================================================================
SMB_TEST(tap_pause_states, CFG_REDUCED) {
    auto jtag = std::make_shared<JtagDriver>(tb, kTckPeriod, 733);
    tb.add_agent(jtag);
    jtag->reset_trst();
    TapWalk walk(tb, *jtag);
    walk.clock(false);  // Run-Test/Idle

    // BYPASS through both IR pauses; Capture-IR loads 00001
    const uint32_t captured = ir_scan_paused(walk, tap::IR_BYPASS);
    ctx.check(captured == tap::IR_CAPTURE, "Capture-IR shifted out 0x%02x across Pause-IR, expected 0x%02x",
              captured, tap::IR_CAPTURE);

    // one-bit bypass register captures zero and delays TDI by one bit
    const uint64_t pattern = 0xB5;
    const uint64_t bypass = dr_scan_paused(walk, pattern, 8);
    const uint64_t want_bypass = (pattern << 1) & 0xFF;
    ctx.check(bypass == want_bypass, "BYPASS across Pause-DR shifted out 0x%02llx, expected 0x%02llx",
              (unsigned long long)bypass, (unsigned long long)want_bypass);

    // Select-DR, Select-IR and TMS high again reach Test-Logic-Reset, which
    // selects IDCODE
    walk.clock(true);
    walk.clock(true);
    walk.clock(true);
    walk.clock(false);
    const uint64_t id = dr_scan_paused(walk, 0, tap::IDCODE_BITS);
    ctx.check(id == tap::IDCODE_VALUE, "IDCODE after Select-IR to Test-Logic-Reset reads 0x%08llx, expected 0x%08x",
              (unsigned long long)id, tap::IDCODE_VALUE);

    // IDCODE loaded again through the IR pauses
    ir_scan_paused(walk, tap::IR_BYPASS);
    ir_scan_paused(walk, tap::IR_IDCODE);
    const uint64_t again = dr_scan_paused(walk, 0, tap::IDCODE_BITS);
    ctx.check(again == tap::IDCODE_VALUE, "IDCODE loaded across Pause-IR reads 0x%08llx, expected 0x%08x",
              (unsigned long long)again, tap::IDCODE_VALUE);

    // An IR scan that leaves Capture-IR with TMS high updates the captured
    // 00001, which is IDCODE.
    ir_scan_paused(walk, tap::IR_BYPASS);
    walk.clock(true);   // Select-DR
    walk.clock(true);   // Select-IR
    walk.clock(false);  // Capture-IR
    walk.clock(true);   // Exit1-IR
    walk.clock(true);   // Update-IR
    walk.clock(false);  // Run-Test/Idle
    const uint64_t unshifted = dr_scan_paused(walk, 0, tap::IDCODE_BITS);
    ctx.check(unshifted == tap::IDCODE_VALUE, "IDCODE after an unshifted IR scan reads 0x%08llx, expected 0x%08x",
              (unsigned long long)unshifted, tap::IDCODE_VALUE);

    // tdo_en is low outside the shift states
    walk.clock(false);
    ctx.check(!walk.last_enabled(), "tdo_en high in Run-Test/Idle after the scans");
}
