#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "msm_fp.h"
#include "msm_group.h"
#include "msm_model.h"
#include "msm_spec.h"
#include "msm_selftest.h"
#include "pool_dump.h"

namespace {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

constexpr uint32_t kTierLines = 4096;
constexpr uint32_t kOne = 0x3F800000;

std::string dump_path;
tb::PoolDump dump;

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }
  bool chance(uint32_t percent) { return below(100) < percent; }

 private:
  uint64_t state_;
};

// an FP32 value with a random sign, an exponent in -6 to 5 and a random mantissa
uint32_t random_value(Random& random) {
  return (static_cast<uint32_t>(random.below(2)) << 31) | ((121 + random.below(12)) << 23) |
         static_cast<uint32_t>(random.next() & 0x7FFFFF);
}

std::vector<uint8_t> random_row(Random& random, RowFormat format, uint32_t dim) {
  std::vector<uint8_t> bytes(msm::row_bytes(format, dim));
  for (uint32_t e = 0; e < dim; ++e) {
    const uint32_t value = random_value(random);
    switch (format) {
      case RowFormat::kFp32:
        std::memcpy(&bytes[4 * e], &value, 4);
        break;
      case RowFormat::kBf16: {
        const uint16_t half = static_cast<uint16_t>(value >> 16);
        std::memcpy(&bytes[2 * e], &half, 2);
        break;
      }
      case RowFormat::kFp16: {
        const uint16_t half = msm::fp32_to_fp16_rne(value);
        std::memcpy(&bytes[2 * e], &half, 2);
        break;
      }
      case RowFormat::kInt8:
        bytes[e] = static_cast<uint8_t>(random.next());
        break;
      case RowFormat::kE4m3:
        // every finite encoding; 0x7F and 0xFF are the NaNs
        bytes[e] = static_cast<uint8_t>(random.below(0x7F) | (random.below(2) << 7));
        break;
      case RowFormat::kE5m2:
        bytes[e] = static_cast<uint8_t>(random.below(0x7C) | (random.below(2) << 7));
        break;
    }
  }
  if (format == RowFormat::kInt8) {
    const uint32_t padded = 4 * ((dim + 3) / 4);
    const uint16_t scale = msm::fp32_to_fp16_rne(0x3C000000 | (random.next() & 0x7FFFFF));
    const uint16_t bias = msm::fp32_to_fp16_rne(random_value(random));
    std::memcpy(&bytes[padded], &scale, 2);
    std::memcpy(&bytes[padded + 2], &bias, 2);
  }
  return bytes;
}

// the memories one instance reads
struct Instance {
  msm::SparseMemory host{0};
  msm::ErrorMap host_errors;
  msm::SparseMemory offchip{0};
  msm::ErrorMap offchip_errors;
  msm::TierImage tier{kTierLines};
  uint64_t next_host = 0x100000;
  uint64_t next_page = 0x400;
  uint32_t next_tier = 0;

  msm::ModelMemories memories() const {
    return msm::ModelMemories{&host, &host_errors, &offchip, &offchip_errors, &tier, nullptr, nullptr};
  }
  uint64_t alloc_host(uint64_t bytes) {
    const uint64_t address = next_host;
    next_host += (bytes + 63) / 64 * 64 + 64;
    return address;
  }
};

// rows of a table held by one member (-1 holds them nowhere) on one tier
struct Segment {
  uint32_t rows = 0;
  int holder = 0;
  Tier tier = Tier::kOffChip;
  RowFormat format = RowFormat::kBf16;
};

struct TableSpec {
  uint32_t number = 0;
  uint32_t dim = 0;
  int32_t exp_offset = 0;
  std::vector<Segment> segments;
  // a table every instance holds whole, its rows drawn for each instance
  bool local = false;

  uint32_t rows() const {
    uint32_t total = 0;
    for (const auto& segment : segments) total += segment.rows;
    return total;
  }
  int holder(uint32_t row) const {
    for (const auto& segment : segments) {
      if (row < segment.rows) return segment.holder;
      row -= segment.rows;
    }
    return -1;
  }
};

struct TableUse {
  uint32_t number = 0;
  PoolMode mode = PoolMode::kSum;
  bool sharded = false;
  uint32_t home = 0;
  uint32_t members = 0;
};

using Bags = std::vector<std::vector<std::vector<uint32_t>>>;

struct JobSpec {
  uint32_t tag = 0;
  uint32_t seq = 0;
  uint32_t batch = 0;
  bool bf16_out = false;
  std::vector<TableUse> tables;
  // [table position][sample]
  Bags bags;
  Bags weights;
  // the instances that run the job, members of each of its sharded tables
  uint32_t runners = 0;
};

// a group, and one more instance that holds every sharded table whole
struct Group {
  explicit Group(unsigned count) : model(count, kTierLines), members(count) {
    whole_model.set_table_decoder(msm::decode_table);
    for (unsigned i = 0; i < count; ++i) {
      plain.push_back(std::make_unique<msm::ReferenceModel>(kTierLines));
      plain.back()->set_table_decoder(msm::decode_table);
    }
  }

  msm::GroupModel model;
  std::vector<Instance> members;
  Instance whole;
  msm::ReferenceModel whole_model{kTierLines};
  // each instance's maps on a model outside the group
  std::vector<std::unique_ptr<msm::ReferenceModel>> plain;
  std::map<uint32_t, TableSpec> tables;

  static msm::Range local_range(Instance& instance, const Segment& segment, uint32_t dim, uint32_t last,
                                Random& random, std::vector<std::vector<uint8_t>>& data) {
    msm::Range range;
    range.last_row = last;
    range.tier = segment.tier;
    range.format = segment.format;
    const uint32_t lines = msm::row_lines(segment.format, dim);
    if (segment.tier == Tier::kOnChip) {
      range.stride = lines;
      range.base = instance.next_tier;
      instance.next_tier += lines * segment.rows;
    } else {
      uint32_t stride = 1;
      while (stride < lines) stride *= 2;
      range.stride = stride;
      range.base = instance.next_page * 64;
      instance.next_page += (uint64_t{stride} * segment.rows + 63) / 64 + 1;
    }
    for (uint32_t r = 0; r < segment.rows; ++r) {
      if (data.size() <= r) data.push_back(random_row(random, segment.format, dim));
      std::vector<uint8_t> row = data[r];
      row.resize(size_t{lines} * 64, 0);
      const uint64_t line = range.base + uint64_t{r} * range.stride;
      for (uint32_t l = 0; l < lines; ++l) {
        if (segment.tier == Tier::kOnChip) {
          instance.tier.write_line(static_cast<uint32_t>(line + l), &row[64 * l], ~0ull);
        } else {
          instance.offchip.write((line + l) * 64, &row[64 * l], 64);
        }
      }
    }
    return range;
  }

