// ============================================================================
// pin_agent.h : harness hook for pin-level models and drivers
// ============================================================================
#ifndef SMB_PIN_AGENT_H
#define SMB_PIN_AGENT_H

#include <cstdint>

class Vsmb_top;

// An agent models the far side of one port group (fuse array, bitmap sink,
// JTAG driver). The harness calls it once per clk cycle.
class PinAgent {
 public:
    virtual ~PinAgent() = default;

    // inputs for the coming rising edge of clk, after the harness defaults
    virtual void drive(Vsmb_top& top, uint64_t cycle) = 0;

    // outputs of the cycle, before the rising edge
    virtual void sample(const Vsmb_top& top, uint64_t cycle) { (void)top, (void)cycle; }

    // while clk is low, after sampling: edges of pins that are asynchronous
    // to clk. The agent calls eval() itself after each change.
    virtual void between_edges(Vsmb_top& top, uint64_t cycle) { (void)top, (void)cycle; }

    // the rst_n pin went low (true) or high (false) in this cycle
    virtual void on_reset_pin(bool low) { (void)low; }
};

#endif
