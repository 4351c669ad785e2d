#include "softfp.h"

#include <utility>

namespace pds::softfp {

namespace {

using u128 = unsigned __int128;

struct Unpacked {
  bool sign = false;
  bool nan = false;
  bool snan = false;
  bool inf = false;
  bool zero = false;
  int exp = 0;            // value = mant * 2^exp
  u128 mant = 0;
};

int bias(const Format& f) { return (1 << (f.exp_bits - 1)) - 1; }
int emin(const Format& f) { return 1 - bias(f); }
int emax(const Format& f) { return bias(f); }
uint32_t sign_bit(const Format& f) { return 1u << (f.exp_bits + f.frac_bits); }
uint32_t exp_mask(const Format& f) { return ((1u << f.exp_bits) - 1) << f.frac_bits; }
uint32_t frac_mask(const Format& f) { return (1u << f.frac_bits) - 1; }

int bit_length(u128 x) {
  int n = 0;
  while (x) {
    x >>= 1;
    ++n;
  }
  return n;
}

Unpacked unpack(const Format& f, uint32_t a) {
  Unpacked u;
  u.sign = (a & sign_bit(f)) != 0;
  uint32_t e = (a & exp_mask(f)) >> f.frac_bits;
  uint32_t m = a & frac_mask(f);
  uint32_t all_ones = (1u << f.exp_bits) - 1;
  if (e == all_ones) {
    if (m) {
      u.nan = true;
      u.snan = (m & (1u << (f.frac_bits - 1))) == 0;
    } else {
      u.inf = true;
    }
  } else if (e == 0) {
    if (m == 0) {
      u.zero = true;
    } else {
      u.mant = m;
      u.exp = emin(f) - f.frac_bits;
    }
  } else {
    u.mant = m | (1u << f.frac_bits);
    u.exp = static_cast<int>(e) - bias(f) - f.frac_bits;
  }
  return u;
}

uint32_t pack_inf(const Format& f, bool sign) { return (sign ? sign_bit(f) : 0) | exp_mask(f); }
uint32_t pack_zero(const Format& f, bool sign) { return sign ? sign_bit(f) : 0; }
uint32_t pack_max(const Format& f, bool sign) {
  return (sign ? sign_bit(f) : 0) | (exp_mask(f) - (1u << f.frac_bits)) | frac_mask(f);
}

bool round_up(Round rm, bool sign, u128 q, u128 rem, u128 half) {
  switch (rm) {
    case rne: return rem > half || (rem == half && (q & 1));
    case rtz: return false;
    case rdn: return sign && rem != 0;
    case rup: return !sign && rem != 0;
    case rmm: return rem >= half;
  }
  return false;
}

// Divides mant by 2^shift with the rounding mode; returns the quotient and
// whether it was inexact.
u128 shift_round(u128 mant, int shift, Round rm, bool sign, bool& inexact) {
  if (shift <= 0) {
    inexact = false;
    return mant << -shift;
  }
  u128 q, rem, half;
  if (shift >= 127) {
    q = 0;
    rem = mant;
    half = 0;
    inexact = mant != 0;
    bool up = false;
    if (mant != 0) {
      // mant < 2^127 < half, so only directed modes round up
      up = (rm == rdn && sign) || (rm == rup && !sign);
    }
    return up ? 1 : 0;
  }
  q = mant >> shift;
  rem = mant & ((u128(1) << shift) - 1);
  half = u128(1) << (shift - 1);
  inexact = rem != 0;
  return round_up(rm, sign, q, rem, half) ? q + 1 : q;
}

// Rounds sign * mant * 2^exp (mant > 0) to the format.
uint32_t round_pack(const Format& f, bool sign, int exp, u128 mant, Round rm, uint32_t& flags) {
  int n = bit_length(mant);
  int top = exp + n - 1;                      // exponent of the leading bit
  int p = f.frac_bits;

  // tininess after rounding: round to p+1 bits with unbounded exponent
  bool tiny = false;
  if (top < emin(f)) {
    bool dummy;
    u128 r = shift_round(mant, n - (p + 1), rm, sign, dummy);
    int rtop = top + (bit_length(r) > p + 1 ? 1 : 0);
    tiny = rtop < emin(f);
  }

  int qexp = (top < emin(f) ? emin(f) : top) - p;
  bool inexact;
  u128 q = shift_round(mant, qexp - exp, rm, sign, inexact);
  if (q >> (p + 1)) {
    q >>= 1;
    ++qexp;
  }
  if (inexact) flags |= softfp::inexact;
  if (tiny && inexact) flags |= softfp::underflow;

  if (q == 0) return pack_zero(f, sign);
  uint32_t s = sign ? sign_bit(f) : 0;
  if (!(q >> p)) return s | static_cast<uint32_t>(q);

  int biased = qexp + p + bias(f);
  if (qexp + p > emax(f)) {
    flags |= softfp::overflow | softfp::inexact;
    bool to_inf = rm == rne || rm == rmm || (rm == rdn && sign) || (rm == rup && !sign);
    return to_inf ? pack_inf(f, sign) : pack_max(f, sign);
  }
  return s | (static_cast<uint32_t>(biased) << p) | (static_cast<uint32_t>(q) & frac_mask(f));
}

struct Term {
  bool sign;
  int exp;
  u128 mant;   // 0 for an exact zero
};

// Exact sum of two finite terms, or one within a sticky bit when the
// exponents are too far apart for 128 bits.
Term sum(Term x, Term y) {
  if (y.mant == 0) return x;
  if (x.mant == 0) return y;
  if (x.exp < y.exp) std::swap(x, y);
  int gap = x.exp - y.exp;
  if (gap + bit_length(x.mant) <= 125) {
    u128 xm = x.mant << gap;
    Term r;
    r.exp = y.exp;
    if (x.sign == y.sign) {
      r.sign = x.sign;
      r.mant = xm + y.mant;
    } else if (xm >= y.mant) {
      r.sign = x.sign;
      r.mant = xm - y.mant;
    } else {
      r.sign = y.sign;
      r.mant = y.mant - xm;
    }
    return r;
  }
  // y lies below a quarter unit of x normalised to 76 bits
  int shift = 76 - bit_length(x.mant);
  Term r;
  r.sign = x.sign;
  r.exp = x.exp - shift - 2;
  u128 xm = (x.mant << shift) << 2;
  r.mant = x.sign == y.sign ? xm + 1 : xm - 1;
  return r;
}

uint32_t finish_sum(const Format& f, Term t, bool zero_sign_same, bool same_sign, Round rm,
                    uint32_t& flags) {
  if (t.mant == 0) {
    if (zero_sign_same) return pack_zero(f, same_sign);
    return pack_zero(f, rm == rdn);
  }
  return round_pack(f, t.sign, t.exp, t.mant, rm, flags);
}

}  // namespace

bool is_nan(const Format& f, uint32_t a) { return unpack(f, a).nan; }
bool is_snan(const Format& f, uint32_t a) { return unpack(f, a).snan; }
uint32_t canonical_nan(const Format& f) { return f.exp_bits == 5 ? kNanHalf : kNanSingle; }

uint32_t fma(const Format& f, uint32_t a, uint32_t b, uint32_t c, bool negate_product,
             bool negate_addend, Round rm, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b), z = unpack(f, c);
  if (x.snan || y.snan || z.snan) flags |= invalid;
  bool inf_times_zero = (x.inf && y.zero) || (x.zero && y.inf);
  if (inf_times_zero) flags |= invalid;
  if (x.nan || y.nan || z.nan || inf_times_zero) return canonical_nan(f);