  // maps in copy 0 of every instance and of the whole instance
  void place(const TableSpec& spec, Random& random) {
    tables[spec.number] = spec;
    std::vector<msm::MapEntry> entries(members.size() + 1);
    for (auto& entry : entries) {
      entry.dim = spec.dim;
      entry.count = static_cast<uint32_t>(spec.segments.size());
      entry.exp_offset = spec.exp_offset;
    }
    uint32_t first = 0;
    for (size_t s = 0; s < spec.segments.size(); ++s) {
      const Segment& segment = spec.segments[s];
      const uint32_t last = first + segment.rows - 1;
      std::vector<std::vector<uint8_t>> data;
      for (unsigned i = 0; i < members.size(); ++i) {
        if (spec.local) data.clear();
        if (spec.local || static_cast<int>(i) == segment.holder) {
          entries[i].ranges[s] = local_range(members[i], segment, spec.dim, last, random, data);
        } else {
          entries[i].ranges[s] = msm::Range{last, Tier::kOffChip, segment.format, 1, 0, true};
        }
      }
      if (!spec.local) entries.back().ranges[s] = local_range(whole, segment, spec.dim, last, random, data);
      first = last + 1;
    }
    for (unsigned i = 0; i < members.size(); ++i) {
      model.model(i).set_map(0, spec.number, entries[i]);
      plain[i]->set_map(0, spec.number, entries[i]);
    }
    if (!spec.local) whole_model.set_map(0, spec.number, entries.back());
  }
};

msm::JobDesc write_job(Instance& instance, const JobSpec& spec) {
  msm::JobDesc job;
  job.tag = spec.tag;
  job.seq = spec.seq;
  job.batch = spec.batch;
  job.tables = static_cast<uint32_t>(spec.tables.size());
  job.bf16_out = spec.bf16_out;
  job.table_list = instance.alloc_host(64ull * job.tables);
  for (uint32_t t = 0; t < job.tables; ++t) {
    const TableUse& use = spec.tables[t];
    msm::TableDesc desc;
    desc.table = use.number;
    desc.mode_raw = static_cast<uint32_t>(use.mode);
    desc.sharded = use.sharded;
    desc.home = use.home;
    desc.members = use.members;
    std::vector<uint32_t> offsets{0};
    std::vector<uint32_t> indices;
    std::vector<uint32_t> weights;
    for (uint32_t s = 0; s < spec.batch; ++s) {
      const auto& bag = spec.bags[t][s];
      indices.insert(indices.end(), bag.begin(), bag.end());
      if (use.mode == PoolMode::kWeightedSum) {
        weights.insert(weights.end(), spec.weights[t][s].begin(), spec.weights[t][s].end());
      }
      offsets.push_back(static_cast<uint32_t>(indices.size()));
    }
    desc.offsets = instance.alloc_host(4 * offsets.size());
    desc.indices = instance.alloc_host(4 * indices.size());
    desc.weights = instance.alloc_host(4 * weights.size());
    instance.host.write(desc.offsets, offsets.data(), 4 * offsets.size());
    if (!indices.empty()) instance.host.write(desc.indices, indices.data(), 4 * indices.size());
    if (!weights.empty()) instance.host.write(desc.weights, weights.data(), 4 * weights.size());
    uint8_t raw[64];
    msm::encode_table(desc, raw);
    instance.host.write(job.table_list + 64ull * t, raw, sizeof raw);
  }
  return job;
}

uint32_t element(const msm::ExpectedVector& vector, bool bf16, uint32_t e) {
  if (bf16) return uint32_t{vector.data[2 * e]} | (uint32_t{vector.data[2 * e + 1]} << 8);
  uint32_t value;
  std::memcpy(&value, &vector.data[4 * e], 4);
  return value;
}

// the vectors an instance emits for a job of the spec: B per table that is
// not sharded or is homed here, in sample and table order
size_t expected_count(const JobSpec& spec, unsigned instance) {
  size_t tables = 0;
  for (const auto& use : spec.tables) tables += !use.sharded || use.home == instance;
  return tables * spec.batch;
}

// every clean home vector of a sharded table into the pooled-result dump,
// with the rows of every member
void dump_homes(Group& group, unsigned home, size_t job, const JobSpec& spec) {
  if (!dump.is_open()) return;
  const msm::JobResult& result = group.model.job(home, job);
  for (size_t v = 0; v < result.vectors.size(); ++v) {
    const msm::ExpectedVector& vector = result.vectors[v];
    const TableUse& use = spec.tables[vector.position];
    if (!use.sharded || vector.poison || vector.pending || !vector.alternatives.empty()) continue;
    const TableSpec& table = group.tables[use.number];
    tb::PoolDump::Vector header;
    header.tag = static_cast<uint16_t>(spec.tag);
    header.pool = static_cast<uint8_t>(use.mode);
    header.ofmt = spec.bf16_out ? 1 : 0;
    header.sample = vector.sample;
    header.table = static_cast<uint16_t>(use.number);
    header.position = static_cast<uint16_t>(vector.position);
    header.dim = static_cast<uint16_t>(table.dim);
    header.n = static_cast<uint16_t>(vector.length);
    header.exp_offset = static_cast<int8_t>(table.exp_offset);
    std::vector<tb::PoolDump::Row> rows;
    for (const auto& reduced : group.model.rows(home, job, v)) {
      tb::PoolDump::Row row;
      row.fmt = static_cast<uint8_t>(reduced.format);
      row.tier = reduced.tier == Tier::kOnChip ? 1 : 0;
      row.weight = reduced.weight;
      row.index = reduced.index;
      row.bytes = reduced.bytes;
      CHECK_EQ(reduced.exp_offset, table.exp_offset);
      rows.push_back(std::move(row));
    }
    CHECK_EQ(rows.size(), size_t{vector.length});
    if (!dump.add_vector(header, rows, vector.data.data(), vector.data.size())) {
      std::printf("  pool dump: %s\n", dump.error().c_str());
      ++checks_failed;
    }
  }
}

// a random group job: sharded tables split over random members with random
// homes, and tables every instance holds whole
struct Scenario {
  unsigned instances = 2;
  uint32_t tables = 4;
  uint32_t batch = 6;
  uint32_t max_length = 24;
  uint64_t seed = 1;
};

