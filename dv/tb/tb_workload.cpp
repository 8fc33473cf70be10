#include "tb_workload.h"

#include <algorithm>
#include <cstring>

#include "msm_fp.h"

namespace tb {

bool is_fp8(msm::RowFormat format) { return format == msm::RowFormat::kE4m3 || format == msm::RowFormat::kE5m2; }

uint8_t Workload::fp8_element(msm::RowFormat format, uint32_t classes) {
  Random& random = env_.random();
  const bool e4m3 = format == msm::RowFormat::kE4m3;
  if (e4m3) classes &= ~uint32_t{kFp8Infinity};
  std::vector<uint32_t> drawn;
  for (uint32_t bit = 1; bit <= kFp8Nan; bit <<= 1) {
    if (classes & bit) drawn.push_back(bit);
  }
  if (drawn.empty()) {
    env_.error("test construction: no FP8 class to draw");
    return 0;
  }
  const uint32_t sign = random.below(2) << 7;
  const uint32_t mantissa_bits = e4m3 ? 3 : 2;
  const uint32_t mantissa_max = (1u << mantissa_bits) - 1;
  const uint32_t exponent_max = e4m3 ? 15 : 31;
  uint32_t exponent = 0;
  uint32_t mantissa = 0;
  switch (drawn[random.below(static_cast<uint32_t>(drawn.size()))]) {
    case kFp8Zero:
      break;
    case kFp8Subnormal:
      mantissa = random.range(1, mantissa_max);
      break;
    case kFp8Normal:
      // below the largest finite value, which is a class of its own
      exponent = random.range(1, e4m3 ? 15 : 30);
      if (exponent == (e4m3 ? 15u : 30u)) {
        mantissa = random.range(0, e4m3 ? 5 : 2);
      } else {
        mantissa = random.range(0, mantissa_max);
      }
      break;
    case kFp8Largest:
      exponent = e4m3 ? 15 : 30;
      mantissa = e4m3 ? 6 : 3;
      break;
    case kFp8Infinity:
      exponent = 31;
      break;
    case kFp8Nan:
      exponent = exponent_max;
      mantissa = e4m3 ? 7 : random.range(1, 3);
      break;
  }
  return static_cast<uint8_t>(sign | (exponent << mantissa_bits) | mantissa);
}

void Workload::set_fp8_pattern(const std::vector<uint8_t>& bytes) {
  fp8_pattern_ = bytes;
  fp8_next_ = 0;
}

void Workload::fill_fp8(msm::RowFormat format, uint32_t dim, uint8_t* bytes) {
  Random& random = env_.random();
  if (!fp8_pattern_.empty()) {
    for (uint32_t e = 0; e < dim; ++e) {
      bytes[e] = fp8_pattern_[fp8_next_];
      fp8_next_ = (fp8_next_ + 1) % fp8_pattern_.size();
    }
    return;
  }
  if (fp8_classes) {
    for (uint32_t e = 0; e < dim; ++e) bytes[e] = fp8_element(format, fp8_classes);
    return;
  }
  for (uint32_t e = 0; e < dim; ++e) {
    const uint32_t pick = random.below(100);
    const uint32_t kind = pick < 3 ? kFp8Zero : pick < 12 ? kFp8Subnormal : pick < 13 ? kFp8Largest : kFp8Normal;
    bytes[e] = fp8_element(format, kind);
  }
  if (random.chance(1.0 / 64)) {
    const uint32_t kind = format == msm::RowFormat::kE5m2 && random.below(2) ? kFp8Infinity : kFp8Nan;
    bytes[random.below(dim)] = fp8_element(format, kind);
  }
}

uint64_t Workload::alloc_host(uint64_t bytes) {
  const uint64_t address = next_host_;
  next_host_ += (bytes + 63) / 64 * 64 + 64 * env_.random().below(4);
  return address;
}

uint64_t Workload::alloc_offchip_lines(uint64_t lines, uint64_t align) {
  next_offchip_line_ = (next_offchip_line_ + align - 1) / align * align;
  const uint64_t base = next_offchip_line_;
  next_offchip_line_ += lines;
  return base;
}

uint32_t Workload::alloc_tier_lines(uint32_t lines) {
  const uint32_t base = next_tier_line_;
  next_tier_line_ += lines;
  if (next_tier_line_ > env_.tier_lines) env_.error("test construction: tier full");
  return base;
}

void Workload::fill_row(msm::RowFormat format, uint32_t dim, uint8_t* bytes, uint32_t lines) {
  Random& random = env_.random();
  for (uint32_t i = 0; i < lines * 64; ++i) bytes[i] = static_cast<uint8_t>(random.next());
  auto put16 = [&](uint32_t offset, uint16_t value) { std::memcpy(bytes + offset, &value, 2); };
  for (uint32_t e = 0; e < dim; ++e) {
    const uint32_t sign = random.below(2);
    const bool zero = random.chance(0.02);
    switch (format) {
      case msm::RowFormat::kFp32: {
        uint32_t value = (sign << 31) | (random.range(100, 150) << 23) | (random.next() & 0x7FFFFF);
        if (zero) value = 0;
        if (special_values && random.chance(0.01)) {
          const uint32_t specials[] = {0x00000F00, 0x7F800000, 0xFF800000, 0x7F800001 | (random.next() & 0x3FFFFF)};
          value = specials[random.below(4)] | (random.below(2) << 31);
        }
        std::memcpy(bytes + 4 * e, &value, 4);
        break;
      }
      case msm::RowFormat::kBf16: {
        uint16_t value = static_cast<uint16_t>((sign << 15) | (random.range(105, 150) << 7) | (random.next() & 0x7F));
        if (zero) value = 0;
        if (special_values && random.chance(0.01)) {
          const uint16_t specials[] = {0x0003, 0x7F80, 0xFF80, static_cast<uint16_t>(0x7F81 | (random.next() & 0x3F))};
          value = static_cast<uint16_t>(specials[random.below(4)] | (random.below(2) << 15));
        }
        put16(2 * e, value);
        break;
      }
      case msm::RowFormat::kFp16: {
        uint16_t value = static_cast<uint16_t>((sign << 15) | (random.range(0, 30) << 10) | (random.next() & 0x3FF));
        if (zero) value = 0;
        if (special_values && random.chance(0.01)) {
          const uint16_t specials[] = {0x0005, 0x7C00, 0xFC00, static_cast<uint16_t>(0x7C01 | (random.next() & 0x1FF))};
          value = static_cast<uint16_t>(specials[random.below(4)] | (random.below(2) << 15));
        }
        put16(2 * e, value);
        break;
      }
      case msm::RowFormat::kInt8:
        bytes[e] = static_cast<uint8_t>(random.next());
        break;
      case msm::RowFormat::kE4m3:
      case msm::RowFormat::kE5m2:
        break;
    }
  }
  if (is_fp8(format)) fill_fp8(format, dim, bytes);
  if (format == msm::RowFormat::kInt8) {
    const uint32_t padded = 4 * ((dim + 3) / 4);
    put16(padded, static_cast<uint16_t>((random.range(9, 13) << 10) | (random.next() & 0x3FF)));
    put16(padded + 2, static_cast<uint16_t>((random.below(2) << 15) | (random.range(8, 14) << 10) |
                                            (random.next() & 0x3FF)));
  }
}

msm::MapEntry Workload::place(uint32_t dim, const std::vector<RangePlan>& plan, int32_t exp_offset) {
  msm::MapEntry entry;
  entry.dim = dim;
  entry.exp_offset = exp_offset;
  entry.count = static_cast<uint32_t>(plan.size());
  uint32_t first_row = 0;
  std::vector<uint8_t> row(16 * 64);
  for (size_t r = 0; r < plan.size(); ++r) {
    const RangePlan& range = plan[r];
    const uint32_t lines = msm::row_lines(range.format, dim);
    msm::Range& out = entry.ranges[r];
    out.last_row = first_row + range.rows - 1;
    out.tier = range.tier;
    out.format = range.format;
    if (range.tier == msm::Tier::kOffChip) {
      uint32_t stride = range.stride;
      if (!stride) {
        stride = 1;
        while (stride < lines) stride <<= 1;
      }
      out.stride = stride;
      out.base = alloc_offchip_lines(uint64_t{stride} * range.rows, std::max<uint32_t>(stride, 1));
      for (uint32_t i = 0; i < range.rows; ++i) {
        fill_row(range.format, dim, row.data(), lines);
        env_.offchip.write((out.base + uint64_t{i} * stride) * 64, row.data(), lines * 64);
      }
    } else {
      const uint32_t stride = range.stride ? range.stride : lines;
      out.stride = stride;
      out.base = alloc_tier_lines(stride * range.rows);
      for (uint32_t i = 0; i < range.rows; ++i) {
        fill_row(range.format, dim, row.data(), lines);
        for (uint32_t l = 0; l < lines; ++l) {
          Line line;
          std::memcpy(line.data(), &row[64 * l], 64);
          pending_tier_.push_back({static_cast<uint32_t>(out.base) + i * stride + l, line});
        }
      }
    }
    first_row += range.rows;
  }
  return entry;
}

void Workload::flush_tier() {
  std::sort(pending_tier_.begin(), pending_tier_.end(),
            [](const auto& a, const auto& b) { return a.first < b.first; });
  size_t i = 0;
  while (i < pending_tier_.size()) {
    size_t j = i + 1;
    while (j < pending_tier_.size() && pending_tier_[j].first == pending_tier_[j - 1].first + 1) ++j;
    std::vector<Line> lines;
    for (size_t k = i; k < j; ++k) lines.push_back(pending_tier_[k].second);
    env_.load_lines(pending_tier_[i].first, lines);
    i = j;
  }
  pending_tier_.clear();
}

std::vector<uint32_t> Workload::random_bag(uint32_t length, uint32_t rows) {
  std::vector<uint32_t> bag(length);
  for (auto& index : bag) index = env_.random().below(rows);
  return bag;
}

msm::JobDesc Workload::build_job(const JobOptions& options, const std::vector<TableUse>& tables, const Bags& bags) {
  Random& random = env_.random();
  const uint32_t batch = static_cast<uint32_t>(bags.size());
  msm::JobDesc job;
  job.tag = options.tag;
  job.copy = options.copy;
  job.batch = batch;
  job.tables = static_cast<uint32_t>(tables.size());
  job.memory_mode = options.memory_mode;
  job.bf16_out = options.bf16_out;
  job.irq = options.irq;
  job.table_list = alloc_host(64ull * std::max<size_t>(tables.size(), 1));

  for (size_t t = 0; t < tables.size(); ++t) {
    std::vector<uint32_t> offsets(batch + 1);
    uint32_t position = random.below(8);
    std::vector<uint32_t> indices(position, 0xFFFFFFFFu);
    for (uint32_t s = 0; s < batch; ++s) {
      offsets[s] = position;
      const auto& bag = t < bags[s].size() ? bags[s][t] : std::vector<uint32_t>{};
      indices.insert(indices.end(), bag.begin(), bag.end());
      position += static_cast<uint32_t>(bag.size());
    }
    offsets[batch] = position;
    std::vector<uint32_t> weights(indices.size());
    for (auto& weight : weights) {
      weight = (random.below(2) << 31) | (random.range(122, 130) << 23) | (random.next() & 0x7FFFFF);
    }

    msm::TableDesc desc;
    desc.table = tables[t].number;
    desc.mode_raw = tables[t].mode_raw ? tables[t].mode_raw : static_cast<uint32_t>(tables[t].mode);
    desc.offsets = alloc_host(4ull * offsets.size() + 12) + 4 * random.below(4);
    desc.indices = alloc_host(4ull * indices.size() + 28) + 4 * random.below(8);
    desc.weights = alloc_host(4ull * weights.size() + 28) + 4 * random.below(8);
    env_.host.memory.write(desc.offsets, offsets.data(), 4 * offsets.size());
    if (!indices.empty()) env_.host.memory.write(desc.indices, indices.data(), 4 * indices.size());
    if (!weights.empty()) env_.host.memory.write(desc.weights, weights.data(), 4 * weights.size());
    uint8_t raw[64];
    msm::encode_table(desc, raw);
    env_.host.memory.write(job.table_list + 64 * t, raw, 64);
  }
  if (options.memory_mode) {
    uint64_t beats = 0;
    for (const auto& table : tables) {
      beats += uint64_t{batch} * msm::output_beats(options.bf16_out, env_.model.map(options.copy, table.number).dim);
    }
    job.out_addr = alloc_host(64 * beats + 64);
    const uint64_t bitmap_bytes = 64 * ((uint64_t{batch} * tables.size() + 511) / 512);
    job.bitmap_addr = alloc_host(bitmap_bytes + 64);
    // stale contents show up a missing write
    env_.host.memory.fill(job.out_addr, 0xA5, 64 * beats);
    env_.host.memory.fill(job.bitmap_addr, 0x5A, bitmap_bytes);
  }
  return job;
}

}  // namespace tb
