// ============================================================================
// ecc_model.cpp : SECDED code, classes and ECC results of a collar
// ============================================================================
#include "ecc_model.h"

#include <random>
#include <sstream>
#include <stdexcept>

// ----------------------------------------------------------------------------
// Tables
// ----------------------------------------------------------------------------
// clang-format off
const uint8_t kEccDataColumns[kEccDataBits] = {
    0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19,
    0x1a, 0x1c, 0x23, 0x25, 0x26, 0x29, 0x2a, 0x2c,
    0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49,
    0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62,
    0x64, 0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8a,
    0x8c, 0x91, 0x92, 0x94, 0x98, 0xa1, 0xa2, 0xa4,
    0xa8, 0xb0, 0xc1, 0xc2, 0xc4, 0xc8, 0xd0, 0xe0,
    0x1f, 0x3e, 0x7c, 0xf8, 0xf1, 0xe3, 0xc7, 0x8f};

const uint8_t kEccLfsrBytes[kEccMaxWords][32] = {
    {0x63, 0x63, 0x7d, 0x8d, 0x96, 0x93, 0x9f, 0x93, 0x96, 0x8d, 0xb1, 0xb1, 0xbe, 0x88, 0x88, 0x88,
     0x99, 0x82, 0xf5, 0xfa, 0x87, 0x8d, 0x96, 0xa9, 0x55, 0x72, 0x2d, 0xaa, 0xa5, 0xbb, 0xa6, 0xed},
    {0x55, 0x72, 0x2d, 0xaa, 0xa5, 0xbb, 0xa6, 0xed, 0x63, 0x63, 0x7d, 0x8d, 0x96, 0x93, 0x9f, 0x93,
     0x96, 0x8d, 0xb1, 0xb1, 0xbe, 0x88, 0x88, 0x88, 0x99, 0x82, 0xf5, 0xfa, 0x87, 0x8d, 0x96, 0xa9}};
// clang-format on

// ----------------------------------------------------------------------------
// Code
// ----------------------------------------------------------------------------
uint8_t ecc_column(int bit) {
  if (bit < 0 || bit >= kEccWordBits) throw std::out_of_range("code word bit out of range");
  return bit < kEccDataBits ? kEccDataColumns[bit] : static_cast<uint8_t>(1u << (bit - kEccDataBits));
}

uint8_t ecc_encode(uint64_t data) {
  uint8_t check = 0;
  for (int j = 0; j < kEccDataBits; ++j)
    if ((data >> j) & 1u) check ^= kEccDataColumns[j];
  return check;
}

uint8_t ecc_syndrome(uint64_t data, uint8_t check) { return ecc_encode(data) ^ check; }

const char* ecc_class_name(EccClass cls) {
  switch (cls) {
    case EccClass::Clean: return "clean";
    case EccClass::Correctable: return "correctable";
    default: return "uncorrectable";
  }
}

int ecc_error_bit(uint8_t syndrome) {
  if (syndrome == 0) return -1;
  for (int bit = 0; bit < kEccWordBits; ++bit)
    if (ecc_column(bit) == syndrome) return bit;
  return -1;
}

EccClass ecc_class(uint8_t syndrome) {
  if (syndrome == 0) return EccClass::Clean;
  return ecc_error_bit(syndrome) >= 0 ? EccClass::Correctable : EccClass::Uncorrectable;
}

EccClass ecc_class_of_count(int failing_bits) {
  if (failing_bits == 0) return EccClass::Clean;
  return failing_bits == 1 ? EccClass::Correctable : EccClass::Uncorrectable;
}

// ----------------------------------------------------------------------------
// Code words of a macro word
// ----------------------------------------------------------------------------
int ecc_code_words(int data_width) {
  if (data_width == kEccWordBits) return 1;
  if (data_width == 2 * kEccWordBits) return 2;
  return 0;
}

int ecc_code_words(Shape shape) {
  if (shape != Shape::A && shape != Shape::B) return 0;
  return ecc_code_words(shape_geom(shape).data_w);
}

uint64_t ecc_data_of(const Bits& word, int code_word) {
  return word.field(kEccWordBits * code_word, kEccDataBits);
}

uint8_t ecc_check_of(const Bits& word, int code_word) {
  return static_cast<uint8_t>(word.field(kEccWordBits * code_word + kEccDataBits, kEccCheckBits));
}

Bits ecc_code_word_mask(int code_word) {
  Bits mask;
  for (int bit = 0; bit < kEccWordBits; ++bit) mask.set(kEccWordBits * code_word + bit, true);
  return mask;
}

uint8_t ecc_word_syndrome(const Bits& word, int code_word) {
  return ecc_syndrome(ecc_data_of(word, code_word), ecc_check_of(word, code_word));
}

Bits ecc_encoded(const Bits& word, int code_words) {
  Bits out = word;
  for (int w = 0; w < code_words; ++w)
    out.set_field(kEccWordBits * w + kEccDataBits, kEccCheckBits, ecc_encode(ecc_data_of(word, w)));
  return out;
}

