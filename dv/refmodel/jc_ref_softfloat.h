// IEEE 754 binary32 and binary64 arithmetic with RISC-V NaN rules
#pragma once

#include <cstdint>

namespace jc {
namespace softfloat {

enum Format : unsigned {
  kSingle = 0,
  kDouble = 1,
};

// Rounding modes as the rm field encodes them
enum Rounding : unsigned {
  kRoundNearestEven = 0,
  kRoundTowardZero = 1,
  kRoundDown = 2,
  kRoundUp = 3,
  kRoundNearestMaxMagnitude = 4,
};

// fflags bits
enum Flag : unsigned {
  kInexact = 1,
  kUnderflow = 2,
  kOverflow = 4,
  kDivideByZero = 8,
  kInvalid = 16,
};

// Integer sides of FCVT, as the rs2 field of FCVT encodes them
enum IntegerKind : unsigned {
  kWord = 0,
  kWordUnsigned = 1,
  kLong = 2,
  kLongUnsigned = 3,
};

// Operands and results are the raw bits of the format, without NaN boxing
uint64_t canonical_nan(Format format);
bool is_nan(Format format, uint64_t a);
bool is_signaling_nan(Format format, uint64_t a);

uint64_t add(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags);
uint64_t sub(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags);
uint64_t mul(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags);
uint64_t div(Format format, uint64_t a, uint64_t b, unsigned rm, unsigned& flags);
uint64_t sqrt(Format format, uint64_t a, unsigned rm, unsigned& flags);

// a * b + c with one rounding, the product and the addend negated on request
uint64_t fused_multiply_add(Format format, uint64_t a, uint64_t b, uint64_t c, bool negate_product,
                            bool negate_addend, unsigned rm, unsigned& flags);

uint64_t min(Format format, uint64_t a, uint64_t b, unsigned& flags);
uint64_t max(Format format, uint64_t a, uint64_t b, unsigned& flags);
bool equal(Format format, uint64_t a, uint64_t b, unsigned& flags);
bool less(Format format, uint64_t a, uint64_t b, unsigned& flags);
bool less_equal(Format format, uint64_t a, uint64_t b, unsigned& flags);
unsigned classify(Format format, uint64_t a);

// FCVT between formats, to an integer (sign-extended to 64 bits for W and WU) and from one
uint64_t convert(Format to, Format from, uint64_t a, unsigned rm, unsigned& flags);
uint64_t to_integer(Format format, uint64_t a, IntegerKind kind, unsigned rm, unsigned& flags);
uint64_t from_integer(Format format, uint64_t value, IntegerKind kind, unsigned rm, unsigned& flags);

}  // namespace softfloat
}  // namespace jc
