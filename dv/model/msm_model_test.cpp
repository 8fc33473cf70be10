#include <algorithm>
#include <cmath>
#include <optional>
#include <cstdio>
#include <cstring>
#include <string>

#if __has_include("msm_regs.h")
#include "msm_regs.h"
#endif

#include "msm_fp.h"
#include "msm_model.h"
#include "msm_regs_model.h"
#include "msm_sched_model.h"
#include "msm_spec.h"
#include "msm_selftest.h"

namespace {

void test_fp32_add() {
  using msm::fp32_add;
  CHECK_EQ(fp32_add(0x3F800000, 0x33800000), 0x3F800000u);  // 1 + 2^-24 ties to even
  CHECK_EQ(fp32_add(0x3F800000, 0x34400000), 0x3F800002u);  // 1 + 3*2^-24 rounds up
  CHECK_EQ(fp32_add(0x00000001, 0x00000001), 0x00000002u);  // subnormals kept
  CHECK_EQ(fp32_add(0x00800000, 0x80000001), 0x007FFFFFu);  // normal minus tiny
  CHECK_EQ(fp32_add(0x7F800000, 0xFF800000), msm::kCanonicalNan);
  CHECK_EQ(fp32_add(0x7F800001, 0x3F800000), msm::kCanonicalNan);
  CHECK_EQ(fp32_add(0xFFC12345, 0x3F800000), msm::kCanonicalNan);
  CHECK_EQ(fp32_add(0x80000000, 0x80000000), 0x80000000u);
  CHECK_EQ(fp32_add(0x00000000, 0x80000000), 0x00000000u);
  CHECK_EQ(fp32_add(0x3F800000, 0xBF800000), 0x00000000u);
  CHECK_EQ(fp32_add(0x7F7FFFFF, 0x7F7FFFFF), 0x7F800000u);
}

void test_fp32_mul() {
  using msm::fp32_mul;
  CHECK_EQ(fp32_mul(0x00800000, 0x3F000000), 0x00400000u);  // into subnormal
  CHECK_EQ(fp32_mul(0x00000001, 0x3F000000), 0x00000000u);  // half of min ties to zero
  CHECK_EQ(fp32_mul(0x00000003, 0x3F000000), 0x00000002u);  // 1.5 ulp ties to even
  CHECK_EQ(fp32_mul(0x7F800000, 0x00000000), msm::kCanonicalNan);
  CHECK_EQ(fp32_mul(0x3FC00000, 0x3FC00000), 0x40100000u);  // 1.5 * 1.5
  CHECK_EQ(fp32_mul(0x80000000, 0x3F800000), 0x80000000u);
  CHECK_EQ(fp32_mul(0x3F800001, 0x3F800001), 0x3F800002u);
}

void test_conversions() {
  CHECK_EQ(msm::fp32_to_bf16_rne(0x3F808000), 0x3F80u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x3F818000), 0x3F82u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x3F808001), 0x3F81u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x3F807FFF), 0x3F80u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x7F7FFFFF), 0x7F80u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x7F800001), 0x7FC0u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0xFF800000), 0xFF80u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x00008000), 0x0000u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x00018000), 0x0002u);
  CHECK_EQ(msm::fp32_to_bf16_rne(0x80000001), 0x8000u);
  CHECK_EQ(msm::fp16_to_fp32(0x3C00), 0x3F800000u);
  CHECK_EQ(msm::fp16_to_fp32(0x0001), 0x33800000u);
  CHECK_EQ(msm::fp16_to_fp32(0x03FF), 0x387FC000u);
  CHECK_EQ(msm::fp16_to_fp32(0x8400), 0xB8800000u);
  CHECK_EQ(msm::fp16_to_fp32(0x7BFF), 0x477FE000u);
  CHECK_EQ(msm::fp16_to_fp32(0x7C00), 0x7F800000u);
  CHECK_EQ(msm::fp16_to_fp32(0xFE01), 0xFFC02000u);
  CHECK_EQ(msm::bf16_to_fp32(0x0001), 0x00010000u);
  CHECK_EQ(msm::int8_dequant(-128, 0x3C00, 0x3C00), 0xC2FE0000u);  // -128 + 1
  CHECK_EQ(msm::int8_dequant(3, 0x3800, 0x0000), 0x3FC00000u);     // 3 * 0.5
  CHECK_EQ(msm::int8_dequant(0, 0x7C00, 0x3C00), msm::kCanonicalNan);
}

void test_reciprocal() {
  CHECK_EQ(msm::fp32_reciprocal(1), 0x3F800000u);
  CHECK_EQ(msm::fp32_reciprocal(3), 0x3EAAAAABu);
  CHECK_EQ(msm::fp32_reciprocal(7), 0x3E124925u);
  CHECK_EQ(msm::fp32_reciprocal(10), 0x3DCCCCCDu);
  CHECK_EQ(msm::fp32_reciprocal(1024), 0x3A800000u);
  // against the host's double division, whose error is far below a float ulp
  for (uint32_t n = 1; n <= 1024; ++n) {
    const double exact = 1.0 / n;
    const float candidate = msm::bits_to_float(msm::fp32_reciprocal(n));
    const float below = std::nextafter(candidate, 0.0f);
    const float above = std::nextafter(candidate, 1.0f);
    const bool nearest = std::fabs(candidate - exact) <= std::fabs(below - exact) &&
                         std::fabs(candidate - exact) <= std::fabs(above - exact);
    CHECK_EQ(nearest, true);
  }
}

// OFP8 decode at offsets -16, 0 and 15, one column per offset
struct Fp8Case {
  uint8_t byte;
  uint32_t at_minus_16;
  uint32_t at_zero;
  uint32_t at_15;
};

void check_fp8(uint32_t (*decode)(uint8_t, int32_t), const Fp8Case* cases, size_t count) {
  for (size_t c = 0; c < count; ++c) {
    const Fp8Case& item = cases[c];
    if (decode(item.byte, -16) != item.at_minus_16 || decode(item.byte, 0) != item.at_zero ||
        decode(item.byte, 15) != item.at_15) {
      std::printf("  byte 0x%02x\n", item.byte);
    }
    CHECK_EQ(decode(item.byte, -16), item.at_minus_16);
    CHECK_EQ(decode(item.byte, 0), item.at_zero);
    CHECK_EQ(decode(item.byte, 15), item.at_15);
  }
}

void test_fp8_e4m3() {
  const Fp8Case cases[] = {
      {0x00, 0x00000000, 0x00000000, 0x00000000},  // +0
      {0x80, 0x80000000, 0x80000000, 0x80000000},  // -0
      {0x01, 0x33000000, 0x3B000000, 0x42800000},  // 2^-9, smallest subnormal
      {0x83, 0xB3C00000, 0xBBC00000, 0xC3400000},  // -3 * 2^-9
      {0x07, 0x34600000, 0x3C600000, 0x43E00000},  // 7 * 2^-9, largest subnormal
      {0x08, 0x34800000, 0x3C800000, 0x44000000},  // 2^-6, smallest normal
      {0x38, 0x37800000, 0x3F800000, 0x47000000},  // 1
      {0xB5, 0xB7500000, 0xBF500000, 0xC6D00000},  // -1.625 * 2^-1
      {0x78, 0x3B800000, 0x43800000, 0x4B000000},  // 256, E = 15 is normal
      {0x7E, 0x3BE00000, 0x43E00000, 0x4B600000},  // 448, largest finite
      {0xFE, 0xBBE00000, 0xC3E00000, 0xCB600000},  // -448
      {0x7F, 0x7FC00000, 0x7FC00000, 0x7FC00000},  // NaN
      {0xFF, 0x7FC00000, 0x7FC00000, 0x7FC00000},  // NaN
  };
  check_fp8(msm::e4m3_to_fp32, cases, sizeof cases / sizeof cases[0]);
}

void test_fp8_e5m2() {
  const Fp8Case cases[] = {
      {0x00, 0x00000000, 0x00000000, 0x00000000},  // +0
      {0x80, 0x80000000, 0x80000000, 0x80000000},  // -0
      {0x01, 0x2F800000, 0x37800000, 0x3F000000},  // 2^-16, smallest subnormal
      {0x82, 0xB0000000, 0xB8000000, 0xBF800000},  // -2^-15
      {0x03, 0x30400000, 0x38400000, 0x3FC00000},  // 3 * 2^-16, largest subnormal
      {0x04, 0x30800000, 0x38800000, 0x40000000},  // 2^-14, smallest normal
      {0x3C, 0x37800000, 0x3F800000, 0x47000000},  // 1
      {0xC9, 0xB9200000, 0xC1200000, 0xC8A00000},  // -10
      {0x7B, 0x3F600000, 0x47600000, 0x4EE00000},  // 57344, largest finite
      {0x7C, 0x7F800000, 0x7F800000, 0x7F800000},  // +infinity
      {0xFC, 0xFF800000, 0xFF800000, 0xFF800000},  // -infinity
      {0x7D, 0x7FC00000, 0x7FC00000, 0x7FC00000},  // NaN
      {0x7E, 0x7FC00000, 0x7FC00000, 0x7FC00000},  // NaN
      {0xFF, 0x7FC00000, 0x7FC00000, 0x7FC00000},  // NaN
  };
  check_fp8(msm::e5m2_to_fp32, cases, sizeof cases / sizeof cases[0]);
}

// every encoding at every offset: positive encodings increase with the byte,
// the sign bit only negates, and the offset is an exact power of two
void test_fp8_every_encoding() {
  for (auto decode : {msm::e4m3_to_fp32, msm::e5m2_to_fp32}) {
    for (int32_t k = msm::kMinExpOffset; k <= msm::kMaxExpOffset; ++k) {
      const float scale = std::ldexp(1.0f, k);
      float previous = -1.0f;
      for (uint32_t byte = 0; byte < 128; ++byte) {
        const uint32_t positive = decode(static_cast<uint8_t>(byte), k);
        const uint32_t negative = decode(static_cast<uint8_t>(byte | 0x80), k);
        if (msm::fp32_is_nan(positive)) {
          CHECK_EQ(positive, msm::kCanonicalNan);
          CHECK_EQ(negative, msm::kCanonicalNan);
          continue;
        }
        CHECK_EQ(negative, positive | 0x80000000u);
        const float value = msm::bits_to_float(positive);
        CHECK_EQ(value > previous, true);
        previous = value;
        // zero, FP32 normal or infinity, never an FP32 subnormal
        CHECK_EQ(positive == 0 || (positive & 0x7F800000u) != 0, true);
        CHECK_EQ(msm::fp32_mul(decode(static_cast<uint8_t>(byte), 0), msm::float_to_bits(scale)), positive);
      }
    }
  }
  CHECK_EQ(msm::row_bytes(msm::RowFormat::kE4m3, 100), 100u);
  CHECK_EQ(msm::row_lines(msm::RowFormat::kE5m2, 256), 4u);
  CHECK_EQ(msm::row_lines(msm::RowFormat::kE4m3, 65), 2u);
}