JobSpec draw_job(Group& group, Random& random, uint32_t first_table, const Scenario& scenario, uint32_t seq) {
  const unsigned count = scenario.instances;
  const RowFormat formats[6] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kFp16,
                                RowFormat::kInt8, RowFormat::kE4m3, RowFormat::kE5m2};
  const uint32_t dims[6] = {1, 16, 40, 128, 200, 256};
  JobSpec spec;
  spec.tag = 0x100 + seq;
  spec.seq = seq;
  spec.batch = scenario.batch;
  spec.bf16_out = random.chance(40);
  std::vector<unsigned> runners;
  while (runners.size() < 2) {
    runners.clear();
    const bool all = random.chance(50);
    for (unsigned i = 0; i < count; ++i) {
      if (all || random.chance(50)) runners.push_back(i);
    }
  }
  for (unsigned i : runners) spec.runners |= 1u << i;
  for (uint32_t t = 0; t < scenario.tables; ++t) {
    TableSpec table;
    table.number = first_table + t;
    table.dim = dims[random.below(6)];
    table.exp_offset = static_cast<int32_t>(random.below(9)) - 4;
    table.local = t % 3 == 2;
    const uint32_t segments = 1 + random.below(6);
    uint32_t holders = 0;
    for (uint32_t s = 0; s < segments; ++s) {
      Segment segment;
      segment.rows = 1 + random.below(12);
      segment.holder = static_cast<int>(runners[random.below(static_cast<uint32_t>(runners.size()))]);
      segment.tier = random.chance(50) ? Tier::kOnChip : Tier::kOffChip;
      segment.format = formats[random.below(6)];
      holders |= 1u << segment.holder;
      table.segments.push_back(segment);
    }
    group.place(table, random);

    TableUse use;
    use.number = table.number;
    use.mode = static_cast<PoolMode>(random.below(3));
    if (!table.local) {
      use.sharded = true;
      // a member may hold no rows at all, and sends empty partials
      use.home = runners[random.below(static_cast<uint32_t>(runners.size()))];
      use.members = spec.runners;
    }
    spec.tables.push_back(use);

    // a third of the bags draw from one member's rows only
    spec.bags.emplace_back();
    spec.weights.emplace_back();
    const uint32_t rows = table.rows();
    for (uint32_t s = 0; s < spec.batch; ++s) {
      std::vector<uint32_t> bag;
      std::vector<uint32_t> weights;
      const uint32_t length = random.below(scenario.max_length + 1);
      const int only = random.chance(33) ? table.holder(random.below(rows)) : -2;
      for (uint32_t attempt = 0; bag.size() < length && attempt < 4 * length; ++attempt) {
        const uint32_t row = random.below(rows);
        if (only != -2 && !table.local && table.holder(row) != only) continue;
        bag.push_back(row);
        weights.push_back(random_value(random));
      }
      spec.bags.back().push_back(bag);
      spec.weights.back().push_back(weights);
    }
  }
  return spec;
}

// the sharded table's vectors checked two ways: against the whole table on
// one instance where the bag's rows sit on one member, and against the
// combine order built here from each member's rows run alone
void check_sharded(Group& group, const JobSpec& spec, const std::vector<size_t>& job_index) {
  const unsigned count = group.model.instances();

  // the whole instance: the job with every table held whole and not sharded
  JobSpec whole_spec = spec;
  std::vector<uint32_t> positions;
  whole_spec.tables.clear();
  whole_spec.bags.clear();
  whole_spec.weights.clear();
  for (uint32_t t = 0; t < spec.tables.size(); ++t) {
    if (!spec.tables[t].sharded) continue;
    positions.push_back(t);
    TableUse use = spec.tables[t];
    use.sharded = false;
    whole_spec.tables.push_back(use);
    whole_spec.bags.push_back(spec.bags[t]);
    whole_spec.weights.push_back(spec.weights[t]);
  }
  if (positions.empty()) return;
  const msm::JobResult whole =
      group.whole_model.run_job(write_job(group.whole, whole_spec), group.whole.memories());

  // each member's rows alone, summed in FP32 without the mean
  std::vector<msm::JobResult> alone;
  for (unsigned m = 0; m < count; ++m) {
    JobSpec part = whole_spec;
    part.bf16_out = false;
    for (size_t k = 0; k < positions.size(); ++k) {
      const TableSpec& table = group.tables[part.tables[k].number];
      if (part.tables[k].mode == PoolMode::kMean) part.tables[k].mode = PoolMode::kSum;
      for (uint32_t s = 0; s < spec.batch; ++s) {
        std::vector<uint32_t> rows;
        std::vector<uint32_t> weights;
        for (size_t i = 0; i < whole_spec.bags[k][s].size(); ++i) {
          if (table.holder(whole_spec.bags[k][s][i]) != static_cast<int>(m)) continue;
          rows.push_back(whole_spec.bags[k][s][i]);
          weights.push_back(whole_spec.weights[k][s][i]);
        }
        part.bags[k][s] = rows;
        part.weights[k][s] = weights;
      }
    }
    alone.push_back(group.whole_model.run_job(write_job(group.whole, part), group.whole.memories()));
  }

  for (size_t k = 0; k < positions.size(); ++k) {
    const TableUse& use = spec.tables[positions[k]];
    const TableSpec& table = group.tables[use.number];
    const msm::JobResult& home_result = group.model.job(use.home, job_index[use.home]);
    for (uint32_t s = 0; s < spec.batch; ++s) {
      const auto found = std::find_if(home_result.vectors.begin(), home_result.vectors.end(),
                                      [&](const msm::ExpectedVector& vector) {
                                        return vector.sample == s && vector.position == positions[k];
                                      });
      CHECK_EQ(found != home_result.vectors.end(), true);
      if (found == home_result.vectors.end()) continue;
      const msm::ExpectedVector& got = *found;
      CHECK_EQ(got.poison, false);
      CHECK_EQ(got.pending, false);
      CHECK_EQ(got.alternatives.size(), size_t{0});

      // home first, then the other members with rows in ascending order
      std::vector<unsigned> order{use.home};
      for (unsigned m = 0; m < count; ++m) {
        if (m != use.home && ((use.members >> m) & 1)) order.push_back(m);
      }
      std::vector<uint32_t> sum(table.dim, 0);
      uint32_t operands = 0;
      std::map<int, uint32_t> holders;
      for (uint32_t row : spec.bags[positions[k]][s]) ++holders[table.holder(row)];
      for (unsigned m : order) {
        if (!holders.count(static_cast<int>(m))) continue;
        const msm::ExpectedVector& part = alone[m].vectors[s * positions.size() + k];
        for (uint32_t e = 0; e < table.dim; ++e) {
          const uint32_t value = element(part, false, e);
          sum[e] = operands ? msm::fp32_add(sum[e], value) : value;
        }
        ++operands;
      }
      const uint32_t length = static_cast<uint32_t>(spec.bags[positions[k]][s].size());
      if (use.mode == PoolMode::kMean && length) msm::mean_scale(sum, length);
      uint32_t wrong = 0;
      for (uint32_t e = 0; e < table.dim; ++e) {
        const uint32_t expected = spec.bf16_out ? msm::fp32_to_bf16_rne(sum[e]) : sum[e];
        if (element(got, spec.bf16_out, e) != expected) ++wrong;
      }
      CHECK_EQ(wrong, 0u);

      // rows on one member (or none): the whole table gives the same bits
      if (holders.size() <= 1) {
        const msm::ExpectedVector& reference = whole.vectors[s * positions.size() + k];
        CHECK_EQ(reference.poison, false);
        CHECK_EQ(got.data == reference.data, true);
      }
    }
  }
}

unsigned use_first(uint32_t mask) {
  unsigned first = 0;
  while (!((mask >> first) & 1)) ++first;
  return first;
}

