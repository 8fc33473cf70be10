#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

// read requests as the peers accept them
struct Request {
  unsigned port = 0;
  uint32_t id = 0;
  uint64_t line = 0;
  uint32_t beats = 0;
};

class PortRecorder {
 public:
  explicit PortRecorder(Env& env) : env_(env) {
    env.extra_outputs = [this](Vmsm_top& t) { sample(t); };
  }
  ~PortRecorder() { env_.extra_outputs = nullptr; }
  PortRecorder(const PortRecorder&) = delete;
  PortRecorder& operator=(const PortRecorder&) = delete;

  uint32_t bursts_at(uint64_t line) const {
    return static_cast<uint32_t>(std::count_if(table.begin(), table.end(),
                                               [&](const Request& request) { return request.line == line; }));
  }

  std::vector<Request> host;
  std::vector<Request> table;

 private:
  void sample(Vmsm_top& t) {
    if (env_.in_reset) return;
    if (t.m_axi_host_arvalid && t.m_axi_host_arready) {
      host.push_back({0, t.m_axi_host_arid, t.m_axi_host_araddr / 64, t.m_axi_host_arlen + 1u});
    }
    if (t.m_axi_tbl0_arvalid && t.m_axi_tbl0_arready) {
      table.push_back({0, t.m_axi_tbl0_arid, t.m_axi_tbl0_araddr / 64, t.m_axi_tbl0_arlen + 1u});
    }
    if (t.m_axi_tbl1_arvalid && t.m_axi_tbl1_arready) {
      table.push_back({1, t.m_axi_tbl1_arid, t.m_axi_tbl1_araddr / 64, t.m_axi_tbl1_arlen + 1u});
    }
  }

  Env& env_;
};

// every table-port burst starts on the first line of an off-chip row of the
// given jobs and has exactly as many beats as that row has lines
void check_row_bursts(Env& env, const PortRecorder& recorder, size_t first_job) {
  std::map<uint64_t, std::set<uint32_t>> rows;
  for (size_t j = first_job; j < env.jobs.size(); ++j) {
    const msm::JobResult& result = env.jobs[j]->result;
    for (const auto& vector : result.vectors) {
      const msm::MapEntry& entry = env.model.map(result.desc.copy, vector.table);
      for (uint32_t index : vector.indices) {
        const msm::RowLookup row = env.model.lookup(entry, index);
        if (!row.address_error && row.tier == Tier::kOffChip) rows[row.line].insert(row.lines);
      }
    }
  }
  for (const auto& request : recorder.table) {
    const auto found = rows.find(request.line);
    if (found == rows.end() || !found->second.count(request.beats)) {
      char text[160];
      std::snprintf(text, sizeof text, "tbl%u ar: burst of %u beats at line 0x%llx matches no off-chip row",
                    request.port, request.beats, static_cast<unsigned long long>(request.line));
      env.error(text);
      return;
    }
  }
}

std::vector<TableUse> uses_of(const std::vector<uint32_t>& numbers, const std::vector<PoolMode>& modes) {
  std::vector<TableUse> uses;
  for (size_t t = 0; t < numbers.size(); ++t) uses.push_back(TableUse{numbers[t], modes[t % modes.size()]});
  return uses;
}

Bags random_bags(Env& env, Workload& work, uint32_t batch, const std::vector<uint32_t>& rows, uint32_t max_length) {
  Bags bags(batch);
  for (auto& sample : bags) {
    for (uint32_t count : rows) sample.push_back(work.random_bag(env.random().range(0, max_length), count));
  }
  return bags;
}

// rows of all four formats on both tiers within one table; the table numbers
// include 255 and 128, and the tags use bit 15
void test_feature_range_formats(Env& env) {
  Bench bench(env);
  const RowFormat formats[] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kFp16, RowFormat::kInt8};
  const uint32_t numbers[] = {255, 128, 1};
  const uint32_t dims[] = {100, 256, 7};
  const uint32_t rows_per_range = 6;
  for (unsigned copy = 0; copy < 2; ++copy) {
    for (uint32_t t = 0; t < 3; ++t) {
      std::vector<RangePlan> plan;
      for (uint32_t r = 0; r < 8; ++r) {
        RangePlan range;
        range.rows = rows_per_range;
        range.format = formats[(r + t + copy) % 4];
        range.tier = ((r + copy) % 2) ? Tier::kOnChip : Tier::kOffChip;
        plan.push_back(range);
      }
      bench.place(numbers[t], dims[t], plan, copy);
    }
  }
  const std::vector<uint32_t> rows(3, 8 * rows_per_range);
  const std::vector<uint32_t> listed(numbers, numbers + 3);
  env.submit(bench.job(0x8001, uses_of(listed, {PoolMode::kSum, PoolMode::kWeightedSum, PoolMode::kMean}),
                       random_bags(env, bench.work, 10, rows, 24)),
             false);
  JobOptions second;
  second.copy = 1;
  second.memory_mode = true;
  second.bf16_out = true;
  env.submit(bench.job(0xFFFF, uses_of(listed, {PoolMode::kMean, PoolMode::kSum, PoolMode::kWeightedSum}),
                       random_bags(env, bench.work, 10, rows, 24), second),
             false);
  JobOptions third;
  third.copy = 1;
  env.submit(bench.job(0x8FF0, uses_of({1, 255, 1}, {PoolMode::kWeightedSum}), random_bags(env, bench.work, 6, rows, 40),
                       third),
             false);
  env.advance_producer();
  finish(env);
}

// mean pooling over every bag length from 1 to 64 and spread lengths up to
// 1,024, so the reciprocal R[n] is used for many n beyond the usual tests
void test_feature_mean_lengths(Env& env) {
  Bench bench(env);
  const msm::MapEntry bf16 = bench.place_mixed(20, 32, 2, 64);
  const msm::MapEntry fp16 = bench.place_mixed(21, 20, 2, 64, RowFormat::kFp16, true);
  std::vector<uint32_t> lengths;
  for (uint32_t n = 1; n <= 64; ++n) lengths.push_back(n);
  for (uint32_t n = 65; n < 1024; n += 31) lengths.push_back(n);
  lengths.push_back(1024);
  lengths.push_back(0);
  Bags bags;
  for (size_t s = 0; s < lengths.size(); ++s) {
    bags.push_back({bench.work.random_bag(lengths[s], table_rows(bf16)),
                    bench.work.random_bag(lengths[lengths.size() - 1 - s], table_rows(fp16))});
  }
  bench.run(0x8200, {TableUse{20, PoolMode::kMean}, TableUse{21, PoolMode::kMean}}, bags);
  uint64_t rows = 0;
  for (uint32_t n : lengths) rows += 2 * n;
  std::printf("  %zu samples, %llu rows\n", lengths.size(), static_cast<unsigned long long>(rows));
}