struct Fixture {
  msm::SparseMemory host;
  msm::SparseMemory offchip;
  msm::ErrorMap host_errors;
  msm::ErrorMap offchip_errors;
  msm::TierImage tier{1024};
  msm::ReferenceModel model{1024};

  msm::LineOverlay overlay;
  msm::ErrorMap write_errors;

  Fixture() {
    model.set_table_decoder(msm::decode_table);
    model.set_backward_decoder(msm::decode_backward_table);
  }

  msm::ModelMemories memories() const {
    return msm::ModelMemories{&host, &host_errors, &offchip, &offchip_errors, &tier, &overlay, &write_errors};
  }

  void table(uint32_t position, uint32_t number, msm::PoolMode mode) {
    msm::TableDesc table;
    table.table = number;
    table.mode_raw = static_cast<uint32_t>(mode);
    table.offsets = 0x10000;
    table.indices = 0x20000;
    table.weights = 0x30000;
    uint8_t raw[64];
    msm::encode_table(table, raw);
    host.write(0x1000 + 64 * position, raw, sizeof raw);
  }
};

// an off-chip E4M3 row and an on-chip E5M2 row of a table with k = -3
void test_fp8_pooling() {
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 3;
  entry.count = 2;
  entry.exp_offset = -3;
  entry.ranges[0] = msm::Range{4, msm::Tier::kOffChip, msm::RowFormat::kE4m3, 1, 0x300};
  entry.ranges[1] = msm::Range{9, msm::Tier::kOnChip, msm::RowFormat::kE5m2, 1, 20};
  fixture.model.set_map(0, 3, entry);
  const uint8_t e4m3_row[3] = {0x38, 0x01, 0x7E};  // 1, 2^-9, 448
  fixture.offchip.write(0x302 * 64, e4m3_row, 3);
  uint8_t line[64] = {};
  line[0] = 0x3C;  // 1
  line[1] = 0x7C;  // +infinity
  line[2] = 0x81;  // -2^-16
  fixture.tier.write_line(22, line, ~0ull);
  fixture.table(0, 3, msm::PoolMode::kSum);
  const uint32_t offsets[2] = {0, 2};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t indices[2] = {2, 7};
  fixture.host.write(0x20000, indices, sizeof indices);

  msm::JobDesc job;
  job.batch = 1;
  job.tables = 1;
  job.table_list = 0x1000;
  const msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors.size(), size_t{1});
  CHECK_EQ(result.stats.lines_offchip, uint64_t{1});
  uint32_t pooled[3];
  std::memcpy(pooled, result.vectors[0].data.data(), sizeof pooled);
  CHECK_EQ(pooled[0], 0x3E800000u);  // 2^-3 + 2^-3
  CHECK_EQ(pooled[1], 0x7F800000u);
  // 56 off chip plus -2^-19 on chip is a tie, which rounds to the even 56
  CHECK_EQ(pooled[2], 0x42600000u);
}

void test_partial_order() {
  // rows 1, 2^24, 1, -2^24, 1 sum to 3 with the four-partial order and to 1
  // with a running sum
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 1;
  entry.count = 1;
  entry.ranges[0] = msm::Range{99, msm::Tier::kOffChip, msm::RowFormat::kFp32, 1, 0x100};
  fixture.model.set_map(0, 5, entry);
  const uint32_t values[5] = {0x3F800000, 0x4B800000, 0x3F800000, 0xCB800000, 0x3F800000};
  for (uint32_t i = 0; i < 5; ++i) fixture.offchip.write32((0x100 + i) * 64, values[i]);
  fixture.table(0, 5, msm::PoolMode::kSum);
  const uint32_t offsets[2] = {0, 5};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t indices[5] = {0, 1, 2, 3, 4};
  fixture.host.write(0x20000, indices, sizeof indices);

  msm::JobDesc job;
  job.tag = 7;
  job.batch = 1;
  job.tables = 1;
  job.table_list = 0x1000;
  const msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors.size(), size_t{1});
  uint32_t pooled;
  std::memcpy(&pooled, result.vectors[0].data.data(), 4);
  CHECK_EQ(pooled, 0x40400000u);
  CHECK_EQ(result.vectors[0].beats, 1u);
  CHECK_EQ(result.vectors[0].last_bytes, 4u);
}

void test_two_paths_mean_bf16() {
  // off-chip rows 3 and 5 and on-chip row 1.5: (0+3)+... per path, on + off,
  // then mean by R[3] and BF16 output
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 40;
  entry.count = 2;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kBf16, 2, 0x200};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOnChip, msm::RowFormat::kBf16, 2, 100};
  fixture.model.set_map(1, 9, entry);
  uint8_t line[64] = {};
  for (uint32_t row = 0; row < 10; ++row) {
    for (uint32_t e = 0; e < 40; ++e) {
      const uint16_t value = row == 2 ? 0x4040 : row == 4 ? 0x40A0 : 0;  // 3, 5
      fixture.offchip.write((0x200 + 2 * row) * 64 + 2 * e, &value, 2);
    }
  }
  for (uint32_t l = 100; l < 120; ++l) {
    for (uint32_t b = 0; b < 64; b += 2) {
      line[b] = 0xC0;
      line[b + 1] = 0x3F;  // 1.5
    }
    fixture.tier.write_line(l, line, ~0ull);
  }
  fixture.table(0, 9, msm::PoolMode::kMean);
  const uint32_t offsets[3] = {0, 3, 3};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t indices[3] = {2, 15, 4};
  fixture.host.write(0x20000, indices, sizeof indices);

  msm::JobDesc job;
  job.batch = 2;
  job.tables = 1;
  job.copy = 1;
  job.table_list = 0x1000;
  job.bf16_out = true;
  const msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors.size(), size_t{2});
  CHECK_EQ(result.stats.rows_offchip, uint64_t{2});
  CHECK_EQ(result.stats.rows_onchip, uint64_t{1});
  // (3 + 5) + 1.5 = 9.5, times R[3] = 3.1666667 in FP32, BF16 0x404B
  const uint32_t mean = msm::fp32_mul(0x41180000, 0x3EAAAAAB);
  uint16_t element;
  std::memcpy(&element, &result.vectors[0].data[78], 2);
  CHECK_EQ(element, msm::fp32_to_bf16_rne(mean));
  CHECK_EQ(element, uint16_t{0x404B});
  CHECK_EQ(result.vectors[0].beats, 2u);
  CHECK_EQ(result.vectors[0].last_bytes, 16u);
  // zero-length mean bag gives +0.0
  std::memcpy(&element, &result.vectors[1].data[0], 2);
  CHECK_EQ(element, uint16_t{0});
  CHECK_EQ(result.vectors[1].poison, false);
}

void test_errors() {
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 128;
  entry.count = 2;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kBf16, 4, 0x3E0};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOnChip, msm::RowFormat::kBf16, 4, 1000};
  fixture.model.set_map(0, 3, entry);
  // row 8 starts at line 0x400 and row 7 at 0x3FC: both clean; a base of 0x3E2
  // makes rows cross pages
  CHECK_EQ(fixture.model.lookup(entry, 7).address_error, false);
  CHECK_EQ(fixture.model.lookup(entry, 7).line, uint64_t{0x3FC});
  CHECK_EQ(fixture.model.lookup(entry, 20).address_error, true);
  CHECK_EQ(fixture.model.lookup(entry, 15).address_error, false);
  CHECK_EQ(fixture.model.lookup(entry, 16).address_error, true);  // 1024 + 4 > 1024 tier lines
  entry.ranges[0].base = 0x3E2;
  CHECK_EQ(fixture.model.lookup(entry, 7).address_error, true);
  CHECK_EQ(fixture.model.lookup(entry, 6).address_error, false);

  fixture.table(0, 3, msm::PoolMode::kSum);
  fixture.table(1, 4, msm::PoolMode::kSum);
  msm::JobDesc job;
  job.batch = 1;
  job.tables = 2;
  job.table_list = 0x1000;
  msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.aborted, true);
  CHECK_EQ(result.err, uint32_t{msm::kCauseTableBad});
  CHECK_EQ(result.vectors.size(), size_t{0});

  job.tables = 1;
  const uint32_t offsets[3] = {5, 3, 1030};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  job.batch = 2;
  result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors.size(), size_t{2});
  CHECK_EQ(result.vectors[0].cause, uint32_t{msm::kCauseBagBad});
  CHECK_EQ(result.vectors[1].cause, uint32_t{msm::kCauseBagBad});
  CHECK_EQ(result.log.size(), size_t{2});

  fixture.host_errors.set(0x1000, 2);
  result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.err, uint32_t{msm::kCauseTlistResp});
}

void test_row_error_poisons_readers() {
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 128;
  entry.count = 1;
  entry.ranges[0] = msm::Range{99, msm::Tier::kOffChip, msm::RowFormat::kBf16, 4, 0x1000};
  fixture.model.set_map(0, 1, entry);
  fixture.table(0, 1, msm::PoolMode::kSum);
  const uint32_t offsets[4] = {0, 3, 4, 6};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t indices[6] = {0, 5, 1, 5, 2, 3};
  fixture.host.write(0x20000, indices, sizeof indices);
  fixture.offchip_errors.set((0x1000 + 4 * 5 + 3) * 64, 2);  // last line of row 5
  msm::JobDesc job;
  job.batch = 3;
  job.tables = 1;
  job.table_list = 0x1000;
  const msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors[0].poison, true);
  CHECK_EQ(result.vectors[0].cause, uint32_t{msm::kCauseRowResp});
  CHECK_EQ(result.vectors[1].poison, true);
  CHECK_EQ(result.vectors[2].poison, false);
  CHECK_EQ(result.bitmap().at(0), uint8_t{0x03});
}

