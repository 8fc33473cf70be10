#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "pool_dump.h"

namespace {

using tb::PoolDump;

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

void put16(std::vector<uint8_t>& bytes, uint16_t value) {
  bytes.push_back(static_cast<uint8_t>(value));
  bytes.push_back(static_cast<uint8_t>(value >> 8));
}

void put32(std::vector<uint8_t>& bytes, uint32_t value) {
  for (int shift = 0; shift < 32; shift += 8) bytes.push_back(static_cast<uint8_t>(value >> shift));
}

// small integers, so every sum below is exact
PoolDump::Row fp32_row(const std::vector<float>& values, uint8_t tier) {
  PoolDump::Row row;
  row.fmt = 0;
  row.tier = tier;
  for (float value : values) put32(row.bytes, float_bits(value));
  row.bytes.resize(row.bytes.size() + 64, 0xA5);  // rest of the line, dropped by the writer
  return row;
}

PoolDump::Row bf16_row(const std::vector<float>& values, uint8_t tier) {
  PoolDump::Row row;
  row.fmt = 1;
  row.tier = tier;
  for (float value : values) put16(row.bytes, static_cast<uint16_t>(float_bits(value) >> 16));
  return row;
}

std::vector<uint8_t> fp32_out(const std::vector<float>& values) {
  std::vector<uint8_t> bytes;
  for (float value : values) put32(bytes, float_bits(value));
  bytes.resize(64 * ((bytes.size() + 63) / 64), 0);
  return bytes;
}

std::vector<uint8_t> bf16_out(const std::vector<float>& values) {
  std::vector<uint8_t> bytes;
  for (float value : values) put16(bytes, static_cast<uint16_t>(float_bits(value) >> 16));
  return bytes;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s DUMP\n", argv[0]);
    return 2;
  }
  PoolDump dump;
  if (!dump.open(argv[1])) return 1;
  bool ok = true;

  // sum of BF16 rows on both tiers
  PoolDump::Vector sum;
  sum.tag = 0x1234;
  sum.sample = 7;
  sum.table = 200;
  sum.position = 2;
  sum.dim = 5;
  sum.n = 3;
  std::vector<PoolDump::Row> sum_rows = {bf16_row({1, 2, 3, 4, 5}, 0), bf16_row({1, 1, 1, 1, 1}, 1),
                                         bf16_row({-2, 0.5, 8, 0, -5}, 0)};
  auto sum_out = fp32_out({0, 3.5, 12, 5, 1});
  ok &= dump.add_vector(sum, sum_rows, sum_out.data(), sum_out.size());

  // mean of FP32 rows, BF16 out
  PoolDump::Vector mean;
  mean.pool = 1;
  mean.ofmt = 1;
  mean.dim = 3;
  mean.n = 4;
  std::vector<PoolDump::Row> mean_rows = {fp32_row({4, 8, -4}, 1), fp32_row({4, 0, -4}, 1),
                                          fp32_row({0, 8, -4}, 0), fp32_row({4, 0, -4}, 0)};
  auto mean_out = bf16_out({3, 4, -4});
  ok &= dump.add_vector(mean, mean_rows, mean_out.data(), mean_out.size());

  // weighted sum of FP16 rows
  PoolDump::Vector weighted;
  weighted.pool = 2;
  weighted.dim = 2;
  weighted.n = 2;
  PoolDump::Row half_row;
  half_row.fmt = 2;
  put16(half_row.bytes, 0x4000);  // 2.0
  put16(half_row.bytes, 0xBC00);  // -1.0
  half_row.weight = float_bits(0.5f);
  PoolDump::Row other = half_row;
  other.weight = float_bits(3.0f);
  other.tier = 1;
  auto weighted_out = fp32_out({7, -3.5});
  ok &= dump.add_vector(weighted, {half_row, other}, weighted_out.data(), weighted_out.size());

  // INT8 row, q * 0.5 + 1.0, with D not a multiple of four
  PoolDump::Vector quantized;
  quantized.dim = 6;
  quantized.n = 1;
  PoolDump::Row int8_row;
  int8_row.fmt = 3;
  for (int8_t q : {-128, -3, 0, 1, 2, 127}) int8_row.bytes.push_back(static_cast<uint8_t>(q));
  int8_row.bytes.resize(8, 0);
  put16(int8_row.bytes, 0x3800);  // 0.5
  put16(int8_row.bytes, 0x3C00);  // 1.0
  auto quantized_out = fp32_out({-63, -0.5, 1, 1.5, 2, 64.5});
  ok &= dump.add_vector(quantized, {int8_row}, quantized_out.data(), quantized_out.size());

  // E4M3 off chip and E5M2 on chip at k = -3: 1, 2^-9 and 448, then 1, -2^-9
  // and 57344, each times 2^-3
  PoolDump::Vector scaled;
  scaled.dim = 3;
  scaled.n = 2;
  scaled.exp_offset = -3;
  PoolDump::Row e4m3_row;
  e4m3_row.fmt = 4;
  e4m3_row.bytes = {0x38, 0x01, 0x7E};
  PoolDump::Row e5m2_row;
  e5m2_row.fmt = 5;
  e5m2_row.tier = 1;
  e5m2_row.bytes = {0x3C, 0x98, 0x7B};
  auto scaled_out = fp32_out({0.25f, 0.0f, 7224.0f});
  ok &= dump.add_vector(scaled, {e4m3_row, e5m2_row}, scaled_out.data(), scaled_out.size());

  // poisoned, rows never fetched
  PoolDump::Vector poisoned;
  poisoned.dim = 8;
  poisoned.n = 5;
  poisoned.poison = true;
  std::vector<uint8_t> zeros(32, 0);
  ok &= dump.add_vector(poisoned, {}, zeros.data(), zeros.size());

  // the sum again with one element wrong
  const uint32_t wrong = dump.count();
  auto wrong_out = fp32_out({0, 3.5, 13, 5, 1});
  ok &= dump.add_vector(sum, sum_rows, wrong_out.data(), wrong_out.size());

  // rejected without writing anything
  PoolDump::Vector short_rows = sum;
  short_rows.n = 4;
  PoolDump probe;
  if (!probe.open(std::string(argv[1]) + ".probe") ||
      probe.add_vector(short_rows, sum_rows, sum_out.data(), sum_out.size())) {
    std::printf("a vector with fewer rows than n was accepted\n");
    ok = false;
  }
  probe.close();

  uint32_t total = dump.count();
  ok &= dump.close();
  if (!ok) {
    std::printf("dump failed: %s\n", dump.error().c_str());
    return 1;
  }
  std::printf("wrote %u vectors, vector %u wrong\n", total, wrong);
  return 0;
}
