#include "fp.h"

namespace mk {
namespace {

using u128 = unsigned __int128;

struct Format {
  int mantissa_bits;
  int exponent_bits;

  int bias() const { return (1 << (exponent_bits - 1)) - 1; }
  int max_field() const { return (1 << exponent_bits) - 1; }
  int min_lsb() const { return 1 - bias() - mantissa_bits; }
  uint32_t sign_bit() const { return 1u << (mantissa_bits + exponent_bits); }
};

constexpr Format kF32{23, 8};
constexpr Format kF16{10, 5};
constexpr Format kBf16{7, 8};

struct Unpacked {
  bool sign = false;
  bool zero = false;
  bool inf = false;
  bool nan = false;
  uint64_t mantissa = 0;
  int exponent = 0;
};

int msb_index(u128 value) {
  const uint64_t high = static_cast<uint64_t>(value >> 64);
  if (high != 0) return 64 + 63 - __builtin_clzll(high);
  return 63 - __builtin_clzll(static_cast<uint64_t>(value));
}

Unpacked unpack(uint32_t bits, const Format& format) {
  Unpacked u;
  const int width = format.mantissa_bits + format.exponent_bits;
  u.sign = (bits >> width) & 1;
  const uint32_t field = (bits >> format.mantissa_bits) & format.max_field();
  const uint32_t fraction = bits & ((1u << format.mantissa_bits) - 1);
  if (field == static_cast<uint32_t>(format.max_field())) {
    u.inf = fraction == 0;
    u.nan = fraction != 0;
    return u;
  }
  if (field == 0) {
    u.zero = fraction == 0;
    u.mantissa = fraction;
    u.exponent = format.min_lsb();
  } else {
    u.mantissa = fraction | (1u << format.mantissa_bits);
    u.exponent = static_cast<int>(field) + format.min_lsb() - 1;
  }
  return u;
}

// value is magnitude x 2^exponent; bit 0 of magnitude may carry the sticky
// bit of discarded lower bits, so it must sit at least two bits below the
// rounding position
uint32_t round_pack(bool sign, u128 magnitude, int exponent, const Format& format) {
  const uint32_t sign_bits = sign ? format.sign_bit() : 0;
  if (magnitude == 0) return sign_bits;

  const int msb = msb_index(magnitude);
  int lsb = exponent + msb - format.mantissa_bits;
  if (lsb < format.min_lsb()) lsb = format.min_lsb();
  const int shift = lsb - exponent;

  u128 significand;
  if (shift <= 0) {
    significand = magnitude << (-shift);
  } else if (shift >= 127) {
    significand = 0;
  } else {
    significand = magnitude >> shift;
    const u128 remainder = magnitude & ((static_cast<u128>(1) << shift) - 1);
    const u128 half = static_cast<u128>(1) << (shift - 1);
    if (remainder > half || (remainder == half && (significand & 1))) significand++;
  }

  if (significand >> (format.mantissa_bits + 1)) {
    significand >>= 1;
    lsb++;
  }

  const uint32_t mantissa_mask = (1u << format.mantissa_bits) - 1;
  if (significand >> format.mantissa_bits) {
    const int field = lsb - format.min_lsb() + 1;
    if (field >= format.max_field())
      return sign_bits | (static_cast<uint32_t>(format.max_field()) << format.mantissa_bits);
    return sign_bits | (static_cast<uint32_t>(field) << format.mantissa_bits) |
           (static_cast<uint32_t>(significand) & mantissa_mask);
  }
  return sign_bits | static_cast<uint32_t>(significand);
}

uint32_t f32_infinity(bool sign) { return (sign ? 0x80000000u : 0) | 0x7F800000u; }

uint32_t f32_zero(bool sign) { return sign ? 0x80000000u : 0; }

// place the leading one at bit 105, leaving room below for alignment
void normalize(u128& magnitude, int& exponent) {
  const int shift = 105 - msb_index(magnitude);
  magnitude <<= shift;
  exponent -= shift;
}

}  // namespace

bool f32_is_nan(uint32_t value) { return (value & 0x7F800000u) == 0x7F800000u && (value & 0x7FFFFFu); }

uint32_t f32_fma(uint32_t a, uint32_t b, uint32_t c) {
  const Unpacked x = unpack(a, kF32);
  const Unpacked y = unpack(b, kF32);
  const Unpacked z = unpack(c, kF32);
  if (x.nan || y.nan || z.nan) return kF32CanonicalNan;

  const bool product_sign = x.sign != y.sign;
  if (x.inf || y.inf) {
    if (x.zero || y.zero) return kF32CanonicalNan;
    if (z.inf && z.sign != product_sign) return kF32CanonicalNan;
    return f32_infinity(product_sign);
  }
  if (z.inf) return c;
  if (x.zero || y.zero) {
    if (z.zero) return f32_zero(product_sign && z.sign);
    return c;
  }

  u128 product = static_cast<u128>(x.mantissa * y.mantissa);
  int product_exponent = x.exponent + y.exponent;
  normalize(product, product_exponent);
  if (z.zero) return round_pack(product_sign, product, product_exponent, kF32);

  u128 addend = z.mantissa;
  int addend_exponent = z.exponent;
  normalize(addend, addend_exponent);

  u128 large = product;
  u128 small = addend;
  bool large_sign = product_sign;
  bool small_sign = z.sign;
  int exponent = product_exponent;
  int distance = product_exponent - addend_exponent;
  if (distance < 0) {
    large = addend;
    small = product;
    large_sign = z.sign;
    small_sign = product_sign;
    exponent = addend_exponent;
    distance = -distance;
  }

  // bits shifted out of the smaller operand collapse into a sticky bit
  if (distance >= 127) {
    small = 1;
  } else if (distance > 0) {
    const bool sticky = (small & ((static_cast<u128>(1) << distance) - 1)) != 0;
    small = (small >> distance) | (sticky ? 1 : 0);
  }

  if (large_sign == small_sign) return round_pack(large_sign, large + small, exponent, kF32);
  if (large == small) return 0;
  if (large > small) return round_pack(large_sign, large - small, exponent, kF32);
  return round_pack(small_sign, small - large, exponent, kF32);
}

uint32_t f32_div(uint32_t a, uint32_t b) {
  const Unpacked x = unpack(a, kF32);
  const Unpacked y = unpack(b, kF32);
  if (x.nan || y.nan) return kF32CanonicalNan;
  const bool sign = x.sign != y.sign;
  if ((x.inf && y.inf) || (x.zero && y.zero)) return kF32CanonicalNan;
  if (x.inf) return f32_infinity(sign);
  if (y.inf) return f32_zero(sign);
  if (y.zero) return f32_infinity(sign);
  if (x.zero) return f32_zero(sign);

  uint64_t dividend = x.mantissa;
  uint64_t divisor = y.mantissa;
  int dividend_exponent = x.exponent;
  int divisor_exponent = y.exponent;
  while (!(dividend >> 23)) {
    dividend <<= 1;
    dividend_exponent--;
  }
  while (!(divisor >> 23)) {
    divisor <<= 1;
    divisor_exponent--;
  }

  const u128 numerator = static_cast<u128>(dividend) << 64;
  const u128 quotient = numerator / divisor;
  const bool sticky = (numerator % divisor) != 0;
  return round_pack(sign, (quotient << 1) | (sticky ? 1 : 0), dividend_exponent - divisor_exponent - 65,
                    kF32);
}

// The root of magnitude x 2^exponent is taken with the exponent made even and the magnitude widened
// to about 2^100, so the integer root carries 50 bits and a sticky bit below the rounding position.
uint32_t f32_sqrt(uint32_t a) {
  const Unpacked x = unpack(a, kF32);
  if (x.nan) return kF32CanonicalNan;
  if (x.zero) return a;
  if (x.sign) return kF32CanonicalNan;
  if (x.inf) return a;

  u128 magnitude = x.mantissa;
  int exponent = x.exponent;
  const int shift = 100 - msb_index(magnitude);
  magnitude <<= shift;
  exponent -= shift;
  if (exponent & 1) {
    magnitude <<= 1;
    exponent--;
  }

  u128 root = 0;
  u128 remainder = magnitude;
  u128 bit = static_cast<u128>(1) << 126;
  while (bit > remainder) bit >>= 2;
  while (bit != 0) {
    if (remainder >= root + bit) {
      remainder -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  const bool sticky = remainder != 0;
  return round_pack(false, (root << 1) | (sticky ? 1 : 0), exponent / 2 - 1, kF32);
}

uint32_t f32_add(uint32_t a, uint32_t b) { return f32_fma(a, kF32One, b); }

uint32_t f32_maximum(uint32_t a, uint32_t b) {
  if (f32_is_nan(a) || f32_is_nan(b)) return kF32CanonicalNan;
  if (a == b) return a;
  const uint32_t a_magnitude = a & 0x7FFFFFFFu;
  const uint32_t b_magnitude = b & 0x7FFFFFFFu;
  if (a_magnitude == 0 && b_magnitude == 0) return 0;
  const int64_t a_key = (a >> 31) ? -static_cast<int64_t>(a_magnitude) : a_magnitude;
  const int64_t b_key = (b >> 31) ? -static_cast<int64_t>(b_magnitude) : b_magnitude;
  return a_key >= b_key ? a : b;
}

uint32_t f32_from_u32(uint32_t value) { return round_pack(false, value, 0, kF32); }

uint32_t f16_to_f32(uint16_t value) {
  const Unpacked u = unpack(value, kF16);
  if (u.nan) return kF32CanonicalNan;
  if (u.inf) return f32_infinity(u.sign);
  return round_pack(u.sign, u.mantissa, u.exponent, kF32);
}

uint32_t bf16_to_f32(uint16_t value) {
  const Unpacked u = unpack(value, kBf16);
  if (u.nan) return kF32CanonicalNan;
  return static_cast<uint32_t>(value) << 16;
}

uint16_t f32_to_f16(uint32_t value) {
  const Unpacked u = unpack(value, kF32);
  if (u.nan) return kF16CanonicalNan;
  if (u.inf) return u.sign ? 0xFC00 : 0x7C00;
  return static_cast<uint16_t>(round_pack(u.sign, u.mantissa, u.exponent, kF16));
}

uint16_t f32_to_bf16(uint32_t value) {
  const Unpacked u = unpack(value, kF32);
  if (u.nan) return kBf16CanonicalNan;
  if (u.inf) return u.sign ? 0xFF80 : 0x7F80;
  return static_cast<uint16_t>(round_pack(u.sign, u.mantissa, u.exponent, kBf16));
}

}  // namespace mk

extern "C" {

uint32_t mk_f32_fma(uint32_t a, uint32_t b, uint32_t c) { return mk::f32_fma(a, b, c); }

uint32_t mk_f32_div(uint32_t a, uint32_t b) { return mk::f32_div(a, b); }

uint32_t mk_f32_sqrt(uint32_t a) { return mk::f32_sqrt(a); }

uint32_t mk_f32_add(uint32_t a, uint32_t b) { return mk::f32_add(a, b); }

uint32_t mk_f32_maximum(uint32_t a, uint32_t b) { return mk::f32_maximum(a, b); }

uint32_t mk_f32_dequantize(uint32_t code, uint32_t scale, uint32_t bias) {
  return mk::f32_fma(mk::f32_from_u32(code), scale, bias);
}

uint32_t mk_f16_to_f32(uint32_t value) { return mk::f16_to_f32(static_cast<uint16_t>(value)); }

uint32_t mk_bf16_to_f32(uint32_t value) { return mk::bf16_to_f32(static_cast<uint16_t>(value)); }

uint32_t mk_f32_to_f16(uint32_t value) { return mk::f32_to_f16(value); }

uint32_t mk_f32_to_bf16(uint32_t value) { return mk::f32_to_bf16(value); }
}
