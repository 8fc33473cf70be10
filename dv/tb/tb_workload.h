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

// encoding classes of FP8 elements, as a mask
enum Fp8Class : uint32_t {
  kFp8Zero = 1u << 0,
  kFp8Subnormal = 1u << 1,
  kFp8Normal = 1u << 2,
  kFp8Largest = 1u << 3,
  kFp8Infinity = 1u << 4,
  kFp8Nan = 1u << 5,
};
constexpr uint32_t kFp8Finite = kFp8Zero | kFp8Subnormal | kFp8Normal | kFp8Largest;
constexpr uint32_t kFp8Every = kFp8Finite | kFp8Infinity | kFp8Nan;

bool is_fp8(msm::RowFormat format);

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

  msm::MapEntry place(uint32_t dim, const std::vector<RangePlan>& plan, int32_t exp_offset = 0);
  void flush_tier();
  uint64_t alloc_host(uint64_t bytes);
  uint64_t alloc_offchip_lines(uint64_t lines, uint64_t align);
  uint32_t alloc_tier_lines(uint32_t lines);
  uint32_t tier_lines_used() const { return next_tier_line_; }
  void fill_row(msm::RowFormat format, uint32_t dim, uint8_t* bytes, uint32_t lines);

  msm::JobDesc build_job(const JobOptions& options, const std::vector<TableUse>& tables, const Bags& bags);
  std::vector<uint32_t> random_bag(uint32_t length, uint32_t rows);

  // one random element of an FP8 format in one of the classes; an E4M3
  // infinity is not drawn
  uint8_t fp8_element(msm::RowFormat format, uint32_t classes);
  // FP8 elements of rows placed from now on take these bytes in turn, across
  // rows and ranges; an empty pattern returns to random draws
  void set_fp8_pattern(const std::vector<uint8_t>& bytes);

  // adds infinities and subnormals to the row data
  bool special_values = false;
  // FP8 classes drawn with equal weight; 0 draws the default mix, mostly
  // normals, with one infinity or NaN in about one row of 64
  uint32_t fp8_classes = 0;

 private:
  Env& env_;
  uint64_t next_host_ = 0x0000'1000'0000ull;
  uint64_t next_offchip_line_ = 0x0000'0100'0000ull;
  uint32_t next_tier_line_ = 0;
  std::vector<std::pair<uint32_t, Line>> pending_tier_;
  std::vector<uint8_t> fp8_pattern_;
  size_t fp8_next_ = 0;

  void fill_fp8(msm::RowFormat format, uint32_t dim, uint8_t* bytes);
};

}  // namespace tb
