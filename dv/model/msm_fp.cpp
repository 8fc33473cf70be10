#include "msm_fp.h"

#include <cfenv>
#include <cmath>
#include <cstring>
#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

namespace msm {

bool fp_environment_ok() {
  if (std::fegetround() != FE_TONEAREST) return false;
#if defined(__x86_64__) || defined(__i386__)
  const unsigned csr = _mm_getcsr();
  const unsigned flush_to_zero = 1u << 15;
  const unsigned denormals_are_zero = 1u << 6;
  if (csr & (flush_to_zero | denormals_are_zero)) return false;
#endif
  return true;
}

void fp_environment_init() {
  std::fesetround(FE_TONEAREST);
#if defined(__x86_64__) || defined(__i386__)
  _mm_setcsr(_mm_getcsr() & ~((1u << 15) | (1u << 6)));
#endif
}

float bits_to_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t float_to_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

bool fp32_is_nan(uint32_t bits) {
  return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu) != 0;
}

static uint32_t canonical(float value) {
  const uint32_t bits = float_to_bits(value);
  return fp32_is_nan(bits) ? kCanonicalNan : bits;
}

// volatile keeps the compiler from folding or contracting the operation
uint32_t fp32_add(uint32_t a, uint32_t b) {
  volatile float x = bits_to_float(a);
  volatile float y = bits_to_float(b);
  volatile float sum = x + y;
  return canonical(sum);
}

uint32_t fp32_mul(uint32_t a, uint32_t b) {
  volatile float x = bits_to_float(a);
  volatile float y = bits_to_float(b);
  volatile float product = x * y;
  return canonical(product);
}

uint32_t fp32_sub(uint32_t a, uint32_t b) {
  volatile float x = bits_to_float(a);
  volatile float y = bits_to_float(b);
  volatile float difference = x - y;
  return canonical(difference);
}

uint32_t fp32_div(uint32_t a, uint32_t b) {
  volatile float x = bits_to_float(a);
  volatile float y = bits_to_float(b);
  volatile float quotient = x / y;
  return canonical(quotient);
}

// sqrtf is the correctly rounded IEEE square root on the host float unit
uint32_t fp32_sqrt(uint32_t a) {
  volatile float x = bits_to_float(a);
  volatile float root = std::sqrt(static_cast<float>(x));
  return canonical(root);
}

uint32_t bf16_to_fp32(uint16_t h) { return static_cast<uint32_t>(h) << 16; }

uint32_t fp16_to_fp32(uint16_t h) {
  const uint32_t sign = static_cast<uint32_t>(h >> 15) << 31;
  const uint32_t exponent = (h >> 10) & 0x1Fu;
  uint32_t mantissa = h & 0x3FFu;
  if (exponent == 0x1Fu) return sign | 0x7F800000u | (mantissa << 13);
  if (exponent == 0) {
    if (mantissa == 0) return sign;
    // subnormal: normalize into an FP32 normal
    int shift = 0;
    while ((mantissa & 0x400u) == 0) {
      mantissa <<= 1;
      ++shift;
    }
    mantissa &= 0x3FFu;
    const uint32_t fp32_exponent = static_cast<uint32_t>(127 - 15 + 1 - shift);
    return sign | (fp32_exponent << 23) | (mantissa << 13);
  }
  return sign | ((exponent + 127 - 15) << 23) | (mantissa << 13);
}

uint16_t fp32_to_bf16_rne(uint32_t f) {
  if (fp32_is_nan(f)) return kCanonicalNanBf16;
  const uint32_t lsb = (f >> 16) & 1u;
  const uint32_t rounded = f + 0x7FFFu + lsb;
  return static_cast<uint16_t>(rounded >> 16);
}