  bool psign = (x.sign != y.sign) != negate_product;
  bool csign = z.sign != negate_addend;
  if (x.inf || y.inf) {
    if (z.inf && csign != psign) {
      flags |= invalid;
      return canonical_nan(f);
    }
    return pack_inf(f, psign);
  }
  if (z.inf) return pack_inf(f, csign);

  Term product{psign, x.exp + y.exp, x.mant * y.mant};
  Term addend{csign, z.exp, z.mant};
  bool both_zero_terms = product.mant == 0 && addend.mant == 0;
  Term t = sum(product, addend);
  // an exact zero from two zeros keeps a common sign
  return finish_sum(f, t, both_zero_terms && psign == csign, psign, rm, flags);
}

uint32_t add(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b);
  if (x.snan || y.snan) flags |= invalid;
  if (x.nan || y.nan) return canonical_nan(f);
  if (x.inf && y.inf && x.sign != y.sign) {
    flags |= invalid;
    return canonical_nan(f);
  }
  if (x.inf) return pack_inf(f, x.sign);
  if (y.inf) return pack_inf(f, y.sign);
  Term t = sum(Term{x.sign, x.exp, x.mant}, Term{y.sign, y.exp, y.mant});
  bool same = x.sign == y.sign;
  // x + x keeps the sign of x, also for zeros
  return finish_sum(f, t, same, x.sign, rm, flags);
}

uint32_t sub(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags) {
  Unpacked y = unpack(f, b);
  if (y.nan) return add(f, a, b, rm, flags);
  return add(f, a, b ^ sign_bit(f), rm, flags);
}