// row lines from wide indices, odd and large strides, ranges that start far
// from row 0, a base near the top of the 42-bit line space so that the line
// wraps, stride 0, last_row 0xFFFFFFFF, page crossings from an odd stride,
// and a configured table with no ranges
void test_feature_row_address_math(Env& env) {
  Bench bench(env);
  Workload& work = bench.work;
  PortRecorder recorder(env);
  Random& random = env.random();

  msm::MapEntry wide;
  wide.dim = 32;
  wide.count = 5;
  const uint32_t tier_line = work.alloc_tier_lines(2);
  wide.ranges[0] = msm::Range{999, Tier::kOffChip, RowFormat::kBf16, 3, work.alloc_offchip_lines(3000, 64) + 5};
  wide.ranges[1] = msm::Range{0x12344, Tier::kOffChip, RowFormat::kFp16, 0x1235,
                              work.alloc_offchip_lines(uint64_t{0x12344} * 0x1235 + 64, 64) + 17};
  wide.ranges[2] = msm::Range{0x7FFFFFFF, Tier::kOffChip, RowFormat::kBf16, 0xFFFF, (1ull << 42) - 1000};
  wide.ranges[3] = msm::Range{0xFFFFFFFE, Tier::kOnChip, RowFormat::kBf16, 0, tier_line};
  wide.ranges[4] = msm::Range{0xFFFFFFFF, Tier::kOnChip, RowFormat::kFp16, 5, tier_line + 1};
  bench.commit(70, wide);
  std::vector<Line> lines(2);
  work.fill_row(RowFormat::kBf16, 32, lines[0].data(), 1);
  work.fill_row(RowFormat::kFp16, 32, lines[1].data(), 1);
  env.load_lines(tier_line, lines);

  // three-line rows at an odd stride, some of which cross a 4 KB page
  msm::MapEntry odd;
  odd.dim = 48;
  odd.count = 1;
  odd.ranges[0] = msm::Range{199, Tier::kOffChip, RowFormat::kFp32, 5, work.alloc_offchip_lines(1024, 64) + 1};
  bench.commit(71, odd);

  msm::MapEntry empty;
  empty.dim = 64;
  bench.commit(72, empty);

  std::vector<uint32_t> wide_rows{0, 1, 2, 500, 998, 999, 1000, 1001, 0x1FFFF, 0x12343, 0x12344, 0x12345, 0x12346,
                                  0x00FFFFFF, 0x7FFFFFFE, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFE, 0xFFFFFFFF};
  for (int i = 0; i < 12; ++i) wide_rows.push_back(0x12345 + random.below(0x7FFFFFFF - 0x12345));
  for (int i = 0; i < 4; ++i) wide_rows.push_back(1000 + random.below(0x12344 - 1000));
  std::vector<uint32_t> odd_rows;
  for (uint32_t row = 0; row < 210; ++row) odd_rows.push_back(row);

  // off-chip row data wherever the map puts a row that a bag reads
  auto place_rows = [&](const msm::MapEntry& entry, const std::vector<uint32_t>& indices) {
    std::vector<uint8_t> bytes(16 * 64);
    for (uint32_t index : indices) {
      const msm::RowLookup row = env.model.lookup(entry, index);
      if (row.address_error || row.tier != Tier::kOffChip) continue;
      work.fill_row(row.format, entry.dim, bytes.data(), row.lines);
      env.offchip.write(row.line * 64, bytes.data(), 64ull * row.lines);
    }
  };
  place_rows(wide, wide_rows);
  place_rows(odd, odd_rows);
  uint32_t crossing = 0;
  for (uint32_t row : odd_rows) crossing += env.model.lookup(odd, row).address_error;
  std::printf("  %u of %zu three-line rows are address errors\n", crossing, odd_rows.size());
  if (crossing < 5) env.error("test construction: too few rows cross a page");

  auto pick = [&](const std::vector<uint32_t>& pool, uint32_t length) {
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < length; ++i) bag.push_back(pool[random.below(static_cast<uint32_t>(pool.size()))]);
    return bag;
  };
  Bags bags;
  for (size_t i = 0; i < wide_rows.size(); ++i) bags.push_back({{wide_rows[i]}, {odd_rows[i]}, {}});
  for (uint32_t s = 0; s < 30; ++s) {
    bags.push_back({pick(wide_rows, random.range(0, 12)), pick(odd_rows, random.range(0, 6)),
                    s % 10 == 0 ? std::vector<uint32_t>{random.below(100)} : std::vector<uint32_t>{}});
  }
  JobOptions options;
  options.memory_mode = true;
  bench.run(0x8300, {TableUse{70}, TableUse{71, PoolMode::kMean}, TableUse{72}}, bags);
  Bags swapped;
  for (size_t s = 0; s < 20; ++s) swapped.push_back({bags[s][1], bags[s][0]});
  bench.run(0x8301, {TableUse{71}, TableUse{70, PoolMode::kWeightedSum}}, swapped, options);
  check_row_bursts(env, recorder, 0);
}

struct PathCounters {
  uint32_t on_busy;
  uint32_t on_stall;
  uint32_t off_busy;
  uint32_t off_stall;
  uint32_t off_wait;
  uint32_t cycles;
};

PathCounters read_path_counters(Env& env) {
  PathCounters counters;
  counters.on_busy = env.read(msm::reg::kOnBusy);
  counters.on_stall = env.read(msm::reg::kOnStall);
  counters.off_busy = env.read(msm::reg::kOffBusy);
  counters.off_stall = env.read(msm::reg::kOffStall);
  counters.off_wait = env.read(msm::reg::kOffWait);
  counters.cycles = env.read(msm::reg::kCycles);
  return counters;
}

// lines each tier delivers for the non-poisoned rows of a job
std::pair<uint64_t, uint64_t> job_lines(Env& env, const JobRecord& job) {
  uint64_t on = 0;
  uint64_t off = 0;
  for (const auto& vector : job.result.vectors) {
    const msm::MapEntry& entry = env.model.map(job.result.desc.copy, vector.table);
    for (uint32_t index : vector.indices) {
      const msm::RowLookup row = env.model.lookup(entry, index);
      if (row.address_error) continue;
      (row.tier == Tier::kOnChip ? on : off) += row.lines;
    }
  }
  return {on, off};
}

