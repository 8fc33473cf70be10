#include "msm_sched_model.h"

#include <algorithm>

namespace msm {

void SchedulerModel::start_job() {
  ++generation_;
  index_.clear();
  sample_order_.clear();
  first_sample_ = true;
  sample_newest_.clear();
  sample_bag_lines_.clear();
  sample_interval_.clear();
  bag_end_.clear();
  history_floor_ = sequence_;
}

int SchedulerModel::find(uint32_t table) const {
  for (size_t i = 0; i < index_.size(); ++i) {
    if (index_[i].table == table) return static_cast<int>(i);
  }
  return -1;
}

bool SchedulerModel::live(const HistoryEntry& entry) const {
  return entry.generation == generation_ && entry.sequence >= history_floor_ &&
         sequence_ - entry.sequence <= kHistoryEntries;
}

void SchedulerModel::issue(uint32_t table, uint64_t line, uint32_t count) {
  // link the table's previous row to this one
  uint32_t previous = kNoPointer;
  auto newest = sample_newest_.find(table);
  if (newest != sample_newest_.end()) {
    previous = newest->second;
  } else {
    const int entry = find(table);
    if (entry >= 0) previous = index_[entry].newest;
  }
  if (previous != kNoPointer) {
    HistoryEntry& prior = history_[previous % kHistoryEntries];
    if (prior.table == table && live(prior) && sequence_ - prior.sequence < kHistoryEntries) {
      prior.next_interval = static_cast<uint32_t>(sequence_ - prior.sequence - 1);
      prior.next_known = true;
    }
  }

  HistoryEntry& slot = history_[sequence_ % kHistoryEntries];
  slot = HistoryEntry{table, line, count, generation_, 0, false, sequence_, sample_};
  sample_newest_[table] = static_cast<uint32_t>(sequence_ % kHistoryEntries);

  // bag lines, and the other tables' lines since this table's previous bag
  if (std::find(sample_order_.begin(), sample_order_.end(), table) == sample_order_.end()) {
    sample_order_.push_back(table);
    auto end = bag_end_.find(table);
    sample_interval_[table] =
        end == bag_end_.end() ? 0 : static_cast<uint32_t>(lines_issued_ - end->second);
    sample_bag_lines_[table] = 0;
  }
  sample_bag_lines_[table] += count;
  lines_issued_ += count;
  bag_end_[table] = lines_issued_;
  ++sequence_;
}

SchedulerModel::UpdateCase SchedulerModel::end_sample() {
  UpdateCase update = UpdateCase::kNone;

  auto refresh = [&](IndexEntry& entry) {
    entry.latest_bag_lines = sample_bag_lines_[entry.table];
    entry.next_interval = sample_interval_[entry.table];
    entry.newest = sample_newest_[entry.table];
    entry.present_this_sample = true;
  };

  bool new_table = false;
  for (uint32_t table : sample_order_) {
    if (find(table) < 0) new_table = true;
  }

  if (sample_order_.empty()) {
    // no off-chip rows at all: every table dropped out
    for (auto& entry : index_) {
      entry.degree = std::max<uint32_t>(1, entry.degree - 1);
      entry.present_this_sample = false;
    }
    if (!index_.empty()) update = UpdateCase::kChangedOrder;
  } else if (first_sample_ || new_table) {
    // cases one and four: rebuild from this sample alone
    update = first_sample_ ? UpdateCase::kFirstSample : UpdateCase::kNewTable;
    if (update == UpdateCase::kNewTable) {
      uint64_t sample_start = sequence_;
      for (uint64_t back = 1; back <= kHistoryEntries && back <= sequence_; ++back) {
        const HistoryEntry& entry = history_[(sequence_ - back) % kHistoryEntries];
        if (entry.sequence != sequence_ - back || entry.sample != sample_) break;
        sample_start = entry.sequence;
      }
      history_floor_ = std::max(history_floor_, sample_start);
    }
    index_.clear();
    for (uint32_t table : sample_order_) {
      IndexEntry entry;
      entry.table = table;
      entry.degree = 1;
      refresh(entry);
      index_.push_back(entry);
    }
    first_sample_ = false;
  } else {
    // cases two and three
    std::vector<uint32_t> old_order;
    for (const auto& entry : index_) old_order.push_back(entry.table);
    update = old_order == sample_order_ ? UpdateCase::kSameOrder : UpdateCase::kChangedOrder;

    // present tables in the new order; an absent table keeps its entry after
    // the entry that preceded it
    std::vector<IndexEntry> rebuilt;
    for (uint32_t table : sample_order_) {
      IndexEntry entry = index_[static_cast<size_t>(find(table))];
      entry.degree = std::min<uint32_t>(kMaxDegree, entry.degree + 1);
      refresh(entry);
      rebuilt.push_back(entry);
    }
    for (size_t i = 0; i < index_.size(); ++i) {
      const uint32_t table = index_[i].table;
      if (std::find(sample_order_.begin(), sample_order_.end(), table) != sample_order_.end()) {
        continue;
      }
      IndexEntry entry = index_[i];
      entry.degree = std::max<uint32_t>(1, entry.degree - 1);
      entry.present_this_sample = false;
      size_t place = 0;
      for (size_t j = i; j-- > 0;) {
        auto it = std::find_if(rebuilt.begin(), rebuilt.end(),
                               [&](const IndexEntry& e) { return e.table == index_[j].table; });
        if (it != rebuilt.end()) {
          place = static_cast<size_t>(it - rebuilt.begin()) + 1;
          break;
        }
      }
      rebuilt.insert(rebuilt.begin() + static_cast<long>(place), entry);
    }
    index_ = rebuilt;
  }

  sample_order_.clear();
  sample_newest_.clear();
  sample_bag_lines_.clear();
  sample_interval_.clear();
  ++sample_;
  return update;
}

std::vector<uint32_t> SchedulerModel::chain(uint32_t table) const {
  std::vector<uint32_t> pointers;
  uint32_t newest = kNoPointer;
  auto current = sample_newest_.find(table);
  if (current != sample_newest_.end()) {
    newest = current->second;
  } else {
    const int entry = find(table);
    if (entry >= 0) newest = index_[static_cast<size_t>(entry)].newest;
  }
  if (newest == kNoPointer) return pointers;
  const HistoryEntry& head = history_[newest % kHistoryEntries];
  if (head.table != table || !live(head)) return pointers;

  // follow the table's rows back through the latest sample it appeared in
  for (uint64_t back = 0; back <= head.sequence && back < kHistoryEntries; ++back) {
    const uint64_t sequence = head.sequence - back;
    const HistoryEntry& entry = history_[sequence % kHistoryEntries];
    if (entry.sequence != sequence || !live(entry) || entry.sample != head.sample) break;
    if (entry.table == table) pointers.push_back(static_cast<uint32_t>(sequence % kHistoryEntries));
    if (pointers.size() == kMaxDegree) break;
  }
  std::reverse(pointers.begin(), pointers.end());
  return pointers;
}

std::vector<SchedulerModel::Prediction> SchedulerModel::walk_from(uint32_t current_table) const {
  std::vector<Prediction> predictions;
  std::vector<uint32_t> order;
  for (const auto& entry : index_) order.push_back(entry.table);
  for (uint32_t table : sample_order_) {
    if (std::find(order.begin(), order.end(), table) == order.end()) order.push_back(table);
  }
  const auto current = std::find(order.begin(), order.end(), current_table);
  if (current == order.end()) return predictions;
  std::rotate(order.begin(), current + 1, order.end());

  std::vector<bool> used;
  uint32_t horizon = 0;
  bool bounded = false;
  auto take = [&](uint32_t slot) {
    if (used.size() <= slot) used.resize(slot + 1, false);
    used[slot] = true;
  };
  auto free_from = [&](uint32_t slot) {
    while (slot < used.size() && used[slot]) ++slot;
    return slot;
  };

  for (uint32_t table : order) {
    const std::vector<uint32_t> pointers = chain(table);
    if (pointers.empty()) continue;
    uint32_t slot = free_from(0);
    for (size_t k = 0; k < pointers.size(); ++k) {
      if (k > 0) slot = free_from(slot + history_[pointers[k - 1]].next_interval + 1);
      if (bounded && slot >= horizon) break;
      take(slot);
      predictions.push_back(
          Prediction{table, slot, static_cast<uint32_t>(k), history_[pointers[k]].line});
    }
    if (!bounded) {
      horizon = slot + 1;
      bounded = true;
    }
  }
  std::sort(predictions.begin(), predictions.end(),
            [](const Prediction& a, const Prediction& b) { return a.slot < b.slot; });
  return predictions;
}

uint64_t SchedulerModel::predicted_lines(uint32_t next_table, uint64_t horizon_lines) const {
  const int start = find(next_table);
  if (start < 0) return 0;

  // one pass over the index table is one sample
  uint64_t sample_lines = 0;
  for (const auto& entry : index_) sample_lines += entry.present_this_sample ? entry.latest_bag_lines : 0;
  if (sample_lines == 0) return 0;

  uint64_t predicted = 0;
  uint64_t position = 0;
  for (size_t i = 0; i < index_.size(); ++i) {
    const IndexEntry& entry = index_[(static_cast<size_t>(start) + i) % index_.size()];
    const uint64_t spacing =
        entry.next_interval ? entry.latest_bag_lines + entry.next_interval : sample_lines;
    for (uint32_t k = 0; k < entry.degree; ++k) {
      const uint64_t begin = position + k * spacing;
      if (begin >= horizon_lines) break;
      predicted += std::min<uint64_t>(entry.latest_bag_lines, horizon_lines - begin);
    }
    if (entry.present_this_sample) position += entry.latest_bag_lines;
  }
  return predicted;
}

}  // namespace msm
