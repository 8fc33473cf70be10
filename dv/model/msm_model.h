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

enum class RowFormat : uint8_t { kFp32, kBf16, kFp16, kInt8, kE4m3, kE5m2 };

// the exponent offset of a table's FP8 ranges
constexpr int32_t kMinExpOffset = -16;
constexpr int32_t kMaxExpOffset = 15;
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
  kCauseRefBad = 1u << 8,
  kCauseRowOrder = 1u << 9,
  kCauseTargetFmt = 1u << 10,
  kCauseStrideShort = 1u << 11,
  kCauseWrResp = 1u << 12,
  // exchange causes, above the error field of the block as built
  kCauseXchgFail = 1u << 13,
  kCauseRemotePoison = 1u << 14,
  kCauseXchgDrop = 1u << 15,
};
constexpr uint32_t kCauseMask = 0x1FFF;

// references of one backward bag, the largest count of the close record
constexpr uint32_t kMaxReferences = 0xFFFFFF;

constexpr uint64_t kLineMask = (1ull << 42) - 1;
constexpr uint64_t kAddressMask = (1ull << 48) - 1;

struct Range {
  uint32_t last_row = 0;
  Tier tier = Tier::kOffChip;
  RowFormat format = RowFormat::kBf16;
  uint32_t stride = 0;
  uint64_t base = 0;
  // rows held by another member of the table's group
  bool remote = false;
};

struct MapEntry {
  uint32_t dim = 0;
  uint32_t count = 0;
  int32_t exp_offset = 0;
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
  // backward jobs
  bool backward = false;
  bool adagrad = false;
  bool bf16_grad = false;
  uint32_t lr = 0;
  uint32_t eps = 0;
  // group-wide sequence number of a job with sharded tables
  uint32_t seq = 0;
};

struct TableDesc {
  uint32_t table = 0;
  PoolMode mode = PoolMode::kSum;
  uint32_t mode_raw = 0;
  uint64_t offsets = 0;
  uint64_t indices = 0;
  uint64_t weights = 0;
  bool sharded = false;
  uint32_t home = 0;
  uint32_t members = 0;
};

struct BackwardTableDesc {
  uint32_t table = 0;
  bool factors = false;
  uint32_t unique_count = 0;
  uint64_t offsets = 0;
  uint64_t refs = 0;
  uint64_t factors_addr = 0;
  uint64_t rows = 0;
  uint64_t grad_addr = 0;
  uint32_t grad_rows = 0;
  uint32_t grad_pitch = 0;
  uint64_t state_addr = 0;
};

// one row of a bag after the placement lookup
struct RowLookup {
  bool address_error = false;
  bool remote = false;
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
  // a bag of a sharded table homed here, not yet combined with the members'
  // partials; after the group model's exchange it marks a vector that waits on
  // a packet no member was given, so the instance stalls there
  bool pending = false;
  // other vectors that the exchange's timing allows in this place (group model)
  std::vector<ExpectedVector> alternatives;

  uint64_t keep(uint32_t beat) const {
    const uint32_t bytes = beat + 1 == beats ? last_bytes : kLineBytes;
    return bytes >= 64 ? ~0ull : ((1ull << bytes) - 1);
  }
};

// source of a log entry; entries of one source keep their order
enum class LogSource : uint8_t { kBag, kJob, kOutput, kRow, kWrite };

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
  // backward jobs
  uint64_t rows_updated = 0;
  uint64_t rows_skipped = 0;
  std::array<uint64_t, 2> writes{0, 0};
};

// one write burst of a backward job on a table port
struct ExpectedWrite {
  unsigned port = 0;
  uint64_t address = 0;
  std::vector<LineBytes> data;
  std::vector<uint64_t> strobes;
  uint8_t resp = 0;
  bool state = false;
  uint32_t table = 0;
  uint32_t unique = 0;
};