void run_scenario(const Scenario& scenario, uint32_t& single_member_bags, uint32_t& spread_bags) {
  Random random(scenario.seed);
  Group group(scenario.instances);
  group.model.collect_rows(true);
  std::vector<JobSpec> specs;
  for (uint32_t j = 0; j < 3; ++j) specs.push_back(draw_job(group, random, 10 * j, scenario, 40 + j));

  // each job's number on each instance that runs it
  std::vector<std::vector<size_t>> index(specs.size(), std::vector<size_t>(scenario.instances, SIZE_MAX));
  std::vector<std::vector<msm::JobResult>> plain(scenario.instances);
  for (size_t j = 0; j < specs.size(); ++j) {
    for (unsigned i = 0; i < scenario.instances; ++i) {
      if (!((specs[j].runners >> i) & 1)) continue;
      const msm::JobDesc job = write_job(group.members[i], specs[j]);
      index[j][i] = group.model.submit(i, job, group.members[i].memories());
      plain[i].push_back(group.plain[i]->run_job(job, group.members[i].memories()));
    }
  }
  group.model.resolve();
  CHECK_EQ(group.model.faults.size(), size_t{0});
  for (const auto& fault : group.model.faults) std::printf("  fault: %s\n", fault.c_str());

  for (size_t j = 0; j < specs.size(); ++j) {
    const JobSpec& spec = specs[j];
    for (unsigned i = 0; i < scenario.instances; ++i) {
      if (index[j][i] == SIZE_MAX) continue;
      const msm::JobResult& result = group.model.job(i, index[j][i]);
      CHECK_EQ(result.aborted, false);
      CHECK_EQ(result.vectors.size(), expected_count(spec, i));
      CHECK_EQ(result.log.size(), size_t{0});
      CHECK_EQ(group.model.failures(i).size(), size_t{0});
      size_t stall_job = 0;
      size_t stall_vector = 0;
      CHECK_EQ(group.model.stalled(i, stall_job, stall_vector), false);

      // order of samples and tables, and the tables held whole as a model
      // outside the group gives them
      size_t v = 0;
      size_t p = 0;
      for (uint32_t s = 0; s < spec.batch; ++s) {
        for (uint32_t t = 0; t < spec.tables.size(); ++t, ++p) {
          const TableUse& use = spec.tables[t];
          if (use.sharded && use.home != i) continue;
          if (v >= result.vectors.size()) break;
          CHECK_EQ(result.vectors[v].sample, s);
          CHECK_EQ(result.vectors[v].position, t);
          if (!use.sharded) CHECK_EQ(result.vectors[v].data == plain[i][index[j][i]].vectors[p].data, true);
          ++v;
        }
      }
      if (i == use_first(spec.runners)) {
        for (uint32_t t = 0; t < spec.tables.size(); ++t) {
          if (!spec.tables[t].sharded) continue;
          const TableSpec& table = group.tables[spec.tables[t].number];
          for (const auto& bag : spec.bags[t]) {
            std::map<int, uint32_t> holders;
            for (uint32_t row : bag) ++holders[table.holder(row)];
            if (holders.size() > 1) {
              ++spread_bags;
            } else {
              ++single_member_bags;
            }
          }
        }
      }
    }
    check_sharded(group, spec, index[j]);
    for (unsigned i = 0; i < scenario.instances; ++i) {
      if (index[j][i] != SIZE_MAX) dump_homes(group, i, index[j][i], spec);
    }
  }
}

// random jobs on groups of two, three, five and eight instances
void test_random_groups() {
  uint32_t single = 0;
  uint32_t spread = 0;
  const unsigned sizes[4] = {2, 3, 5, 8};
  for (unsigned k = 0; k < 8; ++k) {
    Scenario scenario;
    scenario.instances = sizes[k % 4];
    scenario.seed = 0x5EED0 + k;
    scenario.tables = 3 + k % 3;
    run_scenario(scenario, single, spread);
  }
  std::printf("  %u bags on one member or none, %u spread over members\n", single, spread);
  CHECK_EQ(single > 100, true);
  CHECK_EQ(spread > 100, true);
}

// a small group and table built by hand for the directed cases: table 7 of
// one FP32 element per row, rows 0-3 on instance 0, 4-7 on instance 1, 8-11 on
// instance 2 (off-chip), 12-15 held by no instance; row r holds value[r]
struct Small {
  explicit Small(unsigned count = 3, uint32_t dim = 1) : group(count) {
    TableSpec spec;
    spec.number = 7;
    spec.dim = dim;
    for (int holder = 0; holder < 3; ++holder) spec.segments.push_back(Segment{4, holder, Tier::kOffChip, RowFormat::kFp32});
    spec.segments.push_back(Segment{4, -1, Tier::kOffChip, RowFormat::kFp32});
    Random random(7);
    group.place(spec, random);
  }

  void set_row(uint32_t row, uint32_t value) {
    const msm::MapEntry& entry = group.model.model(static_cast<unsigned>(row / 4)).map(0, 7);
    const msm::RowLookup lookup = group.model.model(row / 4).lookup(entry, row);
    for (uint32_t e = 0; e < entry.dim; ++e) {
      group.members[row / 4].offchip.write32(lookup.line * 64 + 4 * e, value);
    }
  }

  JobSpec job(uint32_t tag, uint32_t seq, PoolMode mode, uint32_t home, uint32_t members, const Bags& bags) {
    JobSpec spec;
    spec.tag = tag;
    spec.seq = seq;
    spec.batch = static_cast<uint32_t>(bags[0].size());
    spec.tables.push_back(TableUse{7, mode, true, home, members});
    spec.bags = bags;
    spec.weights = bags;
    for (auto& sample : spec.weights[0]) std::fill(sample.begin(), sample.end(), kOne);
    return spec;
  }

  void submit(unsigned instance, const JobSpec& spec) {
    group.model.submit(instance, write_job(group.members[instance], spec), group.members[instance].memories());
  }

  uint32_t value(unsigned home, size_t job, size_t vector) const {
    return element(group.model.job(home, job).vectors[vector], false, 0);
  }

  Group group;
};

