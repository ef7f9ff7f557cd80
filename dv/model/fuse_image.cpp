// ============================================================================
// fuse_image.cpp : fuse image encoder, checker and decoder
// ============================================================================
#include "fuse_image.h"

#include <cstdio>

// ============================================================================
// Repair fields
// ============================================================================
RepairFields RepairFields::canonical() const {
    RepairFields f = *this;
    for (int k = 0; k < 2; ++k) {
        if (!f.row_en[k]) f.row[k] = 0;
        if (!f.col_en[k]) f.col[k] = 0;
    }
    return f;
}

bool RepairFields::operator==(const RepairFields& other) const {
    for (int k = 0; k < 2; ++k) {
        if (row_en[k] != other.row_en[k] || row[k] != other.row[k]) return false;
        if (col_en[k] != other.col_en[k] || col[k] != other.col[k]) return false;
    }
    return true;
}

std::string RepairFields::text() const {
    char out[128];
    std::snprintf(out, sizeof out, "rows %c%d %c%d cols %c%d %c%d", row_en[0] ? '+' : '-', row[0],
                  row_en[1] ? '+' : '-', row[1], col_en[0] ? '+' : '-', col[0], col_en[1] ? '+' : '-', col[1]);
    return out;
}

uint32_t ra_rows_value(const RepairFields& f) { return uint32_t(f.row[0] & 0x3FF) | uint32_t(f.row[1] & 0x3FF) << 16; }

uint32_t ra_cols_value(const RepairFields& f) { return uint32_t(f.col[0] & 0xFF) | uint32_t(f.col[1] & 0xFF) << 8; }

RepairFields fields_from_registers(uint32_t result, uint32_t rows, uint32_t cols) {
    RepairFields f;
    for (int k = 0; k < 2; ++k) {
        f.row_en[k] = (result >> (8 + k)) & 1u;
        f.col_en[k] = (result >> (12 + k)) & 1u;
    }
    f.row[0] = int(rows & 0x3FF);
    f.row[1] = int((rows >> 16) & 0x3FF);
    f.col[0] = int(cols & 0xFF);
    f.col[1] = int((cols >> 8) & 0xFF);
    return f;
}

// ============================================================================
// Encoder
// ============================================================================
uint32_t fuse_header(int records) { return kFuseMagic << 16 | uint32_t(records & 0xFF); }

uint32_t fuse_record_word0(int inst, const RepairFields& f) {
    return uint32_t(inst & 0x3F) | f.row_en_bits() << 6 | f.col_en_bits() << 8 | uint32_t(f.col[0] & 0xFF) << 10 |
           uint32_t(f.col[1] & 0xFF) << 18;
}

uint32_t fuse_record_word1(const RepairFields& f) { return ra_rows_value(f); }

uint32_t fuse_check_word(const std::vector<uint32_t>& words, int records) {
    uint32_t check = kFuseCheckSeed;
    for (int k = 0; k <= 2 * records; ++k) check ^= words.at(size_t(k));
    return check;
}

std::vector<FuseRecord> fuse_records(const FuseLayout& layout, const std::vector<RepairFields>& fields) {
    std::vector<FuseRecord> records;
    for (int inst = 0; inst < layout.repairable() && inst < int(fields.size()); ++inst) {
        RepairFields f = fields[size_t(inst)].canonical();
        if (layout.shape_b(inst)) {
            f.row_en[1] = false;
            f.row[1] = 0;
        }
        if (f.any()) records.push_back(FuseRecord{inst, f});
    }
    return records;
}

std::vector<uint32_t> fuse_encode_records(const std::vector<FuseRecord>& records) {
    const int n = int(records.size());
    std::vector<uint32_t> words;
    words.push_back(fuse_header(n));
    for (const FuseRecord& r : records) {
        words.push_back(fuse_record_word0(r.inst, r.fields));
        words.push_back(fuse_record_word1(r.fields));
    }
    words.push_back(fuse_check_word(words, n));
    return words;
}

std::vector<uint32_t> fuse_encode(const FuseLayout& layout, const std::vector<RepairFields>& fields) {
    return fuse_encode_records(fuse_records(layout, fields));
}

// ============================================================================
// Checker and decoder
// ============================================================================
const char* fuse_check_name(FuseCheck check) {
    switch (check) {
        case FuseCheck::Blank: return "blank";
        case FuseCheck::Valid: return "valid";
        case FuseCheck::BadMagic: return "bad magic";
        case FuseCheck::BadReserved: return "reserved bits set";
        case FuseCheck::BadCount: return "bad record count";
        case FuseCheck::BadOrder: return "instances out of order or not repairable";
        case FuseCheck::BadUnused: return "unused shape B field set";
        default: return "bad check word";
    }
}

int fuse_boot_words(const FuseLayout& layout, uint32_t header) {
    if (header == 0) return 1;
    int n = int(header & 0xFF);
    if (n > layout.repairable()) n = layout.repairable();
    return 2 * n + 2;
}

FuseDecoded fuse_decode(const FuseLayout& layout, const std::vector<uint32_t>& words) {
    FuseDecoded out;
    out.fields.assign(size_t(layout.repairable()), RepairFields());
    const uint32_t header = words.at(0);
    if (header == 0) return out;

    const int n = int(header & 0xFF);
    auto reject = [&](FuseCheck why) {
        out.check = why;
        out.records = 0;
        out.fields.assign(size_t(layout.repairable()), RepairFields());
        return out;
    };
    if ((header >> 16) != kFuseMagic) return reject(FuseCheck::BadMagic);
    if ((header >> 8) & 0xFF) return reject(FuseCheck::BadReserved);
    if (n > layout.repairable()) return reject(FuseCheck::BadCount);

    int last = -1;
    for (int j = 0; j < n; ++j) {
        const uint32_t w0 = words.at(size_t(1 + 2 * j));
        const uint32_t w1 = words.at(size_t(2 + 2 * j));
        const int inst = int(w0 & 0x3F);
        if (inst <= last || inst >= layout.repairable()) return reject(FuseCheck::BadOrder);
        if ((w0 >> 26) || (w1 & 0xFC00FC00u)) return reject(FuseCheck::BadReserved);

        RepairFields f;
        f.row_en[0] = (w0 >> 6) & 1u;
        f.row_en[1] = (w0 >> 7) & 1u;
        f.col_en[0] = (w0 >> 8) & 1u;
        f.col_en[1] = (w0 >> 9) & 1u;
        f.col[0] = int((w0 >> 10) & 0xFF);
        f.col[1] = int((w0 >> 18) & 0xFF);
        f.row[0] = int(w1 & 0x3FF);
        f.row[1] = int((w1 >> 16) & 0x3FF);
        if (layout.shape_b(inst) && (f.row_en[1] || f.row[1])) return reject(FuseCheck::BadUnused);

        out.fields[size_t(inst)] = f;
        last = inst;
    }
    if (words.at(size_t(1 + 2 * n)) != fuse_check_word(words, n)) return reject(FuseCheck::BadCheckWord);

    out.check = FuseCheck::Valid;
    out.records = n;
    return out;
}