// one tier line written by a backward job, with the strobes of the load port
struct TierWrite {
  uint32_t line = 0;
  LineBytes data{};
  uint64_t strobe = 0;
};

// a backward bag's references as the model summed them, for the gradient dump
struct GradientRecord {
  uint32_t table = 0;
  uint32_t position = 0;
  uint32_t unique = 0;
  uint32_t row = 0;
  uint32_t dim = 0;
  bool bf16 = false;
  bool factors = false;
  std::vector<uint32_t> refs;
  std::vector<uint32_t> weights;
  std::vector<std::vector<uint8_t>> bytes;
  std::vector<uint32_t> g;
};

// one row of a bag as an instance reduced it, for the pooled-result dump
struct ReducedRow {
  uint32_t index = 0;
  RowFormat format = RowFormat::kBf16;
  Tier tier = Tier::kOffChip;
  uint32_t weight = 0x3F800000;
  int32_t exp_offset = 0;
  std::vector<uint8_t> bytes;
};

// a bag of a sharded table as one member reduced it: its local partial in
// FP32, before the mean and the output rounding
struct MemberBag {
  uint32_t sample = 0;
  uint32_t position = 0;
  uint32_t table = 0;
  uint32_t home = 0;
  uint32_t members = 0;
  uint32_t dim = 0;
  // bag length n, every index counted
  uint32_t length = 0;
  // rows reduced on this instance
  bool rows = false;
  uint32_t cause = 0;
  std::vector<uint32_t> values;
  // a home bag's vector and error-log entry in the job's result
  size_t vector = 0;
  size_t log = 0;
  // with ReferenceModel::collect_rows
  std::vector<ReducedRow> reduced;
};

struct JobResult {
  JobDesc desc;
  uint32_t err = 0;
  bool aborted = false;
  std::vector<ExpectedVector> vectors;
  std::vector<LogEntry> log;
  std::vector<TableDesc> table_list;
  std::vector<BackwardTableDesc> backward_list;
  JobStatistics stats;
  std::vector<ExpectedWrite> writes;
  std::vector<TierWrite> tier_writes;
  std::vector<GradientRecord> gradients;
  // 64-byte host lines the job may read
  std::vector<uint64_t> read_lines;
  // every bag of the job's sharded tables, in bag order
  std::vector<MemberBag> member_bags;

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
  // off-chip lines as the model expects them after earlier backward jobs
  const LineOverlay* offchip_overlay = nullptr;
  const ErrorMap* offchip_write_errors = nullptr;
};

uint32_t row_bytes(RowFormat format, uint32_t dim);
uint32_t row_lines(RowFormat format, uint32_t dim);
uint32_t output_beats(bool bf16_out, uint32_t dim);
// beats, last-beat bytes and data of a vector as the output stage sends it;
// without pooled values (a poisoned bag) the data stays zero
void shape_vector(ExpectedVector& vector, uint32_t dim, bool bf16_out, const std::vector<uint32_t>* pooled);
// a pooled sum times R[n], the mean of a bag of n > 0 indices
void mean_scale(std::vector<uint32_t>& values, uint32_t length);

// backward arithmetic: term i into partial i mod 4, then (p0 + p1) + (p2 + p3)
std::vector<uint32_t> gradient_sum(const std::vector<std::vector<uint32_t>>& terms, uint32_t dim);
// sum of g[e]^2: lane e mod 16, beat e / 16 into partial beat mod 4, lanes in a balanced tree
uint32_t adagrad_square_sum(const std::vector<uint32_t>& g);
struct OptimizerStep {
  std::vector<uint32_t> w;
  uint32_t state = 0;
  uint32_t square_sum = 0;
  uint32_t multiplier = 0;
};
OptimizerStep optimizer_step(bool adagrad, const std::vector<uint32_t>& w, const std::vector<uint32_t>& g,
                             uint32_t state, uint32_t lr, uint32_t eps);