// the Hsiao columns, the error classes and the tier's write and scrub rules
void test_tier_ecc() {
  CHECK_EQ(msm::secded_check(1), uint8_t{0x07});
  CHECK_EQ(msm::secded_check(1ull << 55), uint8_t{0xE0});
  CHECK_EQ(msm::secded_check(1ull << 56), uint8_t{0x1F});
  CHECK_EQ(msm::secded_check(1ull << 63), uint8_t{0x57});
  CHECK_EQ(msm::secded_check(0x0123456789ABCDEFull),
           uint8_t(msm::secded_check(0x0123456700000000ull) ^ msm::secded_check(0x89ABCDEFull)));
  // single flips give distinct columns, double flips an even nonzero syndrome
  auto syndrome = [](unsigned bit) {
    return bit < 64 ? msm::secded_check(1ull << bit) : static_cast<uint8_t>(1u << (bit - 64));
  };
  for (unsigned a = 0; a < msm::kCodeBits; ++a) {
    CHECK_EQ(__builtin_popcount(syndrome(a)) % 2, 1);
    for (unsigned b = a + 1; b < msm::kCodeBits; ++b) {
      CHECK_EQ(syndrome(a) != syndrome(b), true);
      const uint8_t both = syndrome(a) ^ syndrome(b);
      CHECK_EQ(both != 0 && __builtin_popcount(both) % 2 == 0, true);
    }
  }

  msm::TierImage tier(64);
  uint8_t line[64];
  for (unsigned i = 0; i < 64; ++i) line[i] = static_cast<uint8_t>(i);
  tier.write_line(5, line, ~0ull);
  tier.flip(5, 0, 70);
  CHECK_EQ(tier.correctable(5), true);
  CHECK_EQ(tier.uncorrectable(5), false);
  tier.flip(5, 1, 9);
  tier.flip(5, 3, 1);
  tier.flip(5, 3, 40);
  CHECK_EQ(tier.uncorrectable(5), true);
  // a read returns each word by its own state: corrected, or raw when uncorrectable
  uint8_t read[64];
  const msm::TierAccess mixed = tier.read_line(5, read);
  CHECK_EQ(mixed.corrected, true);
  CHECK_EQ(mixed.uncorrectable, true);
  CHECK_EQ(read[24], uint8_t{24 ^ 0x02});
  CHECK_EQ(read[29], uint8_t{29 ^ 0x01});
  CHECK_EQ(read[9], uint8_t{9});
  CHECK_EQ(read[0], uint8_t{0});
  tier.scrub(5);
  CHECK_EQ(tier.correctable(5), false);
  CHECK_EQ(tier.flips(5, 3).count(), 2u);

  // a strobe short of word 3 keeps it, one covering it repairs it, and none
  // on it keeps it without an error
  uint8_t data[64];
  std::memset(data, 0xEE, sizeof data);
  const msm::TierAccess none = tier.write_line(5, data, 0);
  CHECK_EQ(none.read, false);
  CHECK_EQ(tier.line(5)[0], uint8_t{0});
  const msm::TierAccess short_of = tier.write_line(5, data, 0xFull << 24 | 0x1ull << 8);
  CHECK_EQ(short_of.read, true);
  CHECK_EQ(short_of.uncorrectable, true);
  CHECK_EQ(short_of.discarded, true);
  CHECK_EQ(tier.line(5)[24], uint8_t{24});
  CHECK_EQ(tier.line(5)[8], uint8_t{0xEE});
  CHECK_EQ(tier.uncorrectable(5), true);
  const msm::TierAccess beside = tier.write_line(5, data, 0xFFull << 32);
  CHECK_EQ(beside.discarded, false);
  CHECK_EQ(tier.line(5)[32], uint8_t{0xEE});
  CHECK_EQ(tier.flips(5, 3).count(), 2u);
  CHECK_EQ(tier.write_line(5, data, 0xFFull << 24).discarded, false);
  CHECK_EQ(tier.line(5)[24], uint8_t{0xEE});
  CHECK_EQ(tier.faulty_lines().empty(), true);

  // a corrected word under a partial write is merged in its corrected form
  tier.flip(5, 2, 17);
  const msm::TierAccess corrected = tier.write_line(5, data, 0x1ull << 16);
  CHECK_EQ(corrected.corrected, true);
  CHECK_EQ(corrected.discarded, false);
  CHECK_EQ(tier.line(5)[16], uint8_t{0xEE});
  CHECK_EQ(tier.line(5)[18], uint8_t{18});
  CHECK_EQ(tier.faulty_lines().empty(), true);
}

void test_ecc_poisons_readers() {
  Fixture fixture;
  msm::MapEntry entry;
  entry.dim = 64;
  entry.count = 1;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOnChip, msm::RowFormat::kBf16, 2, 100};
  fixture.model.set_map(0, 1, entry);
  uint8_t line[64];
  for (unsigned i = 0; i < 64; ++i) line[i] = static_cast<uint8_t>(0x3F00 >> (8 * (i % 2)));
  for (uint32_t l = 100; l < 120; ++l) fixture.tier.write_line(l, line, ~0ull);
  fixture.table(0, 1, msm::PoolMode::kSum);
  const uint32_t offsets[4] = {0, 2, 3, 5};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t indices[5] = {1, 4, 4, 2, 1};
  fixture.host.write(0x20000, indices, sizeof indices);
  msm::JobDesc job;
  job.batch = 3;
  job.tables = 1;
  job.table_list = 0x1000;
  const msm::JobResult clean = fixture.model.run_job(job, fixture.memories());
  fixture.tier.flip(103, 6, 12);               // row 1, second line: corrected
  fixture.tier.flip(108, 2, 3);                // row 4, first line: uncorrectable
  fixture.tier.flip(108, 2, 66);
  const msm::JobResult result = fixture.model.run_job(job, fixture.memories());
  CHECK_EQ(result.vectors[0].poison, true);
  CHECK_EQ(result.vectors[0].cause, uint32_t{msm::kCauseEccUncorr});
  CHECK_EQ(result.vectors[1].poison, true);
  CHECK_EQ(result.vectors[2].poison, false);
  CHECK_EQ(result.vectors[2].data == clean.vectors[2].data, true);
  CHECK_EQ(result.stats.faulty_reads.at(103), 2u);
  CHECK_EQ(result.stats.faulty_reads.at(108), 2u);
  CHECK_EQ(result.stats.faulty_reads.size(), size_t{2});
  CHECK_EQ(result.log.size(), size_t{2});
}

// the four-stream walk-through of section 3.2: one loop iteration recorded as
// A1 B1 C2 D1 A2 D2 A3 D3 with PC_D current at D3
void test_paper_walk_through() {
  enum : uint32_t { kA = 10, kB = 11, kC = 12, kD = 13 };
  msm::SchedulerModel scheduler;
  scheduler.start_job();
  const struct {
    uint32_t table;
    uint64_t line;
  } iteration[] = {{kA, 0xA1}, {kB, 0xB1}, {kC, 0xC2}, {kD, 0xD1},
                   {kA, 0xA2}, {kD, 0xD2}, {kA, 0xA3}, {kD, 0xD3}};
  for (const auto& access : iteration) scheduler.issue(access.table, access.line, 1);
  CHECK_EQ(scheduler.end_sample() == msm::SchedulerModel::UpdateCase::kFirstSample, true);

  // index table in loop order, GHB chain and NextInterval of PC_A
  CHECK_EQ(scheduler.index_table().size(), size_t{4});
  CHECK_EQ(scheduler.index_table()[0].table, uint32_t{kA});
  CHECK_EQ(scheduler.index_table()[3].table, uint32_t{kD});
  const std::vector<uint32_t> chain_a = scheduler.chain(kA);
  CHECK_EQ(chain_a.size(), size_t{3});
  CHECK_EQ(scheduler.history(chain_a[0]).line, uint64_t{0xA1});
  CHECK_EQ(scheduler.history(chain_a[0]).next_interval, 3u);
  CHECK_EQ(scheduler.history(chain_a[1]).next_interval, 1u);
  CHECK_EQ(scheduler.chain(kB).size(), size_t{1});
  CHECK_EQ(scheduler.chain(kC).size(), size_t{1});

  const auto walk = scheduler.walk_from(kD);
  const uint64_t expected[] = {0xA1, 0xB1, 0xC2, 0xD1, 0xA2, 0xD2, 0xA3};
  CHECK_EQ(walk.size(), size_t{7});
  for (size_t i = 0; i < walk.size() && i < 7; ++i) {
    CHECK_EQ(walk[i].line, expected[i]);
    CHECK_EQ(walk[i].slot, static_cast<uint32_t>(i));
  }
}

void test_update_cases() {
  using Case = msm::SchedulerModel::UpdateCase;
  msm::SchedulerModel scheduler;
  scheduler.start_job();
  auto sample = [&](std::initializer_list<uint32_t> tables) {
    for (uint32_t table : tables) {
      scheduler.issue(table, 0x100 + table, 4);
      scheduler.issue(table, 0x200 + table, 4);
    }
    return scheduler.end_sample();
  };
  CHECK_EQ(sample({1, 2, 3}) == Case::kFirstSample, true);
  CHECK_EQ(sample({1, 2, 3}) == Case::kSameOrder, true);
  CHECK_EQ(scheduler.index_table()[1].degree, 2u);
  CHECK_EQ(scheduler.index_table()[1].latest_bag_lines, 8u);
  // lines of tables 3 and 1 lie between table 2's two latest bags
  CHECK_EQ(scheduler.index_table()[1].next_interval, 16u);
  CHECK_EQ(sample({1, 3}) == Case::kChangedOrder, true);
  CHECK_EQ(scheduler.index_table().size(), size_t{3});
  CHECK_EQ(scheduler.index_table()[1].table, 2u);
  CHECK_EQ(scheduler.index_table()[1].degree, 1u);
  CHECK_EQ(scheduler.index_table()[2].degree, 3u);
  CHECK_EQ(sample({1, 2, 3}) == Case::kSameOrder, true);
  CHECK_EQ(scheduler.index_table()[1].degree, 2u);
  CHECK_EQ(sample({1, 4, 3}) == Case::kNewTable, true);
  CHECK_EQ(scheduler.index_table().size(), size_t{3});
  CHECK_EQ(scheduler.index_table()[1].table, 4u);
  CHECK_EQ(scheduler.index_table()[0].degree, 1u);
  // table 1's chain holds only the newest sample after the rebuild
  CHECK_EQ(scheduler.chain(1).size(), size_t{2});

  // prediction: three tables of 8 lines each, degree 1, over 20 lines
  CHECK_EQ(scheduler.predicted_lines(4, 20), uint64_t{20});
  CHECK_EQ(scheduler.predicted_lines(4, 100), uint64_t{24});

  // a new job invalidates the history
  scheduler.start_job();
  CHECK_EQ(scheduler.chain(1).size(), size_t{0});
  CHECK_EQ(scheduler.index_table().size(), size_t{0});
}

void test_history_wrap() {
  // a table whose previous row is more than 256 rows back gets no NextInterval
  msm::SchedulerModel scheduler;
  scheduler.start_job();
  scheduler.issue(1, 0x10, 1);
  for (int i = 0; i < 300; ++i) scheduler.issue(2, 0x20 + i, 1);
  scheduler.issue(1, 0x11, 1);
  scheduler.end_sample();
  CHECK_EQ(scheduler.chain(1).size(), size_t{1});
  CHECK_EQ(scheduler.chain(2).size(), size_t{8});
  CHECK_EQ(scheduler.history(scheduler.chain(2)[0]).next_interval, 0u);
}

