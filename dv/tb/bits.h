// ============================================================================
// bits.h : fixed 192-bit vector for macro words
// ============================================================================
#ifndef SMB_BITS_H
#define SMB_BITS_H

#include <cstdint>
#include <string>

struct Bits {
    static constexpr int kWidth = 192;
    static constexpr int kWords = 3;

    uint64_t w[kWords] = {0, 0, 0};

    Bits() = default;
    explicit Bits(uint64_t low) { w[0] = low; }

    // all ones in bits width-1:0
    static Bits ones(int width) {
        Bits r;
        for (int i = 0; i < kWords; ++i) {
            int lo = i * 64;
            if (width >= lo + 64)
                r.w[i] = ~0ull;
            else if (width > lo)
                r.w[i] = (1ull << (width - lo)) - 1;
        }
        return r;
    }

    bool get(int b) const { return (w[b >> 6] >> (b & 63)) & 1u; }

    void set(int b, bool v) {
        uint64_t m = 1ull << (b & 63);
        if (v)
            w[b >> 6] |= m;
        else
            w[b >> 6] &= ~m;
    }

    // up to 64 bits starting at bit lo
    uint64_t field(int lo, int width) const {
        uint64_t r = 0;
        for (int i = 0; i < width; ++i)
            if (get(lo + i)) r |= 1ull << i;
        return r;
    }

    void set_field(int lo, int width, uint64_t v) {
        for (int i = 0; i < width; ++i) set(lo + i, (v >> i) & 1u);
    }

    Bits operator^(const Bits& o) const {
        Bits r;
        for (int i = 0; i < kWords; ++i) r.w[i] = w[i] ^ o.w[i];
        return r;
    }
    Bits operator&(const Bits& o) const {
        Bits r;
        for (int i = 0; i < kWords; ++i) r.w[i] = w[i] & o.w[i];
        return r;
    }
    Bits operator|(const Bits& o) const {
        Bits r;
        for (int i = 0; i < kWords; ++i) r.w[i] = w[i] | o.w[i];
        return r;
    }
    Bits operator~() const {
        Bits r;
        for (int i = 0; i < kWords; ++i) r.w[i] = ~w[i];
        return r;
    }
    Bits& operator^=(const Bits& o) { return *this = *this ^ o; }
    Bits& operator&=(const Bits& o) { return *this = *this & o; }
    Bits& operator|=(const Bits& o) { return *this = *this | o; }

    bool operator==(const Bits& o) const {
        return w[0] == o.w[0] && w[1] == o.w[1] && w[2] == o.w[2];
    }
    bool operator!=(const Bits& o) const { return !(*this == o); }

    bool any() const { return (w[0] | w[1] | w[2]) != 0; }

    int popcount() const {
        return __builtin_popcountll(w[0]) + __builtin_popcountll(w[1]) +
               __builtin_popcountll(w[2]);
    }

    // lowest set bit, -1 when none
    int first_set() const {
        for (int i = 0; i < kWords; ++i)
            if (w[i]) return i * 64 + __builtin_ctzll(w[i]);
        return -1;
    }

    Bits masked(int width) const { return *this & ones(width); }

    // most significant digit first, width rounded up to whole digits
    std::string to_hex(int width = kWidth) const {
        static const char digits[] = "0123456789abcdef";
        int count = (width + 3) / 4;
        std::string s;
        for (int d = count - 1; d >= 0; --d) {
            int v = 0;
            for (int i = 0; i < 4; ++i) {
                int b = d * 4 + i;
                if (b < width && b < kWidth && get(b)) v |= 1 << i;
            }
            s.push_back(digits[v]);
        }
        return s;
    }
};

#endif
