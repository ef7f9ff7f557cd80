// ============================================================================
// fuse_image.h : fuse image encoder, checker and decoder
// ============================================================================
#ifndef FUSE_IMAGE_H
#define FUSE_IMAGE_H

#include <cstdint>
#include <map>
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
uint32_t fuse_record_word0(int inst, const RepairFields& f, int tile = 0);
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
    BadReserved,        // header bits 15:8 (15:9 multi-tile) or a zero field of a record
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

// ----------------------------------------------------------------------------
// Multi-tile image
// ----------------------------------------------------------------------------
constexpr int kFuseMaxRecords = 511;

struct TileRecord {
    int tile;
    int inst;
    RepairFields fields;
};

// Records of every tile in the map, ascending by tile and then instance.
// Each entry holds one RepairFields per repairable instance of that tile.
std::vector<TileRecord> fuse_tile_records(const FuseLayout& layout,
                                          const std::map<int, std::vector<RepairFields>>& per_tile);
// header with the 9-bit count, the records in the order given, check word
std::vector<uint32_t> fuse_encode_tiles(const std::vector<TileRecord>& records);
std::vector<uint32_t> fuse_encode_tiles(const FuseLayout& layout,
                                        const std::map<int, std::vector<RepairFields>>& per_tile);

enum class FuseRules {
    Standalone,         // section 21.2: tile fields zero, count at most NUM_A + NUM_B
    MultiTile           // primary and secondary: ascending by tile, then instance
};

struct FuseParsed {
    FuseCheck check = FuseCheck::Blank;
    int count = 0;                       // header count of a valid image
    std::vector<TileRecord> records;     // valid image only

    int records_of(int tile) const;
    // repair register of every repairable instance of the tile
    std::vector<RepairFields> fields_of(const FuseLayout& layout, int tile) const;
};

// Words past the end of the vector read as zero, as a blank array does.
FuseParsed fuse_parse(const FuseLayout& layout, const std::vector<uint32_t>& words, FuseRules rules);

// words of an image with this header: 1 when blank, else 2n+2 with the 9-bit count
int fuse_image_words(uint32_t header);

#endif
