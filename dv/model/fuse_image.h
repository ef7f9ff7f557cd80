// ============================================================================
// fuse_image.h : fuse image encoder, checker and decoder
// ============================================================================
#ifndef FUSE_IMAGE_H
#define FUSE_IMAGE_H

#include <cstdint>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// Repair fields of one instance
// ----------------------------------------------------------------------------
// As held by the repair register and shown by RA_RESULT, RA_ROWS and RA_COLS.
struct RepairFields {
    bool row_en[2] = {false, false};
    int row[2] = {0, 0};
    bool col_en[2] = {false, false};
    int col[2] = {0, 0};

    bool any() const { return row_en[0] || row_en[1] || col_en[0] || col_en[1]; }
    unsigned row_en_bits() const { return unsigned(row_en[0]) | unsigned(row_en[1]) << 1; }
    unsigned col_en_bits() const { return unsigned(col_en[0]) | unsigned(col_en[1]) << 1; }

    // entries with a clear enable are zero
    RepairFields canonical() const;
    bool operator==(const RepairFields& other) const;
    bool operator!=(const RepairFields& other) const { return !(*this == other); }
    std::string text() const;
};

// register views
uint32_t ra_rows_value(const RepairFields& f);
uint32_t ra_cols_value(const RepairFields& f);
RepairFields fields_from_registers(uint32_t result, uint32_t rows, uint32_t cols);

// ----------------------------------------------------------------------------
// Image
// ----------------------------------------------------------------------------
constexpr int kFuseWords          = 1024;
constexpr uint32_t kFuseMagic     = 0x5342u;
constexpr uint32_t kFuseCheckSeed = 0x5A5A5A5Au;

// Instances 0 to num_a-1 are shape A and num_a to num_a+num_b-1 shape B.
struct FuseLayout {
    int num_a;
    int num_b;
    int repairable() const { return num_a + num_b; }
    bool shape_b(int inst) const { return inst >= num_a; }
};

struct FuseRecord {
    int inst;
    RepairFields fields;
};

uint32_t fuse_header(int records);
uint32_t fuse_record_word0(int inst, const RepairFields& f);
uint32_t fuse_record_word1(const RepairFields& f);
uint32_t fuse_check_word(const std::vector<uint32_t>& words, int records);

// One record per instance with an enabled line, in ascending order. fields
// holds one entry per repairable instance.
std::vector<FuseRecord> fuse_records(const FuseLayout& layout, const std::vector<RepairFields>& fields);
std::vector<uint32_t> fuse_encode(const FuseLayout& layout, const std::vector<RepairFields>& fields);
std::vector<uint32_t> fuse_encode_records(const std::vector<FuseRecord>& records);

enum class FuseCheck {
    Blank,              // word 0 is zero
    Valid,
    BadMagic,
    BadReserved,        // header bits 15:8 or a zero field of a record
    BadCount,
    BadOrder,           // instances not ascending or not of shape A or B
    BadUnused,          // shape B row 1 or its enable set
    BadCheckWord
};

const char* fuse_check_name(FuseCheck check);

struct FuseDecoded {
    FuseCheck check = FuseCheck::Blank;
    int records = 0;
    // repair register of every repairable instance after the boot load
    std::vector<RepairFields> fields;
};

// words from word 0 on, at least 2n+2 of them when the header is read
FuseDecoded fuse_decode(const FuseLayout& layout, const std::vector<uint32_t>& words);

// words the boot load reads: 1 for a blank array, 2n+2 for a well-formed count
int fuse_boot_words(const FuseLayout& layout, uint32_t header);

#endif
