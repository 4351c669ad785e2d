#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <optional>

#include "directed.h"

namespace tb {

using namespace pds::assembler;

namespace {

using u128 = unsigned __int128;
using i128 = __int128;
using Lanes = std::array<uint16_t, 32>;

// VECTOR MEMORY
constexpr uint32_t kOperands = 0x4000;
constexpr uint32_t kFlagWords = 0x8000;
constexpr uint32_t kResults = 0x10000;

// SCALAR REGISTERS
constexpr R kOperandBase = r1;
constexpr R kResultBase = r2;
constexpr R kFlagBase = r3;
constexpr R kPresetWord = r4;
constexpr R kFlagRead[2] = {r5, r6};
constexpr R kScalarRead[2] = {r7, r8};
constexpr R kShiftAmount[4] = {r10, r11, r12, r13};
constexpr R kBroadcast = r14;
constexpr R kPatternWord[3] = {r15, r16, r17};
constexpr R kCoefficient = r18;

// Lane predicates set once at the start. p3 enables no lane.
constexpr uint32_t kPattern[3] = {0x5A5A3C3C, 0x0000F00F, 0x00000000};
constexpr P kMaskPred[4] = {p0, p1, p2, p3};
constexpr uint32_t kPresetValue = 0xA5A5A5A5;
constexpr uint32_t kShiftValue[4] = {0, 17, 31, 0xFFFFFFF0};
constexpr uint32_t kBroadcastValue = 0x80017FFF;

// FP STATUS BITS
constexpr unsigned kNX = 1, kUF = 2, kOF = 4, kNV = 8;

// EDGE OPERANDS
const std::vector<uint16_t> kEdge16 = {0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x0400, 0x3C00, 0xBC00,
                                       0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7D00, 0xFC01};
const std::vector<uint32_t> kEdge32 = {0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x3F800000,
                                       0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000,
                                       0xFFC00001, 0x7FA00000, 0xFF800001};
const std::vector<uint16_t> kInt16 = {0x0000, 0x0001, 0xFFFF, 0x7FFF, 0x8000, 0x7FFE, 0x8001, 0x0002};
const std::vector<uint32_t> kInt32 = {0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF,
                                      0x80000000, 0x7FFFFFFE, 0x80000001, 0x00010000};

// Values that round: ties, carries into the exponent, the edges of the
// overflow and underflow ranges and of the integer ranges.
const std::vector<uint16_t> kRound16 = {0x3C01, 0x3BFF, 0x3E00, 0x4100, 0x7BFE, 0x7800, 0x77FF, 0x0401,
                                        0x0200, 0x3800, 0xB800, 0xBE00, 0x4200, 0xC100, 0x2400, 0x1400,
                                        0xF800, 0x7A00, 0x3555, 0x5BFF, 0x6BFF, 0x0003, 0x8003, 0x3A00};
const std::vector<uint32_t> kRound32 = {0x3F800001, 0x3F7FFFFF, 0x3FC00000, 0x40200000, 0x7F7FFFFE, 0x477FE000,
                                        0x477FF000, 0x477FEFFF, 0x38800000, 0x387FE000, 0x33800000, 0x33000001,
                                        0x33000000, 0x4F000000, 0xCF000000, 0xCF000001, 0x4EFFFFFF, 0x3F000000,
                                        0xBF000000, 0x3FE00000, 0x00800001, 0x0C000000, 0x3AAAAAAB, 0xC0200000};

// INDEPENDENT FLOATING POINT
// Exact values in integers, rounded once, written from the floating-point
// rules of the specification. Used to check the reference model where the
// two could disagree.
struct Format {
  int mant;
  int exp_bits;
  int bias() const { return (1 << (exp_bits - 1)) - 1; }
  uint32_t qnan() const { return mant == 10 ? 0x7E00u : 0x7FC00000u; }
  uint32_t sign_bit() const { return 1u << (mant + exp_bits); }
};
constexpr Format kHalf{10, 5};
constexpr Format kSingle{23, 8};

struct Value {
  enum Kind { zero, finite, inf, nan } kind = zero;
  bool neg = false;
  bool signalling = false;
  u128 mag = 0;                     // value = mag * 2^exp
  int exp = 0;
};

Value decode(uint32_t bits, Format f) {
  Value v;
  uint32_t frac = bits & ((1u << f.mant) - 1);
  uint32_t field = (bits >> f.mant) & ((1u << f.exp_bits) - 1);
  v.neg = (bits >> (f.mant + f.exp_bits)) & 1;
  if (field == (1u << f.exp_bits) - 1) {
    v.kind = frac ? Value::nan : Value::inf;
    v.signalling = frac && !((frac >> (f.mant - 1)) & 1);
  } else if (field == 0 && frac == 0) {
    v.kind = Value::zero;
  } else {
    v.kind = Value::finite;
    v.mag = field ? (frac | (1u << f.mant)) : frac;
    v.exp = (field ? int(field) : 1) - f.bias() - f.mant;
  }
  return v;
}

int top_bit(u128 x) {
  int n = -1;
  while (x) {
    x >>= 1;
    ++n;
  }
  return n;
}

unsigned mode_of(unsigned rmode) { return rmode > 4 ? 0 : rmode; }

// Rounds mag * 2^exp (mag > 0) to a multiple of 2^q.
u128 round_at(bool neg, u128 mag, int exp, int q, unsigned mode, bool& inexact) {
  if (exp >= q) {
    inexact = false;
    return mag << (exp - q);
  }
  int shift = q - exp;
  u128 kept = 0;
  int order = -1;                   // the rest against half a unit: -1 below, 0 equal, 1 above
  if (shift < 128) {
    kept = mag >> shift;
    u128 rest = mag & ((u128(1) << shift) - 1);
    u128 half = u128(1) << (shift - 1);
    order = rest < half ? -1 : rest == half ? 0 : 1;
    inexact = rest != 0;
  } else {
    inexact = true;
  }
  bool up = false;
  switch (mode) {
    case 0: up = order > 0 || (order == 0 && (kept & 1)); break;
    case 1: up = false; break;
    case 2: up = neg && inexact; break;
    case 3: up = !neg && inexact; break;
    default: up = order >= 0 && inexact; break;
  }
  return kept + (up ? 1 : 0);
}

uint32_t round_to(bool neg, u128 mag, int exp, Format f, unsigned rmode, unsigned& flags) {
  unsigned mode = mode_of(rmode);
  uint32_t sign = neg ? f.sign_bit() : 0;
  int emin = 1 - f.bias();
  int scale = top_bit(mag) + exp;

  // tininess after rounding, with the exponent unbounded
  bool unbounded_inexact = false;
  int q_unbounded = scale - f.mant;
  u128 rounded = round_at(neg, mag, exp, q_unbounded, mode, unbounded_inexact);
  int rounded_scale = (rounded >> (f.mant + 1)) ? scale + 1 : scale;
  bool tiny = rounded_scale < emin;

  int q = std::max(q_unbounded, emin - f.mant);
  bool inexact = false;
  u128 m = round_at(neg, mag, exp, q, mode, inexact);
  if (m >> (f.mant + 1)) {
    m >>= 1;
    ++q;
  }
  if (inexact) flags |= kNX;
  if (inexact && tiny) flags |= kUF;
  if (m == 0) return sign;
  uint32_t field = (m >> f.mant) ? uint32_t(q + f.mant + f.bias()) : 0;
  if (field >= (1u << f.exp_bits) - 1) {
    flags |= kOF | kNX;
    bool to_inf = mode == 0 || mode == 4 || (mode == 3 && !neg) || (mode == 2 && neg);
    uint32_t inf = ((1u << f.exp_bits) - 1) << f.mant;
    return sign | (to_inf ? inf : inf - 1);
  }
  return sign | field << f.mant | (uint32_t(m) & ((1u << f.mant) - 1));
}

uint32_t encode_exact(const Value& v, Format f) {
  uint32_t sign = v.neg ? f.sign_bit() : 0;
  if (v.kind == Value::zero) return sign;
  if (v.kind == Value::inf) return sign | ((1u << f.exp_bits) - 1) << f.mant;
  unsigned ignored = 0;
  return round_to(v.neg, v.mag, v.exp, f, 0, ignored);
}

enum class FpOp { fma, fms, fnma, fnms, fmul, fadd, fsub };

// One FMA-slot op on one lane: vd = op(a, b, vd).
uint32_t fp_arith(FpOp op, uint32_t a, uint32_t b, uint32_t c, Format f, unsigned rmode, unsigned& flags) {
  const bool fused = op == FpOp::fma || op == FpOp::fms || op == FpOp::fnma || op == FpOp::fnms;
  const bool product = fused || op == FpOp::fmul;
  Value x = decode(a, f), y = decode(b, f), z = decode(c, f);

  // NaN inputs and invalid products
  bool any_nan = x.kind == Value::nan || y.kind == Value::nan || (fused && z.kind == Value::nan);
  if (x.signalling || y.signalling || (fused && z.signalling)) flags |= kNV;
  bool zero_times_inf = product && ((x.kind == Value::inf && y.kind == Value::zero) ||
                                    (x.kind == Value::zero && y.kind == Value::inf));
  if (zero_times_inf) flags |= kNV;
  if (any_nan || zero_times_inf) return f.qnan();

  // first and second terms
  Value first, second;
  bool has_second = op != FpOp::fmul;
  if (product) {
    first.neg = x.neg != y.neg;
    if (x.kind == Value::inf || y.kind == Value::inf) {
      first.kind = Value::inf;
    } else if (x.kind == Value::zero || y.kind == Value::zero) {
      first.kind = Value::zero;
    } else {
      first.kind = Value::finite;
      first.mag = x.mag * y.mag;
      first.exp = x.exp + y.exp;
    }
    if (op == FpOp::fnma || op == FpOp::fnms) first.neg = !first.neg;
    second = z;
    if (op == FpOp::fms || op == FpOp::fnms) second.neg = !second.neg;
  } else {
    first = x;
    second = y;
    if (op == FpOp::fsub) second.neg = !second.neg;
  }
  if (!has_second) {
    if (first.kind != Value::finite) return encode_exact(first, f);
    return round_to(first.neg, first.mag, first.exp, f, rmode, flags);
  }

  // infinities
  if (first.kind == Value::inf && second.kind == Value::inf && first.neg != second.neg) {
    flags |= kNV;
    return f.qnan();
  }
  if (first.kind == Value::inf) return encode_exact(first, f);
  if (second.kind == Value::inf) return encode_exact(second, f);

  // zeros
  uint32_t exact_zero = mode_of(rmode) == 2 ? f.sign_bit() : 0;
  if (first.kind == Value::zero && second.kind == Value::zero)
    return first.neg == second.neg ? (first.neg ? f.sign_bit() : 0) : exact_zero;
  if (first.kind == Value::zero) return round_to(second.neg, second.mag, second.exp, f, rmode, flags);
  if (second.kind == Value::zero) return round_to(first.neg, first.mag, first.exp, f, rmode, flags);

  // exact sum; a term far below the other only decides the rounding
  Value big = first, small = second;
  if (big.exp < small.exp) std::swap(big, small);
  int gap = big.exp - small.exp;
  u128 big_mag, small_mag;
  int exp;
  if (gap <= 74) {
    big_mag = big.mag << gap;
    small_mag = small.mag;
    exp = small.exp;
  } else {
    big_mag = big.mag << 30;
    small_mag = 1;
    exp = big.exp - 30;
  }
  i128 sum = (big.neg ? -i128(big_mag) : i128(big_mag)) + (small.neg ? -i128(small_mag) : i128(small_mag));
  if (sum == 0) return exact_zero;
  bool neg = sum < 0;
  return round_to(neg, u128(neg ? -sum : sum), exp, f, rmode, flags);
}

uint32_t widen(uint16_t bits, unsigned& flags) {
  Value v = decode(bits, kHalf);
  if (v.kind == Value::nan) {
    if (v.signalling) flags |= kNV;
    return kSingle.qnan();
  }
  return encode_exact(v, kSingle);
}

uint16_t narrow(uint32_t bits, unsigned rmode, unsigned& flags) {
  Value v = decode(bits, kSingle);
  if (v.kind == Value::nan) {
    if (v.signalling) flags |= kNV;
    return uint16_t(kHalf.qnan());
  }
  if (v.kind != Value::finite) return uint16_t(encode_exact(v, kHalf));
  return uint16_t(round_to(v.neg, v.mag, v.exp, kHalf, rmode, flags));
}

uint32_t to_int(uint32_t bits, Format f, int width, unsigned rmode, unsigned& flags) {
  const int64_t low = -(int64_t(1) << (width - 1)), high = (int64_t(1) << (width - 1)) - 1;
  const uint32_t mask = width == 32 ? 0xFFFFFFFFu : 0xFFFFu;
  Value v = decode(bits, f);
  if (v.kind == Value::nan) {
    flags |= kNV;
    return uint32_t(high) & mask;
  }
  if (v.kind == Value::inf) {
    flags |= kNV;
    return uint32_t(v.neg ? low : high) & mask;
  }
  if (v.kind == Value::zero) return 0;
  if (top_bit(v.mag) + v.exp >= 40) {
    flags |= kNV;
    return uint32_t(v.neg ? low : high) & mask;
  }
  bool inexact = false;
  int64_t magnitude = int64_t(round_at(v.neg, v.mag, v.exp, 0, mode_of(rmode), inexact));
  int64_t value = v.neg ? -magnitude : magnitude;
  if (value < low || value > high) {
    flags |= kNV;
    return uint32_t(v.neg ? low : high) & mask;
  }
  if (inexact) flags |= kNX;
  return uint32_t(value) & mask;
}

uint32_t from_int(int64_t value, Format f, unsigned rmode, unsigned& flags) {
  if (value == 0) return 0;
  bool neg = value < 0;
  return round_to(neg, u128(neg ? -value : value), 0, f, rmode, flags);
}

bool is_nan(uint32_t bits, Format f) { return decode(bits, f).kind == Value::nan; }

// Order of two non-NaN values: -1, 0 or 1, with -0 equal to +0.
int fp_order(uint32_t a, uint32_t b, Format f) {
  Value x = decode(a, f), y = decode(b, f);
  auto key = [](const Value& v) -> std::pair<int, long double> {
    if (v.kind == Value::zero) return {0, 0};
    if (v.kind == Value::inf) return {v.neg ? -2 : 2, 0};
    long double m = static_cast<long double>(static_cast<uint64_t>(v.mag));
    for (int k = 0; k < v.exp; ++k) m *= 2;
    for (int k = 0; k > v.exp; --k) m /= 2;
    return {v.neg ? -1 : 1, v.neg ? -m : m};
  };
  auto kx = key(x), ky = key(y);
  if (kx < ky) return -1;
  if (ky < kx) return 1;
  return 0;
}

// Sign-aware order for minimumNumber and maximumNumber, -0 below +0.
bool fp_below(uint32_t a, uint32_t b, Format f) {
  int order = fp_order(a, b, f);
  if (order != 0) return order < 0;
  return (a & f.sign_bit()) && !(b & f.sign_bit());
}

// CASES
enum class Kind {
  fcmp, icmp, fmin, fmax, imin, imax, fabs, fneg, add, sub, cvt, arith, widen,
  logic, move, broadcast, shift, extract, pred_logic, pred_from_scalar, pred_to_scalar, shuffle, segment, model_only
};
enum class Result { vector, predicate, scalar, none };

struct Regs {
  V a, b, d;
  P pd;
  R scalar;
};

struct Case {
  std::string name;
  Kind kind = Kind::model_only;
  Result result = Result::vector;
  unsigned latency = 2;
  bool fma_slot = false;
  bool wide = false;              // 32-bit elements
  unsigned cond = 0;              // compare condition, conversion or which op of a group
  uint32_t amount = 0;            // shift amount, lane index or shuffle immediate
  bool check_flags = true;
  uint32_t flags_before = 0;      // written to the FP status before the op
  // The rounding mode is written in S0 of the op's own bundle. A configuration
  // write is seen by later bundles only, so the op rounds in the mode of the
  // case before it.
  bool mode_in_op_bundle = false;
  FpOp fp_op = FpOp::fma;
  unsigned rmode = 0;
  unsigned mask = 0;              // index into kMaskPred
  int a = -1, b = -1, d = -1;     // operand vectors; d is the destination's old value
  std::function<Syl(const Regs&)> make;
};

struct Expected {
  Lanes lanes{};
  uint32_t word = 0;
  unsigned flags = 0;
};

uint32_t element(const Lanes& v, unsigned j) { return uint32_t(v[2 * j]) | uint32_t(v[2 * j + 1]) << 16; }
void set_element(Lanes& v, unsigned j, uint32_t x) {
  v[2 * j] = uint16_t(x);
  v[2 * j + 1] = uint16_t(x >> 16);
}
int64_t as_signed(uint32_t x, bool wide) { return wide ? int64_t(int32_t(x)) : int64_t(int16_t(uint16_t(x))); }

// The specification's result of one case, or false where only the model checks it.
bool expect(const Case& c, const Lanes& a, const Lanes& b, const Lanes& d, uint32_t enables, Expected& out) {
  const Format f = c.wide ? kSingle : kHalf;
  const unsigned count = c.wide ? 16 : 32;
  auto get = [&](const Lanes& v, unsigned i) { return c.wide ? element(v, i) : uint32_t(v[i]); };
  auto on = [&](unsigned i) { return (enables >> i) & 1; };
  // fp16 half `half` of the source widened into the 16 fp32 lanes
  auto widen_lanes = [&](unsigned half) {
    for (unsigned j = 0; j < 16; ++j) {
      unsigned flags = 0;
      uint32_t r = widen(a[j + 16 * half], flags);
      if (on(j)) {
        set_element(out.lanes, j, r);
        out.flags |= flags;
      }
    }
  };
  out.lanes = d;
  out.flags = 0;

  if (c.kind == Kind::fcmp || c.kind == Kind::icmp) {
    out.word = kPresetValue;
    for (unsigned i = 0; i < count; ++i) {
      uint32_t x = get(a, i), y = get(b, i);
      bool bit = false;
      unsigned flags = 0;
      if (c.kind == Kind::icmp) {
        int64_t sx = as_signed(x, c.wide), sy = as_signed(y, c.wide);
        bool results[4] = {sx == sy, sx != sy, sx < sy, sx <= sy};
        bit = results[c.cond];
      } else {
        Value vx = decode(x, f), vy = decode(y, f);
        bool unordered = vx.kind == Value::nan || vy.kind == Value::nan;
        bool signalling = vx.signalling || vy.signalling;
        int order = unordered ? 2 : fp_order(x, y, f);
        switch (c.cond) {
          case 0: bit = !unordered && order == 0; break;
          case 1: bit = unordered || order != 0; break;
          case 2: bit = !unordered && order < 0; break;
          case 3: bit = !unordered && order <= 0; break;
          default: bit = unordered; break;
        }
        if (signalling || (unordered && (c.cond == 2 || c.cond == 3))) flags |= kNV;
      }
      if (on(i)) {
        out.word = (out.word & ~(1u << i)) | (uint32_t(bit) << i);
        out.flags |= flags;
      }
    }
    return true;
  }

  if (c.kind == Kind::cvt) {
    if (c.cond <= 1) {
      widen_lanes(c.cond);
    } else if (c.cond == 2) {
      for (unsigned j = 0; j < 16; ++j) {
        unsigned flags = 0;
        uint16_t r = narrow(element(a, j), c.rmode, flags);
        if (on(j)) {
          out.lanes[j] = r;
          out.flags |= flags;
        }
      }
    } else if (c.cond == 3 || c.cond == 4) {
      for (unsigned i = 0; i < 32; ++i) {
        unsigned flags = 0;
        uint32_t r = c.cond == 3 ? to_int(a[i], kHalf, 16, c.rmode, flags)
                                 : from_int(int16_t(a[i]), kHalf, c.rmode, flags);
        if (on(i)) {
          out.lanes[i] = uint16_t(r);
          out.flags |= flags;
        }
      }
    } else {
      for (unsigned j = 0; j < 16; ++j) {
        unsigned flags = 0;
        uint32_t r = c.cond == 5 ? to_int(element(a, j), kSingle, 32, c.rmode, flags)
                                 : from_int(int32_t(element(a, j)), kSingle, c.rmode, flags);
        if (on(j)) {
          set_element(out.lanes, j, r);
          out.flags |= flags;
        }
      }
    }
    return true;
  }

  if (c.kind == Kind::widen) {
    widen_lanes(c.cond);
    return true;
  }

  // SCALAR AND PREDICATE RESULTS
  // A masked scalar result keeps the register's old value, which only the model follows.
  if (c.kind == Kind::extract || c.kind == Kind::pred_to_scalar) {
    if (c.mask) return false;
    out.word = c.kind == Kind::extract ? get(a, c.amount % count) : kPattern[0];
    return true;
  }
  if (c.kind == Kind::pred_logic || c.kind == Kind::pred_from_scalar) {
    uint32_t x = kPattern[0], y = kPattern[1];
    uint32_t results[4] = {x & y, x | y, x ^ y, x & ~y};
    uint32_t value = c.kind == Kind::pred_logic ? results[c.cond] : kBroadcastValue;
    out.word = (kPresetValue & ~enables) | (value & enables);
    return true;
  }

  // SHUFFLES, 16-BIT LANES
  if (c.kind == Kind::shuffle) {
    for (unsigned i = 0; i < 32; ++i) {
      uint16_t r = 0;
      switch (c.cond) {
        case 0: r = a[b[i] % 32]; break;
        case 1: r = a[c.amount]; break;
        case 2: r = a[(i + c.amount) % 32]; break;
        case 3: r = i + c.amount < 32 ? a[i + c.amount] : d[i + c.amount - 32]; break;
        case 4:
        case 5: r = (i % 2 ? b : a)[i / 2 + (c.cond == 5 ? 16 : 0)]; break;
        default: {
          unsigned odd = c.cond == 7 ? 1 : 0;
          r = i < 16 ? a[2 * i + odd] : b[2 * (i - 16) + odd];
          break;
        }
      }
      if (on(i)) out.lanes[i] = r;
    }
    return true;
  }

  // SEGMENTS OF ONE VECTOR
  // With the carry empty, an enabled end lane gets the reduction of the
  // enabled lanes since the previous end. Integer sums and every minimum and
  // maximum give one result in any order, so no tree is needed. A lone value
  // passes unchanged, even a signalling NaN.
  if (c.kind == Kind::segment) {
    const bool fp = c.cond >= 2;
    const Format sf = c.wide ? kSingle : kHalf;
    const uint32_t lane_mask = c.wide ? 0xFFFFFFFFu : 0xFFFFu;
    const uint32_t ends = kPattern[0];
    std::optional<uint32_t> run;
    for (unsigned i = 0; i < count; ++i) {
      if (on(i)) {
        uint32_t x = get(a, i);
        if (!run) {
          run = x;
        } else if (c.amount == 0) {
          run = (*run + x) & lane_mask;
        } else if (!fp) {
          bool below = as_signed(x, c.wide) < as_signed(*run, c.wide);
          if (below == (c.amount == 1)) run = x;
        } else {
          bool nx = is_nan(x, sf), nr = is_nan(*run, sf);
          if (nx && nr) run = sf.qnan();
          else if (nr) run = x;
          else if (!nx && fp_below(x, *run, sf) == (c.amount == 1)) run = x;
        }
      }
      if ((ends >> i) & 1) {
        if (on(i)) {
          if (c.wide) set_element(out.lanes, i, *run);
          else out.lanes[i] = uint16_t(*run);
        }
        run.reset();
      }
    }
    return true;
  }

  if (c.kind == Kind::model_only) return false;
  for (unsigned i = 0; i < count; ++i) {
    uint32_t x = get(a, i), y = get(b, i), z = get(d, i);
    uint32_t r = 0;
    unsigned flags = 0;
    const uint32_t lane_mask = c.wide ? 0xFFFFFFFFu : 0xFFFFu;
    switch (c.kind) {
      case Kind::fmin:
      case Kind::fmax: {
        if (decode(x, f).signalling || decode(y, f).signalling) flags |= kNV;
        bool nx = is_nan(x, f), ny = is_nan(y, f);
        if (nx && ny) r = f.qnan();
        else if (nx) r = y;
        else if (ny) r = x;
        else r = (fp_below(x, y, f) == (c.kind == Kind::fmin)) ? x : y;
        break;
      }
      case Kind::imin: r = as_signed(x, c.wide) < as_signed(y, c.wide) ? x : y; break;
      case Kind::imax: r = as_signed(x, c.wide) < as_signed(y, c.wide) ? y : x; break;
      case Kind::fabs: r = x & ~f.sign_bit(); break;
      case Kind::fneg: r = x ^ f.sign_bit(); break;
      case Kind::add: r = (x + y) & lane_mask; break;
      case Kind::logic: {
        uint32_t results[4] = {x & y, x | y, x ^ y, x & ~y};
        r = results[c.cond] & lane_mask;
        break;
      }
      case Kind::move: r = x; break;
      case Kind::broadcast: r = kBroadcastValue & lane_mask; break;
      case Kind::shift: {
        unsigned width = c.wide ? 32 : 16;
        unsigned amount = c.amount % width;
        if (c.cond == 0) r = (x << amount) & lane_mask;
        else if (c.cond == 1) r = x >> amount;
        else r = uint32_t(as_signed(x, c.wide) >> amount) & lane_mask;
        break;
      }
      case Kind::sub: r = (x - y) & lane_mask; break;
      case Kind::arith: r = fp_arith(c.fp_op, x, y, z, f, c.rmode, flags); break;
      default: return false;
    }
    if (on(i)) {
      if (c.wide) set_element(out.lanes, i, r);
      else out.lanes[i] = uint16_t(r);
      out.flags |= flags;
    }
  }
  return true;
}

// OPERAND VECTORS
struct Operands {
  std::vector<Lanes> vectors;
  unsigned add(const Lanes& v) {
    vectors.push_back(v);
    return unsigned(vectors.size() - 1);
  }
  unsigned add16(const std::function<uint16_t(unsigned)>& lane) {
    Lanes v{};
    for (unsigned i = 0; i < 32; ++i) v[i] = lane(i);
    return add(v);
  }
  unsigned add32(const std::function<uint32_t(unsigned)>& elem) {
    Lanes v{};
    for (unsigned j = 0; j < 16; ++j) set_element(v, j, elem(j));
    return add(v);
  }
};

// Every ordered pair of a table, 32 lanes or 16 elements a vector.
template <typename T>
std::vector<std::pair<unsigned, unsigned>> pair_vectors(Operands& ops, const std::vector<T>& table, bool wide) {
  std::vector<std::pair<unsigned, unsigned>> out;
  const unsigned per = wide ? 16 : 32;
  const unsigned pairs = unsigned(table.size() * table.size());
  for (unsigned start = 0; start < pairs; start += per) {
    auto first = [&](unsigned i) { return uint32_t(table[((start + i) % pairs) / table.size()]); };
    auto second = [&](unsigned i) { return uint32_t(table[((start + i) % pairs) % table.size()]); };
    if (wide) out.push_back({ops.add32(first), ops.add32(second)});
    else out.push_back({ops.add16([&](unsigned i) { return uint16_t(first(i)); }),
                        ops.add16([&](unsigned i) { return uint16_t(second(i)); })});
  }
  return out;
}

// SCHEDULE
// The cases are placed on a table of bundles, so that the loads of one case
// fill the wait of the one before. Flags are cleared before each op and read
// at its write point, so every flag word belongs to one op.
struct Slots {
  std::optional<Syl> slot[5];
  bool empty() const {
    for (const auto& s : slot)
      if (s) return false;
    return true;
  }
};

class Schedule {
 public:
  bool taken(unsigned slot, size_t bundle) const { return bundle < bundles_.size() && bundles_[bundle].slot[slot]; }
  size_t first_free(unsigned slot, size_t from) const {
    while (taken(slot, from)) ++from;
    return from;
  }
  void put(unsigned slot, size_t bundle, const Syl& syl) {
    if (bundle >= bundles_.size()) bundles_.resize(bundle + 1);
    bundles_[bundle].slot[slot] = syl;
  }
  void emit(Program& p) const {
    for (const Slots& s : bundles_) {
      Bundle b = p.bundle();
      if (s.empty()) b.s0(nop());
      if (s.slot[S0]) b.s0(*s.slot[S0]);
      if (s.slot[S1]) b.s1(*s.slot[S1]);
      if (s.slot[LS]) b.ls(*s.slot[LS]);
      if (s.slot[FMA]) b.fma(*s.slot[FMA]);
      if (s.slot[ALU]) b.alu(*s.slot[ALU]);
      b.end();
    }
  }
  size_t size() const { return bundles_.size(); }