uint32_t mul(const Format& f, uint32_t a, uint32_t b, Round rm, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b);
  if (x.snan || y.snan) flags |= invalid;
  bool inf_times_zero = (x.inf && y.zero) || (x.zero && y.inf);
  if (inf_times_zero) flags |= invalid;
  if (x.nan || y.nan || inf_times_zero) return canonical_nan(f);
  bool sign = x.sign != y.sign;
  if (x.inf || y.inf) return pack_inf(f, sign);
  if (x.zero || y.zero) return pack_zero(f, sign);
  return round_pack(f, sign, x.exp + y.exp, x.mant * y.mant, rm, flags);
}

uint32_t widen(uint32_t half, uint32_t& flags) {
  Unpacked x = unpack(kHalf, half);
  if (x.snan) flags |= invalid;
  if (x.nan) return kNanSingle;
  if (x.inf) return pack_inf(kSingle, x.sign);
  if (x.zero) return pack_zero(kSingle, x.sign);
  return round_pack(kSingle, x.sign, x.exp, x.mant, rne, flags);
}

uint32_t narrow(uint32_t single, Round rm, uint32_t& flags) {
  Unpacked x = unpack(kSingle, single);
  if (x.snan) flags |= invalid;
  if (x.nan) return kNanHalf;
  if (x.inf) return pack_inf(kHalf, x.sign);
  if (x.zero) return pack_zero(kHalf, x.sign);
  return round_pack(kHalf, x.sign, x.exp, x.mant, rm, flags);
}

int32_t to_int(const Format& f, uint32_t a, int bits, Round rm, uint32_t& flags) {
  int64_t most = (int64_t(1) << (bits - 1)) - 1;
  int64_t least = -(int64_t(1) << (bits - 1));
  Unpacked x = unpack(f, a);
  if (x.nan) {
    flags |= invalid;
    return static_cast<int32_t>(most);
  }
  if (x.inf) {
    flags |= invalid;
    return static_cast<int32_t>(x.sign ? least : most);
  }
  if (x.zero) return 0;
  // fp32 values at or above 2^40 are out of range for any width here
  if (x.exp + bit_length(x.mant) > 40) {
    flags |= invalid;
    return static_cast<int32_t>(x.sign ? least : most);
  }
  bool inexact;
  u128 q = shift_round(x.mant, -x.exp, rm, x.sign, inexact);
  int64_t value = x.sign ? -static_cast<int64_t>(q) : static_cast<int64_t>(q);
  if (value > most || value < least) {
    flags |= invalid;
    return static_cast<int32_t>(value > most ? most : least);
  }
  if (inexact) flags |= softfp::inexact;
  return static_cast<int32_t>(value);
}

uint32_t from_int(const Format& f, int32_t value, Round rm, uint32_t& flags) {
  if (value == 0) return 0;
  bool sign = value < 0;
  u128 mag = sign ? u128(-static_cast<int64_t>(value)) : u128(value);
  return round_pack(f, sign, 0, mag, rm, flags);
}

bool compare(const Format& f, uint32_t a, uint32_t b, uint32_t cond, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b);
  bool unord = x.nan || y.nan;
  bool ordering = cond == lt || cond == le;
  if (x.snan || y.snan || (ordering && unord)) flags |= invalid;
  if (cond == unordered) return unord;
  if (unord) return cond == ne;
  bool equal, less;
  if (x.zero && y.zero) {
    equal = true;
    less = false;
  } else {
    // order of finite or infinite values through their bit patterns
    auto key = [&](uint32_t v, const Unpacked& u) -> int64_t {
      int64_t mag = v & ~sign_bit(f);
      return u.sign ? -mag : mag;
    };
    int64_t ka = key(a, x), kb = key(b, y);
    equal = ka == kb;
    less = ka < kb;
  }
  switch (cond) {
    case eq: return equal;
    case ne: return !equal;
    case lt: return less;
    case le: return less || equal;
  }
  return false;
}

namespace {
// -0 orders below +0 here
int64_t total_key(const Format& f, uint32_t v) {
  int64_t mag = v & ~sign_bit(f);
  return (v & sign_bit(f)) ? -mag - 1 : mag;
}
}  // namespace

uint32_t minimum_number(const Format& f, uint32_t a, uint32_t b, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b);
  if (x.snan || y.snan) flags |= invalid;
  if (x.nan && y.nan) return canonical_nan(f);
  if (x.nan) return b;
  if (y.nan) return a;
  return total_key(f, a) <= total_key(f, b) ? a : b;
}

uint32_t maximum_number(const Format& f, uint32_t a, uint32_t b, uint32_t& flags) {
  Unpacked x = unpack(f, a), y = unpack(f, b);
  if (x.snan || y.snan) flags |= invalid;
  if (x.nan && y.nan) return canonical_nan(f);
  if (x.nan) return b;
  if (y.nan) return a;
  return total_key(f, a) >= total_key(f, b) ? a : b;
}

}  // namespace pds::softfp