// busy, stall and wait counters of both paths over jobs whose rows lie on
// one tier, on both, or on neither
void test_feature_path_counters(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 400;
  Bench bench(env);
  bench.place(10, 128, {{64, Tier::kOnChip}});
  bench.place(11, 128, {{64, Tier::kOffChip}});
  bench.place_mixed(12, 128, 4, 16);

  struct Phase {
    const char* name;
    uint32_t table;
    uint32_t max_length;
  };
  const Phase phases[] = {{"on-chip rows", 10, 30}, {"off-chip rows", 11, 30}, {"empty bags", 10, 0},
                          {"both tiers", 12, 30}};
  for (uint32_t p = 0; p < 4; ++p) {
    const Phase& phase = phases[p];
    Bags bags;
    for (uint32_t s = 0; s < 12; ++s) {
      bags.push_back({bench.work.random_bag(phase.max_length ? env.random().range(1, phase.max_length) : 0, 64)});
    }
    const PathCounters before = read_path_counters(env);
    bench.run(0x8400 + p, {TableUse{phase.table}}, bags);
    const PathCounters after = read_path_counters(env);
    const uint32_t on_busy = after.on_busy - before.on_busy;
    const uint32_t on_stall = after.on_stall - before.on_stall;
    const uint32_t off_busy = after.off_busy - before.off_busy;
    const uint32_t off_stall = after.off_stall - before.off_stall;
    const uint32_t off_wait = after.off_wait - before.off_wait;
    const uint32_t cycles = after.cycles - before.cycles;
    const auto [on_lines, off_lines] = job_lines(env, *env.jobs.back());
    std::printf("  %s: ON_BUSY %u ON_STALL %u OFF_BUSY %u OFF_STALL %u OFF_WAIT %u over %u cycles, lines %llu on "
                "and %llu off\n",
                phase.name, on_busy, on_stall, off_busy, off_stall, off_wait, cycles,
                static_cast<unsigned long long>(on_lines), static_cast<unsigned long long>(off_lines));

    auto fail = [&](const std::string& what) { env.error(std::string(phase.name) + ": " + what); };
    if (on_stall > on_busy) fail("ON_STALL above ON_BUSY");
    if (off_stall > off_busy) fail("OFF_STALL above OFF_BUSY");
    if (on_busy > cycles || off_busy > cycles || off_wait > cycles) fail("a path counter above CYCLES");
    // a beat carries at most two lines, so a path is offered data in at
    // least half as many of its busy cycles as it has lines
    if (2ull * (on_busy - on_stall) < on_lines) fail("ON_BUSY less ON_STALL below half the on-chip lines");
    if (2ull * (off_busy - off_stall) < off_lines) fail("OFF_BUSY less OFF_STALL below half the off-chip lines");
    if (on_lines == 0 && (on_busy || on_stall)) fail("on-chip reducer counted with no on-chip row");
    if (off_lines == 0 && (off_busy || off_stall || off_wait)) fail("off-chip reducer counted with no off-chip row");
    // the first row of the job waits the whole fixed read latency
    if (off_lines && off_wait < 350) fail("OFF_WAIT " + std::to_string(off_wait) + " below the read latency");
  }
}

// copies of one off-chip row in flight share reads, at most nine rows to a
// read; with MERGE_WINDOW 8, copies separated by more fresh lines than that
// each issue their own read
void test_feature_merge_rules(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 400;
  env.traffic.stream_tready = 1.0;
  Bench bench(env);
  PortRecorder recorder(env);
  const msm::MapEntry entry = bench.place(30, 32, {{256, Tier::kOffChip}});
  auto line_of = [&](uint32_t row) { return env.model.lookup(entry, row).line; };

  Bags bags;
  bags.push_back({std::vector<uint32_t>(40, 7)});
  std::vector<uint32_t> pair(18, 9);
  pair.insert(pair.end(), 18, 10);
  bags.push_back({pair});
  std::vector<uint32_t> spread;
  for (uint32_t row = 100; row < 140; ++row) spread.push_back(row);
  bags.push_back({spread});
  bags.push_back({std::vector<uint32_t>(5, 7)});
  const uint32_t merges = env.read(msm::reg::kMerges);
  bench.run(0x8500, {TableUse{30}}, bags);
  const uint32_t joined = env.read(msm::reg::kMerges) - merges;
  const uint32_t copies[] = {45, 18, 18};
  const uint32_t rows[] = {7, 9, 10};
  for (uint32_t k = 0; k < 3; ++k) {
    const uint32_t bursts = recorder.bursts_at(line_of(rows[k]));
    std::printf("  row %u: %u copies, %u reads\n", rows[k], copies[k], bursts);
    if (bursts * 9 < copies[k]) {
      env.error("row " + std::to_string(rows[k]) + ": " + std::to_string(copies[k]) + " copies in " +
                std::to_string(bursts) + " reads, more than nine rows to a read");
    }
  }
  std::printf("  MERGES %u\n", joined);
  if (joined == 0) env.error("no off-chip row joined a read in flight");

  const size_t window_requests = recorder.table.size();
  env.write_checked(msm::reg::kMergeWindow, 8);
  std::vector<uint32_t> separated;
  uint32_t fresh = 150;
  for (uint32_t k = 0; k < 3; ++k) {
    separated.push_back(50);
    for (uint32_t i = 0; i < 12; ++i) separated.push_back(fresh++);
  }
  Bags apart;
  apart.push_back({separated});
  apart.push_back({{fresh, fresh + 1, fresh + 2, fresh + 3, fresh + 4, fresh + 5, fresh + 6, fresh + 7, fresh + 8,
                    fresh + 9, fresh + 10, fresh + 11, 50}});
  bench.run(0x8501, {TableUse{30}}, apart);
  uint32_t reads = 0;
  for (size_t r = window_requests; r < recorder.table.size(); ++r) reads += recorder.table[r].line == line_of(50);
  std::printf("  MERGE_WINDOW 8: row 50 read %u times for 4 copies\n", reads);
  if (reads != 4) env.error("row 50 read " + std::to_string(reads) + " times, expected 4 with MERGE_WINDOW 8");
  check_row_bursts(env, recorder, 0);
}