 private:
  std::vector<Slots> bundles_;
};

void place_cases(Schedule& s, const std::vector<Case>& cases, size_t start) {
  size_t last_use[2] = {start, start};
  size_t flags_read = start;
  size_t last_unit = start;
  for (size_t k = 0; k < cases.size(); ++k) {
    const Case& c = cases[k];
    const unsigned set = unsigned(k % 2);
    const Regs regs{V{uint8_t(1 + 4 * set)}, V{uint8_t(2 + 4 * set)}, V{uint8_t(4 + 4 * set)},
                    P{uint8_t(4 + set)}, kScalarRead[set]};

    // loads and the predicate preset
    size_t ready = last_use[set] + 1;
    size_t op = flags_read + 3;
    for (auto [index, reg] : {std::pair{c.a, regs.a}, std::pair{c.b, regs.b}, std::pair{c.d, regs.d}}) {
      if (index < 0) continue;
      size_t t = s.first_free(LS, ready);
      s.put(LS, t, vld_ext(reg, kOperandBase, 64 * index));
      op = std::max(op, t + 5);
    }
    if (c.result == Result::predicate) {
      size_t t = s.first_free(ALU, std::max(ready, last_unit + 1));
      s.put(ALU, t, pfroms(regs.pd, kPresetWord));
      op = std::max(op, t + 2);
    }

    // rounding mode, cleared flags, the op
    const unsigned unit = c.fma_slot ? FMA : ALU;
    op = std::max(op, last_unit + 1);
    while (s.taken(S0, op - 2) || s.taken(S0, op - 1) || s.taken(S0, op) || s.taken(unit, op)) ++op;
    s.put(S0, c.mode_in_op_bundle ? op : op - 2, cfgi(0, 0, c.rmode));
    s.put(S0, op - 1, cfgi(0, 1, c.flags_before));
    Syl syl = c.make(regs);
    if (c.mask) syl.pred(kMaskPred[c.mask]);
    s.put(unit, op, syl);

    // result, then the flags
    size_t land = op + c.latency;
    s.put(S0, land, rdcfg(kFlagRead[set], 0, 1));
    size_t stored = land;
    if (c.result == Result::vector) {
      stored = s.first_free(LS, land);
      s.put(LS, stored, vst_ext(regs.d, kResultBase, int32_t(64 * k)));
    } else if (c.result == Result::predicate) {
      s.put(ALU, land, ptos(regs.scalar, regs.pd));
      stored = s.first_free(LS, land + 2);
      s.put(LS, stored, sw(regs.scalar, kResultBase, int32_t(64 * k)));
    } else if (c.result == Result::scalar) {
      stored = s.first_free(LS, land);
      s.put(LS, stored, sw(regs.scalar, kResultBase, int32_t(64 * k)));
    }
    size_t flag_store = s.first_free(LS, land + 1);
    s.put(LS, flag_store, sw(kFlagRead[set], kFlagBase, int32_t(4 * k)));
    last_use[set] = std::max(stored, flag_store);
    flags_read = land;
    last_unit = c.result == Result::predicate ? land : op;
  }
}

// SET-UP
void setup(Program& p) {
  p.bundle().s0(lui(kOperandBase, kOperands)).s1(lui(kResultBase, kResults)).end();
  p.bundle().s0(lui(kFlagBase, kFlagWords)).s1(lui(kPresetWord, kPresetValue)).end();
  for (unsigned k = 0; k < 4; ++k) p.s0(lui(kShiftAmount[k], kShiftValue[k])).end();
  p.bundle().s0(lui(kBroadcast, kBroadcastValue)).s1(lui(kCoefficient, 0x8000)).end();
  p.bundle().s0(addi(kScalarRead[0], r0, 0x55)).s1(addi(kScalarRead[1], r0, -0x56)).end();
  for (unsigned k = 0; k < 3; ++k) p.s0(lui(kPatternWord[k], kPattern[k])).end();
  for (unsigned k = 0; k < 3; ++k) p.alu(pfroms(kMaskPred[k + 1], kPatternWord[k])).end();
  p.alu(vsegclr()).end();
  pad(p, 2);
}

uint32_t enables_of(const Case& c) {
  uint32_t bits = c.mask ? kPattern[c.mask - 1] : 0xFFFFFFFF;
  return c.wide || (c.kind == Kind::cvt && c.cond != 3 && c.cond != 4) || c.kind == Kind::widen ? bits & 0xFFFF : bits;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

// Loads the operands, runs the cases to done in lock-step, then compares each
// stored result with the independent computation.
bool run_cases(Harness& h, const char* name, Operands& ops, const std::vector<Case>& cases,
               const std::function<void(Program&)>& tail, const std::function<bool()>& after) {
  for (size_t k = 0; k < ops.vectors.size(); ++k) {
    std::vector<uint32_t> words(16);
    for (unsigned w = 0; w < 16; ++w) words[w] = element(ops.vectors[k], w);
    if (!h.write_vm(kOperands + 64 * uint32_t(k), words)) return false;
  }

  Program p;
  setup(p);
  Schedule s;
  place_cases(s, cases, 2);
  s.emit(p);
  pad(p, 2);
  if (tail) tail(p);
  p.s0(done()).end();
  p.finish();
  if (p.words().size() > pds::kBankWords) return h.fail("program does not fit a bank");
  h.note(std::string(name) + ": " + std::to_string(cases.size()) + " cases, " + std::to_string(p.words().size()) + " words");
  if (!h.load_program(0, 0, p.words())) return false;
  if (!check_program(h, 100000)) return false;
  if (!h.write32(kRegIrqStatus, 0x1FF) || !h.write32(kRegIrqEnable, kIrqDone | kIrqFault)) return false;
  if (!h.start_kernel(0, 0)) return false;
  if (!h.wait_irq(400000)) return false;
  uint32_t status = 0;
  if (!h.read32(kRegIrqStatus, status)) return false;
  if (status & kIrqFault) return h.fail("kernel faulted, cause " + std::to_string(h.last_fault_cause));
  if (!h.finish_kernel()) return false;

  // INDEPENDENT CHECK
  // The plants edge-flags and edge-result change one expected flag word or
  // one expected result, to show that the check fails.
  bool plant = h.options().plant == "edge-flags";
  bool plant_result = h.options().plant == "edge-result";
  unsigned checked = 0, differ = 0, raised = 0;
  for (size_t k = 0; k < cases.size(); ++k) {
    const Case& c = cases[k];
    Lanes none{};
    const Lanes& a = c.a >= 0 ? ops.vectors[c.a] : none;
    const Lanes& b = c.b >= 0 ? ops.vectors[c.b] : none;
    const Lanes& d = c.d >= 0 ? ops.vectors[c.d] : none;
    Expected want;
    Case rounded = c;
    if (c.mode_in_op_bundle) rounded.rmode = k ? cases[k - 1].rmode : 0;
    if (!expect(rounded, a, b, d, enables_of(c), want)) continue;
    ++checked;
    if (want.flags) ++raised;
    want.flags |= c.flags_before;
    if (plant && want.flags) {
      want.flags ^= kNX;
      plant = false;
    }
    if (plant_result) {
      want.lanes[31] ^= 0x0100;
      want.word ^= 0x80000000u;
      plant_result = false;
    }
    uint32_t flags = 0;
    if (!h.read32(kVmBase + kFlagWords + 4 * uint32_t(k), flags)) return false;
    std::string problem;
    if (c.result == Result::vector) {
      for (unsigned w = 0; w < 16 && problem.empty(); ++w) {
        uint32_t seen = 0;
        if (!h.read32(kVmBase + kResults + 64 * uint32_t(k) + 4 * w, seen)) return false;
        uint32_t wanted = element(want.lanes, w);
        if (seen != wanted) {
          problem = "word " + std::to_string(w) + " " + hex(seen) + ", expected " + hex(wanted) + " (a " +
                    hex(element(a, w)) + " b " + hex(element(b, w)) + " vd " + hex(element(d, w)) + ")";
        }
      }
    } else {
      uint32_t seen = 0;
      if (!h.read32(kVmBase + kResults + 64 * uint32_t(k), seen)) return false;
      if (seen != want.word) problem = "word " + hex(seen) + ", expected " + hex(want.word);
    }
    if (c.check_flags && flags != want.flags) {
      if (!problem.empty()) problem += ", ";
      problem += "flags " + hex(flags) + ", expected " + hex(want.flags);
    }
    if (!problem.empty()) {
      if (differ++ < 20) std::printf("%s: case %zu %s, rounding mode %u: %s\n", name, k, c.name.c_str(), rounded.rmode, problem.c_str());
    }
  }
  std::printf("%s: %zu cases run in lock-step, %u checked independently (%u of them raise flags), %u differ\n", name,
              cases.size(), checked, raised, differ);
  if (after && !after()) return false;
  if (differ) return h.fail(std::to_string(differ) + " cases differ from the independent computation (the model agrees with the design)");
  return true;
}

// ALU CASES
std::vector<Case> alu_cases(Operands& ops, std::mt19937_64& rng, bool fp_compares) {
  std::vector<Case> cases;
  auto pairs16 = pair_vectors(ops, kEdge16, false);
  auto pairs32 = pair_vectors(ops, kEdge32, true);
  auto ints16 = pair_vectors(ops, kInt16, false);
  auto ints32 = pair_vectors(ops, kInt32, true);
  unsigned background = ops.add16([&](unsigned) { return uint16_t(rng()); });
  unsigned ramp = ops.add16([](unsigned i) { return uint16_t((31 - i) * 0x0101 + 0x40); });

  auto vec = [&](const std::string& name, Kind kind, unsigned latency, bool wide, int a, int b,
                 std::function<Syl(const Regs&)> make) {
    Case c;
    c.name = name;
    c.kind = kind;
    c.latency = latency;
    c.wide = wide;
    c.a = a;
    c.b = b;
    c.d = background;
    c.make = std::move(make);
    cases.push_back(c);
    return &cases.back();
  };

  if (fp_compares) {
    // FP COMPARE, MINIMUM, MAXIMUM, ABS, NEG
    for (bool wide : {false, true}) {
      const auto& sets = wide ? pairs32 : pairs16;
      const std::string w = wide ? ".s" : ".h";
      for (auto [a, b] : sets) {
        for (unsigned cond = 0; cond < 5; ++cond) {
          Case* c = vec("vfcmp" + w + " cond " + std::to_string(cond), Kind::fcmp, 3, wide, a, b,
                        [wide, cond](const Regs& r) { return wide ? vfcmp_s(r.pd, r.a, r.b, cond) : vfcmp_h(r.pd, r.a, r.b, cond); });
          c->cond = cond;
          c->result = Result::predicate;
          c->d = -1;
        }
        vec("vfmin" + w, Kind::fmin, 3, wide, a, b, [wide](const Regs& r) { return vfmin(r.d, r.a, r.b, wide); });
        vec("vfmax" + w, Kind::fmax, 3, wide, a, b, [wide](const Regs& r) { return vfmax(r.d, r.a, r.b, wide); });
      }
      auto [a, b] = sets.front();
      vec("vfabs" + w, Kind::fabs, 3, wide, b, -1, [wide](const Regs& r) { return vfabs(r.d, r.a, wide); });
      vec("vfneg" + w, Kind::fneg, 3, wide, b, -1, [wide](const Regs& r) { return vfneg(r.d, r.a, wide); });
    }

    // MASKED LANES
    // Edge operands under p1, p2 and p3 (no lane), so that flags of disabled
    // lanes must not reach the status.
    for (unsigned mask = 1; mask <= 3; ++mask) {
      for (bool wide : {false, true}) {
        const auto& sets = wide ? pairs32 : pairs16;
        const std::string w = wide ? ".s" : ".h";
        const std::string under = " under p" + std::to_string(mask);
        for (size_t k : {size_t(0), sets.size() - 1}) {
          auto [a, b] = sets[k];
          for (unsigned cond : {0u, 2u}) {
            Case* c = vec("vfcmp" + w + " cond " + std::to_string(cond) + under, Kind::fcmp, 3, wide, a, b,
                          [wide, cond](const Regs& r) { return wide ? vfcmp_s(r.pd, r.a, r.b, cond) : vfcmp_h(r.pd, r.a, r.b, cond); });
            c->cond = cond;
            c->result = Result::predicate;
            c->d = -1;
            c->mask = mask;
          }
          vec("vfmin" + w + under, Kind::fmin, 3, wide, a, b, [wide](const Regs& r) { return vfmin(r.d, r.a, r.b, wide); })->mask = mask;
          vec("vfmax" + w + under, Kind::fmax, 3, wide, a, b, [wide](const Regs& r) { return vfmax(r.d, r.a, r.b, wide); })->mask = mask;
        }
        auto [a, b] = (wide ? ints32 : ints16).front();
        Case* c = vec("vicmp" + w + " cond 2" + under, Kind::icmp, 3, wide, a, b,
                      [wide](const Regs& r) { return wide ? vicmp_s(r.pd, r.a, r.b, 2) : vicmp_h(r.pd, r.a, r.b, 2); });
        c->cond = 2;
        c->result = Result::predicate;
        c->d = -1;
        c->mask = mask;
        vec("vimax" + w + under, Kind::imax, 3, wide, a, b, [wide](const Regs& r) { return vimax(r.d, r.a, r.b, wide); })->mask = mask;
      }
    }
    return cases;
  }

  // INTEGER AND LOGIC
  for (bool wide : {false, true}) {
    const auto& sets = wide ? ints32 : ints16;
    const std::string w = wide ? ".s" : ".h";
    for (auto [a, b] : sets) {
      vec("vadd" + w, Kind::add, 2, wide, a, b, [wide](const Regs& r) { return vadd(r.d, r.a, r.b, wide); });
      vec("vsub" + w, Kind::sub, 2, wide, a, b, [wide](const Regs& r) { return vsub(r.d, r.a, r.b, wide); });
      vec("vimin" + w, Kind::imin, 3, wide, a, b, [wide](const Regs& r) { return vimin(r.d, r.a, r.b, wide); });
      vec("vimax" + w, Kind::imax, 3, wide, a, b, [wide](const Regs& r) { return vimax(r.d, r.a, r.b, wide); });
      for (unsigned cond = 0; cond < 4; ++cond) {
        Case* c = vec("vicmp" + w + " cond " + std::to_string(cond), Kind::icmp, 3, wide, a, b,
                      [wide, cond](const Regs& r) { return wide ? vicmp_s(r.pd, r.a, r.b, cond) : vicmp_h(r.pd, r.a, r.b, cond); });
        c->cond = cond;
        c->result = Result::predicate;
        c->d = -1;
      }
    }
    auto [a, b] = sets.front();
    vec("vand" + w, Kind::logic, 2, wide, a, b, [wide](const Regs& r) { return vand(r.d, r.a, r.b, wide); })->cond = 0;
    vec("vor" + w, Kind::logic, 2, wide, a, b, [wide](const Regs& r) { return vor(r.d, r.a, r.b, wide); })->cond = 1;
    vec("vxor" + w, Kind::logic, 2, wide, a, b, [wide](const Regs& r) { return vxor(r.d, r.a, r.b, wide); })->cond = 2;
    vec("vandn" + w, Kind::logic, 2, wide, a, b, [wide](const Regs& r) { return vandn(r.d, r.a, r.b, wide); })->cond = 3;
    vec("vmov" + w, Kind::move, 2, wide, a, -1, [wide](const Regs& r) { return vmov(r.d, r.a, wide); });
    vec("vbcast" + w, Kind::broadcast, 2, wide, -1, -1, [wide](const Regs& r) { return vbcast(r.d, kBroadcast, wide); });
    for (unsigned k = 0; k < 4; ++k) {
      R amount = kShiftAmount[k];
      Case* c = vec("vsll" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vsll(r.d, r.a, amount, wide); });
      c->amount = kShiftValue[k];
      c = vec("vsrl" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vsrl(r.d, r.a, amount, wide); });
      c->amount = kShiftValue[k];
      c->cond = 1;
      c = vec("vsra" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vsra(r.d, r.a, amount, wide); });
      c->amount = kShiftValue[k];
      c->cond = 2;
    }
    for (unsigned amount : {0u, 15u, 31u}) {
      Case* c = vec("vslli" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vslli(r.d, r.a, amount, wide); });
      c->amount = amount;
      c = vec("vsrli" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vsrli(r.d, r.a, amount, wide); });
      c->amount = amount;
      c->cond = 1;
      c = vec("vsrai" + w, Kind::shift, 2, wide, a, -1, [wide, amount](const Regs& r) { return vsrai(r.d, r.a, amount, wide); });
      c->amount = amount;
      c->cond = 2;
    }
    for (unsigned index : {0u, wide ? 15u : 31u}) {
      for (unsigned mask : {0u, 1u}) {
        Case* c = vec("vext" + w + " " + std::to_string(index), Kind::extract, 3, wide, a, -1,
                      [wide, index](const Regs& r) { return vext(r.scalar, r.a, index, wide); });
        c->result = Result::scalar;
        c->amount = index;
        c->d = -1;
        c->mask = mask;
      }
    }
  }

  // PREDICATE OPS
  {
    auto pred_case = [&](const std::string& name, Kind kind, unsigned op, unsigned mask, std::function<Syl(const Regs&)> make) {
      Case* c = vec(name, kind, 2, false, -1, -1, std::move(make));
      c->result = Result::predicate;
      c->d = -1;
      c->cond = op;
      c->mask = mask;
    };
    for (unsigned mask : {0u, 2u}) {
      pred_case("pand", Kind::pred_logic, 0, mask, [](const Regs& r) { return pand(r.pd, p1, p2); });
      pred_case("por", Kind::pred_logic, 1, mask, [](const Regs& r) { return por(r.pd, p1, p2); });
      pred_case("pxor", Kind::pred_logic, 2, mask, [](const Regs& r) { return pxor(r.pd, p1, p2); });
      pred_case("pandn", Kind::pred_logic, 3, mask, [](const Regs& r) { return pandn(r.pd, p1, p2); });
      pred_case("pfroms", Kind::pred_from_scalar, 0, mask, [](const Regs& r) { return pfroms(r.pd, kBroadcast); });
    }
    for (unsigned mask : {0u, 1u}) {
      Case* c = vec("ptos", Kind::pred_to_scalar, 2, false, -1, -1, [](const Regs& r) { return ptos(r.scalar, p1); });
      c->result = Result::scalar;
      c->d = -1;
      c->mask = mask;
    }
  }

  // CONVERSIONS
  unsigned half_edges = ops.add16([](unsigned i) { return i < 16 ? kEdge16[i] : kRound16[i - 16]; });
  unsigned half_round = ops.add16([](unsigned i) { return kRound16[i % kRound16.size()] ^ (i >= 24 ? 0x8000 : 0); });
  unsigned single_edges = ops.add32([](unsigned j) { return kEdge32[j % kEdge32.size()]; });
  unsigned single_round = ops.add32([](unsigned j) { return kRound32[j]; });
  unsigned single_round2 = ops.add32([](unsigned j) { return kRound32[8 + j] ^ (j & 1 ? 0x80000000u : 0); });
  unsigned int16_values = ops.add16([](unsigned i) { return i < 8 ? kInt16[i] : uint16_t(0x0801 + 0x1111 * i); });
  unsigned int32_values = ops.add32([](unsigned j) { return j < 8 ? kInt32[j] : 0x01000001u * j + 0x00FFFFFFu; });
  auto cvt = [&](unsigned sub, int a, unsigned rmode, unsigned mask) {
    Case* c = vec("vcvt " + std::to_string(sub), Kind::cvt, 4, false, a, -1,
                  [sub](const Regs& r) { return vcvt(r.d, r.a, sub); });
    c->cond = sub;
    c->rmode = rmode;
    c->mask = mask;
  };
  cvt(0, half_edges, 0, 0);
  cvt(1, half_edges, 0, 0);
  cvt(0, half_round, 0, 1);
  cvt(1, half_round, 0, 2);
  for (unsigned rmode : {0u, 1u, 2u, 3u, 4u, 7u}) {
    cvt(2, single_edges, rmode, 0);
    cvt(2, single_round, rmode, 0);
    cvt(2, single_round2, rmode, 0);
    cvt(3, half_edges, rmode, 0);
    cvt(3, half_round, rmode, 0);
    cvt(4, int16_values, rmode, 0);
    cvt(5, single_edges, rmode, 0);
    cvt(5, single_round, rmode, 0);
    cvt(5, single_round2, rmode, 0);
    cvt(6, int32_values, rmode, 0);
  }
  cvt(2, single_edges, 0, 1);
  cvt(3, half_edges, 0, 1);
  cvt(5, single_edges, 0, 2);
  cvt(3, half_edges, 0, 3);

  // SHUFFLES
  auto [pa, pb] = pairs16.front();
  auto shuffle = [&](const std::string& name, unsigned op, int b, uint32_t amount, unsigned mask,
                     std::function<Syl(const Regs&)> make) {
    Case* c = vec(name, Kind::shuffle, 3, false, pa, b, std::move(make));
    c->cond = op;
    c->amount = amount;
    c->mask = mask;
  };
  for (unsigned mask : {0u, 1u}) {
    shuffle("vperm", 0, ramp, 0, mask, [](const Regs& r) { return vperm(r.d, r.a, r.b); });
    shuffle("vperm", 0, pb, 0, mask, [](const Regs& r) { return vperm(r.d, r.a, r.b); });
    shuffle("vblane", 1, -1, 31, mask, [](const Regs& r) { return vblane(r.d, r.a, 31); });
    shuffle("vrot", 2, -1, 31, mask, [](const Regs& r) { return vrot(r.d, r.a, 31); });
    shuffle("vslide", 3, -1, 7, mask, [](const Regs& r) { return vslide(r.d, r.a, 7); });
    shuffle("vslide", 3, -1, 0, mask, [](const Regs& r) { return vslide(r.d, r.a, 0); });
    shuffle("vziplo", 4, pb, 0, mask, [](const Regs& r) { return vziplo(r.d, r.a, r.b); });
    shuffle("vziphi", 5, pb, 0, mask, [](const Regs& r) { return vziphi(r.d, r.a, r.b); });
    shuffle("vunzipe", 6, pb, 0, mask, [](const Regs& r) { return vunzipe(r.d, r.a, r.b); });
    shuffle("vunzipo", 7, pb, 0, mask, [](const Regs& r) { return vunzipo(r.d, r.a, r.b); });
  }

  // SEGMENTED REDUCTIONS
  // Segment ends in p2, whose last lane is no end, so each op leaves a carry
  // and the next one continues it. Types change only after a vsegclr.
  for (unsigned type = 0; type < 4; ++type) {
    int source = type == 0 ? int16_values : type == 1 ? int32_values : type == 2 ? half_round : single_round;
    for (unsigned rmode : {0u, 1u, 2u, 3u, 4u}) {
      if (type < 2 && rmode) continue;
      for (unsigned op = 0; op < 3; ++op) {
        Case* c = vec(std::string(op == 0 ? "vsegsum" : op == 1 ? "vsegmin" : "vsegmax") + " type " + std::to_string(type),
                      Kind::model_only, 16, false, source, -1, [op, type](const Regs& r) {
                        return op == 0 ? vsegsum(r.d, r.a, p2, type) : op == 1 ? vsegmin(r.d, r.a, p2, type) : vsegmax(r.d, r.a, p2, type);
                      });
        c->rmode = rmode;
      }
    }
    Case* c = vec("vsegclr", Kind::model_only, 2, false, -1, -1, [](const Regs&) { return vsegclr(); });
    c->result = Result::none;
    c->d = -1;
  }

  // One vector alone after a vsegclr, ends in p1, checked independently
  // where the order of the reduction cannot matter. The flags of these are
  // left to the model.
  for (unsigned type = 0; type < 4; ++type) {
    int source = type == 0 ? int16_values : type == 1 ? int32_values : type == 2 ? half_edges : single_edges;
    for (unsigned mask : {0u, 2u}) {
      for (unsigned op = type < 2 ? 0 : 1; op < 3; ++op) {
        Case* clear = vec("vsegclr", Kind::model_only, 2, false, -1, -1, [](const Regs&) { return vsegclr(); });
        clear->result = Result::none;
        clear->d = -1;
        Case* c = vec(std::string(op == 0 ? "vsegsum" : op == 1 ? "vsegmin" : "vsegmax") + " type " + std::to_string(type) + " alone",
                      Kind::segment, 16, type & 1, source, -1, [op, type](const Regs& r) {
                        return op == 0 ? vsegsum(r.d, r.a, p1, type) : op == 1 ? vsegmin(r.d, r.a, p1, type) : vsegmax(r.d, r.a, p1, type);
                      });
        c->cond = type;
        c->amount = op;
        c->mask = mask;
        c->check_flags = false;
      }
    }
  }
  Case* c = vec("vsegclr", Kind::model_only, 2, false, -1, -1, [](const Regs&) { return vsegclr(); });
  c->result = Result::none;
  c->d = -1;
  return cases;
}