uint16_t fp32_to_fp16_rne(uint32_t f) {
  if (fp32_is_nan(f)) return kCanonicalNanFp16;
  const uint16_t sign = static_cast<uint16_t>((f >> 16) & 0x8000u);
  const int exponent = static_cast<int>((f >> 23) & 0xFFu);
  const uint32_t mantissa = f & 0x7FFFFFu;
  if (exponent == 0xFF) return sign | 0x7C00u;
  // FP32 subnormals lie far below half the smallest FP16 subnormal
  if (exponent == 0) return sign;
  const int unbiased = exponent - 127;
  uint32_t significand = mantissa | 0x800000u;
  // shift that leaves 10 fraction bits for a normal, fewer for a subnormal
  int shift = 13;
  if (unbiased < -14) shift += -14 - unbiased;
  if (shift > 25) return sign;
  const uint32_t kept = significand >> shift;
  const uint32_t rest = significand & ((1u << shift) - 1);
  const uint32_t half = 1u << (shift - 1);
  uint32_t rounded = kept;
  if (rest > half || (rest == half && (kept & 1))) ++rounded;
  if (unbiased < -14) {
    // subnormal: rounded holds the 10-bit fraction, and a carry into bit 10
    // gives the smallest normal, whose encoding is the same integer
    return sign | static_cast<uint16_t>(rounded);
  }
  uint32_t biased = static_cast<uint32_t>(unbiased + 15);
  if (rounded & 0x800u) {
    rounded >>= 1;
    ++biased;
  }
  if (biased >= 31) return sign | 0x7C00u;
  return sign | static_cast<uint16_t>((biased << 10) | (rounded & 0x3FFu));
}

uint32_t fp32_reciprocal(uint32_t n) {
  if (n == 0) return 0x7F800000u;
  // find p with 2^23 <= floor(2^p / n) < 2^24
  int p = 0;
  while (((1ull << p) / n) < (1ull << 23)) ++p;
  const unsigned __int128 numerator = static_cast<unsigned __int128>(1) << p;
  uint64_t mantissa = static_cast<uint64_t>(numerator / n);
  const uint64_t remainder = static_cast<uint64_t>(numerator % n);
  if (2 * remainder > n || (2 * remainder == n && (mantissa & 1))) ++mantissa;
  if (mantissa == (1ull << 24)) {
    mantissa >>= 1;
    --p;
  }
  // value = mantissa * 2^-p, with mantissa holding the hidden bit at 2^23
  const int exponent = 23 - p;
  return (static_cast<uint32_t>(exponent + 127) << 23) |
         static_cast<uint32_t>(mantissa & 0x7FFFFFu);
}

// the scaled value is built in double, where it is exact, and lands on an FP32
// normal or zero, so the conversion to float does not round
static uint32_t fp8_scaled(uint32_t sign, uint32_t significand, int exponent) {
  const double magnitude = std::ldexp(static_cast<double>(significand), exponent);
  return (sign << 31) | float_to_bits(static_cast<float>(magnitude));
}

uint32_t e4m3_to_fp32(uint8_t byte, int32_t exp_offset) {
  const uint32_t sign = byte >> 7;
  const uint32_t exponent = (byte >> 3) & 0xFu;
  const uint32_t mantissa = byte & 0x7u;
  if (exponent == 0xFu && mantissa == 0x7u) return kCanonicalNan;
  if (exponent == 0) return fp8_scaled(sign, mantissa, -3 - 6 + exp_offset);
  return fp8_scaled(sign, 8 + mantissa, static_cast<int>(exponent) - 7 - 3 + exp_offset);
}

uint32_t e5m2_to_fp32(uint8_t byte, int32_t exp_offset) {
  const uint32_t sign = byte >> 7;
  const uint32_t exponent = (byte >> 2) & 0x1Fu;
  const uint32_t mantissa = byte & 0x3u;
  if (exponent == 0x1Fu) return mantissa ? kCanonicalNan : (sign << 31) | 0x7F800000u;
  if (exponent == 0) return fp8_scaled(sign, mantissa, -2 - 14 + exp_offset);
  return fp8_scaled(sign, 4 + mantissa, static_cast<int>(exponent) - 15 - 2 + exp_offset);
}

uint32_t int8_dequant(int8_t q, uint16_t scale_fp16, uint16_t bias_fp16) {
  const uint32_t q_fp32 = float_to_bits(static_cast<float>(q));
  const uint32_t scaled = fp32_mul(q_fp32, fp16_to_fp32(scale_fp16));
  return fp32_add(scaled, fp16_to_fp32(bias_fp16));
}

}  // namespace msm
