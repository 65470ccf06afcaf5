// IEEE 754 arithmetic for the reference model
#include "jc_ref_softfloat.h"

namespace jc {
namespace softfloat {

namespace {

using u128 = unsigned __int128;

struct Layout {
  int exponent_bits;
  int fraction_bits;
  int bias;
};

Layout layout(Format format) { return format == kSingle ? Layout{8, 23, 127} : Layout{11, 52, 1023}; }

enum Kind {
  kZero,
  kFinite,
  kInfinity,
  kNan,
};

// A finite value is significand * 2^exponent
struct Value {
  bool sign;
  Kind kind;
  int exponent;
  uint64_t significand;
};

Value unpack(Format format, uint64_t a) {
  const Layout l = layout(format);
  const int width = 1 + l.exponent_bits + l.fraction_bits;
  const int max_biased = (1 << l.exponent_bits) - 1;
  Value value;
  value.sign = ((a >> (width - 1)) & 1) != 0;
  const int biased = static_cast<int>((a >> l.fraction_bits) & static_cast<uint64_t>(max_biased));
  const uint64_t fraction = a & ((1ull << l.fraction_bits) - 1);
  value.exponent = 0;
  value.significand = 0;
  if (biased == max_biased) {
    value.kind = fraction != 0 ? kNan : kInfinity;
  } else if (biased == 0) {
    value.kind = fraction != 0 ? kFinite : kZero;
    value.exponent = 1 - l.bias - l.fraction_bits;
    value.significand = fraction;
  } else {
    value.kind = kFinite;
    value.exponent = biased - l.bias - l.fraction_bits;
    value.significand = fraction | (1ull << l.fraction_bits);
  }
  return value;
}

uint64_t pack(Format format, bool sign, uint64_t biased, uint64_t fraction) {
  const Layout l = layout(format);
  const int width = 1 + l.exponent_bits + l.fraction_bits;
  return (static_cast<uint64_t>(sign) << (width - 1)) | (biased << l.fraction_bits) | fraction;
}

uint64_t zero(Format format, bool sign) { return pack(format, sign, 0, 0); }

uint64_t infinity(Format format, bool sign) {
  return pack(format, sign, (1u << layout(format).exponent_bits) - 1, 0);
}

uint64_t largest(Format format, bool sign) {
  const Layout l = layout(format);
  return pack(format, sign, (1u << l.exponent_bits) - 2, (1ull << l.fraction_bits) - 1);
}

uint64_t with_sign(Format format, uint64_t a, bool sign) {
  const int width = format == kSingle ? 32 : 64;
  const uint64_t bit = 1ull << (width - 1);
  return sign ? (a | bit) : (a & ~bit);
}

int top_bit(u128 x) {
  int position = -1;
  while (x != 0) {
    x >>= 1;
    position++;
  }
  return position;
}

// Whether the kept part rounds away from zero
bool round_up(unsigned rm, bool sign, u128 kept, bool round, bool rest) {
  switch (rm) {
    case kRoundNearestEven:
      return round && (rest || (kept & 1) != 0);
    case kRoundDown:
      return sign && (round || rest);
    case kRoundUp:
      return !sign && (round || rest);
    case kRoundNearestMaxMagnitude:
      return round;
    default:
      return false;
  }
}

// Drop shift low bits of significand, returning what is kept and the round and sticky bits
u128 drop_bits(u128 significand, int shift, bool sticky, bool& round, bool& rest) {
  const int top = top_bit(significand);
  if (shift <= 0) {
    round = false;
    rest = sticky;
    return significand << -shift;
  }
  if (shift > top + 1) {
    round = false;
    rest = sticky || significand != 0;
    return 0;
  }
  round = ((significand >> (shift - 1)) & 1) != 0;
  rest = sticky || (significand & ((static_cast<u128>(1) << (shift - 1)) - 1)) != 0;
  return shift >= 128 ? 0 : significand >> shift;
}

// Round (significand + sticky) * 2^exponent to the format; sticky stands for a nonzero fraction below bit 0
uint64_t round_pack(Format format, bool sign, int exponent, u128 significand, bool sticky, unsigned rm,
                    unsigned& flags) {
  const Layout l = layout(format);
  if (significand == 0) return zero(format, sign);
  const int precision = l.fraction_bits + 1;
  const int top = top_bit(significand);
  const int unbounded = exponent + top;
  const int minimum = 1 - l.bias;

  // Tininess is judged after rounding to the precision with an unbounded exponent
  bool tiny = false;
  if (unbounded < minimum) {
    bool round = false;
    bool rest = false;
    const u128 kept = drop_bits(significand, top - (precision - 1), sticky, round, rest);
    const bool carry = round_up(rm, sign, kept, round, rest) && ((kept + 1) >> precision) != 0;
    tiny = unbounded + (carry ? 1 : 0) < minimum;
  }

  // Round at the format's last bit, which subnormals hold fixed
  const int lsb = unbounded - l.fraction_bits > minimum - l.fraction_bits ? unbounded - l.fraction_bits
                                                                          : minimum - l.fraction_bits;
  bool round = false;
  bool rest = false;
  u128 kept = drop_bits(significand, lsb - exponent, sticky, round, rest);
  const bool inexact = round || rest;
  if (round_up(rm, sign, kept, round, rest)) kept++;

  int biased = 0;
  if ((kept >> l.fraction_bits) != 0) {
    biased = lsb + l.fraction_bits + l.bias;
    if ((kept >> precision) != 0) {
      kept >>= 1;
      biased++;
    }
  }
  if (biased >= (1 << l.exponent_bits) - 1) {
    flags |= kOverflow | kInexact;
    const bool to_infinity = rm == kRoundNearestEven || rm == kRoundNearestMaxMagnitude ||
                             (rm == kRoundDown && sign) || (rm == kRoundUp && !sign);
    return to_infinity ? infinity(format, sign) : largest(format, sign);
  }
  if (inexact) {
    flags |= kInexact;
    if (tiny) flags |= kUnderflow;
  }
  return pack(format, sign, static_cast<uint64_t>(biased),
              static_cast<uint64_t>(kept) & ((1ull << l.fraction_bits) - 1));
}

// Sum of two finite nonzero values, exact up to a sticky bit below the rounding point
uint64_t add_finite(Format format, bool sign_a, int exponent_a, u128 significand_a, bool sign_b, int exponent_b,
                    u128 significand_b, unsigned rm, unsigned& flags) {
  constexpr int kTop = 125;
  const int shift_a = kTop - top_bit(significand_a);
  const int shift_b = kTop - top_bit(significand_b);
  significand_a <<= shift_a;
  exponent_a -= shift_a;
  significand_b <<= shift_b;
  exponent_b -= shift_b;
  if (exponent_b > exponent_a || (exponent_b == exponent_a && significand_b > significand_a)) {
    const bool sign = sign_a;
    sign_a = sign_b;
    sign_b = sign;
    const int exponent = exponent_a;
    exponent_a = exponent_b;
    exponent_b = exponent;
    const u128 significand = significand_a;
    significand_a = significand_b;
    significand_b = significand;
  }

  // Align the smaller, keeping any lost bit in bit 0
  const int distance = exponent_a - exponent_b;
  u128 aligned;
  if (distance >= 128) {
    aligned = 1;
  } else if (distance == 0) {
    aligned = significand_b;
  } else {
    const bool lost = (significand_b & ((static_cast<u128>(1) << distance) - 1)) != 0;
    aligned = (significand_b >> distance) | (lost ? 1 : 0);
  }
  const u128 sum = sign_a == sign_b ? significand_a + aligned : significand_a - aligned;
  if (sum == 0) return zero(format, rm == kRoundDown);
  return round_pack(format, sign_a, exponent_a, sum, false, rm, flags);
}

uint64_t nan_result(Format format, bool signaling, unsigned& flags) {
  if (signaling) flags |= kInvalid;
  return canonical_nan(format);
}

uint64_t add_signed(Format format, uint64_t a, uint64_t b, bool negate_b, unsigned rm, unsigned& flags) {
  const Value x = unpack(format, a);
  Value y = unpack(format, b);
  if (negate_b) y.sign = !y.sign;
  if (x.kind == kNan || y.kind == kNan) {
    return nan_result(format, is_signaling_nan(format, a) || is_signaling_nan(format, b), flags);
  }
  if (x.kind == kInfinity && y.kind == kInfinity && x.sign != y.sign) return nan_result(format, true, flags);
  if (x.kind == kInfinity) return infinity(format, x.sign);
  if (y.kind == kInfinity) return infinity(format, y.sign);
  if (x.kind == kZero && y.kind == kZero) return zero(format, x.sign == y.sign ? x.sign : rm == kRoundDown);
  if (x.kind == kZero) return with_sign(format, b, y.sign);
  if (y.kind == kZero) return a;
  return add_finite(format, x.sign, x.exponent, x.significand, y.sign, y.exponent, y.significand, rm, flags);
}

// Integer square root with its remainder
u128 square_root(u128 radicand, u128& remainder) {
  u128 result = 0;
  u128 bit = static_cast<u128>(1) << 126;
  while (bit > radicand) bit >>= 2;
  while (bit != 0) {
    if (radicand >= result + bit) {
      radicand -= result + bit;
      result = (result >> 1) + bit;
    } else {
      result >>= 1;
    }
    bit >>= 2;
  }
  remainder = radicand;
  return result;
}

// Ordering keys: the first puts -0 below +0, the second makes them equal
int64_t total_key(Format format, uint64_t a) {
  const int width = format == kSingle ? 32 : 64;
  const bool sign = ((a >> (width - 1)) & 1) != 0;
  const int64_t magnitude = static_cast<int64_t>(a & ((1ull << (width - 1)) - 1));
  return sign ? -magnitude - 1 : magnitude;
}

int64_t value_key(Format format, uint64_t a) {
  const int64_t key = total_key(format, a);
  return key == -1 ? 0 : key;
}

}  // namespace

uint64_t canonical_nan(Format format) { return format == kSingle ? 0x7fc00000ull : 0x7ff8000000000000ull; }

bool is_nan(Format format, uint64_t a) { return unpack(format, a).kind == kNan; }

bool is_signaling_nan(Format format, uint64_t a) {
  const int quiet_bit = layout(format).fraction_bits - 1;
  return is_nan(format, a) && ((a >> quiet_bit) & 1) == 0;
}

uint64_t add(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags) {
  return add_signed(format, a, b, false, rm, flags);
}

uint64_t sub(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags) {
  return add_signed(format, a, b, true, rm, flags);
}

uint64_t mul(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags) {
  const Value x = unpack(format, a);
  const Value y = unpack(format, b);
  const bool sign = x.sign != y.sign;
  if (x.kind == kNan || y.kind == kNan) {
    return nan_result(format, is_signaling_nan(format, a) || is_signaling_nan(format, b), flags);
  }
  if ((x.kind == kInfinity && y.kind == kZero) || (x.kind == kZero && y.kind == kInfinity)) {
    return nan_result(format, true, flags);
  }
  if (x.kind == kInfinity || y.kind == kInfinity) return infinity(format, sign);
  if (x.kind == kZero || y.kind == kZero) return zero(format, sign);
  const u128 product = static_cast<u128>(x.significand) * y.significand;
  return round_pack(format, sign, x.exponent + y.exponent, product, false, rm, flags);
}

uint64_t div(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags) {
  const Value x = unpack(format, a);
  const Value y = unpack(format, b);
  const bool sign = x.sign != y.sign;
  if (x.kind == kNan || y.kind == kNan) {
    return nan_result(format, is_signaling_nan(format, a) || is_signaling_nan(format, b), flags);
  }
  if ((x.kind == kInfinity && y.kind == kInfinity) || (x.kind == kZero && y.kind == kZero)) {
    return nan_result(format, true, flags);
  }
  if (x.kind == kInfinity) return infinity(format, sign);
  if (y.kind == kInfinity) return zero(format, sign);
  if (y.kind == kZero) {
    flags |= kDivideByZero;
    return infinity(format, sign);
  }
  if (x.kind == kZero) return zero(format, sign);

  // Long division with the dividend at the top of 128 bits leaves at least 74 quotient bits
  const int shift = 127 - top_bit(x.significand);
  const u128 dividend = static_cast<u128>(x.significand) << shift;
  const u128 quotient = dividend / y.significand;
  const bool remainder = dividend % y.significand != 0;
  return round_pack(format, sign, x.exponent - shift - y.exponent, quotient, remainder, rm, flags);
}

uint64_t sqrt(Format format, uint64_t a, unsigned rm, unsigned& flags) {
  const Value x = unpack(format, a);
  if (x.kind == kNan) return nan_result(format, is_signaling_nan(format, a), flags);
  if (x.kind == kZero) return a;
  if (x.sign) return nan_result(format, true, flags);
  if (x.kind == kInfinity) return a;

  // Make the exponent even, then widen the radicand so the root has at least 62 bits
  u128 radicand = x.significand;
  int exponent = x.exponent;
  if ((exponent & 1) != 0) {
    radicand <<= 1;
    exponent -= 1;
  }
  const int widen = (124 - top_bit(radicand)) / 2;
  radicand <<= 2 * widen;
  exponent -= 2 * widen;
  u128 remainder = 0;
  const u128 root = square_root(radicand, remainder);
  return round_pack(format, false, exponent / 2, root, remainder != 0, rm, flags);
}

uint64_t fused_multiply_add(Format format, uint64_t a, uint64_t b, uint64_t c, bool negate_product,
                            bool negate_addend, unsigned rm, unsigned& flags) {
  const Value x = unpack(format, a);
  const Value y = unpack(format, b);
  Value z = unpack(format, c);
  const bool product_sign = (x.sign != y.sign) != negate_product;
  if (negate_addend) z.sign = !z.sign;
  const bool infinity_times_zero =
      (x.kind == kInfinity && y.kind == kZero) || (x.kind == kZero && y.kind == kInfinity);

  // Infinity times zero is invalid even with a quiet NaN addend
  if (x.kind == kNan || y.kind == kNan || z.kind == kNan) {
    const bool signaling =
        is_signaling_nan(format, a) || is_signaling_nan(format, b) || is_signaling_nan(format, c);
    return nan_result(format, signaling || infinity_times_zero, flags);
  }
  if (infinity_times_zero) return nan_result(format, true, flags);
  if (x.kind == kInfinity || y.kind == kInfinity) {
    if (z.kind == kInfinity && z.sign != product_sign) return nan_result(format, true, flags);
    return infinity(format, product_sign);
  }
  if (z.kind == kInfinity) return infinity(format, z.sign);
  if (x.kind == kZero || y.kind == kZero) {
    if (z.kind == kZero) return zero(format, z.sign == product_sign ? z.sign : rm == kRoundDown);
    return with_sign(format, c, z.sign);
  }
  const u128 product = static_cast<u128>(x.significand) * y.significand;
  const int product_exponent = x.exponent + y.exponent;
  if (z.kind == kZero) return round_pack(format, product_sign, product_exponent, product, false, rm, flags);
  return add_finite(format, product_sign, product_exponent, product, z.sign, z.exponent, z.significand, rm, flags);
}

uint64_t min(Format format, uint64_t a, uint64_t b, unsigned& flags) {
  if (is_signaling_nan(format, a) || is_signaling_nan(format, b)) flags |= kInvalid;
  const bool nan_a = is_nan(format, a);
  const bool nan_b = is_nan(format, b);
  if (nan_a && nan_b) return canonical_nan(format);
  if (nan_a) return b;
  if (nan_b) return a;
  return total_key(format, a) <= total_key(format, b) ? a : b;
}

uint64_t max(Format format, uint64_t a, uint64_t b, unsigned& flags) {
  if (is_signaling_nan(format, a) || is_signaling_nan(format, b)) flags |= kInvalid;
  const bool nan_a = is_nan(format, a);
  const bool nan_b = is_nan(format, b);
  if (nan_a && nan_b) return canonical_nan(format);
  if (nan_a) return b;
  if (nan_b) return a;
  return total_key(format, a) >= total_key(format, b) ? a : b;
}

bool equal(Format format, uint64_t a, uint64_t b, unsigned& flags) {
  if (is_nan(format, a) || is_nan(format, b)) {
    if (is_signaling_nan(format, a) || is_signaling_nan(format, b)) flags |= kInvalid;
    return false;
  }
  return value_key(format, a) == value_key(format, b);
}

bool less(Format format, uint64_t a, uint64_t b, unsigned& flags) {
  if (is_nan(format, a) || is_nan(format, b)) {
    flags |= kInvalid;
    return false;
  }
  return value_key(format, a) < value_key(format, b);
}

bool less_equal(Format format, uint64_t a, uint64_t b, unsigned& flags) {
  if (is_nan(format, a) || is_nan(format, b)) {
    flags |= kInvalid;
    return false;
  }
  return value_key(format, a) <= value_key(format, b);
}

unsigned classify(Format format, uint64_t a) {
  const Value x = unpack(format, a);
  const Layout l = layout(format);
  switch (x.kind) {
    case kNan:
      return is_signaling_nan(format, a) ? 1u << 8 : 1u << 9;
    case kInfinity:
      return x.sign ? 1u << 0 : 1u << 7;
    case kZero:
      return x.sign ? 1u << 3 : 1u << 4;
    default:
      break;
  }
  const bool subnormal = (x.significand >> l.fraction_bits) == 0;
  if (x.sign) return subnormal ? 1u << 2 : 1u << 1;
  return subnormal ? 1u << 5 : 1u << 6;
}

uint64_t convert(Format to, Format from, uint64_t a, unsigned rm, unsigned& flags) {
  const Value x = unpack(from, a);
  switch (x.kind) {
    case kNan:
      return nan_result(to, is_signaling_nan(from, a), flags);
    case kInfinity:
      return infinity(to, x.sign);
    case kZero:
      return zero(to, x.sign);
    default:
      return round_pack(to, x.sign, x.exponent, x.significand, false, rm, flags);
  }
}

uint64_t to_integer(Format format, uint64_t a, IntegerKind kind, unsigned rm, unsigned& flags) {
  const bool is_signed = kind == kWord || kind == kLong;
  const int bits = kind == kWord || kind == kWordUnsigned ? 32 : 64;
  const u128 maximum = is_signed ? (static_cast<u128>(1) << (bits - 1)) - 1 : (static_cast<u128>(1) << bits) - 1;
  const u128 lowest_magnitude = is_signed ? static_cast<u128>(1) << (bits - 1) : 0;
  auto finish = [bits](u128 value, bool negative) {
    uint64_t result = static_cast<uint64_t>(negative ? -value : value);
    if (bits == 32) result = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(result)));
    return result;
  };
  const Value x = unpack(format, a);

