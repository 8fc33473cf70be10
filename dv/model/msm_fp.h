#pragma once

#include <cstdint>

namespace msm {

constexpr uint32_t kCanonicalNan = 0x7FC00000u;
constexpr uint16_t kCanonicalNanBf16 = 0x7FC0u;
constexpr uint16_t kCanonicalNanFp16 = 0x7E00u;

// checks that the host float unit rounds to nearest even with no flush to
// zero; every other function here relies on it
bool fp_environment_ok();
void fp_environment_init();

float bits_to_float(uint32_t bits);
uint32_t float_to_bits(float value);

uint32_t fp32_add(uint32_t a, uint32_t b);
uint32_t fp32_mul(uint32_t a, uint32_t b);
uint32_t fp32_sub(uint32_t a, uint32_t b);
uint32_t fp32_div(uint32_t a, uint32_t b);
uint32_t fp32_sqrt(uint32_t a);

uint32_t bf16_to_fp32(uint16_t h);
uint32_t fp16_to_fp32(uint16_t h);
uint16_t fp32_to_bf16_rne(uint32_t f);
// round to nearest even into binary16: overflow to infinity, subnormals kept
uint16_t fp32_to_fp16_rne(uint32_t f);

// FP32 value nearest to 1/n, ties to even; n >= 1
uint32_t fp32_reciprocal(uint32_t n);

// INT8 dequantize: q * scale exact, plus bias rounded
uint32_t int8_dequant(int8_t q, uint16_t scale_fp16, uint16_t bias_fp16);

bool fp32_is_nan(uint32_t bits);

// OFP8 element times 2^exp_offset, exact for offsets -16 to 15
uint32_t e4m3_to_fp32(uint8_t byte, int32_t exp_offset);
uint32_t e5m2_to_fp32(uint8_t byte, int32_t exp_offset);

}  // namespace msm