// each host read stream uses its own ID (table list 0, offsets 1, indices 2,
// weights 3) and reads in job order
void test_feature_host_ids(Env& env) {
  Bench bench(env);
  PortRecorder recorder(env);
  bench.place_mixed(80, 64, 2, 20);
  bench.place_mixed(81, 128, 4, 10, RowFormat::kFp16, true);
  const std::vector<uint32_t> numbers{80, 81, 80, 81};
  const std::vector<uint32_t> rows(4, 40);
  JobOptions memory;
  memory.memory_mode = true;
  env.submit(bench.job(0x8600, uses_of(numbers, {PoolMode::kWeightedSum, PoolMode::kSum, PoolMode::kMean}),
                       random_bags(env, bench.work, 24, rows, 30)),
             false);
  env.submit(bench.job(0x8601, uses_of(numbers, {PoolMode::kSum, PoolMode::kWeightedSum}),
                       random_bags(env, bench.work, 40, rows, 20), memory),
             false);
  env.submit(bench.job(0x8602, uses_of({81}, {PoolMode::kWeightedSum}), random_bags(env, bench.work, 8, {40}, 60)),
             false);
  env.advance_producer();
  finish(env);

  // each array lies in lines of its own, so a line names its stream and job
  std::map<uint64_t, std::pair<uint32_t, size_t>> owner;
  auto claim = [&](uint64_t begin, uint64_t end, uint32_t stream, size_t job) {
    if (end <= begin) return;
    for (uint64_t line = begin / 64; line <= (end - 1) / 64; ++line) owner[line] = {stream, job};
  };
  for (size_t j = 0; j < env.jobs.size(); ++j) {
    const msm::JobResult& result = env.jobs[j]->result;
    claim(result.desc.table_list, result.desc.table_list + 64ull * result.desc.tables, 0, j);
    for (const auto& table : result.table_list) {
      const uint32_t first = env.host.memory.read32(table.offsets);
      const uint32_t last = env.host.memory.read32(table.offsets + 4ull * result.desc.batch);
      claim(table.offsets, table.offsets + 4ull * (result.desc.batch + 1), 1, j);
      claim(table.indices + 4ull * first, table.indices + 4ull * last, 2, j);
      if (table.mode == PoolMode::kWeightedSum) claim(table.weights + 4ull * first, table.weights + 4ull * last, 3, j);
    }
  }
  std::array<size_t, 4> latest{};
  std::array<uint32_t, 4> counts{};
  for (const auto& request : recorder.host) {
    for (uint32_t beat = 0; beat < request.beats; ++beat) {
      const auto found = owner.find(request.line + beat);
      char text[160];
      if (found == owner.end()) {
        std::snprintf(text, sizeof text, "host ar: line 0x%llx belongs to no array",
                      static_cast<unsigned long long>((request.line + beat) * 64));
        env.error(text);
        return;
      }
      const auto [stream, job] = found->second;
      if (request.id != stream) {
        std::snprintf(text, sizeof text, "host ar: id %u for a line of stream %u (job %zu)", request.id, stream, job);
        env.error(text);
        return;
      }
      if (job < latest[stream]) {
        std::snprintf(text, sizeof text, "host ar: stream %u reads job %zu after job %zu", stream, job,
                      latest[stream]);
        env.error(text);
        return;
      }
      latest[stream] = job;
    }
    ++counts[request.id & 3];
  }
  std::printf("  host reads per stream: %u %u %u %u\n", counts[0], counts[1], counts[2], counts[3]);
  for (uint32_t stream = 0; stream < 4; ++stream) {
    if (!counts[stream]) env.error("test construction: no read on host stream " + std::to_string(stream));
  }
}

// reserved descriptor bits set to ones and the ignored low address bits set,
// in the job descriptor and in every table descriptor
void test_feature_descriptor_fields(Env& env) {
  Bench bench(env);
  Random& random = env.random();
  bench.place_mixed(90, 48, 2, 20);
  bench.place_mixed(91, 100, 4, 8, RowFormat::kInt8, true);
  const std::vector<uint32_t> numbers{90, 91, 90};
  const std::vector<uint32_t> rows{40, 32, 40};

  auto dirty_tables = [&](const msm::JobDesc& job) {
    for (uint32_t t = 0; t < job.tables; ++t) {
      uint32_t words[16];
      env.host.memory.read(job.table_list + 64ull * t, words, 64);
      words[0] |= 0xFFFFFC00u;
      words[1] = 0xFFFFFFFFu;
      words[2] |= 3;
      words[3] |= 0xFFFF0000u;
      words[4] |= 2;
      words[5] |= 0xFFFF0000u;
      words[6] |= 1;
      words[7] |= 0xFFFF0000u;
      for (unsigned w = 8; w < 16; ++w) words[w] = static_cast<uint32_t>(random.next());
      env.host.memory.write(job.table_list + 64ull * t, words, 64);
    }
  };
  auto submit_dirty = [&](msm::JobDesc job) {
    msm::DescriptorWords words = msm::encode_job(job);
    // bit 20 is the kind; a forward job's bits 21 and 22 and words 10 and
    // 11 are ignored like its reserved bits
    words[0] |= 0xFFE00000u;
    words[1] |= 0xFF000000u;
    words[2] |= 0xFFFFFE00u;
    words[3] = static_cast<uint32_t>(random.next());
    words[4] |= 0x2D;
    words[5] |= 0xFFFF0000u;
    words[6] |= 0x3F;
    words[7] |= 0xFFFF0000u;
    words[8] |= 0x11;
    words[9] |= 0xFFFF0000u;
    for (unsigned w = 10; w < 16; ++w) words[w] = static_cast<uint32_t>(random.next());
    const msm::JobDesc seen = msm::decode_job(words);
    const unsigned entry = env.submit(seen, false);
    for (unsigned w = 0; w < 16; ++w) env.write_checked(msm::reg::kRing + 64 * entry + 4 * w, words[w]);
  };

  const std::vector<PoolMode> modes{PoolMode::kWeightedSum, PoolMode::kMean, PoolMode::kSum};
  msm::JobDesc stream = bench.job(0x8700, uses_of(numbers, modes), random_bags(env, bench.work, 12, rows, 20));
  dirty_tables(stream);
  submit_dirty(stream);
  JobOptions memory;
  memory.memory_mode = true;
  memory.bf16_out = true;
  memory.irq = true;
  msm::JobDesc written = bench.job(0x8701, uses_of(numbers, modes), random_bags(env, bench.work, 12, rows, 20), memory);
  dirty_tables(written);
  submit_dirty(written);
  env.advance_producer();
  finish(env);
  if (!(env.read(msm::reg::kIrqStatus) & msm::reg::kIrqJobDone)) env.error("IRQ_STATUS.job_done not set by irq_en");
}

// the first matching row of the outcome table decides a job, the log names
// the first bad descriptor, and several failed output writes give one entry
void test_feature_abort_priority(Env& env) {
  Bench bench(env);
  bench.place_mixed(40, 64, 2, 16);
  bench.place_mixed(41, 32, 2, 16);
  bench.place_mixed(9, 16, 2, 16);
  const std::vector<uint32_t> rows(4, 32);
  auto bags = [&](uint32_t tables) {
    return random_bags(env, bench.work, 4, std::vector<uint32_t>(rows.begin(), rows.begin() + tables), 8);
  };
  TableUse reserved7{7};
  reserved7.mode_raw = 3;
  TableUse reserved41{41};
  reserved41.mode_raw = 3;

  // T above 256 with a failing list: table_bad, nothing read
  msm::JobDesc too_many = bench.job(0x8800, {TableUse{40}, TableUse{41}}, bags(2));
  env.host.read_errors.set(too_many.table_list, msm::reg::kSlvErr);
  too_many.tables = 300;
  env.submit(too_many, false);
  // a failing list beat with bad descriptors: tlist_resp only
  const msm::JobDesc list_error = bench.job(0x8801, {TableUse{40}, reserved7, TableUse{222}}, bags(3));
  env.host.read_errors.set(list_error.table_list + 128, msm::reg::kDecErr);
  env.submit(list_error, false);
  // two bad descriptors: the log names the first
  env.submit(bench.job(0x8802, {TableUse{40}, TableUse{222}, TableUse{41}, reserved7}, bags(4)), false);
  env.submit(bench.job(0x8803, {reserved41, TableUse{40}, TableUse{223}}, bags(3)), false);
  // B = 0 with a failing list: success, list not read
  msm::JobDesc empty = bench.job(0x8804, {TableUse{40}}, Bags{});
  env.host.read_errors.set(empty.table_list, msm::reg::kSlvErr);
  env.submit(empty, false);
  // three failed output writes, two of vectors and one of the bitmap
  JobOptions memory;
  memory.memory_mode = true;
  const msm::JobDesc written = bench.job(0x8805, {TableUse{40}, TableUse{9}}, bags(2), memory);
  env.host.write_errors.set(written.out_addr + 64, msm::reg::kSlvErr);
  env.host.write_errors.set(written.out_addr + 64 * 5, msm::reg::kDecErr);
  env.host.write_errors.set(written.bitmap_addr, msm::reg::kSlvErr);
  env.submit(written, false);
  env.submit(bench.job(0x8806, {TableUse{9}, TableUse{41}}, bags(2)), false);
  env.advance_producer();
  finish(env);

  const uint32_t expected_err[] = {msm::kCauseTableBad, msm::kCauseTlistResp, msm::kCauseTableBad,
                                   msm::kCauseTableBad, 0, msm::kCauseOutResp, 0};
  const uint32_t expected_table[] = {0, 0, 222, 41};
  for (size_t j = 0; j < 7; ++j) {
    const msm::JobResult& result = env.jobs[j]->result;
    if (result.err != expected_err[j]) env.error("test construction: job " + std::to_string(j) + " has another outcome");
    if (j < 4 && (result.log.size() != 1 || result.log[0].table != expected_table[j])) {
      env.error("test construction: job " + std::to_string(j) + " logs another table");
    }
  }
}