  // NaN and values above the range give the largest integer, values below it the smallest
  if (x.kind == kNan) {
    flags |= kInvalid;
    return finish(maximum, false);
  }
  if (x.kind == kInfinity) {
    flags |= kInvalid;
    return x.sign ? finish(lowest_magnitude, true) : finish(maximum, false);
  }
  if (x.kind == kZero) return 0;

  bool round = false;
  bool rest = false;
  bool too_large = false;
  u128 magnitude = 0;
  if (x.exponent >= 0) {
    if (x.exponent > 64) {
      too_large = true;
    } else {
      magnitude = static_cast<u128>(x.significand) << x.exponent;
    }
  } else {
    magnitude = drop_bits(x.significand, -x.exponent, false, round, rest);
    if (round_up(rm, x.sign, magnitude, round, rest)) magnitude++;
  }
  const bool in_range = !too_large && (x.sign ? magnitude <= lowest_magnitude : magnitude <= maximum);
  if (!in_range) {
    flags |= kInvalid;
    return x.sign ? finish(lowest_magnitude, true) : finish(maximum, false);
  }
  if (round || rest) flags |= kInexact;
  return finish(magnitude, x.sign);
}

uint64_t from_integer(Format format, uint64_t value, IntegerKind kind, unsigned rm, unsigned& flags) {
  bool negative = false;
  uint64_t magnitude = 0;
  switch (kind) {
    case kWord: {
      const int64_t word = static_cast<int32_t>(value);
      negative = word < 0;
      magnitude = negative ? static_cast<uint64_t>(-word) : static_cast<uint64_t>(word);
      break;
    }
    case kWordUnsigned:
      magnitude = value & 0xffffffffull;
      break;
    case kLong:
      negative = static_cast<int64_t>(value) < 0;
      magnitude = negative ? ~value + 1 : value;
      break;
    default:
      magnitude = value;
      break;
  }
  if (magnitude == 0) return zero(format, false);
  return round_pack(format, negative, 0, magnitude, false, rm, flags);
}

}  // namespace softfloat
}  // namespace jc
