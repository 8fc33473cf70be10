#include "msm_model.h"

#include <algorithm>
#include <cstring>

#include "msm_fp.h"

namespace msm {

uint32_t row_bytes(RowFormat format, uint32_t dim) {
  switch (format) {
    case RowFormat::kFp32:
      return 4 * dim;
    case RowFormat::kBf16:
    case RowFormat::kFp16:
      return 2 * dim;
    case RowFormat::kInt8:
      return 4 * ((dim + 3) / 4) + 4;
    case RowFormat::kE4m3:
    case RowFormat::kE5m2:
      return dim;
  }
  return 0;
}

uint32_t row_lines(RowFormat format, uint32_t dim) {
  return (row_bytes(format, dim) + kLineBytes - 1) / kLineBytes;
}

uint32_t output_beats(bool bf16_out, uint32_t dim) {
  return bf16_out ? (dim + 31) / 32 : (dim + 15) / 16;
}

uint32_t JobResult::total_beats() const {
  uint32_t beats = 0;
  for (const auto& vector : vectors) beats += vector.beats;
  return beats;
}

std::vector<uint8_t> JobResult::bitmap() const {
  const size_t beats = (vectors.size() + 511) / 512;
  std::vector<uint8_t> bits(beats * kLineBytes, 0);
  for (size_t v = 0; v < vectors.size(); ++v) {
    if (vectors[v].poison) bits[v / 8] |= static_cast<uint8_t>(1u << (v % 8));
  }
  return bits;
}

void ReferenceModel::reset_map() {
  for (auto& copy : map_) {
    for (auto& entry : copy) entry = MapEntry{};
  }
}

RowLookup ReferenceModel::lookup(const MapEntry& entry, uint32_t index) const {
  RowLookup row;
  uint32_t first_row = 0;
  unsigned range = 0;
  for (; range < entry.count && range < kRanges; ++range) {
    if (index <= entry.ranges[range].last_row) break;
    first_row = entry.ranges[range].last_row + 1;
  }
  if (range >= entry.count || range >= kRanges) {
    row.address_error = true;
    return row;
  }
  const Range& hit = entry.ranges[range];
  row.tier = hit.tier;
  row.format = hit.format;
  if (exchange_ && hit.remote) {
    row.remote = true;
    return row;
  }
  row.lines = row_lines(hit.format, entry.dim);
  row.line = (hit.base + static_cast<uint64_t>(index - first_row) * hit.stride) & kLineMask;
  if (hit.tier == Tier::kOffChip) {
    if ((row.line & 63) + row.lines > 64) row.address_error = true;
  } else {
    if (row.line + row.lines > tier_lines_) row.address_error = true;
  }
  return row;
}

void ReferenceModel::element_values(RowFormat format, uint32_t dim, int32_t exp_offset, const uint8_t* row,
                                    std::vector<uint32_t>& values) const {
  values.resize(dim);
  switch (format) {
    case RowFormat::kFp32:
      for (uint32_t e = 0; e < dim; ++e) {
        values[e] = row[4 * e] | (row[4 * e + 1] << 8) | (row[4 * e + 2] << 16) |
                    (static_cast<uint32_t>(row[4 * e + 3]) << 24);
      }
      break;
    case RowFormat::kBf16:
      for (uint32_t e = 0; e < dim; ++e) {
        values[e] = bf16_to_fp32(static_cast<uint16_t>(row[2 * e] | (row[2 * e + 1] << 8)));
      }
      break;
    case RowFormat::kFp16:
      for (uint32_t e = 0; e < dim; ++e) {
        values[e] = fp16_to_fp32(static_cast<uint16_t>(row[2 * e] | (row[2 * e + 1] << 8)));
      }
      break;
    case RowFormat::kInt8: {
      const uint32_t padded = 4 * ((dim + 3) / 4);
      const uint16_t scale = static_cast<uint16_t>(row[padded] | (row[padded + 1] << 8));
      const uint16_t bias = static_cast<uint16_t>(row[padded + 2] | (row[padded + 3] << 8));
      for (uint32_t e = 0; e < dim; ++e) {
        values[e] = int8_dequant(static_cast<int8_t>(row[e]), scale, bias);
      }
      break;
    }
    case RowFormat::kE4m3:
      for (uint32_t e = 0; e < dim; ++e) values[e] = e4m3_to_fp32(row[e], exp_offset);
      break;
    case RowFormat::kE5m2:
      for (uint32_t e = 0; e < dim; ++e) values[e] = e5m2_to_fp32(row[e], exp_offset);
      break;
  }
}

std::vector<uint32_t> ReferenceModel::pool_bag(const JobDesc& job, const TableDesc& table,
                                               const MapEntry& entry,
                                               const std::vector<uint32_t>& indices,
                                               const std::vector<uint32_t>& weights,
                                               const ModelMemories& memories, uint32_t& cause,
                                               JobStatistics& stats) const {
  (void)job;
  bool rows = false;
  std::vector<uint32_t> result = local_partial(table, entry, indices, weights, memories, cause, stats, rows, nullptr);
  if (table.mode == PoolMode::kMean && !indices.empty()) mean_scale(result, static_cast<uint32_t>(indices.size()));
  return result;
}

std::vector<uint32_t> ReferenceModel::local_partial(const TableDesc& table, const MapEntry& entry,
                                                    const std::vector<uint32_t>& indices,
                                                    const std::vector<uint32_t>& weights,
                                                    const ModelMemories& memories, uint32_t& cause,
                                                    JobStatistics& stats, bool& rows,
                                                    std::vector<ReducedRow>* reduced) const {
  const uint32_t dim = entry.dim;
  const bool weighted = table.mode == PoolMode::kWeightedSum;
  std::array<std::array<std::vector<uint32_t>, 4>, 2> partial;
  std::array<uint32_t, 2> ordinal{0, 0};
  for (auto& path : partial) {
    for (auto& part : path) part.assign(dim, 0);
  }

  std::vector<uint8_t> row(16 * kLineBytes);
  std::vector<uint32_t> values;
  for (size_t i = 0; i < indices.size(); ++i) {
    const RowLookup lookup_result = lookup(entry, indices[i]);
    if (lookup_result.address_error) {
      cause |= kCauseRowAddr;
      continue;
    }
    // another member reduces it, and only a sharded table may have such rows
    if (lookup_result.remote) {
      if (!table.sharded) cause |= kCauseRowAddr;
      continue;
    }
    const unsigned path = lookup_result.tier == Tier::kOnChip ? 1 : 0;
    if (lookup_result.tier == Tier::kOffChip) {
      ++stats.rows_offchip;
      stats.lines_offchip += lookup_result.lines;
      const uint64_t address = lookup_result.line * kLineBytes;
      if (memories.offchip_errors &&
          memories.offchip_errors->any(address, uint64_t{lookup_result.lines} * kLineBytes)) {
        cause |= kCauseRowResp;
      }
      read_offchip(memories, address, row.data(), lookup_result.lines * kLineBytes);
    } else {
      ++stats.rows_onchip;
      for (uint32_t l = 0; l < lookup_result.lines; ++l) {
        const uint32_t tier_line = static_cast<uint32_t>(lookup_result.line) + l;
        if (!memories.tier || !memories.tier->written(tier_line)) {
          faults.push_back("tier line " + std::to_string(tier_line) + " read before it was loaded");
          std::memset(&row[l * kLineBytes], 0, kLineBytes);
        } else {
          std::memcpy(&row[l * kLineBytes], memories.tier->line(tier_line), kLineBytes);
        }
        // every word of every line is checked, bytes beyond the row included
        if (memories.tier && memories.tier->uncorrectable(tier_line)) cause |= kCauseEccUncorr;
        if (memories.tier && (memories.tier->uncorrectable(tier_line) || memories.tier->correctable(tier_line))) {
          ++stats.faulty_reads[tier_line];
        }
      }
    }
    element_values(lookup_result.format, dim, entry.exp_offset, row.data(), values);
    if (reduced) {
      ReducedRow kept;
      kept.index = indices[i];
      kept.format = lookup_result.format;
      kept.tier = lookup_result.tier;
      if (weighted) kept.weight = weights[i];
      kept.exp_offset = entry.exp_offset;
      kept.bytes.assign(row.begin(), row.begin() + row_bytes(lookup_result.format, dim));
      reduced->push_back(std::move(kept));
    }
    const unsigned accumulator = ordinal[path] % 4;
    ++ordinal[path];
    for (uint32_t e = 0; e < dim; ++e) {
      const uint32_t value = weighted ? fp32_mul(values[e], weights[i]) : values[e];
      partial[path][accumulator][e] = fp32_add(partial[path][accumulator][e], value);
    }
  }

  std::vector<uint32_t> result(dim, 0);
  std::array<std::vector<uint32_t>, 2> path_sum;
  for (unsigned path = 0; path < 2; ++path) {
    path_sum[path].assign(dim, 0);
    for (uint32_t e = 0; e < dim; ++e) {
      const uint32_t low = fp32_add(partial[path][0][e], partial[path][1][e]);
      const uint32_t high = fp32_add(partial[path][2][e], partial[path][3][e]);
      path_sum[path][e] = fp32_add(low, high);
    }
  }
  const bool has_on = ordinal[1] > 0;
  const bool has_off = ordinal[0] > 0;
  rows = has_on || has_off;
  for (uint32_t e = 0; e < dim; ++e) {
    if (has_on && has_off) {
      result[e] = fp32_add(path_sum[1][e], path_sum[0][e]);
    } else if (has_on) {
      result[e] = path_sum[1][e];
    } else if (has_off) {
      result[e] = path_sum[0][e];
    } else {
      result[e] = 0;
    }
  }
  return result;
}

void mean_scale(std::vector<uint32_t>& values, uint32_t length) {
  const uint32_t reciprocal = fp32_reciprocal(length);
  for (auto& value : values) value = fp32_mul(value, reciprocal);
}

void shape_vector(ExpectedVector& vector, uint32_t dim, bool bf16_out, const std::vector<uint32_t>* pooled) {
  vector.beats = output_beats(bf16_out, dim);
  const uint32_t bytes = bf16_out ? 2 * dim : 4 * dim;
  vector.last_bytes = bytes - (vector.beats - 1) * kLineBytes;
  vector.data.assign(size_t{vector.beats} * kLineBytes, 0);
  if (!pooled) return;
  for (uint32_t e = 0; e < dim; ++e) {
    if (bf16_out) {
      const uint16_t half = fp32_to_bf16_rne((*pooled)[e]);
      vector.data[2 * e] = static_cast<uint8_t>(half);
      vector.data[2 * e + 1] = static_cast<uint8_t>(half >> 8);
    } else {
      for (int b = 0; b < 4; ++b) vector.data[4 * e + b] = static_cast<uint8_t>((*pooled)[e] >> (8 * b));
    }
  }
}

void ReferenceModel::read_offchip(const ModelMemories& memories, uint64_t address, uint8_t* data,
                                  size_t bytes) const {
  memories.offchip->read(address, data, bytes);
  if (!memories.offchip_overlay) return;
  for (size_t done = 0; done < bytes;) {
    const uint64_t at = (address + done) & kAddressMask;
    const uint64_t line = at / kLineBytes;
    const unsigned offset = static_cast<unsigned>(at % kLineBytes);
    const size_t chunk = std::min<size_t>(bytes - done, kLineBytes - offset);
    if (const LineOverlay::Entry* entry = memories.offchip_overlay->find(line)) {
      for (size_t b = 0; b < chunk; ++b) {
        if (!((entry->known >> (offset + b)) & 1)) {
          faults.push_back("off-chip line " + std::to_string(line) + " read after a failed write left it unknown");
          break;
        }
      }
      std::memcpy(data + done, entry->data.data() + offset, chunk);
    }
    done += chunk;
  }
}

void ReferenceModel::share_bag(const JobDesc& job, const TableDesc& table, const MapEntry& entry,
                               const std::vector<uint32_t>& indices, const std::vector<uint32_t>& weights,
                               const ModelMemories& memories, bool fetch, uint32_t cause, ExpectedVector& vector,
                               JobResult& result) const {
  MemberBag bag;
  bag.sample = vector.sample;
  bag.position = vector.position;
  bag.table = table.table;
  bag.home = table.home;
  bag.members = table.members;
  bag.dim = entry.dim;
  bag.length = vector.length;
  if (fetch) {
    bag.values = local_partial(table, entry, indices, weights, memories, cause, result.stats, bag.rows,
                               collect_rows ? &bag.reduced : nullptr);
  } else {
    bag.values.assign(entry.dim, 0);
  }
  bag.cause = cause;
  if (cause) ++result.stats.poisoned_bags;

  // a member's bag leaves as a packet and its slot frees without a vector; a
  // home bag's vector and log entry wait for the combine
  if (table.home != instance_) {
    if (cause) result.log.push_back(LogEntry{LogSource::kBag, job.tag, vector.sample, table.table, cause});
  } else {
    vector.pending = true;
    vector.poison = cause != 0;
    vector.cause = cause;
    shape_vector(vector, entry.dim, job.bf16_out, nullptr);
    bag.vector = result.vectors.size();
    bag.log = result.log.size();
    result.log.push_back(LogEntry{LogSource::kBag, job.tag, vector.sample, table.table, cause});
    result.vectors.push_back(std::move(vector));
  }
  result.member_bags.push_back(std::move(bag));
}

JobResult ReferenceModel::run_job(const JobDesc& job, const ModelMemories& memories) const {
  return job.backward ? run_backward(job, memories) : run_forward(job, memories);
}

JobResult ReferenceModel::run_forward(const JobDesc& job_in, const ModelMemories& memories) const {
  JobResult result;
  JobDesc job = job_in;
  job.table_list &= kAddressMask & ~uint64_t{63};
  job.out_addr &= kAddressMask & ~uint64_t{63};
  job.bitmap_addr &= kAddressMask & ~uint64_t{63};
  result.desc = job;

  auto abort = [&](uint32_t cause, uint32_t table) {
    result.aborted = true;
    result.err = cause;
    result.vectors.clear();
    result.log.push_back(LogEntry{LogSource::kJob, job.tag, 0, table, cause});
    return result;
  };

  if (job.tables < 1 || job.tables > kMaxTablesPerJob) return abort(kCauseTableBad, 0);
  if (job.batch == 0) return result;

  // table list
  for (uint32_t t = 0; t < job.tables; ++t) {
    result.read_lines.push_back((job.table_list + uint64_t{t} * kLineBytes) / kLineBytes);
  }
  if (memories.host_read_errors &&
      memories.host_read_errors->any(job.table_list, uint64_t{job.tables} * kLineBytes)) {
    return abort(kCauseTlistResp, 0);
  }
  uint8_t raw[kLineBytes];
  for (uint32_t t = 0; t < job.tables; ++t) {
    memories.host->read(job.table_list + uint64_t{t} * kLineBytes, raw, kLineBytes);
    TableDesc table = decode_table_(raw);
    if (!exchange_) {
      table.sharded = false;
      table.home = 0;
      table.members = 0;
    }
    table.offsets &= kAddressMask & ~uint64_t{3};
    table.indices &= kAddressMask & ~uint64_t{3};
    table.weights &= kAddressMask & ~uint64_t{3};
    result.table_list.push_back(table);
  }
  for (const auto& table : result.table_list) {
    const bool group_bad =
        table.sharded && (!((table.members >> table.home) & 1) || !((table.members >> instance_) & 1));
    if (table.mode == PoolMode::kReserved || map_[job.copy & 1][table.table & 0xFF].dim == 0 || group_bad) {
      return abort(kCauseTableBad, table.table);
    }
  }

  const ErrorMap* host_errors = memories.host_read_errors;
  auto read_error = [&](uint64_t address, uint64_t bytes) {
    return host_errors && host_errors->any(address, bytes);
  };
  // element addresses are computed in 48 bits, so an array may wrap to line 0
  auto note_lines = [&](uint64_t address, uint64_t bytes) {
    if (bytes == 0) return;
    const uint64_t first = address / kLineBytes;
    const uint64_t count = (address % kLineBytes + bytes + kLineBytes - 1) / kLineBytes;
    for (uint64_t k = 0; k < count; ++k) {
      const uint64_t line = (first + k) & (kAddressMask / kLineBytes);
      if (result.read_lines.empty() || result.read_lines.back() != line) result.read_lines.push_back(line);
    }
  };

  for (uint32_t sample = 0; sample < job.batch; ++sample) {
    for (uint32_t position = 0; position < job.tables; ++position) {
      const TableDesc& table = result.table_list[position];
      const MapEntry& entry = map_[job.copy & 1][table.table & 0xFF];
      ExpectedVector vector;
      vector.sample = sample;
      vector.position = position;
      vector.table = table.table;
      uint32_t cause = 0;
      ++result.stats.bags;

      std::vector<uint32_t> indices;
      std::vector<uint32_t> weights;
      const uint64_t offset_address = (table.offsets + uint64_t{sample} * 4) & kAddressMask;
      const uint64_t end_address = (offset_address + 4) & kAddressMask;
      note_lines(offset_address, 4);
      note_lines(end_address, 4);
      {
        // lines of a well-formed bag may be read even when its offsets failed
        const uint32_t begin = memories.host->read32(offset_address);
        const uint32_t end = memories.host->read32(end_address);
        if (end >= begin && end - begin <= kMaxBag) {
          note_lines((table.indices + uint64_t{begin} * 4) & kAddressMask, uint64_t{end - begin} * 4);
          if (table.mode == PoolMode::kWeightedSum) {
            note_lines((table.weights + uint64_t{begin} * 4) & kAddressMask, uint64_t{end - begin} * 4);
          }
        }
      }
      // an offsets error reads none of the bag; an index or weight error
      // leaves out only the rows whose index or weight came in a failed beat
      bool fetch = false;
      if (read_error(offset_address, 4) || read_error(end_address, 4)) {
        cause |= kCauseCsrResp;
      } else {
        const uint32_t begin = memories.host->read32(offset_address);
        const uint32_t end = memories.host->read32(end_address);
        if (end < begin || end - begin > kMaxBag) {
          cause |= kCauseBagBad;
        } else {
          fetch = true;
          const uint32_t count = end - begin;
          const uint64_t index_address = (table.indices + uint64_t{begin} * 4) & kAddressMask;
          const uint64_t weight_address = (table.weights + uint64_t{begin} * 4) & kAddressMask;
          const bool weighted = table.mode == PoolMode::kWeightedSum;
          for (uint32_t i = 0; i < count; ++i) {
            const uint64_t index_at = (index_address + 4ull * i) & kAddressMask;
            const uint64_t weight_at = (weight_address + 4ull * i) & kAddressMask;
            vector.indices.push_back(memories.host->read32(index_at));
            if (read_error(index_at, 4) || (weighted && read_error(weight_at, 4))) {
              cause |= kCauseCsrResp;
              continue;
            }
            indices.push_back(memories.host->read32(index_at));
            if (weighted) weights.push_back(memories.host->read32(weight_at));
          }
        }
      }
      vector.length = static_cast<uint32_t>(vector.indices.size());
      if (table.sharded) {
        share_bag(job, table, entry, indices, weights, memories, fetch, cause, vector, result);
        continue;
      }
      std::vector<uint32_t> pooled;
      if (fetch) {
        pooled = pool_bag(job, table, entry, indices, weights, memories, cause, result.stats);
      }

      if (cause) {
        vector.poison = true;
        vector.cause = cause;
        ++result.stats.poisoned_bags;
        result.log.push_back(LogEntry{LogSource::kBag, job.tag, sample, table.table, cause});
      }
      shape_vector(vector, entry.dim, job.bf16_out, cause ? nullptr : &pooled);
      result.vectors.push_back(std::move(vector));
    }
  }
  return result;
}

}  // namespace msm
