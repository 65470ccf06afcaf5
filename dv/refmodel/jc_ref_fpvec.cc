// Reference model FP arithmetic on test vectors
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <iostream>
#include <sstream>
#include <string>

#include "jc_ref_softfloat.h"

namespace sf = jc::softfloat;

namespace {

// Apply one operation; returns false for an unknown name
bool evaluate(const std::string& op, sf::Format format, unsigned rm, uint64_t a, uint64_t b, uint64_t c,
              uint64_t& result, unsigned& flags) {
  flags = 0;
  const sf::Format other = format == sf::kSingle ? sf::kDouble : sf::kSingle;
  if (op == "add") {
    result = sf::add(format, a, b, rm, flags);
  } else if (op == "sub") {
    result = sf::sub(format, a, b, rm, flags);
  } else if (op == "mul") {
    result = sf::mul(format, a, b, rm, flags);
  } else if (op == "div") {
    result = sf::div(format, a, b, rm, flags);
  } else if (op == "sqrt") {
    result = sf::sqrt(format, a, rm, flags);
  } else if (op == "fmadd") {
    result = sf::fused_multiply_add(format, a, b, c, false, false, rm, flags);
  } else if (op == "fmsub") {
    result = sf::fused_multiply_add(format, a, b, c, false, true, rm, flags);
  } else if (op == "fnmsub") {
    result = sf::fused_multiply_add(format, a, b, c, true, false, rm, flags);
  } else if (op == "fnmadd") {
    result = sf::fused_multiply_add(format, a, b, c, true, true, rm, flags);
  } else if (op == "min") {
    result = sf::min(format, a, b, flags);
  } else if (op == "max") {
    result = sf::max(format, a, b, flags);
  } else if (op == "eq") {
    result = sf::equal(format, a, b, flags);
  } else if (op == "lt") {
    result = sf::less(format, a, b, flags);
  } else if (op == "le") {
    result = sf::less_equal(format, a, b, flags);
  } else if (op == "class") {
    result = sf::classify(format, a);
  } else if (op == "cvt_f_f") {
    // The format names the result, as in FCVT.S.D
    result = sf::convert(format, other, a, rm, flags);
  } else if (op.compare(0, 7, "cvt_to_") == 0 || op.compare(0, 9, "cvt_from_") == 0) {
    const bool to = op[4] == 't';
    const std::string name = op.substr(to ? 7 : 9);
    sf::IntegerKind kind;
    if (name == "w") {
      kind = sf::kWord;
    } else if (name == "wu") {
      kind = sf::kWordUnsigned;
    } else if (name == "l") {
      kind = sf::kLong;
    } else if (name == "lu") {
      kind = sf::kLongUnsigned;
    } else {
      return false;
    }
    result = to ? sf::to_integer(format, a, kind, rm, flags) : sf::from_integer(format, a, kind, rm, flags);
  } else {
    return false;
  }
  return true;
}

}  // namespace

// Each input line is "op format rm a b c" with hex operands; each output line is "result flags"
int main() {
  std::ios::sync_with_stdio(false);
  std::string line;
  unsigned long number = 0;
  while (std::getline(std::cin, line)) {
    number++;
    std::istringstream fields(line);
    std::string op;
    std::string format_name;
    unsigned rm = 0;
    uint64_t a = 0;
    uint64_t b = 0;
    uint64_t c = 0;
    if (!(fields >> op >> format_name >> rm >> std::hex >> a >> b >> c) ||
        (format_name != "s" && format_name != "d")) {
      std::fprintf(stderr, "jc_ref_fpvec: line %lu: cannot read '%s'\n", number, line.c_str());
      return 2;
    }
    uint64_t result = 0;
    unsigned flags = 0;
    if (!evaluate(op, format_name == "s" ? sf::kSingle : sf::kDouble, rm, a, b, c, result, flags)) {
      std::fprintf(stderr, "jc_ref_fpvec: line %lu: unknown operation %s\n", number, op.c_str());
      return 2;
    }
    std::printf("%" PRIx64 " %x\n", result, flags);
  }
  return 0;
}
