// ============================================================================
// apb_checked.h : register accesses that must not be refused
// ============================================================================
#ifndef SMB_APB_CHECKED_H
#define SMB_APB_CHECKED_H

#include <cstdint>

#include "runner.h"
#include "tb.h"

// A refused access fails the test with the register address and, when given,
// its name, and the test goes on.
inline uint32_t apb_read_ok(Tb& tb, TestCtx& ctx, uint16_t addr, const char* what = "register") {
    bool err = false;
    const uint32_t value = tb.apb_read(addr, &err);
    ctx.check(!err, "read of %s (0x%04x) refused", what, addr);
    return value;
}

inline void apb_write_ok(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t data,
                         const char* what = "register") {
    bool err = false;
    tb.apb_write(addr, data, &err);
    ctx.check(!err, "write of %s (0x%04x = 0x%08x) refused", what, addr, data);
}

#endif