// home 2 adds its own partial first, then instance 0's, then instance 1's:
// ((1 + 2^24) - 2^24) is 0, where ascending order would give 1
void test_combine_order() {
  Small small;
  small.set_row(0, 0x4B800000);   // 2^24 on instance 0
  small.set_row(4, 0xCB800000);   // -2^24 on instance 1
  small.set_row(8, kOne);         // 1 on the home
  small.set_row(1, kOne);
  small.set_row(5, 0x40000000);
  const JobSpec spec = small.job(1, 1, PoolMode::kSum, 2, 7, {{{8, 4, 0}, {0}, {4, 8}, {}, {13, 14}, {1, 5, 14}}});
  for (unsigned i = 0; i < 3; ++i) small.submit(i, spec);
  small.group.model.resolve();
  CHECK_EQ(small.group.model.faults.size(), size_t{0});
  CHECK_EQ(small.group.model.job(0, 0).vectors.size(), size_t{0});
  CHECK_EQ(small.group.model.job(1, 0).vectors.size(), size_t{0});
  CHECK_EQ(small.group.model.job(2, 0).vectors.size(), size_t{6});
  CHECK_EQ(small.value(2, 0, 0), 0u);
  // one member's rows only: its partial as it is
  CHECK_EQ(small.value(2, 0, 1), 0x4B800000u);
  // 1 + -2^24, a single add
  CHECK_EQ(small.value(2, 0, 2), msm::fp32_add(kOne, 0xCB800000));
  // no rows anywhere: +0.0, with rows in the ranges no instance holds as well
  CHECK_EQ(small.value(2, 0, 3), 0u);
  CHECK_EQ(small.value(2, 0, 4), 0u);
  CHECK_EQ(small.value(2, 0, 5), 0x40400000u);

  // what instance 0 sends the home: its marker, then one partial per bag
  const auto& sent = small.group.model.sent(0, 2);
  CHECK_EQ(sent.size(), size_t{7});
  if (sent.size() == 7) {
    CHECK_EQ(sent[0].marker, true);
    CHECK_EQ(sent[0].seq, 1u);
    const bool empty[6] = {false, false, true, true, true, false};
    for (uint32_t s = 0; s < 6; ++s) {
      CHECK_EQ(sent[1 + s].marker, false);
      CHECK_EQ(sent[1 + s].sample, s);
      CHECK_EQ(sent[1 + s].empty, empty[s]);
      CHECK_EQ(sent[1 + s].lines, 1u);
    }
    CHECK_EQ(small.group.model.job(0, sent[1].job).member_bags[sent[1].bag].values[0], 0x4B800000u);
  }
  CHECK_EQ(small.group.model.sent(2, 0).size(), size_t{1});
  CHECK_EQ(small.group.model.sent(0, 1).size(), size_t{1});

  // the mean over n = 3 indices, one of them held nowhere, and BF16 output
  Small mean;
  mean.set_row(1, 0x40400000);  // 3
  mean.set_row(9, 0x40000000);  // 2
  JobSpec averaged = mean.job(2, 1, PoolMode::kMean, 0, 7, {{{1, 9, 12}, {12}}});
  averaged.bf16_out = true;
  for (unsigned i = 0; i < 3; ++i) mean.submit(i, averaged);
  mean.group.model.resolve();
  const msm::ExpectedVector& vector = mean.group.model.job(0, 0).vectors[0];
  const uint32_t third = msm::fp32_mul(0x40A00000, msm::fp32_reciprocal(3));
  CHECK_EQ(element(vector, true, 0), uint32_t{msm::fp32_to_bf16_rne(third)});
  CHECK_EQ(element(mean.group.model.job(0, 0).vectors[1], true, 0), 0u);
  CHECK_EQ(mean.group.model.job(0, 0).vectors[1].poison, false);
}

// a member's row error poisons the home bag (remote_poison) and is logged by
// the member; the home's own error keeps its cause
void test_poison() {
  Small small;
  for (uint32_t r = 0; r < 12; ++r) small.set_row(r, kOne);
  const msm::RowLookup row5 = small.group.model.model(1).lookup(small.group.model.model(1).map(0, 7), 5);
  small.group.members[1].offchip_errors.set(row5.line * 64, msm::reg::kSlvErr);
  const msm::RowLookup row9 = small.group.model.model(2).lookup(small.group.model.model(2).map(0, 7), 9);
  small.group.members[2].offchip_errors.set(row9.line * 64, msm::reg::kDecErr);
  const JobSpec spec = small.job(0x31, 5, PoolMode::kSum, 2, 7, {{{0, 5}, {9}, {5, 9}, {0, 8}, {14}}});
  for (unsigned i = 0; i < 3; ++i) small.submit(i, spec);
  small.group.model.resolve();
  const msm::JobResult& home = small.group.model.job(2, 0);
  CHECK_EQ(home.vectors.size(), size_t{5});
  CHECK_EQ(home.vectors[0].cause, uint32_t{msm::kCauseRemotePoison});
  CHECK_EQ(home.vectors[1].cause, uint32_t{msm::kCauseRowResp});
  CHECK_EQ(home.vectors[2].cause, uint32_t{msm::kCauseRowResp | msm::kCauseRemotePoison});
  CHECK_EQ(home.vectors[3].poison, false);
  CHECK_EQ(small.value(2, 0, 3), 0x40000000u);
  // a row in a range no instance holds is remote everywhere, not an error
  CHECK_EQ(home.vectors[4].poison, false);
  for (size_t v = 0; v < 3; ++v) {
    const std::vector<uint8_t> zero(home.vectors[v].data.size(), 0);
    CHECK_EQ(home.vectors[v].poison, true);
    CHECK_EQ(home.vectors[v].data == zero, true);
  }
  CHECK_EQ(home.stats.poisoned_bags, uint64_t{3});
  CHECK_EQ(home.log.size(), size_t{3});
  if (home.log.size() == 3) {
    CHECK_EQ(home.log[0].sample, 0u);
    CHECK_EQ(home.log[0].cause, uint32_t{msm::kCauseRemotePoison});
    CHECK_EQ(home.log[2].cause, uint32_t{msm::kCauseRowResp | msm::kCauseRemotePoison});
  }
  const msm::JobResult& member = small.group.model.job(1, 0);
  CHECK_EQ(member.vectors.size(), size_t{0});
  CHECK_EQ(member.log.size(), size_t{2});
  if (member.log.size() == 2) {
    CHECK_EQ(member.log[0].sample, 0u);
    CHECK_EQ(member.log[1].sample, 2u);
    CHECK_EQ(member.log[1].cause, uint32_t{msm::kCauseRowResp});
  }
  CHECK_EQ(small.group.model.job(0, 0).log.size(), size_t{0});
}