// FMA CASES
std::vector<Case> fma_cases(Operands& ops, std::mt19937_64& rng) {
  std::vector<Case> cases;
  const FpOp kOps[7] = {FpOp::fma, FpOp::fms, FpOp::fnma, FpOp::fnms, FpOp::fmul, FpOp::fadd, FpOp::fsub};
  const char* const kNames[7] = {"fma", "fms", "fnma", "fnms", "fmul", "fadd", "fsub"};

  for (bool wide : {false, true}) {
    const std::string w = wide ? ".s" : ".h";
    std::vector<uint32_t> edges, rounding;
    if (wide) {
      edges.assign(kEdge32.begin(), kEdge32.end());
      rounding.assign(kRound32.begin(), kRound32.end());
    } else {
      edges.assign(kEdge16.begin(), kEdge16.end());
      rounding.assign(kRound16.begin(), kRound16.end());
    }
    edges.insert(edges.end(), rounding.begin(), rounding.end());
    auto lane_vector = [&](const std::function<uint32_t(unsigned)>& value) {
      return wide ? ops.add32(value) : ops.add16([&](unsigned i) { return uint16_t(value(i)); });
    };

    // Random triples of edge values, then triples with hand-made cases in the
    // first lanes: 0 * inf + qNaN, inf - inf, exact cancellation, overflow,
    // underflow and ties.
    struct Triple { unsigned a, b, c; };
    std::vector<Triple> edge_sets;
    for (unsigned k = 0; k < 3; ++k) {
      auto pick = [&](unsigned) { return edges[rng() % edges.size()]; };
      edge_sets.push_back({lane_vector(pick), lane_vector(pick), lane_vector(pick)});
    }
    const uint32_t one = wide ? 0x3F800000 : 0x3C00, inf = wide ? 0x7F800000 : 0x7C00, qnan = wide ? 0x7FC00000 : 0x7E00;
    const uint32_t max = wide ? 0x7F7FFFFF : 0x7BFF, min_normal = wide ? 0x00800000 : 0x0400, half = wide ? 0x3F000000 : 0x3800;
    const uint32_t three = wide ? 0x40400000 : 0x4200, onehalf = wide ? 0x3FC00000 : 0x3E00, two = wide ? 0x40000000 : 0x4000;
    const uint32_t half_ulp = wide ? 0x33800000 : 0x1000;    // half an ulp of 1
    const uint32_t sign = wide ? 0x80000000 : 0x8000;
    std::vector<std::array<uint32_t, 3>> special = {
        {0, inf, qnan},           {inf, 0, one},           {inf, one, inf},         {inf, one, inf | sign},
        {onehalf, two, three},    {onehalf, two, three | sign}, {one, 0, 0},        {one | sign, 0, 0},
        {0 | sign, one, 0},       {max, two, 0},           {max, max, max | sign},  {min_normal, half, 0},
        {min_normal, onehalf, 0}, {min_normal, half, min_normal | sign}, {one, half_ulp, one}, {one, half_ulp | sign, one}};
    unsigned hand_a = lane_vector([&](unsigned i) { return i < special.size() ? special[i][0] : rounding[rng() % rounding.size()]; });
    unsigned hand_b = lane_vector([&](unsigned i) { return i < special.size() ? special[i][1] : rounding[rng() % rounding.size()]; });
    unsigned hand_c = lane_vector([&](unsigned i) { return i < special.size() ? special[i][2] : rounding[rng() % rounding.size()]; });
    // random values of similar size, so that sums round
    auto near_one = [&](unsigned) {
      return wide ? uint32_t((rng() & 1) << 31 | (124 + rng() % 6) << 23 | (rng() & 0x7FFFFF))
                  : uint32_t((rng() & 1) << 15 | (13 + rng() % 5) << 10 | (rng() & 0x3FF));
    };
    unsigned near_a = lane_vector(near_one), near_b = lane_vector(near_one), near_c = lane_vector(near_one);

    for (unsigned o = 0; o < 7; ++o) {
      auto add_case = [&](unsigned a, unsigned b, unsigned c, unsigned rmode, unsigned mask, const std::string& what) {
        Case x;
        x.name = std::string(kNames[o]) + w + " " + what;
        x.kind = Kind::arith;
        x.latency = 6;
        x.fma_slot = true;
        x.wide = wide;
        x.fp_op = kOps[o];
        x.rmode = rmode;
        x.mask = mask;
        x.a = int(a);
        x.b = int(b);
        x.d = int(c);
        unsigned code = o;
        x.make = [code, wide](const Regs& r) {
          switch (code) {
            case 0: return wide ? fma_s(r.d, r.a, r.b) : fma_h(r.d, r.a, r.b);
            case 1: return wide ? fms_s(r.d, r.a, r.b) : fms_h(r.d, r.a, r.b);
            case 2: return wide ? fnma_s(r.d, r.a, r.b) : fnma_h(r.d, r.a, r.b);
            case 3: return wide ? fnms_s(r.d, r.a, r.b) : fnms_h(r.d, r.a, r.b);
            case 4: return wide ? fmul_s(r.d, r.a, r.b) : fmul_h(r.d, r.a, r.b);
            case 5: return wide ? fadd_s(r.d, r.a, r.b) : fadd_h(r.d, r.a, r.b);
            default: return wide ? fsub_s(r.d, r.a, r.b) : fsub_h(r.d, r.a, r.b);
          }
        };
        cases.push_back(x);
      };
      for (size_t k = 0; k < edge_sets.size(); ++k)
        add_case(edge_sets[k].a, edge_sets[k].b, edge_sets[k].c, 0, 0, "edge set " + std::to_string(k));
      for (unsigned rmode : {0u, 1u, 2u, 3u, 4u, 6u}) {
        add_case(hand_a, hand_b, hand_c, rmode, 0, "hand-made set");
        add_case(near_a, near_b, near_c, rmode, 0, "near one");
      }
      add_case(hand_a, hand_b, hand_c, 2, 1, "hand-made set under p1");
      add_case(near_a, near_b, near_c, 3, 3, "near one under p3, status 0x6 before");
      cases.back().flags_before = 0x6;
      add_case(hand_a, hand_b, hand_c, 0, 0, "hand-made set, status 0x6 before");
      cases.back().flags_before = 0x6;
      add_case(near_a, near_b, near_c, 3, 0, "near one, mode 3 written in the op's bundle after mode 0");
      cases.back().mode_in_op_bundle = true;
      add_case(edge_sets[0].a, edge_sets[0].b, edge_sets[0].c, 0, 3, "edge set 0 under p3");
    }
  }

  // fp16 to fp32
  unsigned halves = ops.add16([](unsigned i) { return i < 16 ? kEdge16[i] : kRound16[i - 16]; });
  for (unsigned high : {0u, 1u}) {
    for (unsigned mask : {0u, 2u}) {
      Case x;
      x.name = "fwiden " + std::to_string(high);
      x.kind = Kind::widen;
      x.latency = 6;
      x.fma_slot = true;
      x.cond = high;
      x.mask = mask;
      x.a = int(halves);
      x.d = int(halves);
      x.make = [high](const Regs& r) { return fwiden(r.d, r.a, high); };
      cases.push_back(x);
    }
  }
  return cases;
}