bool ecc_is_code_word(const Bits& word, int code_words) {
  for (int w = 0; w < code_words; ++w)
    if (ecc_word_syndrome(word, w) != 0) return false;
  return true;
}

uint8_t ecc_lfsr_check(int code_word, uint32_t lfsr) {
  uint64_t data = 0;
  for (int j = 0; j < kEccDataBits; ++j)
    if ((lfsr >> ((kEccWordBits * code_word + j) % 32)) & 1u) data |= 1ull << j;
  return ecc_encode(data);
}

uint8_t ecc_code_check(bool lfsr_sel, bool x_even, bool x_odd, uint32_t lfsr, int code_word) {
  const uint8_t even = ecc_encode(0x5555555555555555ull);
  const uint8_t odd = ecc_encode(0xAAAAAAAAAAAAAAAAull);
  uint8_t check = 0;
  if (x_even) check ^= even;
  if (x_odd) check ^= odd;
  if (lfsr_sel) check ^= ecc_lfsr_check(code_word, lfsr);
  return check;
}

void ecc_fill_random(MacroModel& mem, uint64_t seed) {
  const int code_words = ecc_code_words(mem.data_w());
  if (code_words == 0) throw std::invalid_argument("ecc_fill_random: shape without code words");
  std::mt19937_64 rng(seed);
  auto random_word = [&]() {
    Bits word;
    for (int k = 0; k < Bits::kWords; ++k) word.w[k] = rng();
    return ecc_encoded(word.masked(mem.macro_w()), code_words);
  };

  // spare rows first, so a repaired row shows the main-array fill
  const uint32_t mux = static_cast<uint32_t>(mem.mux());
  for (uint32_t addr = 0; addr < static_cast<uint32_t>(mem.spare_rows()) * mux; ++addr)
    mem.poke(addr, true, random_word());
  for (uint32_t addr = 0; addr < static_cast<uint32_t>(mem.rows()) * mux; ++addr)
    mem.poke(addr, false, random_word());
}

bool ecc_all_code_words(const MacroModel& mem) {
  const int code_words = ecc_code_words(mem.data_w());
  const uint32_t words = static_cast<uint32_t>(mem.rows() * mem.mux());
  for (uint32_t addr = 0; addr < words; ++addr)
    if (!ecc_is_code_word(mem.peek(addr, false), code_words)) return false;
  return true;
}

// ----------------------------------------------------------------------------
// Tolerated-cell table
// ----------------------------------------------------------------------------
const EccTolerated* EccTable::find(uint32_t addr, int code_word) const {
  for (const EccTolerated& entry : entries)
    if (entry.addr == addr && entry.code_word == code_word) return &entry;
  return nullptr;
}

std::string ecc_table_text(const EccTable& table) {
  std::ostringstream text;
  text << table.count() << " entries";
  for (const EccTolerated& entry : table.entries)
    text << " (@" << entry.addr << " w" << entry.code_word << " b" << entry.bit << ")";
  return text.str();
}

// ----------------------------------------------------------------------------
// Counts, capture and registers
// ----------------------------------------------------------------------------
void ecc_account(EccResult& result, const EccRead& read, int code_words) {
  if (read.cls == EccClass::Correctable && result.correctable < kEccCountMax) ++result.correctable;
  if (read.cls == EccClass::Uncorrectable && result.uncorrectable < kEccCountMax)
    ++result.uncorrectable;
  if (read.cls == EccClass::Clean) return;

  EccCapture& capture = result.capture;
  bool take = !capture.valid;
  bool replace = false;
  if (capture.valid && !capture.replaced && read.cls == EccClass::Uncorrectable) {
    EccClass held = EccClass::Clean;
    for (int w = 0; w < code_words; ++w)
      if (capture.cls[w] > held) held = capture.cls[w];
    replace = held == EccClass::Correctable;
  }
  if (!take && !replace) return;
  capture.valid = true;
  capture.replaced = replace;
  capture.addr = read.addr;
  capture.pass = read.pass;
  for (int w = 0; w < kEccMaxWords; ++w) {
    capture.cls[w] = w < code_words ? read.word_class[w] : EccClass::Clean;
    capture.syndrome[w] = w < code_words ? read.syndrome[w] : 0;
  }
}

uint32_t EccResult::count_word() const {
  return (correctable & 0xFFFFu) | ((uncorrectable & 0xFFFFu) << 16);
}

uint32_t EccResult::capture_word() const {
  if (!capture.valid) return 0;
  return (capture.addr & 0x1FFFu) | (static_cast<uint32_t>(capture.pass & 1) << 13) |
         (static_cast<uint32_t>(capture.cls[0]) << 16) |
         (static_cast<uint32_t>(capture.cls[1]) << 18) | (1u << 31);
}

uint32_t EccResult::syndrome_word() const {
  if (!capture.valid) return 0;
  return static_cast<uint32_t>(capture.syndrome[0]) |
         (static_cast<uint32_t>(capture.syndrome[1]) << 8);
}

uint32_t EccResult::tolerated_word() const { return static_cast<uint32_t>(table.count()) & 7u; }