// the log fills to 32 entries; entries that arrive then are dropped and
// counted, and they set IRQ_STATUS.error again after it was cleared
void test_feature_log_overflow(Env& env) {
  Bench bench(env);
  env.write_checked(msm::reg::kIrqEnable, msm::reg::kIrqError);
  const msm::MapEntry entry = bench.place_mixed(50, 32, 2, 8);
  const uint32_t bad_row = table_rows(entry) + 5;
  Bags first;
  for (uint32_t s = 0; s < 36; ++s) {
    first.push_back({s % 9 == 4 ? bench.work.random_bag(3, table_rows(entry)) : std::vector<uint32_t>{bad_row, 1}});
  }
  env.submit(bench.job(0x8900, {TableUse{50}}, first));
  env.wait_jobs();
  char text[160];
  auto expect = [&](uint32_t address, uint32_t value, const char* name) {
    const uint32_t seen = env.read(address);
    if (seen != value) {
      std::snprintf(text, sizeof text, "%s 0x%x, expected 0x%x", name, seen, value);
      env.error(text);
    }
  };
  if (env.expected_log.size() != 32) env.error("test construction: the first job logs other than 32 entries");
  expect(msm::reg::kErrlogCount, 32, "ERRLOG_COUNT with the log full");
  expect(msm::reg::kErrlogOverflow, 0, "ERRLOG_OVERFLOW with the log just full");
  expect(msm::reg::kIrqStatus, msm::reg::kIrqError, "IRQ_STATUS after 32 entries");
  env.write_checked(msm::reg::kIrqStatus, msm::reg::kIrqError);
  env.run(2);
  expect(msm::reg::kIrqStatus, 0, "IRQ_STATUS after the W1C clear");
  if (env.top().o_irq) env.error("o_irq high after the W1C clear");

  Bags second;
  for (uint32_t s = 0; s < 3; ++s) second.push_back({{1, bad_row}});
  env.submit(bench.job(0x8901, {TableUse{50}}, second));
  env.wait_jobs();
  expect(msm::reg::kErrlogCount, 32, "ERRLOG_COUNT after dropped entries");
  expect(msm::reg::kErrlogOverflow, 3, "ERRLOG_OVERFLOW");
  expect(msm::reg::kErrors, 35, "ERRORS");
  expect(msm::reg::kIrqStatus, msm::reg::kIrqError, "IRQ_STATUS after dropped entries");
  env.run(2);
  if (!env.top().o_irq) env.error("o_irq low after dropped entries set the error status");
  const msm::LogEntry& oldest = env.expected_log.front();
  expect(msm::reg::kErrlogHead0, (oldest.sample << 8) | oldest.table, "ERRLOG_HEAD0 with the log full");
  expect(msm::reg::kErrlogHead1, (oldest.tag << 16) | oldest.cause, "ERRLOG_HEAD1 with the log full");

  // one pop makes room for one later entry
  env.log_seen.push_back(msm::decode_log(env.read(msm::reg::kErrlogHead0), env.read(msm::reg::kErrlogHead1)));
  env.write(msm::reg::kErrlogPop, 1);
  expect(msm::reg::kErrlogCount, 31, "ERRLOG_COUNT after a pop");
  Bags third;
  third.push_back({{bad_row}});
  third.push_back({{2}});
  env.submit(bench.job(0x8902, {TableUse{50}}, third));
  env.wait_jobs();
  expect(msm::reg::kErrlogCount, 32, "ERRLOG_COUNT after the entry that took the room");
  expect(msm::reg::kErrlogOverflow, 3, "ERRLOG_OVERFLOW after the entry that took the room");
  env.write_checked(msm::reg::kIrqStatus, msm::reg::kIrqError);
  finish(env);
}

// clearing CTRL.enable closes intake like CTRL.stop: the running job
// completes, the next one is not taken, STATUS reads idle and not halted,
// and the next job runs once enable is set again
void test_feature_enable_intake(Env& env) {
  env.traffic.host_latency_min = 300;
  env.traffic.host_latency_max = 600;
  Bench bench(env);
  bench.place_mixed(55, 64, 4, 24);
  bench.place_mixed(56, 128, 4, 24, RowFormat::kBf16, true);
  const std::vector<uint32_t> numbers{55, 56, 55};
  const std::vector<uint32_t> rows(3, 96);
  const std::vector<PoolMode> modes{PoolMode::kSum, PoolMode::kMean};
  const msm::JobDesc running = bench.job(0x8A00, uses_of(numbers, modes), random_bags(env, bench.work, 12, rows, 30));
  const msm::JobDesc next = bench.job(0x8A01, uses_of(numbers, modes), random_bags(env, bench.work, 6, rows, 30));
  env.submit(running, false);
  env.submit(next, false);
  env.advance_producer();
  const size_t running_vectors = env.jobs[0]->result.vectors.size();
  env.wait_until([&] { return env.host.lines_read.count(next.table_list / 64) || env.sink.vectors >= running_vectors; },
                 2000000, "the next job's table-list read");
  if (env.sink.vectors >= running_vectors) env.error("test construction: the running job ended before the next was read");
  env.write_checked(msm::reg::kCtrl, 0);
  env.wait_until([&] { return env.read(msm::reg::kStatus) & msm::reg::kStatusIdle; }, 2000000, "STATUS.idle");
  const uint32_t status = env.read(msm::reg::kStatus);
  if (status != msm::reg::kStatusIdle) env.error("STATUS " + std::to_string(status) + " with intake closed by enable");
  env.poll_consumer();
  if (env.jobs_done != 1) env.error(std::to_string(env.jobs_done) + " jobs completed at STATUS.idle, expected 1");
  if (env.host.outstanding() || env.table0.outstanding() || env.table1.outstanding()) {
    env.error("a transaction is outstanding at STATUS.idle");
  }
  check_not_taken(env, *env.jobs[1]);
  env.run(2000);
  env.poll_consumer();
  if (env.jobs_done != 1) env.error("a job completed with CTRL.enable 0");
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);
  check_landing_idle(env);
}

