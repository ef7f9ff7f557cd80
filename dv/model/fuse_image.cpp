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
uint32_t fuse_header(int records) { return kFuseMagic << 16 | uint32_t(records & 0x1FF); }

uint32_t fuse_record_word0(int inst, const RepairFields& f, int tile) {
    return uint32_t(inst & 0x3F) | f.row_en_bits() << 6 | f.col_en_bits() << 8 | uint32_t(f.col[0] & 0xFF) << 10 |
           uint32_t(f.col[1] & 0xFF) << 18 | uint32_t(tile & 0xF) << 26;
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
    const FuseParsed parsed = fuse_parse(layout, words, FuseRules::Standalone);
    FuseDecoded out;
    out.check = parsed.check;
    out.records = parsed.count;
    out.fields = parsed.fields_of(layout, 0);
    return out;
}

// ============================================================================
// Multi-tile image
// ============================================================================
std::vector<TileRecord> fuse_tile_records(const FuseLayout& layout,
                                          const std::map<int, std::vector<RepairFields>>& per_tile) {
    std::vector<TileRecord> out;
    for (const auto& entry : per_tile)
        for (const FuseRecord& r : fuse_records(layout, entry.second)) out.push_back(TileRecord{entry.first, r.inst, r.fields});
    return out;
}

std::vector<uint32_t> fuse_encode_tiles(const std::vector<TileRecord>& records) {
    const int n = int(records.size());
    std::vector<uint32_t> words;
    words.push_back(fuse_header(n));
    for (const TileRecord& r : records) {
        words.push_back(fuse_record_word0(r.inst, r.fields, r.tile));
        words.push_back(fuse_record_word1(r.fields));
    }
    words.push_back(fuse_check_word(words, n));
    return words;
}

std::vector<uint32_t> fuse_encode_tiles(const FuseLayout& layout,
                                        const std::map<int, std::vector<RepairFields>>& per_tile) {
    return fuse_encode_tiles(fuse_tile_records(layout, per_tile));
}

int fuse_image_words(uint32_t header) { return header == 0 ? 1 : 2 * int(header & 0x1FFu) + 2; }

int FuseParsed::records_of(int tile) const {
    int count = 0;
    for (const TileRecord& r : records)
        if (r.tile == tile) ++count;
    return count;
}

std::vector<RepairFields> FuseParsed::fields_of(const FuseLayout& layout, int tile) const {
    std::vector<RepairFields> out(size_t(layout.repairable()));
    for (const TileRecord& r : records)
        if (r.tile == tile && r.inst < layout.repairable()) out[size_t(r.inst)] = r.fields;
    return out;
}

FuseParsed fuse_parse(const FuseLayout& layout, const std::vector<uint32_t>& words, FuseRules rules) {
    const bool multi = rules == FuseRules::MultiTile;
    auto word = [&](int k) { return size_t(k) < words.size() ? words[size_t(k)] : 0u; };
    FuseParsed out;
    const uint32_t header = word(0);
    if (header == 0) return out;

    auto reject = [&](FuseCheck why) {
        out.check = why;
        out.count = 0;
        out.records.clear();
        return out;
    };
    if ((header >> 16) != kFuseMagic) return reject(FuseCheck::BadMagic);
    const uint32_t reserved = multi ? (header >> 9) & 0x7Fu : (header >> 8) & 0xFFu;
    if (reserved) return reject(FuseCheck::BadReserved);
    const int n = int(header & 0x1FFu);
    if (!multi && n > layout.repairable()) return reject(FuseCheck::BadCount);

    // order key: tile then instance, so a standalone image orders by instance alone
    int last = -1;
    for (int j = 0; j < n; ++j) {
        const uint32_t w0 = word(1 + 2 * j);
        const uint32_t w1 = word(2 + 2 * j);
        const int inst = int(w0 & 0x3F);
        const int tile = int((w0 >> 26) & 0xF);
        const int key = multi ? tile * 64 + inst : inst;
        if (key <= last || inst >= layout.repairable()) return reject(FuseCheck::BadOrder);
        const uint32_t high = multi ? w0 >> 30 : w0 >> 26;
        if (high || (w1 & 0xFC00FC00u)) return reject(FuseCheck::BadReserved);

        TileRecord r{multi ? tile : 0, inst, RepairFields()};
        RepairFields& f = r.fields;
        f.row_en[0] = (w0 >> 6) & 1u;
        f.row_en[1] = (w0 >> 7) & 1u;
        f.col_en[0] = (w0 >> 8) & 1u;
        f.col_en[1] = (w0 >> 9) & 1u;
        f.col[0] = int((w0 >> 10) & 0xFF);
        f.col[1] = int((w0 >> 18) & 0xFF);
        f.row[0] = int(w1 & 0x3FF);
        f.row[1] = int((w1 >> 16) & 0x3FF);
        if (layout.shape_b(inst) && (f.row_en[1] || f.row[1])) return reject(FuseCheck::BadUnused);

        out.records.push_back(r);
        last = key;
    }
    uint32_t check = kFuseCheckSeed;
    for (int k = 0; k <= 2 * n; ++k) check ^= word(k);
    if (word(1 + 2 * n) != check) return reject(FuseCheck::BadCheckWord);

    out.check = FuseCheck::Valid;
    out.count = n;
    return out;
}