// INT16 ACCUMULATORS
// Products of the int16 extremes, a FIR pre-add of -32768 + -32768, and a
// run of 256 FIR steps that wraps the 40-bit accumulators, read out with
// shifts that round and saturate.
constexpr uint32_t kAccResults = 0x20000;
constexpr unsigned kFirSteps = 256;
constexpr unsigned kShifts[4] = {0, 1, 16, 31};

struct Accumulators {
  unsigned x = 0, y = 0;
};

void accumulator_tail(Program& p, const Accumulators& acc) {
  p.bundle().s0(lui(r20, kAccResults)).ls(vld_ext(v20, kOperandBase, 64 * acc.x)).end();
  p.ls(vld_ext(v21, kOperandBase, 64 * acc.y)).end();
  p.fma(accclr(0)).end();
  p.fma(accclr(1)).end();
  pad(p, 3);
  p.fma(imul(0, v20, v21)).end();
  p.fma(imac(0, v20, v21)).end();
  p.fma(imsu(0, v20, v20)).end();
  p.fma(imac(0, v21, v21)).end();
  p.fma(firseed(1, v20, kCoefficient)).end();
  Label& last = p.label();
  p.s0(loopi(0, kFirSteps, last)).end();
  p.bind(last);
  p.fma(fir(1, v20, v20, kCoefficient)).end();
  pad(p, 6);
  unsigned slot = 0;
  for (unsigned a = 0; a < 2; ++a) {
    for (unsigned shift : kShifts) {
      p.fma(accrd16(v22, a, shift)).end();
      pad(p, 5);
      p.ls(vst_ext(v22, r20, 64 * slot++)).end();
      for (unsigned half = 0; half < 2; ++half) {
        p.fma(accrd32(v23, a, half, shift)).end();
        pad(p, 5);
        p.ls(vst_ext(v23, r20, 64 * slot++)).end();
      }
    }
  }
}

