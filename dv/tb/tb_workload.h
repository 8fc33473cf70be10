#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

using Bags = std::vector<std::vector<std::vector<uint32_t>>>;

struct RangePlan {
  uint32_t rows = 0;
  msm::Tier tier = msm::Tier::kOffChip;
  msm::RowFormat format = msm::RowFormat::kBf16;
  uint32_t stride = 0;
};

struct TableUse {
  uint32_t number = 0;
  msm::PoolMode mode = msm::PoolMode::kSum;
  uint32_t mode_raw = 0;
};

struct JobOptions {
  uint32_t tag = 0;
  unsigned copy = 0;
  bool memory_mode = false;
  bool bf16_out = false;
  bool irq = false;
};

// lays out tables, rows and CSR arrays in the memories the block reads
class Workload {
 public:
  explicit Workload(Env& env) : env_(env) {}

  msm::MapEntry place(uint32_t dim, const std::vector<RangePlan>& plan);
  void flush_tier();
  uint64_t alloc_host(uint64_t bytes);
  uint64_t alloc_offchip_lines(uint64_t lines, uint64_t align);
  uint32_t alloc_tier_lines(uint32_t lines);
  uint32_t tier_lines_used() const { return next_tier_line_; }
  void fill_row(msm::RowFormat format, uint32_t dim, uint8_t* bytes, uint32_t lines);

  msm::JobDesc build_job(const JobOptions& options, const std::vector<TableUse>& tables, const Bags& bags);
  std::vector<uint32_t> random_bag(uint32_t length, uint32_t rows);

  // adds infinities and subnormals to the row data
  bool special_values = false;

 private:
  Env& env_;
  uint64_t next_host_ = 0x0000'1000'0000ull;
  uint64_t next_offchip_line_ = 0x0000'0100'0000ull;
  uint32_t next_tier_line_ = 0;
  std::vector<std::pair<uint32_t, Line>> pending_tier_;
};

}  // namespace tb
