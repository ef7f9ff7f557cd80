// ============================================================================
// ecc_tp_util.h : ECC-aware transparent runs and the ECC block
// ============================================================================
#ifndef ECC_TP_UTIL_H
#define ECC_TP_UTIL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "../model/ecc_model.h"
#include "march_util.h"

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
std::string ecc_regs_text(const EccRegs& regs);
bool ecc_same_regs(const EccRegs& a, const EccRegs& b);

// ----------------------------------------------------------------------------
// Code reference typed from the specification
// ----------------------------------------------------------------------------
// These share no code with the model, so the two can be held against each other.
uint8_t ecc_ref_column(int bit);
uint8_t ecc_ref_syndrome(const Bits& word, int code_word);
// 0 clean, 1 correctable, 2 uncorrectable, by syndrome
int     ecc_ref_class(uint8_t syndrome);
int     ecc_ref_code_words(Shape shape);

// ----------------------------------------------------------------------------
// Contents
// ----------------------------------------------------------------------------
// New random code words in every main and spare word of a shape A or B
// macro, spare I/O random, no fault. Shape C gets fresh random contents, and
// a ROM keeps its image with its faults removed.
void ecc_fresh_code_words(Tb& tb, int inst, uint64_t seed);

// inverts pin bits of one main word, as a soft error in live data would
void ecc_flip_bits(Tb& tb, int inst, uint32_t addr, const std::vector<int>& bits);

// Stuck cell under data bit `bit` of main word `addr`, stuck at the value the
// cell holds now, so the live data hides it until the test inverts the word.
Fault ecc_stuck_in_place(const MacroModel& mem, uint32_t addr, int bit);

// main words among the first `words` that are not code words
std::vector<uint32_t> ecc_bad_words(const MacroModel& mem, uint32_t words);

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
// transparent_run, then ecc_check with `checks`
bool ecc_run_checked(Tb& tb, TestCtx& ctx, MarchRun& run, const MarchChecks& checks = {});

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// march_check, the ECC block of every instance, the written code words and
// every record of the log against the fail tree
void ecc_check(Tb& tb, TestCtx& ctx, const MarchRun& run, const MarchChecks& checks = {});

// every record, popped in order, and OVERFLOW against the fail tree (count mode)
void ecc_check_log(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs);

// Every test write of an ECC member of shape A or B holds code words. A
// transparent write holds the syndromes of the word at the invoke, and is
// left out on a macro with faults.
void ecc_check_written_code_words(Tb& tb, TestCtx& ctx, const MarchRun& run);

// Soft errors in the live data of a transparent group, worked from the
// specification over the reads at the pins. Every pattern is a code word, so
// a read of a listed word has that word's syndromes and every other read is
// clean. Checks the model's reads, fails and counts and the DUT's
// dyn_fail cycles, and returns the expected ECC block.
struct SoftErrors {
  std::map<uint32_t, Bits> words;   // address -> preloaded word, errors included
};
EccRegs ecc_check_soft_errors(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst,
                              const SoftErrors& errors);

#endif