int64_t wrap40(int64_t value) {
  value &= (int64_t(1) << 40) - 1;
  return value >= (int64_t(1) << 39) ? value - (int64_t(1) << 40) : value;
}

int64_t readout(int64_t acc, unsigned shift, int width) {
  int64_t rounded = shift ? (acc + (int64_t(1) << (shift - 1))) >> shift : acc;
  const int64_t low = -(int64_t(1) << (width - 1)), high = (int64_t(1) << (width - 1)) - 1;
  return std::min(high, std::max(low, rounded));
}

bool check_accumulators(Harness& h, const Operands& ops, const Accumulators& acc) {
  const Lanes& x = ops.vectors[acc.x];
  const Lanes& y = ops.vectors[acc.y];
  int64_t sums[2][32];
  for (unsigned i = 0; i < 32; ++i) {
    int64_t a = int16_t(x[i]), b = int16_t(y[i]);
    sums[0][i] = wrap40(a * b + a * b - a * a + b * b);
    int64_t fir_value = a * -32768;
    for (unsigned k = 0; k < kFirSteps; ++k) fir_value = wrap40(fir_value + (a + a) * -32768);
    sums[1][i] = fir_value;
  }
  unsigned slot = 0, differ = 0;
  for (unsigned a = 0; a < 2; ++a) {
    for (unsigned shift : kShifts) {
      for (unsigned part = 0; part < 3; ++part, ++slot) {
        for (unsigned w = 0; w < 16; ++w) {
          uint32_t seen = 0;
          if (!h.read32(kVmBase + kAccResults + 64 * slot + 4 * w, seen)) return false;
          uint32_t want = 0;
          if (part == 0) {
            want = uint32_t(uint16_t(readout(sums[a][2 * w], shift, 16))) |
                   uint32_t(uint16_t(readout(sums[a][2 * w + 1], shift, 16))) << 16;
          } else {
            want = uint32_t(readout(sums[a][w + 16 * (part - 1)], shift, 32));
          }
          if (seen != want && differ++ < 10) {
            std::printf("vector_fma_edges: acc%u %s shift %u word %u: %s, expected %s\n", a,
                        part == 0 ? "accrd16" : part == 1 ? "accrd32 half 0" : "accrd32 half 1", shift, w,
                        hex(seen).c_str(), hex(want).c_str());
          }
        }
      }
    }
  }
  std::printf("vector_fma_edges: %u accumulator readouts checked independently, %u words differ\n", slot, differ);
  if (differ) return h.fail("accumulator readouts differ from the independent computation");
  return true;
}