// FP32 values into a row of the format (BF16 and FP16 rounded to nearest even)
void pack_row(RowFormat format, const std::vector<uint32_t>& values, uint8_t* bytes);
uint32_t gradient_lines(uint32_t dim, bool bf16);
// the pitch and alignment rules of the table-list check
bool backward_pitch_ok(const BackwardTableDesc& table, uint32_t dim, bool bf16);

class ReferenceModel {
 public:
  explicit ReferenceModel(uint32_t tier_lines = 32768) : tier_lines_(tier_lines) {}

  void reset_map();
  void set_map(unsigned copy, unsigned table, const MapEntry& entry) { map_[copy][table] = entry; }
  const MapEntry& map(unsigned copy, unsigned table) const { return map_[copy][table]; }
  uint32_t tier_lines() const { return tier_lines_; }

  RowLookup lookup(const MapEntry& entry, uint32_t index) const;
  // forward or backward by the descriptor's kind
  JobResult run_job(const JobDesc& job, const ModelMemories& memories) const;

  // decoders supplied by the spec layer
  using TableDecoder = TableDesc (*)(const uint8_t* raw);
  using BackwardDecoder = BackwardTableDesc (*)(const uint8_t* raw);
  void set_table_decoder(TableDecoder decoder) { decode_table_ = decoder; }
  void set_backward_decoder(BackwardDecoder decoder) { decode_backward_ = decoder; }

  // keep each updated bag's references and g in JobResult::gradients
  bool collect_gradients = false;
  // keep the rows of every sharded bag in JobResult::member_bags
  bool collect_rows = false;

  // an instance of a group: sharded table descriptors and remote ranges take
  // effect, and the table-list check reads the member mask
  void set_instance(unsigned instance) {
    instance_ = instance & 7;
    exchange_ = true;
  }
  bool exchange() const { return exchange_; }
  unsigned instance() const { return instance_; }

  // a test-construction fault (reading a tier line that was never loaded)
  mutable std::vector<std::string> faults;

 private:
  uint32_t tier_lines_;
  bool exchange_ = false;
  unsigned instance_ = 0;
  std::array<std::array<MapEntry, kTables>, 2> map_{};
  TableDecoder decode_table_ = nullptr;
  BackwardDecoder decode_backward_ = nullptr;

  JobResult run_forward(const JobDesc& job, const ModelMemories& memories) const;
  JobResult run_backward(const JobDesc& job, const ModelMemories& memories) const;
  // off-chip bytes through the overlay; a byte the overlay leaves unknown is a fault
  void read_offchip(const ModelMemories& memories, uint64_t address, uint8_t* data, size_t bytes) const;

  std::vector<uint32_t> pool_bag(const JobDesc& job, const TableDesc& table, const MapEntry& entry,
                                 const std::vector<uint32_t>& indices,
                                 const std::vector<uint32_t>& weights,
                                 const ModelMemories& memories, uint32_t& cause,
                                 JobStatistics& stats) const;
  // a bag of a sharded table: its member bag, and the vector and log entry of a home bag
  void share_bag(const JobDesc& job, const TableDesc& table, const MapEntry& entry,
                 const std::vector<uint32_t>& indices, const std::vector<uint32_t>& weights,
                 const ModelMemories& memories, bool fetch, uint32_t cause, ExpectedVector& vector,
                 JobResult& result) const;
  // on + off, one path's partial, or +0.0 with no rows; rows tells which
  std::vector<uint32_t> local_partial(const TableDesc& table, const MapEntry& entry,
                                      const std::vector<uint32_t>& indices, const std::vector<uint32_t>& weights,
                                      const ModelMemories& memories, uint32_t& cause, JobStatistics& stats,
                                      bool& rows, std::vector<ReducedRow>* reduced) const;
  void element_values(RowFormat format, uint32_t dim, int32_t exp_offset, const uint8_t* row,
                      std::vector<uint32_t>& values) const;
};

}  // namespace msm