// load-port bursts while an on-chip job keeps the tier busy; each completes
// with its data and response, within a bound of the test's choosing
void test_feature_load_during_job(Env& env) {
  env.traffic.stream_tready = 1.0;
  env.traffic.load_ready = 1.0;
  Bench bench(env);
  Random& random = env.random();
  const uint32_t rows_per_range = tier_scaled(30);
  bench.place(60, 128, {{rows_per_range, Tier::kOnChip}, {rows_per_range, Tier::kOnChip}, {rows_per_range, Tier::kOnChip}});
  bench.work.flush_tier();
  const uint32_t region = bench.work.alloc_tier_lines(192);
  std::vector<Line> initial(192);
  for (auto& line : initial) {
    for (auto& byte : line) byte = static_cast<uint8_t>(random.next());
  }
  env.load_lines(region, initial);

  Bags bags;
  for (uint32_t s = 0; s < 24; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    for (uint32_t t = 0; t < 4; ++t) sample.push_back(bench.work.random_bag(random.range(20, 64), 3 * rows_per_range));
    bags.push_back(sample);
  }
  env.submit(bench.job(0x8B00, {TableUse{60}, TableUse{60}, TableUse{60}, TableUse{60}}, bags));
  env.wait_until([&] { return env.sink.vectors > 0; }, 200000, "the first vector");

  constexpr uint64_t kBound = 2000;
  uint32_t during = 0;
  uint64_t longest = 0;
  while (env.sink.pending() > 0) {
    uint32_t first = region + random.below(192);
    const uint32_t beats = random.range(1, 16);
    if (first % 64 + beats > 64) first -= first % 64 + beats - 64;
    if (first < region || first + beats > region + 192) continue;
    LoadDriver::Burst burst;
    burst.write = random.chance(0.5);
    burst.id = random.below(256);
    burst.address = first * 64;
    burst.beats = beats;
    if (burst.write) {
      burst.data.resize(beats);
      for (auto& line : burst.data) {
        for (auto& byte : line) byte = static_cast<uint8_t>(random.next());
      }
      for (uint32_t b = 0; b < beats; ++b) burst.strobes.push_back(random.chance(0.5) ? ~0ull : random.next());
    }
    const uint64_t started = env.now();
    env.load.start(&burst);
    env.wait_until([&] { return burst.done; }, 20000, "load burst");
    const uint64_t took = env.now() - started;
    longest = std::max(longest, took);
    if (took > kBound) {
      env.error("load burst of " + std::to_string(beats) + " beats took " + std::to_string(took) + " cycles beside row reads");
    }
    if (burst.write) {
      env.note_load_write(burst);
    } else {
      env.check_load_read(burst);
    }
    if (env.sink.pending() > 0) ++during;
  }
  std::printf("  %u load bursts completed during the job, the longest in %llu cycles\n", during,
              static_cast<unsigned long long>(longest));
  if (during < 10) env.error("test construction: fewer than 10 load bursts ran beside the job");
  finish(env);
  std::vector<Line> back;
  for (uint32_t line = region; line < region + 192; line += 64 - line % 64) {
    env.read_back(line, std::min(64 - line % 64, region + 192 - line));
  }
}

// arrays that run past the top of the 48-bit address space continue at
// address 0; one array wraps per job, because the wrapped parts share the
// low lines
void test_feature_array_wrap(Env& env) {
  Bench bench(env);
  bench.place_mixed(95, 64, 2, 20);
  constexpr uint64_t kTop = 1ull << 48;
  auto move_wrapped = [&](uint64_t from, uint64_t to, uint64_t bytes) {
    std::vector<uint8_t> data(bytes);
    env.host.memory.read(from, data.data(), bytes);
    for (uint64_t b = 0; b < bytes; ++b) env.host.memory.write((to + b) & msm::kAddressMask, &data[b], 1);
  };
  const char* arrays[] = {"offsets", "indices", "weights"};
  for (uint32_t kind = 0; kind < 3; ++kind) {
    const uint32_t batch = 20;
    Bags bags;
    for (uint32_t s = 0; s < batch; ++s) bags.push_back({bench.work.random_bag(env.random().range(0, 30), 40)});
    bags[10][0] = bench.work.random_bag(6, 40);
    msm::JobDesc job = bench.job(0x8C00 + kind, {TableUse{95, PoolMode::kWeightedSum}}, bags);
    msm::TableDesc desc = read_table(env, job);
    const uint32_t total = env.host.memory.read32(desc.offsets + 4ull * batch);
    // the wrap falls between offsets[2] and offsets[3], or after the second
    // index or weight of the bag of sample 10
    const uint32_t split = kind == 0 ? 3 : env.host.memory.read32(desc.offsets + 40) + 2;
    const uint64_t to = kTop - 4ull * split;
    if (kind == 0) {
      move_wrapped(desc.offsets, to, 4ull * (batch + 1));
      desc.offsets = to;
    } else if (kind == 1) {
      move_wrapped(desc.indices, to, 4ull * total);
      desc.indices = to;
    } else {
      move_wrapped(desc.weights, to, 4ull * total);
      desc.weights = to;
    }
    write_table(env, job, 0, desc);
    env.submit(job);
    finish(env);
    std::printf("  %s from 0x%llx\n", arrays[kind], static_cast<unsigned long long>(to));
  }
}

