#include "msm_spec.h"

#include <cstring>

namespace msm {

namespace {

uint32_t word_at(const uint8_t* raw, unsigned word) {
  uint32_t value;
  std::memcpy(&value, raw + 4 * word, 4);
  return value;
}

void put_word(uint8_t* raw, unsigned word, uint32_t value) { std::memcpy(raw + 4 * word, &value, 4); }

uint64_t address_at(const uint32_t* words, unsigned low) {
  return (uint64_t{words[low]} | (uint64_t{words[low + 1] & 0xFFFF} << 32));
}

}  // namespace

DescriptorWords encode_job(const JobDesc& job) {
  DescriptorWords words{};
  words[0] = (job.tag & 0xFFFF) | ((job.copy & 1) << 16) | (uint32_t{job.memory_mode} << 17) |
             (uint32_t{job.bf16_out} << 18) | (uint32_t{job.irq} << 19) | (uint32_t{job.backward} << 20) |
             (uint32_t{job.adagrad} << 21) | (uint32_t{job.bf16_grad} << 22);
  words[1] = job.batch & 0xFFFFFF;
  words[2] = job.tables & 0x1FF;
  words[3] = job.seq & 0xFFFF;
  words[4] = static_cast<uint32_t>(job.table_list);
  words[5] = static_cast<uint32_t>(job.table_list >> 32) & 0xFFFF;
  words[6] = static_cast<uint32_t>(job.out_addr);
  words[7] = static_cast<uint32_t>(job.out_addr >> 32) & 0xFFFF;
  words[8] = static_cast<uint32_t>(job.bitmap_addr);
  words[9] = static_cast<uint32_t>(job.bitmap_addr >> 32) & 0xFFFF;
  words[10] = job.lr;
  words[11] = job.eps;
  return words;
}

JobDesc decode_job(const DescriptorWords& words) {
  JobDesc job;
  job.tag = words[0] & 0xFFFF;
  job.copy = (words[0] >> 16) & 1;
  job.memory_mode = (words[0] >> 17) & 1;
  job.bf16_out = (words[0] >> 18) & 1;
  job.irq = (words[0] >> 19) & 1;
  job.backward = (words[0] >> 20) & 1;
  job.adagrad = (words[0] >> 21) & 1;
  job.bf16_grad = (words[0] >> 22) & 1;
  job.lr = words[10];
  job.eps = words[11];
  job.batch = words[1] & 0xFFFFFF;
  job.tables = words[2] & 0x1FF;
  job.seq = words[3] & 0xFFFF;
  job.table_list = address_at(words.data(), 4);
  job.out_addr = address_at(words.data(), 6);
  job.bitmap_addr = address_at(words.data(), 8);
  return job;
}

void encode_table(const TableDesc& table, uint8_t* raw) {
  std::memset(raw, 0, kLineBytes);
  put_word(raw, 0, (table.table & 0xFF) | ((table.mode_raw & 3) << 8) | (uint32_t{table.sharded} << 16) |
                       ((table.home & 7) << 20) | ((table.members & 0xFF) << 24));
  put_word(raw, 2, static_cast<uint32_t>(table.offsets));
  put_word(raw, 3, static_cast<uint32_t>(table.offsets >> 32) & 0xFFFF);
  put_word(raw, 4, static_cast<uint32_t>(table.indices));
  put_word(raw, 5, static_cast<uint32_t>(table.indices >> 32) & 0xFFFF);
  put_word(raw, 6, static_cast<uint32_t>(table.weights));
  put_word(raw, 7, static_cast<uint32_t>(table.weights >> 32) & 0xFFFF);
}

TableDesc decode_table(const uint8_t* raw) {
  TableDesc table;
  uint32_t words[8];
  for (unsigned w = 0; w < 8; ++w) words[w] = word_at(raw, w);
  table.table = words[0] & 0xFF;
  table.mode_raw = (words[0] >> 8) & 3;
  table.mode = static_cast<PoolMode>(table.mode_raw);
  table.sharded = (words[0] >> 16) & 1;
  table.home = (words[0] >> 20) & 7;
  table.members = (words[0] >> 24) & 0xFF;
  table.offsets = address_at(words, 2);
  table.indices = address_at(words, 4);
  table.weights = address_at(words, 6);
  return table;
}

void encode_backward_table(const BackwardTableDesc& table, uint8_t* raw) {
  std::memset(raw, 0, kLineBytes);
  auto put_address = [&](unsigned word, uint64_t address) {
    put_word(raw, word, static_cast<uint32_t>(address));
    put_word(raw, word + 1, static_cast<uint32_t>(address >> 32) & 0xFFFF);
  };
  put_word(raw, 0, (table.table & 0xFF) | (uint32_t{table.factors} << 10));
  put_word(raw, 1, table.unique_count & 0xFFFFFF);
  put_address(2, table.offsets);
  put_address(4, table.refs);
  put_address(6, table.factors_addr);
  put_address(8, table.rows);
  put_address(10, table.grad_addr);
  put_word(raw, 12, table.grad_rows);
  put_word(raw, 13, table.grad_pitch & 0x1F);
  put_address(14, table.state_addr);
}

BackwardTableDesc decode_backward_table(const uint8_t* raw) {
  uint32_t words[16];
  for (unsigned w = 0; w < 16; ++w) words[w] = word_at(raw, w);
  BackwardTableDesc table;
  table.table = words[0] & 0xFF;
  table.factors = (words[0] >> 10) & 1;
  table.unique_count = words[1] & 0xFFFFFF;
  table.offsets = address_at(words, 2);
  table.refs = address_at(words, 4);
  table.factors_addr = address_at(words, 6);
  table.rows = address_at(words, 8);
  table.grad_addr = address_at(words, 10);
  table.grad_rows = words[12];
  table.grad_pitch = words[13] & 0x1F;
  table.state_addr = address_at(words, 14);
  return table;
}

uint32_t encode_map_meta(const MapEntry& entry) {
  return (entry.count & 0x1F) | ((entry.dim & 0x1FF) << 5) | ((static_cast<uint32_t>(entry.exp_offset) & 0x1F) << 14);
}

std::array<uint32_t, reg::kStageWords> encode_map_word(const MapEntry& entry) {
  std::array<uint32_t, reg::kStageWords> words{};
  for (unsigned r = 0; r < kRanges; ++r) {
    const Range& range = entry.ranges[r];
    words[3 * r] = range.last_row;
    words[3 * r + 1] = (range.stride & 0xFFFF) | (static_cast<uint32_t>(range.base & 0xFFFF) << 16);
    words[3 * r + 2] = (static_cast<uint32_t>(range.base >> 16) & 0x3FFFFFF) |
                       (uint32_t{range.tier == Tier::kOnChip} << 26) |
                       ((static_cast<uint32_t>(range.format) & 7) << 27) | (uint32_t{range.remote} << 30);
  }
  return words;
}

MapEntry decode_map(uint32_t meta, const std::array<uint32_t, reg::kStageWords>& words) {
  MapEntry entry;
  entry.count = meta & 0x1F;
  entry.dim = (meta >> 5) & 0x1FF;
  entry.exp_offset = static_cast<int32_t>((meta >> 14) & 0x1F) - static_cast<int32_t>((meta >> 14) & 0x10) * 2;
  for (unsigned r = 0; r < kRanges; ++r) {
    Range& range = entry.ranges[r];
    range.last_row = words[3 * r];
    range.stride = words[3 * r + 1] & 0xFFFF;
    range.base = (words[3 * r + 1] >> 16) | (uint64_t{words[3 * r + 2] & 0x3FFFFFF} << 16);
    range.tier = ((words[3 * r + 2] >> 26) & 1) ? Tier::kOnChip : Tier::kOffChip;
    range.format = static_cast<RowFormat>((words[3 * r + 2] >> 27) & 7);
    range.remote = (words[3 * r + 2] >> 30) & 1;
  }
  return entry;
}

LogEntry decode_log(uint32_t head0, uint32_t head1) {
  LogEntry entry;
  entry.table = head0 & 0xFF;
  entry.sample = head0 >> 8;
  entry.cause = head1 & kCauseMask;
  entry.tag = head1 >> 16;
  return entry;
}

uint32_t tuser_value(uint32_t tag, bool poison) { return ((tag & 0xFFFF) << 1) | (poison ? 1 : 0); }

uint32_t job_status_value(uint32_t tag, uint32_t err) { return ((tag & 0xFFFF) << 16) | (err & kCauseMask); }

unsigned table_port(uint64_t line) {
  uint64_t bits = (line >> 6) & ((1ull << 36) - 1);
  unsigned parity = 0;
  while (bits) {
    parity ^= bits & 1;
    bits >>= 1;
  }
  return parity;
}

}  // namespace msm