// a table absent for more than 65,536 rows returns while the ring slot of its
// last row holds the row issued exactly 65,536 later, whose tag a 16-bit
// sequence would alias; the table keeps its entry and annotates no other row
void test_history_tag_wrap() {
  using Case = msm::SchedulerModel::UpdateCase;
  msm::SchedulerModel scheduler;
  scheduler.start_job();
  for (uint32_t table : {1u, 2u, 3u}) {
    for (uint32_t k = 0; k < 4; ++k) scheduler.issue(table, 0x1000 * table + k, 1);
  }
  CHECK_EQ(scheduler.end_sample() == Case::kFirstSample, true);
  const uint64_t last = 3;
  const uint64_t gap = 65537;

  // samples of tables 2 and 3 only, 2 lines a row, after the 8 lines they
  // had behind table 1 in the first sample
  uint64_t other_lines = 8;
  uint32_t samples = 0;
  while (scheduler.issued() < last + 1 + gap) {
    const uint64_t left = last + 1 + gap - scheduler.issued();
    const uint64_t rows = std::min<uint64_t>(left, 600);
    for (uint64_t k = 0; k < rows; ++k) scheduler.issue(2 + (k >= rows / 2), 0x10000 + k, 2);
    other_lines += 2 * rows;
    CHECK_EQ(scheduler.end_sample() == Case::kChangedOrder, true);
    ++samples;
  }
  CHECK_EQ(scheduler.index_table().size(), size_t{3});
  CHECK_EQ(scheduler.index_table()[0].table, 1u);
  CHECK_EQ(scheduler.index_table()[0].degree, 1u);

  const msm::SchedulerModel::HistoryEntry before = scheduler.history(static_cast<uint32_t>(last));
  CHECK_EQ(before.sequence, last + 65536);
  CHECK_EQ(before.table != 1u, true);
  scheduler.issue(1, 0x1100, 1);
  scheduler.issue(1, 0x1101, 1);
  scheduler.issue(2, 0x2100, 2);
  scheduler.issue(3, 0x3100, 2);
  const msm::SchedulerModel::HistoryEntry after = scheduler.history(static_cast<uint32_t>(last));
  CHECK_EQ(after.table, before.table);
  CHECK_EQ(after.next_known, before.next_known);
  CHECK_EQ(after.next_interval, before.next_interval);
  CHECK_EQ(scheduler.end_sample() == Case::kSameOrder, true);

  // the returning table: its own rows only, and the lines of the gap as its interval
  CHECK_EQ(scheduler.chain(1).size(), size_t{2});
  CHECK_EQ(scheduler.history(scheduler.chain(1)[0]).next_interval, 0u);
  CHECK_EQ(scheduler.index_table()[0].degree, 2u);
  CHECK_EQ(scheduler.index_table()[0].latest_bag_lines, 2u);
  CHECK_EQ(scheduler.index_table()[0].next_interval, static_cast<uint32_t>(other_lines));
  CHECK_EQ(samples > 100, true);
}


void test_spec_encoding() {
  msm::JobDesc job;
  job.tag = 0x1234;
  job.copy = 1;
  job.memory_mode = true;
  job.bf16_out = true;
  job.irq = true;
  job.batch = 0xABCDEF;
  job.tables = 256;
  job.table_list = 0x123456789AC0;
  job.out_addr = 0xFFFF00001000;
  job.bitmap_addr = 0x40;
  const msm::DescriptorWords words = msm::encode_job(job);
  CHECK_EQ(words[0], 0x000F1234u);
  CHECK_EQ(words[1], 0x00ABCDEFu);
  CHECK_EQ(words[2], 0x00000100u);
  CHECK_EQ(words[4], 0x56789AC0u);
  CHECK_EQ(words[5], 0x00001234u);
  CHECK_EQ(words[7], 0x0000FFFFu);
  CHECK_EQ(words[8], 0x00000040u);
  CHECK_EQ(msm::decode_job(words).out_addr, job.out_addr);

  msm::MapEntry entry;
  entry.dim = 256;
  entry.count = 16;
  entry.ranges[2] = msm::Range{0x11223344, msm::Tier::kOnChip, msm::RowFormat::kInt8, 0x5566,
                               0x3FFFFFFABCDull};
  const auto stage = msm::encode_map_word(entry);
  CHECK_EQ(msm::encode_map_meta(entry), 0x00002010u);
  CHECK_EQ(stage[6], 0x11223344u);
  CHECK_EQ(stage[7], 0xABCD5566u);
  CHECK_EQ(stage[8], 0x1FFFFFFFu);
  const msm::MapEntry back = msm::decode_map(msm::encode_map_meta(entry), stage);
  CHECK_EQ(back.ranges[2].base, entry.ranges[2].base);
  CHECK_EQ(back.ranges[2].format == msm::RowFormat::kInt8, true);
  CHECK_EQ(back.exp_offset, 0);
  entry.exp_offset = -16;
  entry.ranges[3] = msm::Range{5, msm::Tier::kOffChip, msm::RowFormat::kE5m2, 1, 0};
  CHECK_EQ(msm::encode_map_meta(entry), 0x00042010u);
  CHECK_EQ(msm::encode_map_word(entry)[11], 0x28000000u);
  entry.exp_offset = -1;
  CHECK_EQ(msm::encode_map_meta(entry), 0x0007E010u);
  CHECK_EQ(msm::decode_map(0x0007E010u, stage).exp_offset, -1);
  CHECK_EQ(msm::decode_map(0x00042010u, stage).exp_offset, -16);
  CHECK_EQ(msm::decode_map(0x0003C010u, stage).exp_offset, 15);
  CHECK_EQ(msm::decode_map(0x0003C010u, msm::encode_map_word(entry)).ranges[3].format == msm::RowFormat::kE5m2, true);

  const msm::LogEntry log = msm::decode_log(0x00012305, 0xBEEF0010);
  CHECK_EQ(log.table, 5u);
  CHECK_EQ(log.sample, 0x123u);
  CHECK_EQ(log.cause, 0x10u);
  CHECK_EQ(log.tag, 0xBEEFu);
  CHECK_EQ(msm::tuser_value(0xFFFF, true), 0x1FFFFu);
  CHECK_EQ(msm::table_port(0x40), 1u);
  CHECK_EQ(msm::table_port(0x3F), 0u);
  CHECK_EQ(msm::table_port(0xC0), 0u);
}