// the member-mask check of the table list, a remote row in a table that is
// not sharded, and the new fields ignored by a model outside a group
void test_table_check() {
  Small small;
  for (uint32_t r = 0; r < 12; ++r) small.set_row(r, kOne);
  const Bags bags{{{0, 4}, {8}}};

  // home 2 not in the mask: every instance aborts
  JobSpec no_home = small.job(0x40, 1, PoolMode::kSum, 2, 3, bags);
  for (unsigned i = 0; i < 3; ++i) small.submit(i, no_home);
  // instance 1 left out: it aborts; the home then waits on it for ever
  JobSpec no_member = small.job(0x41, 2, PoolMode::kSum, 0, 5, bags);
  no_member.tables[0].members = 5;
  for (unsigned i = 0; i < 3; ++i) small.submit(i, no_member);
  small.group.model.resolve();
  for (unsigned i = 0; i < 3; ++i) {
    const msm::JobResult& result = small.group.model.job(i, 0);
    CHECK_EQ(result.aborted, true);
    CHECK_EQ(result.err, uint32_t{msm::kCauseTableBad});
    CHECK_EQ(result.vectors.size(), size_t{0});
    CHECK_EQ(result.log.size(), size_t{1});
    if (!result.log.empty()) CHECK_EQ(result.log[0].table, 7u);
  }
  CHECK_EQ(small.group.model.job(1, 1).aborted, true);
  CHECK_EQ(small.group.model.job(0, 1).aborted, false);
  CHECK_EQ(small.group.model.job(2, 1).aborted, false);
  CHECK_EQ(small.group.model.job(2, 1).vectors.size(), size_t{0});
  // instance 1's rows drop out of the home's bags; instance 2 sends an empty
  // partial for sample 0 and row 8 for sample 1
  const msm::JobResult& home = small.group.model.job(0, 1);
  CHECK_EQ(home.vectors.size(), size_t{2});
  size_t job = 0;
  size_t vector = 0;
  CHECK_EQ(small.group.model.stalled(0, job, vector), false);
  CHECK_EQ(home.vectors[0].poison, false);
  CHECK_EQ(small.value(0, 1, 0), kOne);
  CHECK_EQ(small.value(0, 1, 1), kOne);

  // a table that is not sharded, with a remote row
  JobSpec local = small.job(0x42, 3, PoolMode::kSum, 0, 0, {{{1, 2}, {1, 6}}});
  local.tables[0].sharded = false;
  msm::ReferenceModel& zero = small.group.model.model(0);
  Instance& memory = small.group.members[0];
  const msm::JobDesc desc = write_job(memory, local);
  const msm::JobResult result = zero.run_job(desc, memory.memories());
  CHECK_EQ(result.vectors.size(), size_t{2});
  CHECK_EQ(result.vectors[0].poison, false);
  CHECK_EQ(result.vectors[1].cause, uint32_t{msm::kCauseRowAddr});

  // outside a group the sharded fields, the sequence number and the remote
  // bit mean nothing: the remote range is read as off-chip
  const msm::DescriptorWords words = msm::encode_job(desc);
  CHECK_EQ(words[3], 3u);
  CHECK_EQ(msm::decode_job(words).seq, 3u);
  uint8_t raw[64];
  msm::TableDesc table;
  table.table = 7;
  table.sharded = true;
  table.home = 5;
  table.members = 0xA5;
  msm::encode_table(table, raw);
  uint32_t word0;
  std::memcpy(&word0, raw, 4);
  CHECK_EQ(word0, 0xA5510007u);
  const msm::TableDesc back = msm::decode_table(raw);
  CHECK_EQ(back.sharded, true);
  CHECK_EQ(back.home, 5u);
  CHECK_EQ(back.members, 0xA5u);
  msm::MapEntry entry = zero.map(0, 7);
  const auto stage = msm::encode_map_word(entry);
  CHECK_EQ((stage[3 * 1 + 2] >> 30) & 1, 1u);
  CHECK_EQ((stage[3 * 0 + 2] >> 30) & 1, 0u);
  CHECK_EQ(msm::decode_map(msm::encode_map_meta(entry), stage).ranges[1].remote, true);
  CHECK_EQ(small.group.plain[0]->lookup(entry, 5).remote, false);
  CHECK_EQ(zero.lookup(entry, 5).remote, true);
  JobSpec base = small.job(0x43, 9, PoolMode::kSum, 0, 0, {{{1, 2}, {3}}});
  base.tables[0].sharded = false;
  JobSpec dirty = base;
  dirty.tables[0] = TableUse{7, PoolMode::kSum, true, 5, 0xA5};
  const msm::JobResult clean = small.group.plain[0]->run_job(write_job(memory, base), memory.memories());
  const msm::JobResult outside = small.group.plain[0]->run_job(write_job(memory, dirty), memory.memories());
  CHECK_EQ(outside.vectors.size(), size_t{2});
  CHECK_EQ(outside.table_list[0].sharded, false);
  CHECK_EQ(outside.vectors.size() == clean.vectors.size() && outside.vectors[0].data == clean.vectors[0].data &&
               outside.vectors[1].data == clean.vectors[1].data,
           true);
  CHECK_EQ(outside.vectors[0].poison || outside.vectors[1].poison, false);
}

// the home (instance 0) and one member (instance 1); jobs A, B, C with
// sequence numbers 1, 2, 3, four bags each, rows on both instances
struct Streams {
  Streams() : small(2) {
    for (uint32_t r = 0; r < 8; ++r) small.set_row(r, 0x3F800000 + (r << 16));
  }

  JobSpec job(char name, uint32_t batch = 4) {
    const uint32_t index = static_cast<uint32_t>(name - 'A');
    Bags bags(1);
    for (uint32_t s = 0; s < batch; ++s) bags[0].push_back({(s + index) % 4, 4 + (s + 2 * index) % 4});
    return small.job(0x50 + index, 1 + index, PoolMode::kSum, 0, 3, bags);
  }

  // the jobs each instance runs, in its order
  void run(const std::vector<JobSpec>& home, const std::vector<JobSpec>& member, bool explore = false) {
    small.group.model.always_explore = explore;
    for (const auto& spec : home) small.submit(0, spec);
    for (const auto& spec : member) small.submit(1, spec);
    small.group.model.resolve();
    CHECK_EQ(small.group.model.faults.size(), size_t{0});
  }

  const msm::JobResult& home(size_t job) const { return small.group.model.job(0, job); }
  const std::vector<msm::SourceFailure>& failures() const { return small.group.model.failures(0); }

  Small small;
};

bool same_vectors(const msm::JobResult& a, const msm::JobResult& b) {
  if (a.vectors.size() != b.vectors.size()) return false;
  for (size_t v = 0; v < a.vectors.size(); ++v) {
    if (a.vectors[v].data != b.vectors[v].data || a.vectors[v].poison != b.vectors[v].poison ||
        a.vectors[v].cause != b.vectors[v].cause || a.vectors[v].pending != b.vectors[v].pending ||
        a.vectors[v].alternatives.size() != b.vectors[v].alternatives.size()) {
      return false;
    }
  }
  return true;
}

bool all_failed(const msm::JobResult& result, size_t from = 0) {
  for (size_t v = from; v < result.vectors.size(); ++v) {
    if (result.vectors[v].cause != msm::kCauseXchgFail || !result.vectors[v].alternatives.empty()) return false;
  }
  return result.vectors.size() > from;
}

bool all_clean(const msm::JobResult& result, size_t to = SIZE_MAX) {
  for (size_t v = 0; v < result.vectors.size() && v < to; ++v) {
    const auto& vector = result.vectors[v];
    if (vector.poison || vector.pending || !vector.alternatives.empty()) return false;
  }
  return !result.vectors.empty();
}