// INT8 rows of 64 bytes (D = 60, so the scale and bias end the line) on both
// tiers, with scales and biases from FP16 zeros, subnormals, the largest
// normal and values whose add must round
void test_feature_int8_dequant(Env& env) {
  Bench bench(env);
  Random& random = env.random();
  const uint32_t dim = 60;
  const uint32_t rows = 32;
  const uint16_t halves[] = {0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x7BFF, 0xFBFF,
                             0x3C00, 0xBC00, 0x3555, 0x6400, 0x7000, 0x1234, 0xE5A3};
  msm::MapEntry entry;
  entry.dim = dim;
  entry.count = 2;
  entry.ranges[0] = msm::Range{rows - 1, Tier::kOffChip, RowFormat::kInt8, 1, bench.work.alloc_offchip_lines(rows, 64)};
  const uint32_t tier_line = bench.work.alloc_tier_lines(rows);
  entry.ranges[1] = msm::Range{2 * rows - 1, Tier::kOnChip, RowFormat::kInt8, 1, tier_line};
  std::vector<Line> lines(rows);
  for (uint32_t r = 0; r < 2 * rows; ++r) {
    Line line;
    for (uint32_t e = 0; e < dim; ++e) {
      const uint32_t kind = random.below(8);
      line[e] = kind == 0 ? 0x80 : kind == 1 ? 0x7F : kind == 2 ? 0 : static_cast<uint8_t>(random.next());
    }
    const uint16_t scale = halves[random.below(16)];
    const uint16_t bias = halves[random.below(16)];
    std::memcpy(&line[dim], &scale, 2);
    std::memcpy(&line[dim + 2], &bias, 2);
    if (r < rows) {
      env.offchip.write((entry.ranges[0].base + r) * 64, line.data(), 64);
    } else {
      lines[r - rows] = line;
    }
  }
  env.load_lines(tier_line, lines);
  bench.commit(100, entry);
  const std::vector<uint32_t> table_rows_of(3, 2 * rows);
  const auto uses = uses_of({100, 100, 100}, {PoolMode::kSum, PoolMode::kMean, PoolMode::kWeightedSum});
  Bags bags = random_bags(env, bench.work, 16, table_rows_of, 12);
  for (uint32_t r = 0; r < 2 * rows; ++r) bags.push_back({{r}, {r}, {r}});
  env.submit(bench.job(0x8D00, uses, bags), false);
  JobOptions options;
  options.bf16_out = true;
  options.memory_mode = true;
  env.submit(bench.job(0x8D01, uses, random_bags(env, bench.work, 16, table_rows_of, 12), options), false);
  env.advance_producer();
  finish(env);
}

// FP32 rows whose elements round to BF16 output by ties, near ties,
// overflow to infinity, subnormals and NaNs; single-row bags keep the row
// value exact up to the output rounding
void test_feature_bf16_rounding(Env& env) {
  Bench bench(env);
  Random& random = env.random();
  const uint32_t dim = 16;
  const uint32_t rows = 24;
  const uint32_t specials[] = {0x7F7FFFFF, 0x7F7F8000, 0x7F7E8000, 0xFF7F8000, 0x00008000, 0x00018000, 0x80008000,
                               0x80018001, 0x7F800000, 0xFF800000, 0x7F800001, 0xFFC00001, 0x80000000, 0x00000000,
                               0x3F808000, 0x3F818000};
  const uint32_t lows[] = {0x8000, 0x7FFF, 0x8001, 0x0000, 0xFFFF};
  msm::MapEntry entry;
  entry.dim = dim;
  entry.count = 2;
  entry.ranges[0] = msm::Range{rows - 1, Tier::kOnChip, RowFormat::kFp32, 1, bench.work.alloc_tier_lines(rows)};
  entry.ranges[1] = msm::Range{2 * rows - 1, Tier::kOffChip, RowFormat::kFp32, 1, bench.work.alloc_offchip_lines(rows, 64)};
  std::vector<Line> lines(rows);
  for (uint32_t r = 0; r < 2 * rows; ++r) {
    Line line;
    for (uint32_t e = 0; e < dim; ++e) {
      const uint32_t high = ((random.below(2) << 15) | (random.range(100, 150) << 7) | random.below(128)) << 16;
      const uint32_t value = random.chance(0.3) ? specials[random.below(16)] : high | lows[random.below(5)];
      std::memcpy(&line[4 * e], &value, 4);
    }
    if (r < rows) {
      lines[r] = line;
    } else {
      env.offchip.write((entry.ranges[1].base + r - rows) * 64, line.data(), 64);
    }
  }
  env.load_lines(static_cast<uint32_t>(entry.ranges[0].base), lines);
  bench.commit(101, entry);
  Bags bags;
  for (uint32_t r = 0; r < 2 * rows; ++r) bags.push_back({{r}, {r, (r + 7) % (2 * rows)}});
  JobOptions options;
  options.bf16_out = true;
  bench.run(0x8E00, {TableUse{101}, TableUse{101, PoolMode::kMean}}, bags, options);
}

// weights of zero, negative zero, subnormals, huge values, infinities and
// NaNs in weighted-sum bags on both tiers
void test_feature_weight_values(Env& env) {
  Bench bench(env);
  Random& random = env.random();
  const msm::MapEntry bf16 = bench.place_mixed(102, 64, 4, 10);
  const msm::MapEntry fp32 = bench.place_mixed(103, 32, 4, 10, RowFormat::kFp32, true);
  const uint32_t specials[] = {0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF000000,
                               0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800123, 0x3F800000, 0xBF800000, 0x33800000};
  Bags bags = random_bags(env, bench.work, 24, {table_rows(bf16), table_rows(fp32)}, 10);
  msm::JobDesc job = bench.job(0x8F00, {TableUse{102, PoolMode::kWeightedSum}, TableUse{103, PoolMode::kWeightedSum}}, bags);
  uint32_t replaced = 0;
  for (uint32_t t = 0; t < 2; ++t) {
    const msm::TableDesc desc = read_table(env, job, t);
    const uint32_t first = env.host.memory.read32(desc.offsets);
    const uint32_t last = env.host.memory.read32(desc.offsets + 4ull * job.batch);
    for (uint32_t k = first; k < last; ++k) {
      if (!random.chance(0.4)) continue;
      env.host.memory.write32(desc.weights + 4ull * k, specials[random.below(14)]);
      ++replaced;
    }
  }
  std::printf("  %u special weights\n", replaced);
  env.submit(job);
  finish(env);
}

// a register write sent without the driver's random delays; returns the
// cycle of its response
uint64_t write_now(Env& env, uint32_t address, uint32_t data) {
  const uint8_t predicted = env.registers.write(address, data, 0xF);
  RegisterDriver::Access access;
  access.write = true;
  access.address = address;
  access.data = data;
  env.axil.start(&access, true);
  env.wait_until([&] { return access.done; }, 20000, "register write response");
  if (access.resp != predicted) env.error("write to 0x" + std::to_string(address) + " answered " + std::to_string(access.resp));
  return env.now();
}

