#include "tb_scenario.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace tb {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

void start(Env& env, uint32_t ctrl) {
  env.reset_all();
  env.write_checked(msm::reg::kCtrl, ctrl);
}

msm::MapEntry mixed_table(Workload& work, uint32_t dim, RowFormat format, uint32_t ranges, uint32_t rows_per_range,
                          bool onchip_first, int32_t exp_offset) {
  std::vector<RangePlan> plan;
  for (uint32_t r = 0; r < ranges; ++r) {
    RangePlan range;
    range.rows = rows_per_range;
    range.format = format;
    range.tier = ((r % 2) == 0) != onchip_first ? Tier::kOffChip : Tier::kOnChip;
    plan.push_back(range);
  }
  return work.place(dim, plan, exp_offset);
}

RowFormat random_format(Env& env) {
  const RowFormat formats[] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kFp16,
                               RowFormat::kInt8, RowFormat::kE4m3, RowFormat::kE5m2};
  return formats[env.random().below(env.fp8_draws ? 6 : 4)];
}

int32_t random_exp_offset(Env& env) {
  return static_cast<int32_t>(env.random().below(32)) + msm::kMinExpOffset;
}

uint32_t tier_scaled(uint32_t rows) { return kNumBanks >= 16 ? rows : std::max(2u, rows / 3); }

uint32_t table_rows(const msm::MapEntry& entry) { return entry.count ? entry.ranges[entry.count - 1].last_row + 1 : 0; }

std::vector<uint32_t> rows_on(const msm::MapEntry& entry, Tier tier) {
  std::vector<uint32_t> rows;
  uint32_t first = 0;
  for (uint32_t r = 0; r < entry.count; ++r) {
    if (entry.ranges[r].tier == tier) {
      for (uint32_t row = first; row <= entry.ranges[r].last_row; ++row) rows.push_back(row);
    }
    first = entry.ranges[r].last_row + 1;
  }
  return rows;
}

msm::TableDesc read_table(Env& env, const msm::JobDesc& job, uint32_t position) {
  uint8_t raw[64];
  env.host.memory.read(job.table_list + 64ull * position, raw, 64);
  return msm::decode_table(raw);
}

void write_table(Env& env, const msm::JobDesc& job, uint32_t position, const msm::TableDesc& desc) {
  uint8_t raw[64];
  msm::encode_table(desc, raw);
  env.host.memory.write(job.table_list + 64ull * position, raw, 64);
}

void finish(Env& env, bool counters) {
  env.wait_jobs();
  env.check_error_log();
  if (counters) env.check_counters();
  env.check_idle();
}

void check_landing_idle(Env& env) {
  const uint32_t before = env.read(msm::reg::kLandOcc);
  env.run(100);
  const uint32_t after = env.read(msm::reg::kLandOcc);
  if (after != before) {
    env.error("LAND_OCC grew by " + std::to_string(after - before) + " with every job complete");
  }
  env.write_checked(msm::reg::kLandPeak, msm::reg::kLandPeakMask);
  const uint32_t peak = env.read(msm::reg::kLandPeak);
  if (peak != 0) env.error("LAND_PEAK " + std::to_string(peak) + " after a write with every job complete");
}

void check_not_taken(Env& env, const JobRecord& job) {
  const msm::JobDesc& desc = job.result.desc;
  const uint64_t first = desc.table_list / 64;
  for (uint64_t line : job.result.read_lines) {
    if (line >= first && line < first + desc.tables) continue;
    if (env.host.lines_read.count(line)) {
      char text[160];
      std::snprintf(text, sizeof text, "job %u was not taken, yet line 0x%llx beyond its table list was read", desc.tag,
                    static_cast<unsigned long long>(line * 64));
      env.error(text);
      return;
    }
  }
}

msm::JobDesc scenario_job(Env& env, Workload& work, const Scenario& scenario, bool configure) {
  std::vector<TableUse> uses;
  std::vector<msm::MapEntry> entries;
  for (uint32_t t = 0; t < scenario.tables; ++t) {
    const uint32_t number = (scenario.first_table + t * 7) % 256;
    const uint32_t dim = scenario.dims[t % scenario.dims.size()];
    msm::MapEntry entry = env.model.map(scenario.copy, number);
    if (configure) {
      const int32_t exp_offset = scenario.exp_offsets[t % scenario.exp_offsets.size()];
      entry = mixed_table(work, dim, scenario.format, scenario.ranges, scenario.rows_per_range, t % 2, exp_offset);
      env.commit_map(scenario.copy, number, entry);
    }
    entries.push_back(entry);
    TableUse use;
    use.number = number;
    use.mode = scenario.modes[t % scenario.modes.size()];
    uses.push_back(use);
  }
  work.flush_tier();
  Bags bags(scenario.batch);
  for (uint32_t s = 0; s < scenario.batch; ++s) {
    for (uint32_t t = 0; t < scenario.tables; ++t) {
      const uint32_t length = env.random().range(scenario.min_length, scenario.max_length);
      bags[s].push_back(work.random_bag(length, table_rows(entries[t])));
    }
  }
  JobOptions options;
  options.tag = scenario.tag;
  options.copy = scenario.copy;
  options.bf16_out = scenario.bf16_out;
  options.memory_mode = scenario.memory_mode;
  return work.build_job(options, uses, bags);
}

void run_scenario(Env& env, const Scenario& scenario) {
  start(env);
  Workload work(env);
  env.submit(scenario_job(env, work, scenario));
  finish(env);
}

Bench::Bench(Env& env, uint32_t ctrl) : env(env), work((start(env, ctrl), env)) {}

msm::MapEntry Bench::commit(uint32_t number, const msm::MapEntry& entry, unsigned copy) {
  env.commit_map(copy, number, entry);
  return entry;
}

msm::MapEntry Bench::place(uint32_t number, uint32_t dim, const std::vector<RangePlan>& plan, unsigned copy,
                           int32_t exp_offset) {
  return commit(number, work.place(dim, plan, exp_offset), copy);
}

msm::MapEntry Bench::place_mixed(uint32_t number, uint32_t dim, uint32_t ranges, uint32_t rows_per_range,
                                 RowFormat format, bool onchip_first, unsigned copy, int32_t exp_offset) {
  return commit(number, mixed_table(work, dim, format, ranges, rows_per_range, onchip_first, exp_offset), copy);
}

msm::JobDesc Bench::job(uint32_t tag, const std::vector<TableUse>& tables, const Bags& bags, JobOptions options) {
  work.flush_tier();
  options.tag = tag;
  return work.build_job(options, tables, bags);
}

void Bench::run(uint32_t tag, const std::vector<TableUse>& tables, const Bags& bags, JobOptions options) {
  env.submit(job(tag, tables, bags, options));
  finish(env);
}

}  // namespace tb
