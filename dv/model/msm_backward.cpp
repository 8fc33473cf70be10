#include <algorithm>
#include <cstring>

#include "msm_fp.h"
#include "msm_model.h"
#include "msm_spec.h"

namespace msm {

std::vector<uint32_t> gradient_sum(const std::vector<std::vector<uint32_t>>& terms, uint32_t dim) {
  std::array<std::vector<uint32_t>, 4> partial;
  for (auto& part : partial) part.assign(dim, 0);
  for (size_t i = 0; i < terms.size(); ++i) {
    for (uint32_t e = 0; e < dim; ++e) partial[i % 4][e] = fp32_add(partial[i % 4][e], terms[i][e]);
  }
  std::vector<uint32_t> g(dim);
  for (uint32_t e = 0; e < dim; ++e) {
    g[e] = fp32_add(fp32_add(partial[0][e], partial[1][e]), fp32_add(partial[2][e], partial[3][e]));
  }
  return g;
}

uint32_t adagrad_square_sum(const std::vector<uint32_t>& g) {
  std::array<std::array<uint32_t, 4>, 16> partial{};
  for (size_t e = 0; e < g.size(); ++e) {
    const size_t lane = e % 16;
    const size_t beat = e / 16;
    partial[lane][beat % 4] = fp32_add(partial[lane][beat % 4], fp32_mul(g[e], g[e]));
  }
  std::vector<uint32_t> level(16);
  for (unsigned lane = 0; lane < 16; ++lane) {
    const auto& p = partial[lane];
    level[lane] = fp32_add(fp32_add(p[0], p[1]), fp32_add(p[2], p[3]));
  }
  while (level.size() > 1) {
    std::vector<uint32_t> next;
    for (size_t k = 0; k < level.size(); k += 2) next.push_back(fp32_add(level[k], level[k + 1]));
    level = next;
  }
  return level[0];
}

OptimizerStep optimizer_step(bool adagrad, const std::vector<uint32_t>& w, const std::vector<uint32_t>& g,
                             uint32_t state, uint32_t lr, uint32_t eps) {
  OptimizerStep step;
  step.multiplier = lr;
  step.state = state;
  if (adagrad) {
    step.square_sum = adagrad_square_sum(g);
    const uint32_t dim = static_cast<uint32_t>(g.size());
    step.state = fp32_add(state, fp32_mul(step.square_sum, fp32_reciprocal(dim)));
    const uint32_t root = fp32_sqrt(step.state);
    step.multiplier = fp32_div(lr, fp32_add(root, eps));
  }
  step.w.resize(w.size());
  for (size_t e = 0; e < w.size(); ++e) step.w[e] = fp32_sub(w[e], fp32_mul(step.multiplier, g[e]));
  return step;
}

void pack_row(RowFormat format, const std::vector<uint32_t>& values, uint8_t* bytes) {
  for (size_t e = 0; e < values.size(); ++e) {
    switch (format) {
      case RowFormat::kFp32:
        for (int b = 0; b < 4; ++b) bytes[4 * e + b] = static_cast<uint8_t>(values[e] >> (8 * b));
        break;
      case RowFormat::kBf16: {
        const uint16_t half = fp32_to_bf16_rne(values[e]);
        bytes[2 * e] = static_cast<uint8_t>(half);
        bytes[2 * e + 1] = static_cast<uint8_t>(half >> 8);
        break;
      }
      case RowFormat::kFp16: {
        const uint16_t half = fp32_to_fp16_rne(values[e]);
        bytes[2 * e] = static_cast<uint8_t>(half);
        bytes[2 * e + 1] = static_cast<uint8_t>(half >> 8);
        break;
      }
      case RowFormat::kInt8:
      case RowFormat::kE4m3:
      case RowFormat::kE5m2:
        break;
    }
  }
}

uint32_t gradient_lines(uint32_t dim, bool bf16) { return (dim * (bf16 ? 2 : 4) + kLineBytes - 1) / kLineBytes; }

bool backward_pitch_ok(const BackwardTableDesc& table, uint32_t dim, bool bf16) {
  const uint32_t pitch = table.grad_pitch;
  if (pitch == 0 || pitch > 16 || (pitch & (pitch - 1)) != 0) return false;
  if (pitch < gradient_lines(dim, bf16)) return false;
  return ((table.grad_addr / kLineBytes) % pitch) == 0;
}

namespace {

struct Target {
  bool in_table = false;
  Range range;
  uint64_t line = 0;
  uint32_t lines = 0;
  uint32_t causes = 0;
};

Target find_target(const MapEntry& entry, uint32_t row, uint32_t tier_lines) {
  Target target;
  uint32_t first_row = 0;
  unsigned r = 0;
  for (; r < entry.count && r < kRanges; ++r) {
    if (row <= entry.ranges[r].last_row) break;
    first_row = entry.ranges[r].last_row + 1;
  }
  if (r >= entry.count || r >= kRanges) {
    target.causes = kCauseRowAddr;
    return target;
  }
  target.in_table = true;
  target.range = entry.ranges[r];
  target.lines = row_lines(target.range.format, entry.dim);
  target.line = (target.range.base + static_cast<uint64_t>(row - first_row) * target.range.stride) & kLineMask;
  if (target.range.tier == Tier::kOffChip) {
    if ((target.line & 63) + target.lines > 64) target.causes |= kCauseRowAddr;
  } else if (target.line + target.lines > tier_lines) {
    target.causes |= kCauseRowAddr;
  }
  const RowFormat format = target.range.format;
  if (format == RowFormat::kInt8 || format == RowFormat::kE4m3 || format == RowFormat::kE5m2) {
    target.causes |= kCauseTargetFmt;
  }
  if (target.range.stride < target.lines) target.causes |= kCauseStrideShort;
  return target;
}

uint64_t beat_strobe(uint32_t row_bytes, uint32_t beat) {
  const uint32_t first = beat * kLineBytes;
  if (row_bytes >= first + kLineBytes) return ~0ull;
  if (row_bytes <= first) return 0;
  return (1ull << (row_bytes - first)) - 1;
}

}  // namespace

JobResult ReferenceModel::run_backward(const JobDesc& job_in, const ModelMemories& memories) const {
  JobResult result;
  JobDesc job = job_in;
  job.table_list &= kAddressMask & ~uint64_t{63};
  result.desc = job;

  auto abort = [&](uint32_t cause, uint32_t table) {
    result.aborted = true;
    result.err = cause;
    result.log.push_back(LogEntry{LogSource::kJob, job.tag, 0, table, cause});
    return result;
  };
  if (job.tables < 1 || job.tables > kMaxTablesPerJob) return abort(kCauseTableBad, 0);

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
    BackwardTableDesc table = decode_backward_(raw);
    table.offsets &= kAddressMask & ~uint64_t{3};
    table.refs &= kAddressMask & ~uint64_t{3};
    table.factors_addr &= kAddressMask & ~uint64_t{3};
    table.rows &= kAddressMask & ~uint64_t{3};
    table.state_addr &= kAddressMask & ~uint64_t{3};
    table.grad_addr &= kAddressMask & ~uint64_t{63};
    result.backward_list.push_back(table);
  }
  for (const auto& table : result.backward_list) {
    const MapEntry& entry = map_[job.copy & 1][table.table & 0xFF];
    if (entry.dim == 0 || !backward_pitch_ok(table, entry.dim, job.bf16_grad)) {
      return abort(kCauseTableBad, table.table);
    }
  }