void test_register_model() {
  msm::ReferenceModel model;
  msm::RegisterModel regs(model);
  std::optional<uint32_t> data;
  CHECK_EQ(regs.read(msm::reg::kId, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0x4D534D03u);
  CHECK_EQ(regs.read(0x001C, data), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(0x0408, 1, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.read(msm::reg::kMergeWindow, data), msm::reg::kOkay);
  CHECK_EQ(*data, 192u);

  // job in entry 0 naming copy 1
  msm::JobDesc job;
  job.copy = 1;
  const auto words = msm::encode_job(job);
  for (unsigned w = 0; w < 16; ++w) CHECK_EQ(regs.write(msm::reg::kRing + 4 * w, words[w], 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kRingProd, 65, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kRingProd, 1, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kRingProd, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kRing + 8, 5, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kRing + 64, 5, 0xF), msm::reg::kOkay);

  // map commit to the copy in use is refused, the other copy accepted
  CHECK_EQ(regs.write(msm::reg::kMapMeta, (128 << 5) | 1, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 7 | (1u << 8) | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(model.map(1, 7).dim, 0u);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 7 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kOkay);
  CHECK_EQ(model.map(0, 7).dim, 128u);
  CHECK_EQ(regs.write(msm::reg::kMapMeta, 257 << 5, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 8 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
  // a write with any strobe low is refused and starts no command
  CHECK_EQ(regs.write(msm::reg::kMapMeta, 32 << 5, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 9 | msm::reg::kMapCmdWrite, 0x0), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 9 | msm::reg::kMapCmdWrite, 0x7), msm::reg::kSlvErr);
  CHECK_EQ(model.map(0, 9).dim, 0u);
  CHECK_EQ(regs.write(msm::reg::kSchedMargin, 5, 0x1), msm::reg::kSlvErr);
  CHECK_EQ(regs.read(msm::reg::kSchedMargin, data), msm::reg::kOkay);
  CHECK_EQ(*data, 64u);
  CHECK_EQ(regs.write(msm::reg::kRing + 64, 6, 0xE), msm::reg::kSlvErr);
  CHECK_EQ(regs.read(msm::reg::kRing + 64, data), msm::reg::kOkay);
  CHECK_EQ(*data, 5u);

  // read-only and write-only registers
  CHECK_EQ(regs.write(msm::reg::kId, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kStatus, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kRingCons, 1, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kJobStatus + 4 * 63, 1, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kCycles, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kErrors, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kEccAddr + 1, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kLandOcc, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kLandPeak, 5, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kLandPeak, 5, 0x7), msm::reg::kSlvErr);
  CHECK_EQ(regs.read(msm::reg::kLandOcc, data), msm::reg::kOkay);
  CHECK_EQ(data.has_value(), false);
  CHECK_EQ(regs.read(msm::reg::kLandPeak, data), msm::reg::kOkay);
  CHECK_EQ(data.has_value(), false);
  // the backward counters follow LAND_PEAK, then the map ends
  CHECK_EQ(regs.read(msm::reg::kLandPeak + 4, data), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kRowsSkipped, 0, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(regs.read(msm::reg::kTbl1Writes + 4, data), msm::reg::kSlvErr);
  CHECK_EQ(regs.write(msm::reg::kIrqStatus, 3, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kErrlogPop, 0, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.read(msm::reg::kErrlogPop + 2, data), msm::reg::kSlvErr);
  CHECK_EQ(*data, 0u);

  // completion frees entry 0 and copy 1
  regs.complete_job();
  CHECK_EQ(regs.write(msm::reg::kRing + 8, 5, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapMeta, 64 << 5, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 7 | (1u << 8) | msm::reg::kMapCmdWrite, 0xF), msm::reg::kOkay);
  CHECK_EQ(model.map(1, 7).dim, 64u);
  // ring full at 64 pending, not beyond
  CHECK_EQ(regs.write(msm::reg::kRingProd, 65, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kRingProd, 66, 0xF), msm::reg::kSlvErr);
}


// an owned window that wraps past entry 63: entries below RING_CONS mod 64
// are owned, and a copy named only there is in use
void test_register_fp8_map() {
  msm::ReferenceModel model;
  msm::RegisterModel regs(model);
  std::optional<uint32_t> data;
  // exp_offset -16 and 15 read back from MAP_META, and bits above 18 are not held
  CHECK_EQ(regs.write(msm::reg::kMapMeta, 0xFFF80000u | (16u << 14) | (64 << 5) | 2, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.read(msm::reg::kMapMeta, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0x00040802u);

  // range 1 of 2 with fmt 6, then 7: refused, the entry unchanged
  msm::MapEntry entry;
  entry.dim = 64;
  entry.count = 2;
  entry.exp_offset = -16;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kE4m3, 1, 0x40};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOnChip, static_cast<msm::RowFormat>(6), 1, 0};
  auto stage = [&](const msm::MapEntry& staged) {
    const auto words = msm::encode_map_word(staged);
    for (unsigned w = 0; w < msm::reg::kStageWords; ++w) {
      CHECK_EQ(regs.write(msm::reg::kMapStage + 4 * w, words[w], 0xF), msm::reg::kOkay);
    }
    CHECK_EQ(regs.write(msm::reg::kMapMeta, msm::encode_map_meta(staged), 0xF), msm::reg::kOkay);
  };
  stage(entry);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(model.map(0, 4).dim, 0u);
  CHECK_EQ(regs.read(msm::reg::kMapCmd, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0u);
  entry.ranges[1].format = static_cast<msm::RowFormat>(7);
  stage(entry);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
  CHECK_EQ(model.map(0, 4).dim, 0u);

  // fmt 7 at or above count is not checked
  entry.count = 1;
  stage(entry);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kOkay);
  CHECK_EQ(model.map(0, 4).dim, 64u);
  CHECK_EQ(model.map(0, 4).exp_offset, -16);
  CHECK_EQ(model.map(0, 4).ranges[0].format == msm::RowFormat::kE4m3, true);

  // E5M2 at k = 15 into the other copy, then both read back
  entry.count = 2;
  entry.exp_offset = 15;
  entry.ranges[1].format = msm::RowFormat::kE5m2;
  stage(entry);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4 | (1u << 8) | msm::reg::kMapCmdWrite, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4, 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.read(msm::reg::kMapMeta, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0x00040801u);
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 4 | (1u << 8), 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.read(msm::reg::kMapMeta, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0x0003C802u);
  CHECK_EQ(regs.read(msm::reg::kMapStage + 4 * 5, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0x2C000000u);
  // a table never committed reads meta 0
  CHECK_EQ(regs.write(msm::reg::kMapCmd, 5 | (1u << 8), 0xF), msm::reg::kOkay);
  CHECK_EQ(regs.read(msm::reg::kMapMeta, data), msm::reg::kOkay);
  CHECK_EQ(*data, 0u);
}

void test_register_ring_wrap() {
  for (uint32_t consumer : {60u, 124u}) {
    msm::ReferenceModel model;
    msm::RegisterModel regs(model);
    while (regs.producer() != consumer) {
      const uint32_t next = std::min(regs.producer() + 32, consumer);
      CHECK_EQ(regs.write(msm::reg::kRingProd, next, 0xF), msm::reg::kOkay);
      while (regs.consumer() != next) regs.complete_job();
    }
    msm::JobDesc job;
    for (unsigned k = 0; k < 8; ++k) {
      job.copy = k < 4 ? 0 : 1;
      const unsigned entry = (consumer + k) & 63;
      const auto words = msm::encode_job(job);
      for (unsigned w = 0; w < 16; ++w) {
        CHECK_EQ(regs.write(msm::reg::kRing + 64 * entry + 4 * w, words[w], 0xF), msm::reg::kOkay);
      }
    }
    CHECK_EQ(regs.write(msm::reg::kRingProd, (consumer + 8) & 0x7F, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 1, 5, 0xF), msm::reg::kSlvErr);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 3 + 60, 5, 0xF), msm::reg::kSlvErr);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 61, 5, 0xF), msm::reg::kSlvErr);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 4, 5, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 59 + 60, 5, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kMapMeta, (16 << 5) | 1, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kMapCmd, 6 | (1u << 8) | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
    CHECK_EQ(model.map(1, 6).dim, 0u);
    // the four jobs of copy 0 complete: copy 0 and entries 60 to 63 are free
    for (unsigned k = 0; k < 4; ++k) regs.complete_job();
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 61, 5, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kRing + 64 * 1, 5, 0xF), msm::reg::kSlvErr);
    CHECK_EQ(regs.write(msm::reg::kMapCmd, 6 | msm::reg::kMapCmdWrite, 0xF), msm::reg::kOkay);
    CHECK_EQ(regs.write(msm::reg::kMapCmd, 6 | (1u << 8) | msm::reg::kMapCmdWrite, 0xF), msm::reg::kSlvErr);
  }
}

// the register header software uses must agree with the offsets and fields
// taken from the interface specification
void test_register_header() {
#if __has_include("msm_regs.h")
  CHECK_EQ(MSM_REG_ID, msm::reg::kId);
  CHECK_EQ(MSM_ID_RESET, msm::reg::kIdValue);
  CHECK_EQ(MSM_REG_CTRL, msm::reg::kCtrl);
  CHECK_EQ(MSM_CTRL_FULL_CREDIT_MASK, msm::reg::kCtrlFullCredit);
  CHECK_EQ(MSM_REG_STATUS, msm::reg::kStatus);
  CHECK_EQ(MSM_STATUS_HALTED_MASK, msm::reg::kStatusHalted);
  CHECK_EQ(MSM_REG_RING_PROD, msm::reg::kRingProd);
  CHECK_EQ(MSM_REG_RING_CONS, msm::reg::kRingCons);
  CHECK_EQ(MSM_REG_MERGE_WINDOW, msm::reg::kMergeWindow);
  CHECK_EQ(MSM_MERGE_WINDOW_RESET, 192u);
  CHECK_EQ(MSM_REG_SCHED_MARGIN, msm::reg::kSchedMargin);
  CHECK_EQ(MSM_SCHED_MARGIN_RESET, 64u);
  CHECK_EQ(MSM_REG_MAP_META, msm::reg::kMapMeta);
  CHECK_EQ(MSM_MAP_META_COUNT_SHIFT, 0);
  CHECK_EQ(MSM_MAP_META_DIM_SHIFT, 5);
  CHECK_EQ(MSM_MAP_META_EXP_OFFSET_SHIFT, 14);
  CHECK_EQ(MSM_MAP_META_EXP_OFFSET_MASK, 0x1Fu << 14);
  CHECK_EQ(MSM_FMT_E4M3, static_cast<int>(msm::RowFormat::kE4m3));
  CHECK_EQ(MSM_FMT_E5M2, static_cast<int>(msm::RowFormat::kE5m2));
  CHECK_EQ(MSM_REG_MAP_CMD, msm::reg::kMapCmd);
  CHECK_EQ(MSM_MAP_CMD_WRITE_MASK, msm::reg::kMapCmdWrite);
  CHECK_EQ(MSM_MAP_CMD_BUSY_MASK, msm::reg::kMapCmdBusy);
  CHECK_EQ(MSM_REG_MAP_STAGE(5), msm::reg::kMapStage + 20);
  CHECK_EQ(MSM_REG_JOB_STATUS(63), msm::reg::kJobStatus + 252);
  CHECK_EQ(MSM_REG_IRQ_STATUS, msm::reg::kIrqStatus);
  CHECK_EQ(MSM_REG_IRQ_ENABLE, msm::reg::kIrqEnable);
  CHECK_EQ(MSM_REG_ERRLOG_COUNT, msm::reg::kErrlogCount);
  CHECK_EQ(MSM_REG_ERRLOG_OVERFLOW, msm::reg::kErrlogOverflow);
  CHECK_EQ(MSM_REG_ERRLOG_HEAD0, msm::reg::kErrlogHead0);
  CHECK_EQ(MSM_REG_ERRLOG_HEAD1, msm::reg::kErrlogHead1);
  CHECK_EQ(MSM_REG_ERRLOG_POP, msm::reg::kErrlogPop);
  CHECK_EQ(MSM_REG_ECC_ADDR, msm::reg::kEccAddr);
  CHECK_EQ(MSM_REG_CYCLES, msm::reg::kCycles);
  CHECK_EQ(MSM_REG_OFF_WAIT, msm::reg::kOffWait);
  CHECK_EQ(MSM_REG_ON_ROWS, msm::reg::kOnRows);
  CHECK_EQ(MSM_REG_OFF_ROWS, msm::reg::kOffRows);
  CHECK_EQ(MSM_REG_BAGS, msm::reg::kBags);
  CHECK_EQ(MSM_REG_MERGES, msm::reg::kMerges);
  CHECK_EQ(MSM_REG_TBL1_BEATS, msm::reg::kTbl1Beats);
  CHECK_EQ(MSM_REG_OUT_STALL, msm::reg::kOutStall);
  CHECK_EQ(MSM_REG_ERRORS, msm::reg::kErrors);
  CHECK_EQ(MSM_REG_LAND_OCC, msm::reg::kLandOcc);
  CHECK_EQ(MSM_REG_LAND_PEAK, msm::reg::kLandPeak);
  CHECK_EQ(MSM_LAND_PEAK_LINES_MASK, msm::reg::kLandPeakMask);
  CHECK_EQ(MSM_REG_RING_BASE, msm::reg::kRing);
  CHECK_EQ(MSM_ERRLOG_DEPTH, 32);
  CHECK_EQ(MSM_RANGE_TIER_MASK, 1u << 26);
  CHECK_EQ(MSM_RANGE_FMT_SHIFT, 27);
  CHECK_EQ(MSM_RANGE_BASE_BIT, 48);
  CHECK_EQ(MSM_ERR_ROW_RESP_MASK, uint32_t{msm::kCauseRowResp});
  CHECK_EQ(MSM_ERR_ECC_UNCORR_MASK, uint32_t{msm::kCauseEccUncorr});
  CHECK_EQ(MSM_ERR_ROW_ADDR_MASK, uint32_t{msm::kCauseRowAddr});
  CHECK_EQ(MSM_ERR_BAG_BAD_MASK, uint32_t{msm::kCauseBagBad});
  CHECK_EQ(MSM_ERR_CSR_RESP_MASK, uint32_t{msm::kCauseCsrResp});
  CHECK_EQ(MSM_ERR_TLIST_RESP_MASK, uint32_t{msm::kCauseTlistResp});
  CHECK_EQ(MSM_ERR_TABLE_BAD_MASK, uint32_t{msm::kCauseTableBad});
  CHECK_EQ(MSM_ERR_OUT_RESP_MASK, uint32_t{msm::kCauseOutResp});
  CHECK_EQ(MSM_ERR_REF_BAD_MASK, uint32_t{msm::kCauseRefBad});
  CHECK_EQ(MSM_ERR_ROW_ORDER_MASK, uint32_t{msm::kCauseRowOrder});
  CHECK_EQ(MSM_ERR_TARGET_FMT_MASK, uint32_t{msm::kCauseTargetFmt});
  CHECK_EQ(MSM_ERR_STRIDE_SHORT_MASK, uint32_t{msm::kCauseStrideShort});
  CHECK_EQ(MSM_ERR_WR_RESP_MASK, uint32_t{msm::kCauseWrResp});
  CHECK_EQ(MSM_JOB_STATUS_ERR_MASK, msm::kCauseMask);
  CHECK_EQ(MSM_JOB_STATUS_TAG_SHIFT, 16);
  CHECK_EQ(MSM_ERRLOG_HEAD1_CAUSE_MASK, msm::kCauseMask);
  CHECK_EQ(MSM_ERRLOG_HEAD1_TAG_SHIFT, 16);
  CHECK_EQ(MSM_TUSER_TAG_MASK, 0x1FFFEu);
  CHECK_EQ(MSM_HOST_ID_INDICES, 2);
#if defined(MSM_REG_ROWS_UPDATED)
  CHECK_EQ(MSM_REG_ROWS_UPDATED, msm::reg::kRowsUpdated);
  CHECK_EQ(MSM_REG_ROWS_SKIPPED, msm::reg::kRowsSkipped);
  CHECK_EQ(MSM_REG_TBL0_WRITES, msm::reg::kTbl0Writes);
  CHECK_EQ(MSM_REG_TBL1_WRITES, msm::reg::kTbl1Writes);
#else
  std::printf("  register header has no backward counters\n");
  ++checks_failed;
#endif
#else
  std::printf("  register header not found\n");
  ++checks_failed;
#endif
}


void test_backward_arithmetic() {
  using msm::fp32_div;
  using msm::fp32_sqrt;
  using msm::fp32_sub;
  CHECK_EQ(fp32_sqrt(0x40000000), 0x3FB504F3u);  // sqrt 2 correctly rounded
  CHECK_EQ(fp32_sqrt(0x00000001), 0x1A3504F3u);  // of the smallest subnormal
  CHECK_EQ(fp32_sqrt(0x80000000), 0x80000000u);  // sqrt -0 is -0
  CHECK_EQ(fp32_sqrt(0xBF800000), msm::kCanonicalNan);
  CHECK_EQ(fp32_sqrt(0x7F800000), 0x7F800000u);
  CHECK_EQ(fp32_div(0x3F800000, 0x40400000), 0x3EAAAAABu);
  CHECK_EQ(fp32_div(0x3F800000, 0x00000000), 0x7F800000u);
  CHECK_EQ(fp32_div(0x00000000, 0x00000000), msm::kCanonicalNan);
  CHECK_EQ(fp32_div(0x00800000, 0x40000000), 0x00400000u);  // into subnormal
  CHECK_EQ(fp32_sub(0x3F800000, 0x3F800000), 0x00000000u);  // x - x is +0
  CHECK_EQ(fp32_sub(0x80000000, 0x00000000), 0x80000000u);  // -0 - +0 is -0
  CHECK_EQ(fp32_sub(0x00000002, 0x00000001), 0x00000001u);
  CHECK_EQ(fp32_sub(0x7F800000, 0x7F800000), msm::kCanonicalNan);

  // FP16 rounding, checked by hand and against the compiler's _Float16
  CHECK_EQ(msm::fp32_to_fp16_rne(0x477FE000), uint16_t{0x7BFF});  // 65504
  CHECK_EQ(msm::fp32_to_fp16_rne(0x477FF000), uint16_t{0x7C00});  // tie above max overflows
  CHECK_EQ(msm::fp32_to_fp16_rne(0x477FEFFF), uint16_t{0x7BFF});
  CHECK_EQ(msm::fp32_to_fp16_rne(0xC77FF000), uint16_t{0xFC00});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x33800000), uint16_t{0x0001});  // 2^-24
  CHECK_EQ(msm::fp32_to_fp16_rne(0x33000000), uint16_t{0x0000});  // 2^-25 ties to zero
  CHECK_EQ(msm::fp32_to_fp16_rne(0x33000001), uint16_t{0x0001});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x33C00000), uint16_t{0x0002});  // 1.5 ulp ties to even
  CHECK_EQ(msm::fp32_to_fp16_rne(0x387FE000), uint16_t{0x0400});  // subnormal rounds into normal
  CHECK_EQ(msm::fp32_to_fp16_rne(0x3F801000), uint16_t{0x3C00});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x3F803000), uint16_t{0x3C02});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x80000000), uint16_t{0x8000});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x00000001), uint16_t{0x0000});
  CHECK_EQ(msm::fp32_to_fp16_rne(0x7F800000), uint16_t{0x7C00});
  CHECK_EQ(msm::fp32_to_fp16_rne(0xFFC12345), uint16_t{0x7E00});