bool vector_alu_edges(Harness& h) {
  Operands ops;
  std::vector<Case> cases = alu_cases(ops, h.rng, false);
  return run_cases(h, "vector_alu_edges", ops, cases, nullptr, nullptr);
}

bool vector_fcmp_edges(Harness& h) {
  Operands ops;
  std::vector<Case> cases = alu_cases(ops, h.rng, true);
  return run_cases(h, "vector_fcmp_edges", ops, cases, nullptr, nullptr);
}

bool vector_fma_edges(Harness& h) {
  Operands ops;
  std::vector<Case> cases = fma_cases(ops, h.rng);
  Accumulators acc;
  acc.x = ops.add16([](unsigned i) { return kInt16[i % kInt16.size()]; });
  acc.y = ops.add16([](unsigned i) { return kInt16[(i / 8 + i) % kInt16.size()]; });
  return run_cases(h, "vector_fma_edges", ops, cases, [&](Program& p) { accumulator_tail(p, acc); },
                   [&] { return check_accumulators(h, ops, acc); });
}

RegisterTest register_alu("vector_alu_edges", vector_alu_edges);
RegisterTest register_fcmp("vector_fcmp_edges", vector_fcmp_edges);
RegisterTest register_fma("vector_fma_edges", vector_fma_edges);

}  // namespace

}  // namespace tb
