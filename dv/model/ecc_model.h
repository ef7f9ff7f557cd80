// ============================================================================
// ecc_model.h : SECDED code, classes and ECC results of a collar
// ============================================================================
#ifndef ECC_MODEL_H
#define ECC_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "bits.h"
#include "mem_model.h"

// ----------------------------------------------------------------------------
// Code
// ----------------------------------------------------------------------------
constexpr int kEccDataBits  = 64;
constexpr int kEccCheckBits = 8;
constexpr int kEccWordBits  = 72;
constexpr int kEccMaxWords  = 2;
constexpr int kEccTableSize = 4;
constexpr uint32_t kEccCountMax = 0xFFFF;

// data columns of H, typed from the specification
extern const uint8_t kEccDataColumns[kEccDataBits];

// G_w(L) bytes per LFSR bit, as the specification lists them
extern const uint8_t kEccLfsrBytes[kEccMaxWords][32];

// column of code word bit 0..71; check bit i is 1 << i
uint8_t ecc_column(int bit);

uint8_t ecc_encode(uint64_t data);
uint8_t ecc_syndrome(uint64_t data, uint8_t check);

enum class EccClass { Clean = 0, Correctable = 1, Uncorrectable = 2 };

const char* ecc_class_name(EccClass cls);

// class by syndrome, and the bit a correctable syndrome names (-1 otherwise)
EccClass ecc_class(uint8_t syndrome);
int      ecc_error_bit(uint8_t syndrome);

// class by the number of failing bits of a code word (standard groups)
EccClass ecc_class_of_count(int failing_bits);

// ----------------------------------------------------------------------------
// Code words of a macro word
// ----------------------------------------------------------------------------
// 1 for a data width of 72, 2 for 144, 0 otherwise
int ecc_code_words(int data_width);
int ecc_code_words(Shape shape);

uint64_t ecc_data_of(const Bits& word, int code_word);
uint8_t  ecc_check_of(const Bits& word, int code_word);
Bits     ecc_code_word_mask(int code_word);

// syndrome of code word w of a macro word (read data or a compare difference)
uint8_t ecc_word_syndrome(const Bits& word, int code_word);

// the word with the check bits of every code word replaced by the encoding
// of its data bits; spare I/O and bits above the code words are kept
Bits ecc_encoded(const Bits& word, int code_words);

bool ecc_is_code_word(const Bits& word, int code_words);

// G_w(L): the encoding of the data word whose bit j is L[(72w + j) mod 32]
uint8_t ecc_lfsr_check(int code_word, uint32_t lfsr);

// check bits of code word w from a lane code (x_even, x_odd, lfsr_sel, L),
// the lane_chk byte of section 14.2
uint8_t ecc_code_check(bool lfsr_sel, bool x_even, bool x_odd, uint32_t lfsr, int code_word);

// Fills the main array and the spare rows of a shape A or B macro with
// random code words: data random, check bits encoded, spare I/O random.
// Words are stored with poke(), so faults are not applied and repair is.
void ecc_fill_random(MacroModel& mem, uint64_t seed);

// every main-array word of the macro is a code word (as peek() sees it)
bool ecc_all_code_words(const MacroModel& mem);

// ----------------------------------------------------------------------------
// Tolerated-cell table
// ----------------------------------------------------------------------------
struct EccTolerated {
  uint32_t addr = 0;                // logical word address
  int      code_word = 0;
  int      bit = 0;                 // bit within the code word, 0..71

  bool operator==(const EccTolerated& other) const {
    return addr == other.addr && code_word == other.code_word && bit == other.bit;
  }
};

// Entries in the order they were taken. Cleared by rst_n and RA_CMD.CLEAR only.
struct EccTable {
  std::vector<EccTolerated> entries;

  int  count() const { return static_cast<int>(entries.size()); }
  bool full() const { return count() >= kEccTableSize; }
  void clear() { entries.clear(); }
  // the entry of (addr, code word), or null
  const EccTolerated* find(uint32_t addr, int code_word) const;
  bool operator==(const EccTable& other) const { return entries == other.entries; }
};

// ----------------------------------------------------------------------------
// Per-instance results of one invoke
// ----------------------------------------------------------------------------
struct EccCapture {
  bool     valid = false;
  uint32_t addr = 0;
  int      pass = 0;                // 0 spare, 1 main and both transparent passes
  EccClass cls[kEccMaxWords] = {EccClass::Clean, EccClass::Clean};
  uint8_t  syndrome[kEccMaxWords] = {};
  bool     replaced = false;        // an uncorrectable read replaced a correctable one
};

// one classified read whose class is not clean
struct EccRead {
  uint64_t offset = 0;              // read at the pins, relative to s
  int      pass = 0;
  uint32_t addr = 0;
  bool     predict = false;         // transparent prediction pass
  EccClass cls = EccClass::Clean;   // class of the read
  EccClass word_class[kEccMaxWords] = {EccClass::Clean, EccClass::Clean};
  uint8_t  syndrome[kEccMaxWords] = {};
  Bits     raw;                     // compare difference before tolerance (standard)
  Bits     tolerated;               // bits removed by the table (standard, ECC_CORRECT)
  bool     failed = false;          // the read fails after classification and tolerance
};

struct EccResult {
  bool     active = false;          // ECC group on a shape with code words
  uint32_t correctable = 0;         // saturating at kEccCountMax
  uint32_t uncorrectable = 0;
  EccCapture capture;
  EccTable table;                   // after the run
  std::vector<EccRead> reads;       // reads that are not clean, in pin order

  // the four registers of the ECC block
  uint32_t count_word() const;
  uint32_t capture_word() const;
  uint32_t syndrome_word() const;
  uint32_t tolerated_word() const;
};

// Counts and capture of one classified read, as the collar keeps them
void ecc_account(EccResult& result, const EccRead& read, int code_words);

std::string ecc_table_text(const EccTable& table);

#endif
