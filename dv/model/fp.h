#pragma once

#include <cstdint>

namespace mk {

constexpr uint32_t kF32CanonicalNan = 0x7FC00000u;
constexpr uint16_t kF16CanonicalNan = 0x7E00u;
constexpr uint16_t kBf16CanonicalNan = 0x7FC0u;
constexpr uint32_t kF32One = 0x3F800000u;
constexpr uint32_t kF32NegativeZero = 0x80000000u;

// every function rounds to nearest even, keeps subnormals and returns the
// canonical nan for any nan result
uint32_t f32_fma(uint32_t a, uint32_t b, uint32_t c);
uint32_t f32_div(uint32_t a, uint32_t b);
uint32_t f32_sqrt(uint32_t a);
// a + b with one rounding, as fma(a, 1.0, b)
uint32_t f32_add(uint32_t a, uint32_t b);
uint32_t f32_maximum(uint32_t a, uint32_t b);
uint32_t f32_from_u32(uint32_t value);
uint32_t f16_to_f32(uint16_t value);
uint32_t bf16_to_f32(uint16_t value);
uint16_t f32_to_f16(uint32_t value);
uint16_t f32_to_bf16(uint32_t value);
bool f32_is_nan(uint32_t value);

}  // namespace mk

extern "C" {
uint32_t mk_f32_fma(uint32_t a, uint32_t b, uint32_t c);
uint32_t mk_f32_div(uint32_t a, uint32_t b);
uint32_t mk_f32_sqrt(uint32_t a);
uint32_t mk_f32_add(uint32_t a, uint32_t b);
uint32_t mk_f32_maximum(uint32_t a, uint32_t b);
uint32_t mk_f32_dequantize(uint32_t code, uint32_t scale, uint32_t bias);
uint32_t mk_f16_to_f32(uint32_t value);
uint32_t mk_bf16_to_f32(uint32_t value);
uint32_t mk_f32_to_f16(uint32_t value);
uint32_t mk_f32_to_bf16(uint32_t value);
}
