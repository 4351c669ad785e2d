#pragma once

#include <cstdint>

namespace pds::softfp {

// FP status bits, as in the FP flags configuration field
enum Flag : uint32_t { inexact = 1, underflow = 2, overflow = 4, invalid = 8 };

enum Round : uint32_t { rne = 0, rtz = 1, rdn = 2, rup = 3, rmm = 4 };

struct Format {
  int exp_bits;
  int frac_bits;
};

constexpr Format kHalf{5, 10};
constexpr Format kSingle{8, 23};

constexpr uint32_t kNanHalf = 0x7E00;
constexpr uint32_t kNanSingle = 0x7FC00000;

// Modes 5 to 7 act as ties to even.
inline Round mode(uint32_t field) { return field <= 4 ? static_cast<Round>(field) : rne; }

// ARITHMETIC
// Fused a*b + c with one rounding; the product and the addend can be negated.
uint32_t fma(const Format& f, uint32_t a, uint32_t b, uint32_t c, bool negate_product,
             bool negate_addend, Round rm, uint32_t& flags);
uint32_t add(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags);
uint32_t sub(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags);
uint32_t mul(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags);

// CONVERSIONS
uint32_t widen(uint32_t half, uint32_t& flags);                     // exact
uint32_t narrow(uint32_t single, Round rm, uint32_t& flags);
int32_t to_int(const Format& f, uint32_t a, int bits, Round rm, uint32_t& flags);
uint32_t from_int(const Format& f, int32_t value, Round rm, uint32_t& flags);

// COMPARES (eq, ne and unordered raise invalid for a signalling NaN, lt and le for any NaN)
enum Cond : uint32_t { eq = 0, ne = 1, lt = 2, le = 3, unordered = 4 };
bool compare(const Format& f, uint32_t a, uint32_t b, uint32_t cond, uint32_t& flags);
uint32_t minimum_number(const Format& f, uint32_t a, uint32_t b, uint32_t& flags);
uint32_t maximum_number(const Format& f, uint32_t a, uint32_t b, uint32_t& flags);

// CLASSIFICATION
bool is_nan(const Format& f, uint32_t a);
bool is_snan(const Format& f, uint32_t a);
uint32_t canonical_nan(const Format& f);

}  // namespace pds::softfp
