#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "msm_memory.h"

namespace msm {

constexpr unsigned kTables = 256;
constexpr unsigned kRanges = 16;
constexpr unsigned kMaxBag = 1024;
constexpr unsigned kMaxDim = 256;
constexpr unsigned kMaxTablesPerJob = 256;
constexpr unsigned kPageBytes = 4096;

enum class RowFormat : uint8_t { kFp32, kBf16, kFp16, kInt8 };
enum class PoolMode : uint8_t { kSum, kMean, kWeightedSum, kReserved };
enum class Tier : uint8_t { kOffChip, kOnChip };

// error causes in their register bit positions
enum Cause : uint32_t {
  kCauseRowResp = 1u << 0,
  kCauseEccUncorr = 1u << 1,
  kCauseRowAddr = 1u << 2,
  kCauseBagBad = 1u << 3,
  kCauseCsrResp = 1u << 4,
  kCauseTlistResp = 1u << 5,
  kCauseTableBad = 1u << 6,
  kCauseOutResp = 1u << 7,
};

constexpr uint64_t kLineMask = (1ull << 42) - 1;
constexpr uint64_t kAddressMask = (1ull << 48) - 1;

struct Range {
  uint32_t last_row = 0;
  Tier tier = Tier::kOffChip;
  RowFormat format = RowFormat::kBf16;
  uint32_t stride = 0;
  uint64_t base = 0;
};

struct MapEntry {
  uint32_t dim = 0;
  uint32_t count = 0;
  std::array<Range, kRanges> ranges{};
};

struct JobDesc {
  uint32_t tag = 0;
  uint32_t batch = 0;
  uint32_t tables = 0;
  unsigned copy = 0;
  uint64_t table_list = 0;
  bool memory_mode = false;
  uint64_t out_addr = 0;
  uint64_t bitmap_addr = 0;
  bool bf16_out = false;
  bool irq = false;
};

struct TableDesc {
  uint32_t table = 0;
  PoolMode mode = PoolMode::kSum;
  uint32_t mode_raw = 0;
  uint64_t offsets = 0;
  uint64_t indices = 0;
  uint64_t weights = 0;
};

// one row of a bag after the placement lookup
struct RowLookup {
  bool address_error = false;
  Tier tier = Tier::kOffChip;
  RowFormat format = RowFormat::kBf16;
  uint64_t line = 0;
  uint32_t lines = 0;
};

struct ExpectedVector {
  uint32_t sample = 0;
  uint32_t position = 0;
  uint32_t table = 0;
  uint32_t length = 0;
  bool poison = false;
  uint32_t cause = 0;
  uint32_t beats = 0;
  uint32_t last_bytes = 0;
  std::vector<uint8_t> data;
  std::vector<uint32_t> indices;

  uint64_t keep(uint32_t beat) const {
    const uint32_t bytes = beat + 1 == beats ? last_bytes : kLineBytes;
    return bytes >= 64 ? ~0ull : ((1ull << bytes) - 1);
  }
};

// source of a log entry; entries of one source keep their order
enum class LogSource : uint8_t { kBag, kJob, kOutput };

struct LogEntry {
  LogSource source = LogSource::kBag;
  uint32_t tag = 0;
  uint32_t sample = 0;
  uint32_t table = 0;
  uint32_t cause = 0;
  bool operator==(const LogEntry& other) const {
    return tag == other.tag && sample == other.sample && table == other.table &&
           cause == other.cause;
  }
  // an entry read from the block against this expected one
  bool accepts(const LogEntry& seen) const { return *this == seen; }
};

struct JobStatistics {
  uint64_t bags = 0;
  uint64_t rows_onchip = 0;
  uint64_t rows_offchip = 0;
  uint64_t lines_offchip = 0;
  uint64_t poisoned_bags = 0;
  // reads of tier lines that hold an injected error, per line
  std::map<uint32_t, uint32_t> faulty_reads;
};

struct JobResult {
  JobDesc desc;
  uint32_t err = 0;
  bool aborted = false;
  std::vector<ExpectedVector> vectors;
  std::vector<LogEntry> log;
  std::vector<TableDesc> table_list;
  JobStatistics stats;
  // 64-byte host lines the job may read
  std::vector<uint64_t> read_lines;

  uint32_t total_beats() const;
  // bitmap padded to whole 64-byte beats, as written in memory mode
  std::vector<uint8_t> bitmap() const;
};

// view of the memories as the testbench gave them to the block
struct ModelMemories {
  const SparseMemory* host = nullptr;
  const ErrorMap* host_read_errors = nullptr;
  const SparseMemory* offchip = nullptr;
  const ErrorMap* offchip_errors = nullptr;
  const TierImage* tier = nullptr;
};

uint32_t row_bytes(RowFormat format, uint32_t dim);
uint32_t row_lines(RowFormat format, uint32_t dim);
uint32_t output_beats(bool bf16_out, uint32_t dim);

class ReferenceModel {
 public:
  explicit ReferenceModel(uint32_t tier_lines = 32768) : tier_lines_(tier_lines) {}

  void reset_map();
  void set_map(unsigned copy, unsigned table, const MapEntry& entry) { map_[copy][table] = entry; }
  const MapEntry& map(unsigned copy, unsigned table) const { return map_[copy][table]; }
  uint32_t tier_lines() const { return tier_lines_; }

  RowLookup lookup(const MapEntry& entry, uint32_t index) const;
  JobResult run_job(const JobDesc& job, const ModelMemories& memories) const;

  // decoders supplied by the spec layer
  using TableDecoder = TableDesc (*)(const uint8_t* raw);
  void set_table_decoder(TableDecoder decoder) { decode_table_ = decoder; }

  // a test-construction fault (reading a tier line that was never loaded)
  mutable std::vector<std::string> faults;

 private:
  uint32_t tier_lines_;
  std::array<std::array<MapEntry, kTables>, 2> map_{};
  TableDecoder decode_table_ = nullptr;

  std::vector<uint32_t> pool_bag(const JobDesc& job, const TableDesc& table, const MapEntry& entry,
                                 const std::vector<uint32_t>& indices,
                                 const std::vector<uint32_t>& weights,
                                 const ModelMemories& memories, uint32_t& cause,
                                 JobStatistics& stats) const;
  void element_values(RowFormat format, uint32_t dim, const uint8_t* row,
                      std::vector<uint32_t>& values) const;
};

}  // namespace msm