#if defined(__FLT16_MAX__)
  uint32_t mismatches = 0;
  for (uint64_t bits = 0; bits < (1ull << 32); bits += 0x1235) {
    const uint32_t f = static_cast<uint32_t>(bits);
    if (msm::fp32_is_nan(f)) continue;
    const _Float16 half = static_cast<_Float16>(msm::bits_to_float(f));
    uint16_t expected;
    std::memcpy(&expected, &half, 2);
    if (msm::fp32_to_fp16_rne(f) != expected && ++mismatches <= 4) {
      std::printf("  fp16 of 0x%08x: 0x%04x, _Float16 0x%04x\n", f, msm::fp32_to_fp16_rne(f), expected);
    }
  }
  CHECK_EQ(mismatches, 0u);
#endif

  // lane order of the squares: 2^24 and 1 in lane 0 round to 2^24 before
  // lane 1 adds its 1, where a running sum would reach 2^24 + 2
  std::vector<uint32_t> g(17, 0);
  g[0] = 0x45800000;  // 2^12
  g[16] = 0x3F800000;
  g[1] = 0x3F800000;
  CHECK_EQ(msm::adagrad_square_sum(g), 0x4B800000u);
  // beat 4 shares partial 0 with beat 0, where its square is lost, and beat
  // 1 has its own; with beats 1 and 4 in one partial the sum is 2^24 + 2
  g.assign(80, 0);
  g[0] = 0x45800000;
  g[64] = 0x3F800000;
  g[16] = 0x3F800000;
  CHECK_EQ(msm::adagrad_square_sum(g), 0x4B800000u);
  // lanes pair in order: (l0 + l1) + (l2 + l3) with l0 = 2^24, l1 = l2 = 1, l3 = 0
  g.assign(16, 0);
  g[0] = 0x45800000;
  g[1] = 0x3F800000;
  g[2] = 0x3F800000;
  CHECK_EQ(msm::adagrad_square_sum(g), 0x4B800000u);
  g[3] = 0x3F800000;
  CHECK_EQ(msm::adagrad_square_sum(g), 0x4B800001u);

  // SGD: 1 - 0.5 * 0.25
  msm::OptimizerStep step = msm::optimizer_step(false, {0x3F800000}, {0x3E800000}, 0, 0x3F000000, 0);
  CHECK_EQ(step.w[0], 0x3F600000u);
  // Adagrad, D = 1: q = 4, a' = 0 + 4 R[1], m = 1 / (2 + 0), w' = 3 - 0.5 * 2
  step = msm::optimizer_step(true, {0x40400000}, {0x40000000}, 0, 0x3F800000, 0);
  CHECK_EQ(step.square_sum, 0x40800000u);
  CHECK_EQ(step.state, 0x40800000u);
  CHECK_EQ(step.multiplier, 0x3F000000u);
  CHECK_EQ(step.w[0], 0x40000000u);
  // D = 4: q = 4, q R[4] = 1, a' = 3 + 1, m = 1 / (2 + 2)
  step = msm::optimizer_step(true, std::vector<uint32_t>(4, 0x3F800000), std::vector<uint32_t>(4, 0x3F800000),
                             0x40400000, 0x3F800000, 0x40000000);
  CHECK_EQ(step.state, 0x40800000u);
  CHECK_EQ(step.multiplier, 0x3E800000u);
  CHECK_EQ(step.w[3], 0x3F400000u);
  // D = 3: 3 R[3] = 1.00000003 rounds to 1, sqrt(1 + 1) correctly rounded
  step = msm::optimizer_step(true, std::vector<uint32_t>(3, 0), std::vector<uint32_t>(3, 0x3F800000), 0x3F800000,
                             0x3F800000, 0);
  CHECK_EQ(step.state, 0x40000000u);
  CHECK_EQ(step.multiplier, msm::fp32_div(0x3F800000, 0x3FB504F3));
  CHECK_EQ(step.multiplier, 0x3F3504F3u);
  // a negative state gives NaN everywhere, canonical in each format
  step = msm::optimizer_step(true, {0x3F800000}, {0x3F800000}, 0xC0000000, 0x3F800000, 0);
  CHECK_EQ(step.multiplier, msm::kCanonicalNan);
  CHECK_EQ(step.w[0], msm::kCanonicalNan);
  uint8_t packed[4] = {};
  msm::pack_row(msm::RowFormat::kFp16, step.w, packed);
  CHECK_EQ(packed[0] | (packed[1] << 8), 0x7E00);
  msm::pack_row(msm::RowFormat::kBf16, step.w, packed);
  CHECK_EQ(packed[0] | (packed[1] << 8), 0x7FC0);
  // subnormal row values are kept
  step = msm::optimizer_step(false, {0x00000002}, {0x00000001}, 0, 0x3F800000, 0);
  CHECK_EQ(step.w[0], 0x00000001u);

  // the gradient sum: 1, 2^24, 1, -2^24, 1 in four partials gives 3
  std::vector<std::vector<uint32_t>> terms{{0x3F800000}, {0x4B800000}, {0x3F800000}, {0xCB800000}, {0x3F800000}};
  CHECK_EQ(msm::gradient_sum(terms, 1)[0], 0x40400000u);
  // a single -0 term gives +0
  CHECK_EQ(msm::gradient_sum({{0x80000000}}, 1)[0], 0x00000000u);
}

// a backward job over one table: table descriptor, unique rows, offsets,
// references and gradients laid out in the fixture's memories
struct BackwardFixture : Fixture {
  msm::BackwardTableDesc table;
  msm::JobDesc job;
  uint32_t next_ref = 0;

  BackwardFixture(uint32_t number, const msm::MapEntry& entry) {
    model.set_map(0, number, entry);
    table.table = number;
    table.offsets = 0x10000;
    table.refs = 0x20000;
    table.factors_addr = 0x30000;
    table.rows = 0x40000;
    table.grad_addr = 0x800000;
    table.grad_rows = 64;
    table.grad_pitch = 4;
    table.state_addr = 0x900000;
    job.tag = 0x51;
    job.tables = 1;
    job.table_list = 0x1000;
    job.backward = true;
    job.lr = 0x3F800000;
  }

  void bags(const std::vector<uint32_t>& rows, const std::vector<std::vector<uint32_t>>& refs) {
    table.unique_count = static_cast<uint32_t>(rows.size());
    std::vector<uint32_t> offsets{0};
    std::vector<uint32_t> flat;
    for (const auto& bag : refs) {
      flat.insert(flat.end(), bag.begin(), bag.end());
      offsets.push_back(static_cast<uint32_t>(flat.size()));
    }
    host.write(table.rows, rows.data(), 4 * rows.size());
    host.write(table.offsets, offsets.data(), 4 * offsets.size());
    if (!flat.empty()) host.write(table.refs, flat.data(), 4 * flat.size());
    uint8_t raw[64];
    msm::encode_backward_table(table, raw);
    host.write(job.table_list, raw, sizeof raw);
  }

  // FP32 gradient row r with every element v
  void gradient(uint32_t r, uint32_t dim, uint32_t value) {
    for (uint32_t e = 0; e < dim; ++e) offchip.write32(table.grad_addr + 64ull * table.grad_pitch * r + 4 * e, value);
  }

  msm::JobResult run() { return model.run_job(job, memories()); }
};