  const ErrorMap* host_errors = memories.host_read_errors;
  auto read_error = [&](uint64_t address, uint64_t bytes) { return host_errors && host_errors->any(address, bytes); };
  auto note_lines = [&](uint64_t address, uint64_t bytes) {
    if (bytes == 0) return;
    const uint64_t first = address / kLineBytes;
    const uint64_t count = (address % kLineBytes + bytes + kLineBytes - 1) / kLineBytes;
    for (uint64_t k = 0; k < count; ++k) {
      const uint64_t line = (first + k) & (kAddressMask / kLineBytes);
      if (result.read_lines.empty() || result.read_lines.back() != line) result.read_lines.push_back(line);
    }
  };
  auto offchip_error = [&](uint64_t line, uint32_t lines) {
    return memories.offchip_errors && memories.offchip_errors->any(line * kLineBytes, uint64_t{lines} * kLineBytes);
  };
  auto write_response = [&](uint64_t line, uint32_t lines) -> uint8_t {
    if (!memories.offchip_write_errors) return 0;
    for (uint32_t l = 0; l < lines; ++l) {
      const uint8_t resp = memories.offchip_write_errors->response((line + l) * kLineBytes);
      if (resp) return resp;
    }
    return 0;
  };

  const uint32_t gradient_bytes = job.bf16_grad ? 2 : 4;
  for (uint32_t position = 0; position < job.tables; ++position) {
    const BackwardTableDesc& table = result.backward_list[position];
    const MapEntry& entry = map_[job.copy & 1][table.table & 0xFF];
    const uint32_t dim = entry.dim;
    const uint32_t glines = gradient_lines(dim, job.bf16_grad);
    const uint64_t grad_line = table.grad_addr / kLineBytes;
    bool previous_known = false;
    uint32_t previous_row = 0;

    // offsets[0..U], so offsets[0] also for a table without unique rows
    note_lines(table.offsets, 4 * (uint64_t{table.unique_count} + 1));
    note_lines(table.rows, 4 * uint64_t{table.unique_count});
    for (uint32_t u = 0; u < table.unique_count; ++u) {
      const uint64_t row_address = (table.rows + uint64_t{u} * 4) & kAddressMask;
      const uint64_t begin_address = (table.offsets + uint64_t{u} * 4) & kAddressMask;
      const uint64_t end_address = (begin_address + 4) & kAddressMask;
      const uint32_t row = memories.host->read32(row_address);
      const uint32_t begin = memories.host->read32(begin_address);
      const uint32_t end = memories.host->read32(end_address);
      if (end >= begin && end - begin <= kMaxReferences) {
        note_lines((table.refs + uint64_t{begin} * 4) & kAddressMask, uint64_t{end - begin} * 4);
        if (table.factors) note_lines((table.factors_addr + uint64_t{begin} * 4) & kAddressMask, uint64_t{end - begin} * 4);
      }
      const bool row_failed = read_error(row_address, 4);
      const bool offsets_failed = read_error(begin_address, 4) || read_error(end_address, 4);
      const bool order_known = previous_known;
      const uint32_t order_row = previous_row;
      previous_known = !row_failed;
      previous_row = row;

      // a unique row without references is passed over
      if (!offsets_failed && begin == end) continue;

      uint32_t causes = 0;
      Target target;
      if (row_failed || offsets_failed) {
        causes = kCauseCsrResp;
      } else {
        if (end < begin || end - begin > kMaxReferences) causes |= kCauseBagBad;
        if (u > 0 && order_known && row <= order_row) causes |= kCauseRowOrder;
        target = find_target(entry, row, tier_lines_);
        causes |= target.causes;
      }
      if (causes) {
        ++result.stats.rows_skipped;
        result.log.push_back(LogEntry{LogSource::kRow, job.tag, u, table.table, causes});
        continue;
      }

      // the bag: target, state line, then the gradient rows in reference order
      ++result.stats.bags;
      uint32_t bag_causes = 0;
      const RowFormat format = target.range.format;
      const uint32_t bytes = row_bytes(format, dim);
      std::vector<uint8_t> target_bytes(size_t{target.lines} * kLineBytes);
      if (target.range.tier == Tier::kOffChip) {
        ++result.stats.rows_offchip;
        result.stats.lines_offchip += target.lines;
        if (offchip_error(target.line, target.lines)) bag_causes |= kCauseRowResp;
        read_offchip(memories, target.line * kLineBytes, target_bytes.data(), target_bytes.size());
      } else {
        ++result.stats.rows_onchip;
        for (uint32_t l = 0; l < target.lines; ++l) {
          const uint32_t tier_line = static_cast<uint32_t>(target.line) + l;
          if (!memories.tier || !memories.tier->written(tier_line)) {
            faults.push_back("tier line " + std::to_string(tier_line) + " read before it was loaded");
            std::memset(&target_bytes[l * kLineBytes], 0, kLineBytes);
          } else {
            std::memcpy(&target_bytes[l * kLineBytes], memories.tier->line(tier_line), kLineBytes);
          }
          if (memories.tier && memories.tier->uncorrectable(tier_line)) bag_causes |= kCauseEccUncorr;
          if (memories.tier && (memories.tier->uncorrectable(tier_line) || memories.tier->correctable(tier_line))) {
            ++result.stats.faulty_reads[tier_line];
          }
        }
      }

      uint64_t state_line = 0;
      unsigned state_word = 0;
      uint32_t state = 0;
      if (job.adagrad) {
        const uint64_t state_address = (table.state_addr + uint64_t{row} * 4) & kAddressMask;
        state_line = state_address / kLineBytes;
        state_word = static_cast<unsigned>((state_address % kLineBytes) / 4);
        ++result.stats.rows_offchip;
        ++result.stats.lines_offchip;
        if (offchip_error(state_line, 1)) bag_causes |= kCauseRowResp;
        uint8_t word[4];
        read_offchip(memories, state_address, word, 4);
        std::memcpy(&state, word, 4);
      }

      GradientRecord record;
      record.table = table.table;
      record.position = position;
      record.unique = u;
      record.row = row;
      record.dim = dim;
      record.bf16 = job.bf16_grad;
      record.factors = table.factors;
      std::vector<std::vector<uint32_t>> terms;
      std::vector<uint8_t> gradient(size_t{glines} * kLineBytes);
      std::vector<uint32_t> values(dim);
      for (uint32_t i = 0; i < end - begin; ++i) {
        const uint64_t ref_address = (table.refs + 4ull * (uint64_t{begin} + i)) & kAddressMask;
        const uint64_t factor_address = (table.factors_addr + 4ull * (uint64_t{begin} + i)) & kAddressMask;
        if (read_error(ref_address, 4) || (table.factors && read_error(factor_address, 4))) {
          bag_causes |= kCauseCsrResp;
          continue;
        }
        const uint32_t ref = memories.host->read32(ref_address);
        if (ref >= table.grad_rows) {
          bag_causes |= kCauseRefBad;
          continue;
        }
        const uint32_t factor = table.factors ? memories.host->read32(factor_address) : 0x3F800000u;
        const uint64_t line = (grad_line + uint64_t{table.grad_pitch} * ref) & kLineMask;
        ++result.stats.rows_offchip;
        result.stats.lines_offchip += glines;
        if (offchip_error(line, glines)) bag_causes |= kCauseRowResp;
        read_offchip(memories, line * kLineBytes, gradient.data(), gradient.size());
        for (uint32_t e = 0; e < dim; ++e) {
          if (job.bf16_grad) {
            values[e] = bf16_to_fp32(static_cast<uint16_t>(gradient[2 * e] | (gradient[2 * e + 1] << 8)));
          } else {
            std::memcpy(&values[e], &gradient[4 * e], 4);
          }
          if (table.factors) values[e] = fp32_mul(values[e], factor);
        }
        terms.push_back(values);
        if (collect_gradients) {
          record.refs.push_back(ref);
          record.weights.push_back(factor);
          record.bytes.emplace_back(gradient.begin(), gradient.begin() + dim * gradient_bytes);
        }
      }
      if (bag_causes) {
        ++result.stats.poisoned_bags;
        ++result.stats.rows_skipped;
        result.log.push_back(LogEntry{LogSource::kBag, job.tag, u, table.table, bag_causes});
        continue;
      }

      const std::vector<uint32_t> g = gradient_sum(terms, dim);
      std::vector<uint32_t> w;
      element_values(format, dim, entry.exp_offset, target_bytes.data(), w);
      const OptimizerStep step = optimizer_step(job.adagrad, w, g, state, job.lr, job.eps);
      if (collect_gradients) {
        record.g = g;
        result.gradients.push_back(std::move(record));
      }
      ++result.stats.rows_updated;

      std::vector<uint8_t> updated(size_t{target.lines} * kLineBytes, 0);
      pack_row(format, step.w, updated.data());
      if (target.range.tier == Tier::kOffChip) {
        ExpectedWrite write;
        write.port = table_port(target.line);
        write.address = target.line * kLineBytes;
        for (uint32_t beat = 0; beat < target.lines; ++beat) {
          LineBytes line{};
          std::memcpy(line.data(), &updated[beat * kLineBytes], kLineBytes);
          write.data.push_back(line);
          write.strobes.push_back(beat_strobe(bytes, beat));
        }
        write.resp = write_response(target.line, target.lines);
        write.table = table.table;
        write.unique = u;
        result.writes.push_back(write);
      } else {
        for (uint32_t beat = 0; beat < target.lines; ++beat) {
          TierWrite write;
          write.line = static_cast<uint32_t>(target.line) + beat;
          std::memcpy(write.data.data(), &updated[beat * kLineBytes], kLineBytes);
          write.strobe = beat_strobe(bytes, beat);
          result.tier_writes.push_back(write);
        }
      }
      if (job.adagrad) {
        ExpectedWrite write;
        write.port = table_port(state_line);
        write.address = state_line * kLineBytes;
        LineBytes line{};
        std::memcpy(&line[4 * state_word], &step.state, 4);
        write.data.push_back(line);
        write.strobes.push_back(0xFull << (4 * state_word));
        write.resp = write_response(state_line, 1);
        write.state = true;
        write.table = table.table;
        write.unique = u;
        result.writes.push_back(write);
      }
    }
  }

  for (const auto& write : result.writes) {
    ++result.stats.writes[write.port];
    if (write.resp) {
      result.err |= kCauseWrResp;
      result.log.push_back(LogEntry{LogSource::kWrite, job.tag, write.unique, write.table, kCauseWrResp});
    }
  }
  return result;
}

}  // namespace msm
