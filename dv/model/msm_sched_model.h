#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

namespace msm {

// Lookahead scheduler structures after the index table and global history
// buffer of "Differentiating Prefetching for Irregular Data References",
// section 3. One sample plays the hot loop and its tables play the loop's load
// instructions.
class SchedulerModel {
 public:
  static constexpr unsigned kHistoryEntries = 256;
  static constexpr unsigned kMaxDegree = 8;
  static constexpr uint32_t kNoPointer = 0xFFFFFFFFu;

  enum class UpdateCase { kNone, kFirstSample, kSameOrder, kChangedOrder, kNewTable };

  struct HistoryEntry {
    uint32_t table = 0;
    uint64_t line = 0;
    uint32_t count = 0;
    uint32_t generation = 0;
    uint32_t next_interval = 0;
    bool next_known = false;
    uint64_t sequence = 0;
    uint64_t sample = 0;
  };

  struct IndexEntry {
    uint32_t table = 0;
    uint32_t latest_bag_lines = 0;
    uint32_t next_interval = 0;
    uint32_t degree = 1;
    uint32_t newest = kNoPointer;
    bool present_this_sample = false;
  };

  struct Prediction {
    uint32_t table = 0;
    uint32_t slot = 0;
    uint32_t occurrence = 0;
    uint64_t line = 0;
  };

  void start_job();
  void issue(uint32_t table, uint64_t line, uint32_t count);
  UpdateCase end_sample();

  const std::vector<IndexEntry>& index_table() const { return index_; }
  const HistoryEntry& history(uint32_t pointer) const { return history_[pointer % kHistoryEntries]; }
  uint32_t generation() const { return generation_; }
  uint64_t issued() const { return sequence_; }
  int find(uint32_t table) const;

  // history chain of a table in the latest sample it appeared in, oldest first
  std::vector<uint32_t> chain(uint32_t table) const;

  // section 3.2 walk from the current table: each following table in index
  // order places its chain into the earliest free slots, spaced by its
  // NextInterval values; the first table's span bounds the walk
  std::vector<Prediction> walk_from(uint32_t current_table) const;

  // engine walk: lines the reducer will consume within horizon_lines, from the
  // index-table entries (bag lines, degree, next interval), wrapping samples
  uint64_t predicted_lines(uint32_t next_table, uint64_t horizon_lines) const;

 private:
  std::array<HistoryEntry, kHistoryEntries> history_{};
  std::vector<IndexEntry> index_;
  std::vector<uint32_t> sample_order_;
  uint32_t generation_ = 0;
  uint64_t sequence_ = 0;
  uint64_t sample_ = 0;
  uint64_t lines_issued_ = 0;
  bool first_sample_ = true;
  uint64_t history_floor_ = 0;

  // current sample, per table
  std::map<uint32_t, uint32_t> sample_newest_;
  std::map<uint32_t, uint32_t> sample_bag_lines_;
  std::map<uint32_t, uint32_t> sample_interval_;
  std::map<uint32_t, uint64_t> bag_end_;

  bool live(const HistoryEntry& entry) const;
};

}  // namespace msm