// a W1C clear of IRQ_STATUS.job_done swept across the completion of a job
// with irq_en, one cycle further on each run, so that in one run the clear
// and the set meet in the same cycle; the bit may read 0 afterwards only
// when o_irq showed it set before the clear
void test_feature_irq_set_clear(Env& env) {
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 40;
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 40;
  env.traffic.stream_tready = 1.0;
  env.traffic.axil_ready = 1.0;
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(110, 64, 2, 8);
  env.write_checked(msm::reg::kIrqEnable, msm::reg::kIrqJobDone);
  Bags bags;
  for (uint32_t s = 0; s < 3; ++s) bags.push_back({bench.work.random_bag(4, table_rows(entry))});
  JobOptions options;
  options.irq = true;
  const msm::JobDesc job = bench.job(0x9000, {TableUse{110}}, bags, options);

  bool high = false;
  bool fell = false;
  uint64_t rose_at = 0;
  env.extra_outputs = [&](Vmsm_top& t) {
    if (env.in_reset) return;
    if (t.o_irq && !high) rose_at = env.now();
    if (!t.o_irq && high) fell = true;
    high = t.o_irq;
  };
  // runs the job with the clear sent this many cycles after the RING_PROD
  // response (none when negative); returns IRQ_STATUS.job_done afterwards
  auto run = [&](uint32_t tag, int64_t clear_at) {
    msm::JobDesc copy = job;
    copy.tag = tag;
    env.submit(copy, false);
    const uint32_t next = (env.registers.producer() + env.staged_jobs) & 0x7F;
    env.staged_jobs = 0;
    fell = false;
    rose_at = 0;
    const uint64_t start = write_now(env, msm::reg::kRingProd, next);
    if (clear_at >= 0) {
      env.run(static_cast<uint64_t>(clear_at));
      write_now(env, msm::reg::kIrqStatus, msm::reg::kIrqJobDone);
    }
    env.wait_jobs();
    env.run(4);
    const bool set = env.read(msm::reg::kIrqStatus) & msm::reg::kIrqJobDone;
    const int64_t rose = rose_at ? static_cast<int64_t>(rose_at - start) : -1;
    if (!set && !(rose >= 0 && fell)) {
      env.error("clear sent " + std::to_string(clear_at) + " cycles after RING_PROD: job_done reads 0 and o_irq never " +
                "showed it set");
    }
    write_now(env, msm::reg::kIrqStatus, msm::reg::kIrqJobDone);
    env.run(4);
    return std::pair<bool, int64_t>{set, rose};
  };

  const auto [calibrated, rose] = run(0x9000, -1);
  if (!calibrated || rose < 0) {
    env.error("test construction: job_done not seen without a clear");
    return;
  }
  uint32_t kept = 0;
  uint32_t cleared = 0;
  for (int64_t lag = rose - 12; lag <= rose + 2; ++lag) {
    const auto [set, seen] = run(0x9001 + static_cast<uint32_t>(lag - rose + 12), std::max<int64_t>(lag, 0));
    (set ? kept : cleared) += 1;
    if (seen >= 0 && seen != rose) env.error("test construction: the job took another time");
  }
  std::printf("  job_done seen %lld cycles after RING_PROD; %u runs kept the bit, %u cleared it\n",
              static_cast<long long>(rose), kept, cleared);
  if (!kept || !cleared) env.error("test construction: the clears do not span the completion");
  env.extra_outputs = nullptr;
  finish(env);
}

// MAP_CMD reads back the last command started: a refused commit, for a
// bad meta or a copy in use, leaves it unchanged; a read racing a command
// returns the old or the new command, and busy only while it runs
void test_feature_map_cmd(Env& env) {
  env.traffic.axil_ready = 1.0;
  Bench bench(env, 0);
  const msm::MapEntry entry = mixed_table(bench.work, 64, RowFormat::kBf16, 2, 4);
  bench.work.flush_tier();
  env.commit_map(1, 33, entry);
  env.read_checked(msm::reg::kMapCmd);
  msm::MapEntry bad = entry;
  bad.dim = 300;
  if (env.commit_map(0, 34, bad, false)) env.error("a commit with D 300 was accepted");
  env.read_checked(msm::reg::kMapCmd);
  env.read_checked(msm::reg::kMapMeta);
  env.write_checked(msm::reg::kMapCmd, 33 | (1u << 8));
  env.read_checked(msm::reg::kMapCmd);
  env.read_checked(msm::reg::kMapMeta);

  // a queued job names copy 1 while intake is closed
  Bags bags(2, std::vector<std::vector<uint32_t>>{{0, 3, 9}});
  JobOptions options;
  options.copy = 1;
  env.submit(bench.job(0x9100, {TableUse{33}}, bags, options));
  if (env.commit_map(1, 35, entry, false)) env.error("a commit to copy 1 in use was accepted");
  env.read_checked(msm::reg::kMapCmd);
  env.read_checked(msm::reg::kMapMeta);

  const uint32_t commands[] = {35, 34 | msm::reg::kMapCmdWrite, 33 | (1u << 8), 36 | msm::reg::kMapCmdWrite};
  env.write_checked(msm::reg::kMapMeta, msm::encode_map_meta(entry));
  for (uint32_t lag = 0; lag < 4; ++lag) {
    std::optional<uint32_t> old_value;
    env.registers.read(msm::reg::kMapCmd, old_value);
    const uint8_t write_resp = env.registers.write(msm::reg::kMapCmd, commands[lag], 0xF);
    std::optional<uint32_t> new_value;
    env.registers.read(msm::reg::kMapCmd, new_value);
    RegisterDriver::Access write;
    write.write = true;
    write.address = msm::reg::kMapCmd;
    write.data = commands[lag];
    RegisterDriver::Access read;
    read.address = msm::reg::kMapCmd;
    env.axil.start(&write, true);
    env.run(lag);
    env.axil.start(&read, true);
    env.wait_until([&] { return write.done && read.done; }, 20000, "MAP_CMD write and read");
    const uint32_t command = read.read_data & ~msm::reg::kMapCmdBusy;
    char text[160];
    if (write.resp != write_resp || read.resp != msm::reg::kOkay ||
        (command != *old_value && command != *new_value)) {
      std::snprintf(text, sizeof text, "MAP_CMD lag %u: responses %u and %u, read 0x%08x, old 0x%08x, new 0x%08x", lag,
                    write.resp, read.resp, read.read_data, *old_value, *new_value);
      env.error(text);
    }
    env.read_checked(msm::reg::kMapCmd);
  }
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);
}

const TestRegistration registration({
    {"feature_range_formats", test_feature_range_formats, 600000},
    {"feature_mean_lengths", test_feature_mean_lengths, 800000},
    {"feature_row_address_math", test_feature_row_address_math, 600000},
    {"feature_path_counters", test_feature_path_counters, 600000},
    {"feature_merge_rules", test_feature_merge_rules, 400000},
    {"feature_host_ids", test_feature_host_ids, 600000},
    {"feature_descriptor_fields", test_feature_descriptor_fields, 400000},
    {"feature_abort_priority", test_feature_abort_priority, 400000},
    {"feature_log_overflow", test_feature_log_overflow, 400000},
    {"feature_enable_intake", test_feature_enable_intake, 600000},
    {"feature_load_during_job", test_feature_load_during_job, 600000},
    {"feature_array_wrap", test_feature_array_wrap, 400000},
    {"feature_int8_dequant", test_feature_int8_dequant, 400000},
    {"feature_bf16_rounding", test_feature_bf16_rounding, 400000},
    {"feature_weight_values", test_feature_weight_values, 400000},
    {"feature_irq_set_clear", test_feature_irq_set_clear, 400000},
    {"feature_map_cmd", test_feature_map_cmd, 200000},
});

}  // namespace

}  // namespace tb