void test_backward_encoding() {
  msm::JobDesc job;
  job.tag = 0x4321;
  job.backward = true;
  job.adagrad = true;
  job.bf16_grad = true;
  job.lr = 0x3C23D70A;
  job.eps = 0x322BCC77;
  job.tables = 3;
  const msm::DescriptorWords words = msm::encode_job(job);
  CHECK_EQ(words[0], 0x00704321u);
  CHECK_EQ(words[10], 0x3C23D70Au);
  CHECK_EQ(words[11], 0x322BCC77u);
  const msm::JobDesc back = msm::decode_job(words);
  CHECK_EQ(back.backward && back.adagrad && back.bf16_grad, true);
  CHECK_EQ(back.eps, job.eps);

  msm::BackwardTableDesc table;
  table.table = 0xA5;
  table.factors = true;
  table.unique_count = 0xFFFFFF;
  table.offsets = 0x123456789ABC;
  table.refs = 0x0000DEADBEE0;
  table.factors_addr = 0xFFFFFFFFFFFC;
  table.rows = 0x000100000004;
  table.grad_addr = 0x7FFFFFFFFFC0;
  table.grad_rows = 0xFFFFFFFF;
  table.grad_pitch = 16;
  table.state_addr = 0x000000001000;
  uint8_t raw[64];
  msm::encode_backward_table(table, raw);
  uint32_t w[16];
  std::memcpy(w, raw, 64);
  CHECK_EQ(w[0], 0x000004A5u);
  CHECK_EQ(w[1], 0x00FFFFFFu);
  CHECK_EQ(w[2], 0x56789ABCu);
  CHECK_EQ(w[3], 0x00001234u);
  CHECK_EQ(w[8], 0x00000004u);
  CHECK_EQ(w[9], 0x00000001u);
  CHECK_EQ(w[11], 0x00007FFFu);
  CHECK_EQ(w[12], 0xFFFFFFFFu);
  CHECK_EQ(w[13], 0x00000010u);
  CHECK_EQ(w[14], 0x00001000u);
  const msm::BackwardTableDesc decoded = msm::decode_backward_table(raw);
  CHECK_EQ(decoded.factors_addr, table.factors_addr);
  CHECK_EQ(decoded.grad_pitch, 16u);
  CHECK_EQ(decoded.factors, true);
  CHECK_EQ(msm::job_status_value(0x51, msm::kCauseWrResp), 0x00511000u);
  CHECK_EQ(msm::decode_log(0x00000305, 0x00511F00).cause, 0x1F00u);
}

void test_backward_table_check() {
  msm::MapEntry entry;
  entry.dim = 100;  // FP32 gradients take 7 lines, BF16 ones 4
  entry.count = 1;
  entry.ranges[0] = msm::Range{99, msm::Tier::kOffChip, msm::RowFormat::kFp32, 8, 0x4000};
  BackwardFixture fixture(12, entry);
  fixture.bags({1}, {{0}});
  fixture.gradient(0, 100, 0);
  auto outcome = [&](uint32_t pitch, uint64_t grad_addr, bool bf16) {
    fixture.table.grad_pitch = pitch;
    fixture.table.grad_addr = grad_addr;
    fixture.job.bf16_grad = bf16;
    fixture.bags({1}, {{0}});
    return fixture.run().err;
  };
  CHECK_EQ(outcome(8, 0x800000, false), 0u);
  CHECK_EQ(outcome(4, 0x800000, false), uint32_t{msm::kCauseTableBad});  // below 7 lines
  CHECK_EQ(outcome(4, 0x800000, true), 0u);
  CHECK_EQ(outcome(16, 0x800000 + 64 * 8, false), uint32_t{msm::kCauseTableBad});  // not aligned to 16 lines
  CHECK_EQ(outcome(16, 0x800000 + 64 * 16 + 63, false), 0u);  // bits 5:0 ignored
  CHECK_EQ(outcome(12, 0x800000, false), uint32_t{msm::kCauseTableBad});
  CHECK_EQ(outcome(32, 0x800000, false), uint32_t{msm::kCauseTableBad});
  CHECK_EQ(outcome(0, 0x800000, false), uint32_t{msm::kCauseTableBad});
  const msm::JobResult aborted = fixture.run();
  CHECK_EQ(aborted.aborted, true);
  CHECK_EQ(aborted.log.size(), size_t{1});
  CHECK_EQ(aborted.log[0].table, 12u);
  CHECK_EQ(aborted.stats.bags, uint64_t{0});
  outcome(8, 0x800000, false);
  fixture.host_errors.set(0x1000, 2);
  CHECK_EQ(fixture.run().err, uint32_t{msm::kCauseTlistResp});
  fixture.host_errors.clear();
  fixture.job.tables = 0;
  CHECK_EQ(fixture.run().err, uint32_t{msm::kCauseTableBad});
  // every unique row without references: success, nothing read or written
  fixture.job.tables = 1;
  fixture.bags({1, 2}, {{}, {}});
  const msm::JobResult empty = fixture.run();
  CHECK_EQ(empty.err, 0u);
  CHECK_EQ(empty.stats.bags + empty.stats.rows_skipped + empty.writes.size(), uint64_t{0});
}

void test_backward_sgd_writes() {
  // FP16 rows of 40 elements (80 bytes, 2 lines), stride 2, off-chip and on chip
  msm::MapEntry entry;
  entry.dim = 40;
  entry.count = 2;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kFp16, 2, 0x4000};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOnChip, msm::RowFormat::kFp16, 2, 100};
  BackwardFixture fixture(7, entry);
  for (uint32_t row = 0; row < 10; ++row) {
    for (uint32_t e = 0; e < 40; ++e) fixture.offchip.write((0x4000 + 2 * row) * 64 + 2 * e, "\x00\x3c", 2);  // 1.0
  }
  uint8_t line[64];
  for (unsigned b = 0; b < 64; b += 2) {
    line[b] = 0x00;
    line[b + 1] = 0x40;  // 2.0
  }
  for (uint32_t l = 100; l < 120; ++l) fixture.tier.write_line(l, line, ~0ull);
  // row 3 off-chip: refs 0, 1, 2, 3, 4 hold 1, 2^24, 1, -2^24, 1 (g = 3);
  // row 12 on chip: ref 5 holds 0.25
  const uint32_t values[6] = {0x3F800000, 0x4B800000, 0x3F800000, 0xCB800000, 0x3F800000, 0x3E800000};
  for (uint32_t r = 0; r < 6; ++r) fixture.gradient(r, 40, values[r]);
  fixture.job.lr = 0x3E000000;  // 0.125
  fixture.bags({3, 12}, {{0, 1, 2, 3, 4}, {5}});
  const msm::JobResult result = fixture.run();
  CHECK_EQ(result.err, 0u);
  CHECK_EQ(result.stats.bags, uint64_t{2});
  CHECK_EQ(result.stats.rows_updated, uint64_t{2});
  CHECK_EQ(result.stats.rows_onchip, uint64_t{1});
  CHECK_EQ(result.stats.rows_offchip, uint64_t{7});
  CHECK_EQ(result.writes.size(), size_t{1});
  const msm::ExpectedWrite& write = result.writes[0];
  CHECK_EQ(write.address, uint64_t{(0x4000 + 6) * 64});
  CHECK_EQ(write.port, msm::table_port(0x4006));
  CHECK_EQ(write.data.size(), size_t{2});
  CHECK_EQ(write.strobes[0], ~0ull);
  CHECK_EQ(write.strobes[1], 0xFFFFull);
  // 1 - 0.125 * 3 = 0.625, FP16 0x3900
  CHECK_EQ(write.data[0][0] | (write.data[0][1] << 8), 0x3900);
  CHECK_EQ(write.data[1][14] | (write.data[1][15] << 8), 0x3900);
  CHECK_EQ(write.data[1][16], 0);
  // the tier row: 2 - 0.125 * 0.25 = 1.96875, FP16 0x3FE0; its second line is partial
  CHECK_EQ(result.tier_writes.size(), size_t{2});
  CHECK_EQ(result.tier_writes[0].line, 100u + 2 * 2);
  CHECK_EQ(result.tier_writes[0].strobe, ~0ull);
  CHECK_EQ(result.tier_writes[1].strobe, 0xFFFFull);
  CHECK_EQ(result.tier_writes[1].data[0] | (result.tier_writes[1].data[1] << 8), 0x3FE0);

  // a forward job reading row 3 through the overlay sees the update
  fixture.overlay.write(0x4006, write.data[0].data(), write.strobes[0], false, fixture.offchip);
  fixture.overlay.write(0x4007, write.data[1].data(), write.strobes[1], false, fixture.offchip);
  fixture.Fixture::table(0, 7, msm::PoolMode::kSum);
  const uint32_t offsets[2] = {0, 1};
  fixture.host.write(0x10000, offsets, sizeof offsets);
  const uint32_t index = 3;
  fixture.host.write(0x20000, &index, 4);
  msm::JobDesc forward;
  forward.batch = 1;
  forward.tables = 1;
  forward.table_list = 0x1000;
  const msm::JobResult seen = fixture.model.run_job(forward, fixture.memories());
  uint32_t pooled;
  std::memcpy(&pooled, seen.vectors[0].data.data(), 4);
  CHECK_EQ(pooled, 0x3F200000u);
}

void test_backward_adagrad_state() {
  // BF16 rows of 64 elements (2 lines), Adagrad with BF16 gradients and factors
  msm::MapEntry entry;
  entry.dim = 64;
  entry.count = 1;
  entry.ranges[0] = msm::Range{999, msm::Tier::kOffChip, msm::RowFormat::kBf16, 2, 0x6000};
  BackwardFixture fixture(3, entry);
  fixture.job.adagrad = true;
  fixture.job.bf16_grad = true;
  fixture.job.lr = 0x3F800000;
  fixture.job.eps = 0x3F800000;
  fixture.table.grad_pitch = 2;
  fixture.table.factors = true;
  fixture.table.state_addr = 0x900008;  // row x's state at word 2 + x of the line
  for (uint32_t e = 0; e < 64; ++e) {
    fixture.offchip.write((0x6000 + 2 * 15) * 64 + 2 * e, "\x80\x3f", 2);  // row 15: 1.0
    fixture.offchip.write(fixture.table.grad_addr + 2 * 64 * 1 + 2 * e, "\x80\x3f", 2);  // ref 1: 1.0
  }
  fixture.offchip.write32(0x900008 + 4 * 15, 0x40400000);  // a = 3
  const float factor = 0.5f;
  fixture.host.write(fixture.table.factors_addr, &factor, 4);
  fixture.bags({15}, {{1}});
  const msm::JobResult result = fixture.run();
  // g = 0.5, q = 16, q R[64] = 0.25, a' = 3.25, m = 1 / (sqrt(3.25) + 1)
  CHECK_EQ(result.writes.size(), size_t{2});
  const msm::ExpectedWrite& state = result.writes[1];
  CHECK_EQ(state.state, true);
  CHECK_EQ(state.address, uint64_t{0x900040});
  CHECK_EQ(state.strobes[0], 0xFull << 4);  // (0x900008 + 60) mod 64 = 4
  uint32_t stored;
  std::memcpy(&stored, &state.data[0][4], 4);
  CHECK_EQ(stored, 0x40500000u);
  const uint32_t m = msm::fp32_div(0x3F800000, msm::fp32_add(msm::fp32_sqrt(0x40500000), 0x3F800000));
  const uint32_t w = msm::fp32_sub(0x3F800000, msm::fp32_mul(m, 0x3F000000));
  CHECK_EQ(result.writes[0].data[0][0] | (result.writes[0].data[0][1] << 8), msm::fp32_to_bf16_rne(w));
  CHECK_EQ(result.stats.rows_offchip, uint64_t{3});
}