void test_job_streams() {
  // the same order on both: clean
  Streams reference;
  reference.run({reference.job('A'), reference.job('B'), reference.job('C')},
                {reference.job('A'), reference.job('B'), reference.job('C')});
  for (size_t j = 0; j < 3; ++j) CHECK_EQ(all_clean(reference.home(j)), true);
  CHECK_EQ(reference.failures().size(), size_t{0});
  // the expected sums, built here: rows r and 4 + r' are 1 + r/128 and 1 + (4 + r')/128
  CHECK_EQ(element(reference.home(1).vectors[2], false, 0),
           msm::fp32_add(0x3F800000 + (((2 + 1) % 4) << 16), 0x3F800000 + ((4 + (2 + 2) % 4) << 16)));

  // the member runs B before A: A fails at its first bag (a newer job), B and C are clean
  for (bool explore : {false, true}) {
    Streams swapped;
    swapped.run({swapped.job('A'), swapped.job('B'), swapped.job('C')},
                {swapped.job('B'), swapped.job('A'), swapped.job('C')}, explore);
    CHECK_EQ(all_failed(swapped.home(0)), true);
    CHECK_EQ(same_vectors(swapped.home(1), reference.home(1)), true);
    CHECK_EQ(same_vectors(swapped.home(2), reference.home(2)), true);
    CHECK_EQ(swapped.failures().size(), size_t{1});
    if (swapped.failures().size() == 1) {
      const msm::SourceFailure& failure = swapped.failures()[0];
      CHECK_EQ(failure.job, size_t{0});
      CHECK_EQ(failure.source, 1u);
      CHECK_EQ(failure.seq, 1u);
      CHECK_EQ(failure.sample, 0u);
      CHECK_EQ(failure.reasons, uint32_t{msm::kFailNewer});
      CHECK_EQ(failure.certain, true);
    }
    CHECK_EQ(swapped.home(0).log.size(), size_t{4});
    if (!swapped.home(0).log.empty()) CHECK_EQ(swapped.home(0).log[0].cause, uint32_t{msm::kCauseXchgFail});
  }

  // the home runs B before A: A's stale packets are dropped while B runs,
  // then A finds the member started a newer job
  {
    Streams swapped;
    swapped.run({swapped.job('B'), swapped.job('A'), swapped.job('C')},
                {swapped.job('A'), swapped.job('B'), swapped.job('C')});
    CHECK_EQ(same_vectors(swapped.home(0), reference.home(1)), true);
    CHECK_EQ(all_failed(swapped.home(1)), true);
    CHECK_EQ(same_vectors(swapped.home(2), reference.home(2)), true);
  }

  // the member's A has a table before the sharded one: its first packet names
  // another table position, a mismatch, and A fails from its first bag
  for (bool explore : {false, true}) {
    Streams shifted;
    JobSpec member_a = shifted.job('A');
    member_a.tables.insert(member_a.tables.begin(), TableUse{7, PoolMode::kSum, true, 1, 3});
    member_a.bags.insert(member_a.bags.begin(), member_a.bags[0]);
    member_a.weights.insert(member_a.weights.begin(), member_a.weights[0]);
    shifted.run({shifted.job('A'), shifted.job('B'), shifted.job('C')}, {member_a, shifted.job('B'), shifted.job('C')},
                explore);
    CHECK_EQ(all_failed(shifted.home(0)), true);
    CHECK_EQ(shifted.failures().size(), size_t{1});
    if (!shifted.failures().empty()) CHECK_EQ(shifted.failures()[0].reasons, uint32_t{msm::kFailMismatch});
    CHECK_EQ(same_vectors(shifted.home(1), reference.home(1)), true);
    CHECK_EQ(same_vectors(shifted.home(2), reference.home(2)), true);
    // the member's own home vectors of A: the home's packets are of position 0
    CHECK_EQ(shifted.small.group.model.job(1, 0).vectors.size(), size_t{4});
    CHECK_EQ(all_failed(shifted.small.group.model.job(1, 0)), true);
  }

  // the member's A has two samples: the home's last two bags fail on B's marker
  for (bool explore : {false, true}) {
    Streams short_job;
    short_job.run({short_job.job('A'), short_job.job('B')}, {short_job.job('A', 2), short_job.job('B')}, explore);
    CHECK_EQ(all_clean(short_job.home(0), 2), true);
    CHECK_EQ(all_failed(short_job.home(0), 2), true);
    for (size_t v = 0; v < 2; ++v) {
      CHECK_EQ(short_job.home(0).vectors[v].data == reference.home(0).vectors[v].data, true);
    }
    CHECK_EQ(same_vectors(short_job.home(1), reference.home(1)), true);
    CHECK_EQ(short_job.failures().size(), size_t{1});
    if (!short_job.failures().empty()) {
      CHECK_EQ(short_job.failures()[0].sample, 2u);
      CHECK_EQ(short_job.failures()[0].reasons, uint32_t{msm::kFailNewer});
    }
  }

  // ... and with nothing after it the home times out, or with a timeout of 0
  // waits at sample 2 for ever
  {
    Streams stopped;
    stopped.run({stopped.job('A')}, {stopped.job('A', 2)});
    CHECK_EQ(all_failed(stopped.home(0), 2), true);
    CHECK_EQ(stopped.failures().size(), size_t{1});
    if (!stopped.failures().empty()) CHECK_EQ(stopped.failures()[0].reasons, uint32_t{msm::kFailTimeout});
    size_t job = 0;
    size_t vector = 0;
    CHECK_EQ(stopped.small.group.model.stalled(0, job, vector), false);
    for (bool explore : {false, true}) {
      Streams forever;
      forever.small.group.model.set_timeout(0, 0);
      forever.run({forever.job('A'), forever.job('B')}, {forever.job('A', 2)}, explore);
      CHECK_EQ(forever.small.group.model.stalled(0, job, vector), true);
      CHECK_EQ(job, size_t{0});
      CHECK_EQ(vector, size_t{2});
      CHECK_EQ(forever.home(0).vectors[2].pending, true);
      CHECK_EQ(forever.failures().size(), size_t{0});
    }
  }

  // the member skips A: A fails, B and C are clean; a member that never
  // started A's sequence number gives no timeout
  {
    Streams skipped;
    skipped.run({skipped.job('A'), skipped.job('B'), skipped.job('C')}, {skipped.job('B'), skipped.job('C')});
    CHECK_EQ(all_failed(skipped.home(0)), true);
    CHECK_EQ(same_vectors(skipped.home(1), reference.home(1)), true);
    CHECK_EQ(same_vectors(skipped.home(2), reference.home(2)), true);
  }

  // the member maps the table with D 40 (three lines a partial) against the
  // home's one line: its empty partial still matches, its first data partial
  // does not
  {
    Streams wider;
    msm::MapEntry entry = wider.small.group.model.model(1).map(0, 7);
    entry.dim = 40;
    wider.small.group.model.model(1).set_map(0, 7, entry);
    const JobSpec spec = wider.small.job(0x60, 1, PoolMode::kSum, 0, 3, {{{0}, {1, 4}, {2}}});
    wider.run({spec}, {spec});
    const msm::JobResult& home = wider.home(0);
    CHECK_EQ(home.vectors.size(), size_t{3});
    CHECK_EQ(all_clean(home, 1), true);
    CHECK_EQ(all_failed(home, 1), true);
    CHECK_EQ(wider.failures().size(), size_t{1});
    if (!wider.failures().empty()) {
      CHECK_EQ(wider.failures()[0].sample, 1u);
      CHECK_EQ(wider.failures()[0].reasons, uint32_t{msm::kFailMismatch});
    }
  }

  // the member runs a job of local tables first: no marker, no failure
  {
    Streams late;
    JobSpec local = late.job('D');
    local.tables[0] = TableUse{7, PoolMode::kSum, false, 0, 0};
    local.bags[0] = {{4}, {5}};
    local.weights[0] = {{kOne}, {kOne}};
    local.batch = 2;
    late.run({late.job('A'), late.job('B')}, {local, late.job('A'), late.job('B')});
    CHECK_EQ(same_vectors(late.home(0), reference.home(0)), true);
    CHECK_EQ(same_vectors(late.home(1), reference.home(1)), true);
    CHECK_EQ(late.failures().size(), size_t{0});
  }

  // a sequence number that repeats an old one (A, B, then C numbered 1): A and
  // B are clean, and C may combine or fail, depending on when its packets land
  {
    Streams repeated;
    JobSpec again = repeated.job('C');
    again.seq = 1;
    repeated.run({repeated.job('A'), repeated.job('B'), again}, {repeated.job('A'), repeated.job('B'), again});
    CHECK_EQ(same_vectors(repeated.home(0), reference.home(0)), true);
    CHECK_EQ(same_vectors(repeated.home(1), reference.home(1)), true);
    const msm::JobResult& third = repeated.home(2);
    CHECK_EQ(third.vectors.size(), size_t{4});
    if (third.vectors.size() == 4) {
      const msm::ExpectedVector& first = third.vectors[0];
      CHECK_EQ(first.poison, false);
      CHECK_EQ(first.data == reference.home(2).vectors[0].data, true);
      CHECK_EQ(first.alternatives.size(), size_t{1});
      if (!first.alternatives.empty()) CHECK_EQ(first.alternatives[0].cause, uint32_t{msm::kCauseXchgFail});
    }
    CHECK_EQ(third.log.size(), size_t{0});
    CHECK_EQ(repeated.failures().empty(), false);
    for (const auto& failure : repeated.failures()) {
      CHECK_EQ(failure.job, size_t{2});
      CHECK_EQ(failure.certain, false);
    }
  }
}