void test_backward_skip_causes() {
  // off-chip FP32 rows of D = 16 (one line): range 0 rows 0-9 stride 1 from a
  // line 4 below a page end, range 1 INT8, range 2 stride 0, range 3 on chip
  msm::MapEntry entry;
  entry.dim = 16;
  entry.count = 4;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kFp32, 1, 0x403C};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOffChip, msm::RowFormat::kInt8, 0, 0x5000};
  entry.ranges[2] = msm::Range{29, msm::Tier::kOffChip, msm::RowFormat::kFp32, 0, 0x6000};
  entry.ranges[3] = msm::Range{39, msm::Tier::kOnChip, msm::RowFormat::kFp32, 1, 1016};
  BackwardFixture fixture(9, entry);
  for (uint32_t r = 0; r < 8; ++r) fixture.gradient(r, 16, 0x3F800000);
  // row 4 crosses nothing (one line); an out-of-range ref, a failed gradient
  // row, a csr error on a reference, and rows failing each row check
  fixture.offchip_errors.set(fixture.table.grad_addr + 64 * 4 * 6, 2);
  fixture.host_errors.set(fixture.table.refs + 64, 2);  // references 16 to 31
  std::vector<std::vector<uint32_t>> refs{
      {0},                           // u0 row 1: updated
      {1, 64},                       // u1 row 2: ref_bad
      {},                            // u2 row 2 again, no references: passed over
      {1},                           // u3 row 2: row_order against u2
      {6},                           // u4 row 5: row_resp on the gradient
      {0},                           // u5 row 12: INT8 target and stride 0
      {0},                           // u6 row 25: stride 0
      {0},                           // u7 row 39: past the tier (1016 + 23 + 1 > 1024 lines)
      {0},                           // u8 row 40: beyond the table
      {2, 2, 2, 2, 2, 2, 2, 3},      // u9 row 41: beyond the table, refs 16 to 23 lie in the failed beat
  };
  fixture.bags({1, 2, 2, 2, 5, 12, 25, 39, 40, 41}, refs);
  for (uint32_t l = 1016; l < 1024; ++l) {
    uint8_t line[64] = {};
    fixture.tier.write_line(l, line, ~0ull);
  }
  const msm::JobResult result = fixture.run();
  CHECK_EQ(result.err, 0u);
  CHECK_EQ(result.stats.rows_updated, uint64_t{1});
  CHECK_EQ(result.stats.rows_skipped, uint64_t{8});
  CHECK_EQ(result.stats.bags, uint64_t{3});
  const std::vector<std::pair<uint32_t, uint32_t>> expected{
      {3, msm::kCauseRowOrder},
      {5, msm::kCauseTargetFmt | msm::kCauseStrideShort},
      {6, msm::kCauseStrideShort},
      {7, msm::kCauseRowAddr},
      {8, msm::kCauseRowAddr},
      {9, msm::kCauseRowAddr},
      {1, msm::kCauseRefBad},
      {4, msm::kCauseRowResp},
  };
  CHECK_EQ(result.log.size(), expected.size());
  for (const auto& [unique, cause] : expected) {
    bool found = false;
    for (const auto& log : result.log) found = found || (log.sample == unique && log.cause == cause);
    if (!found) std::printf("  no log entry for unique row %u cause 0x%x\n", unique, cause);
    CHECK_EQ(found, true);
  }

  // 2-line FP32 rows of D = 32 from line 0x403F: row 0 crosses the page end,
  // row 1 at 0x4041 does not
  entry.dim = 32;
  entry.ranges[0].stride = 2;
  entry.ranges[0].base = 0x403F;
  fixture.model.set_map(0, 9, entry);
  fixture.table.grad_pitch = 2;
  fixture.host_errors.clear();
  fixture.offchip_errors.clear();
  fixture.bags({0, 1}, {{0}, {0}});
  const msm::JobResult crossing = fixture.run();
  CHECK_EQ(crossing.stats.rows_updated, uint64_t{1});
  CHECK_EQ(crossing.log.size(), size_t{1});
  CHECK_EQ(crossing.log[0].sample, 0u);
  CHECK_EQ(crossing.log[0].cause, uint32_t{msm::kCauseRowAddr});

  // an error on the unique-row entries is their only cause, with no order
  // check between them
  fixture.host_errors.set(fixture.table.rows, 2);
  fixture.bags({5, 3}, {{0}, {0}});
  const msm::JobResult failed_rows = fixture.run();
  CHECK_EQ(failed_rows.log.size(), size_t{2});
  CHECK_EQ(failed_rows.log[0].cause, uint32_t{msm::kCauseCsrResp});
  CHECK_EQ(failed_rows.log[1].cause, uint32_t{msm::kCauseCsrResp});
  fixture.host_errors.clear();
  // a write error: counted as updated, logged, in the job's status
  fixture.write_errors.set(0x4042 * 64, 3);
  fixture.bags({1}, {{0}});
  const msm::JobResult write_failed = fixture.run();
  CHECK_EQ(write_failed.err, uint32_t{msm::kCauseWrResp});
  CHECK_EQ(write_failed.stats.rows_updated, uint64_t{1});
  CHECK_EQ(write_failed.writes.size(), size_t{1});
  if (!write_failed.writes.empty()) CHECK_EQ(write_failed.writes[0].resp, uint8_t{3});
  CHECK_EQ(write_failed.log.size(), size_t{1});
}


// E4M3 and E5M2 targets are skipped as target_fmt, on either tier, and the
// FP32 row next to them is updated
void test_backward_fp8_targets() {
  msm::MapEntry entry;
  entry.dim = 16;
  entry.count = 3;
  entry.exp_offset = 4;
  entry.ranges[0] = msm::Range{9, msm::Tier::kOffChip, msm::RowFormat::kFp32, 1, 0x4000};
  entry.ranges[1] = msm::Range{19, msm::Tier::kOffChip, msm::RowFormat::kE4m3, 1, 0x5000};
  entry.ranges[2] = msm::Range{29, msm::Tier::kOnChip, msm::RowFormat::kE5m2, 1, 100};
  BackwardFixture fixture(12, entry);
  fixture.gradient(0, 16, 0x3F800000);
  fixture.bags({3, 11, 25}, {{0}, {0}, {0}});
  const msm::JobResult result = fixture.run();
  CHECK_EQ(result.err, 0u);
  CHECK_EQ(result.stats.rows_updated, uint64_t{1});
  CHECK_EQ(result.stats.rows_skipped, uint64_t{2});
  CHECK_EQ(result.log.size(), size_t{2});
  for (const auto& log : result.log) {
    CHECK_EQ(log.cause, uint32_t{msm::kCauseTargetFmt});
    CHECK_EQ(log.sample == 1 || log.sample == 2, true);
  }
  CHECK_EQ(result.writes.size(), size_t{1});
  CHECK_EQ(result.tier_writes.size(), size_t{0});
}

// the host lines a backward job may read: offsets[0..U] and the unique rows
// of every table, U = 0 included, and the references and factors of rows with
// a valid count only (u1 below has offsets decreasing)
void test_backward_read_lines() {
  msm::MapEntry entry;
  entry.dim = 16;
  entry.count = 1;
  entry.ranges[0] = msm::Range{99, msm::Tier::kOffChip, msm::RowFormat::kFp32, 1, 0x4000};
  BackwardFixture fixture(4, entry);
  fixture.gradient(0, 16, 0x3F800000);
  auto may_read = [](const msm::JobResult& result, uint64_t address) {
    return std::find(result.read_lines.begin(), result.read_lines.end(), address / 64) != result.read_lines.end();
  };
  fixture.table.offsets = 0x10040;
  fixture.bags({}, {});
  const msm::JobResult empty = fixture.run();
  CHECK_EQ(empty.err, 0u);
  CHECK_EQ(may_read(empty, 0x10040), true);
  CHECK_EQ(may_read(empty, fixture.table.rows), false);

  // u1 has offsets decreasing: its references are never read
  fixture.table.offsets = 0x10000;
  fixture.table.factors = true;
  fixture.table.refs = 0x20000;
  fixture.table.factors_addr = 0x30000;
  fixture.bags({1, 2, 3}, {{0}, {}, {0}});
  const uint32_t offsets[4] = {0x800, 0x801, 0x400, 0x401};
  fixture.host.write(fixture.table.offsets, offsets, sizeof offsets);
  const msm::JobResult walked = fixture.run();
  CHECK_EQ(walked.stats.rows_updated, uint64_t{2});
  CHECK_EQ(walked.stats.rows_skipped, uint64_t{1});
  CHECK_EQ(may_read(walked, 0x10000), true);
  CHECK_EQ(may_read(walked, fixture.table.rows), true);
  CHECK_EQ(may_read(walked, 0x20000 + 4 * 0x800), true);
  CHECK_EQ(may_read(walked, 0x30000 + 4 * 0x800), true);
  CHECK_EQ(may_read(walked, 0x20000 + 4 * 0x400), true);
  CHECK_EQ(may_read(walked, 0x20000 + 4 * 0x600), false);
  CHECK_EQ(may_read(walked, 0x30000 + 4 * 0x600), false);
}
}  // namespace

int main() {
  msm::fp_environment_init();
  if (!msm::fp_environment_ok()) {
    std::printf("FAIL fp_environment\n0 passed, 1 failed\n");
    return 1;
  }
  run("fp32_add", test_fp32_add);
  run("fp32_mul", test_fp32_mul);
  run("conversions", test_conversions);
  run("reciprocal", test_reciprocal);
  run("fp8_e4m3", test_fp8_e4m3);
  run("fp8_e5m2", test_fp8_e5m2);
  run("fp8_every_encoding", test_fp8_every_encoding);
  run("fp8_pooling", test_fp8_pooling);
  run("partial_order", test_partial_order);
  run("two_paths_mean_bf16", test_two_paths_mean_bf16);
  run("errors", test_errors);
  run("row_error_poisons_readers", test_row_error_poisons_readers);
  run("tier_ecc", test_tier_ecc);
  run("ecc_poisons_readers", test_ecc_poisons_readers);
  run("spec_encoding", test_spec_encoding);
  run("register_model", test_register_model);
  run("register_fp8_map", test_register_fp8_map);
  run("register_ring_wrap", test_register_ring_wrap);
  run("register_header", test_register_header);
  run("paper_walk_through", test_paper_walk_through);
  run("update_cases", test_update_cases);
  run("history_wrap", test_history_wrap);
  run("history_tag_wrap", test_history_tag_wrap);
  run("backward_arithmetic", test_backward_arithmetic);
  run("backward_encoding", test_backward_encoding);
  run("backward_table_check", test_backward_table_check);
  run("backward_sgd_writes", test_backward_sgd_writes);
  run("backward_adagrad_state", test_backward_adagrad_state);
  run("backward_skip_causes", test_backward_skip_causes);
  run("backward_fp8_targets", test_backward_fp8_targets);
  run("backward_read_lines", test_backward_read_lines);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