// every timing followed on jobs that both sides take in sequence order
// gives the answers that the job order alone gives
void test_exploration_agrees() {
  for (unsigned k = 0; k < 4; ++k) {
    Scenario scenario;
    scenario.instances = 2 + k;
    scenario.seed = 0xA6EE0 + k;
    scenario.tables = 3;
    scenario.batch = 5;
    Random random(scenario.seed);
    Group group(scenario.instances);
    std::vector<JobSpec> specs;
    for (uint32_t j = 0; j < 2; ++j) specs.push_back(draw_job(group, random, 10 * j, scenario, 0xFFFF + j));
    // one member runs the first job shorter by a sample, so failures follow as well
    const unsigned shortened = use_first(specs[0].runners & (specs[0].runners - 1));
    for (unsigned i = 0; i < scenario.instances; ++i) {
      for (size_t j = 0; j < specs.size(); ++j) {
        if (!((specs[j].runners >> i) & 1)) continue;
        JobSpec spec = specs[j];
        if (i == shortened && j == 0) spec.batch -= 1;
        group.model.submit(i, write_job(group.members[i], spec), group.members[i].memories());
      }
    }
    group.model.resolve();
    CHECK_EQ(group.model.faults.size(), size_t{0});
    size_t failed_sources = 0;
    std::vector<std::vector<msm::JobResult>> followed(scenario.instances);
    for (unsigned i = 0; i < scenario.instances; ++i) {
      for (size_t j = 0; j < group.model.jobs(i); ++j) followed[i].push_back(group.model.job(i, j));
      failed_sources += group.model.failures(i).size();
    }
    CHECK_EQ(failed_sources > 0, true);
    std::vector<std::vector<msm::SourceFailure>> failures;
    for (unsigned i = 0; i < scenario.instances; ++i) failures.push_back(group.model.failures(i));
    group.model.always_explore = true;
    group.model.resolve();
    CHECK_EQ(group.model.faults.size(), size_t{0});
    for (unsigned i = 0; i < scenario.instances; ++i) {
      for (size_t j = 0; j < followed[i].size(); ++j) {
        CHECK_EQ(same_vectors(group.model.job(i, j), followed[i][j]), true);
      }
      CHECK_EQ(group.model.failures(i).size(), failures[i].size());
      for (size_t f = 0; f < failures[i].size() && f < group.model.failures(i).size(); ++f) {
        const msm::SourceFailure& seen = group.model.failures(i)[f];
        CHECK_EQ(seen.job == failures[i][f].job && seen.source == failures[i][f].source &&
                     seen.sample == failures[i][f].sample && seen.position == failures[i][f].position &&
                     seen.reasons == failures[i][f].reasons && seen.certain,
                 true);
      }
    }
  }
}

// the answers of one home and source, by hand: a request for sample 1 meets
// the packet of sample 2 (mismatch), and the following request fails at once
void test_pair_rules() {
  msm::GroupModel group(2);
  using Item = msm::GroupModel::Item;
  using Event = msm::GroupModel::Event;
  std::vector<Item> stream{Item{true, 7}, Item{false, 7, 0, 0, 2}, Item{false, 7, 2, 0, 2}, Item{false, 7, 3, 0, 2}};
  std::vector<Event> events{Event{false, 7}, Event{true, 7, 0, 0, 2}, Event{true, 7, 1, 0, 2},
                            Event{true, 7, 2, 0, 2}};
  for (bool explore : {false, true}) {
    const auto outcome = group.run_pair(events, stream, 100, explore);
    CHECK_EQ(outcome.explored, explore);
    CHECK_EQ(outcome.answers[1].size(), size_t{1});
    CHECK_EQ(outcome.answers[1][0].fail, false);
    CHECK_EQ(outcome.answers[1][0].item, size_t{1});
    CHECK_EQ(outcome.answers[2].size(), size_t{1});
    CHECK_EQ(outcome.answers[2][0].reason, uint32_t{msm::kFailMismatch});
    CHECK_EQ(outcome.answers[3].size(), size_t{1});
    CHECK_EQ(outcome.answers[3][0].fail, true);
    CHECK_EQ(outcome.answers[3][0].reason, 0u);
  }
  // lines must agree unless the packet is empty or poisoned
  stream[1].lines = 3;
  CHECK_EQ(group.run_pair(events, stream, 100, false).answers[1][0].reason, uint32_t{msm::kFailMismatch});
  stream[1].empty = true;
  CHECK_EQ(group.run_pair(events, stream, 100, false).answers[1][0].fail, false);
  // sequence numbers wrap: 0xFFFF is older than 0
  CHECK_EQ(msm::seq_older(0xFFFF, 0), true);
  CHECK_EQ(msm::seq_older(0, 0xFFFF), false);
  CHECK_EQ(msm::seq_older(5, 5), false);
  CHECK_EQ(msm::seq_older(0, 0x8000), false);
  CHECK_EQ(msm::seq_older(0, 0x7FFF), true);
}

}  // namespace

int main(int argc, char** argv) {
  msm::fp_environment_init();
  if (!msm::fp_environment_ok()) {
    std::printf("FAIL fp_environment\n0 passed, 1 failed\n");
    return 1;
  }
  if (argc > 1) {
    dump_path = argv[1];
    if (!dump.open(dump_path)) {
      std::printf("FAIL pool dump: %s\n", dump.error().c_str());
      return 1;
    }
  }
  run("combine_order", test_combine_order);
  run("poison", test_poison);
  run("table_check", test_table_check);
  run("pair_rules", test_pair_rules);
  run("job_streams", test_job_streams);
  run("exploration_agrees", test_exploration_agrees);
  run("random_groups", test_random_groups);
  if (dump.is_open()) {
    const uint32_t vectors = dump.count();
    if (!dump.close()) {
      std::printf("FAIL pool dump: %s\n", dump.error().c_str());
      ++failed;
    } else {
      std::printf("%u vectors in %s\n", vectors, dump_path.c_str());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
