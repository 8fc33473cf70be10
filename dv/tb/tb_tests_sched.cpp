#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;
using msm::Tier;

// one-line rows take a landing slot each, and the reduced build has 64
// slots, so it runs at a shorter latency to keep the bound below them
constexpr bool kWindowReduced = kLandingLines < 1024;
constexpr uint32_t kWindowLatency = kWindowReduced ? 16 : 64;
constexpr uint32_t kWindowMargin = kWindowReduced ? 8 : 48;
constexpr uint32_t kWindowTables = 8;
constexpr uint32_t kWindowBagRows = 4;
constexpr uint32_t kWindowBatch = 120;
constexpr uint32_t kWindowTableRows = 1u << 16;

// one job of one-line rows with exactly kWindowBagRows rows in every bag, so
// each table's next interval repeats and the walk's prediction is exact.
// Returns LAND_PEAK over a window in mid-job.
uint32_t window_peak(Env& env, Bench& bench, const std::vector<TableUse>& uses, uint32_t tag) {
  Bags bags(kWindowBatch);
  for (auto& sample : bags) {
    for (size_t t = 0; t < uses.size(); ++t) sample.push_back(bench.work.random_bag(kWindowBagRows, kWindowTableRows));
  }
  const uint64_t bursts = env.table0.bursts + env.table1.bursts;
  env.submit(bench.job(tag, uses, bags));
  env.wait_until([&] { return env.table0.bursts + env.table1.bursts > bursts; }, 200000, "first row read");

  // the latency estimate is a running average, so it is given time to settle
  env.run(1500);
  env.write_checked(msm::reg::kLandPeak, 0);
  env.run(3000);
  const uint32_t peak = env.read(msm::reg::kLandPeak);
  if (env.sink.pending() == 0) env.error("test construction: job " + std::to_string(tag) + " ended inside the window");
  env.wait_jobs();
  return peak;
}

// the issue window is min(P + SCHED_MARGIN, landing lines). P sums the lines
// of upcoming bags that start within the horizon, two lines per cycle over
// the read engine's latency estimate, so it exceeds the horizon by at most
// one bag. The estimate averages AR-to-RLAST times and cannot exceed the
// longest one the table memories saw. One more bag and one row of slack cover
// the bag being issued when the walk ran and a check made before issue.
// The same job in full-credit mode must exceed the bound, or the check of
// the default mode would hold whatever the prediction.
void test_sched_window(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = kWindowLatency;
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 20;
  env.traffic.stream_tready = 1.0;
  Bench bench(env);
  env.write_checked(msm::reg::kMergeWindow, 0);
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < kWindowTables; ++t) {
    RangePlan range;
    range.rows = kWindowTableRows;
    range.tier = Tier::kOffChip;
    range.format = RowFormat::kBf16;
    bench.place(t, 32, {range});
    uses.push_back(TableUse{t});
  }
  const uint32_t row_lines = msm::row_lines(RowFormat::kBf16, 32);
  const uint32_t bag_lines = kWindowBagRows * row_lines;
  auto bound = [&](uint32_t margin) {
    const uint64_t latency = std::max(env.table0.latency_max, env.table1.latency_max);
    return static_cast<uint32_t>(std::min<uint64_t>(2 * latency + 2 * bag_lines + row_lines + margin, kLandingLines));
  };

  env.write_checked(msm::reg::kSchedMargin, 0);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlFullCredit);
  const uint32_t open = window_peak(env, bench, uses, 0x700);
  std::printf("  full credit: LAND_PEAK %u, bound of the default mode %u\n", open, bound(0));
  if (open <= bound(0)) {
    env.error("test construction: LAND_PEAK " + std::to_string(open) + " in full-credit mode is within the bound " +
              std::to_string(bound(0)));
  }

  const uint32_t margins[] = {0, kWindowMargin};
  for (uint32_t k = 0; k < 2; ++k) {
    env.write_checked(msm::reg::kSchedMargin, margins[k]);
    env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
    const uint32_t peak = window_peak(env, bench, uses, 0x701 + k);
    const uint32_t limit = bound(margins[k]);
    std::printf("  SCHED_MARGIN %u: LAND_PEAK %u, bound %u\n", margins[k], peak, limit);
    if (peak > limit) {
      env.error("SCHED_MARGIN " + std::to_string(margins[k]) + ": LAND_PEAK " + std::to_string(peak) +
                " above the issue window bound " + std::to_string(limit));
    }
  }
  finish(env);
  check_landing_idle(env);
}

// Three tables appear in the first sample of a job, stay out of the off-chip
// stream for more than 65,536 rows and then return. Their gaps (65,537, 65,664
// and 65,790 rows between the last row and the returning one) fall at the
// start, middle and end of the 256 rows in which the history slot of the last
// row holds the row issued exactly 65,536 later, so a 16-bit sequence tag
// matches the stale pointer. Any annotation this leaves may change pacing
// only, so the results, their order and the idle state are checked as usual.
constexpr uint32_t kWrapProbes = 3;
constexpr uint32_t kWrapProbeRows = 4;
constexpr uint32_t kWrapTableRows = 4096;
constexpr uint64_t kWrapGaps[kWrapProbes] = {65537, 65664, 65790};

void test_sched_tag_wrap(Env& env) {
  env.traffic.table_latency_min = 40;
  env.traffic.table_latency_max = 160;
  env.traffic.stream_tready = 0.9;
  Bench bench(env);
  struct Layout {
    uint32_t dim;
    RowFormat format;
    msm::PoolMode mode;
  };
  const Layout layouts[] = {
      {32, RowFormat::kBf16, msm::PoolMode::kSum},  {48, RowFormat::kFp16, msm::PoolMode::kSum},
      {16, RowFormat::kFp32, msm::PoolMode::kMean}, {32, RowFormat::kBf16, msm::PoolMode::kSum},
      {32, RowFormat::kFp16, msm::PoolMode::kSum},  {64, RowFormat::kBf16, msm::PoolMode::kWeightedSum}};
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < 6; ++t) {
    RangePlan range;
    range.rows = kWrapTableRows;
    range.tier = Tier::kOffChip;
    range.format = layouts[t].format;
    bench.place(120 + t, layouts[t].dim, {range});
    uses.push_back(TableUse{120 + t, layouts[t].mode});
  }
  auto bag = [&](uint32_t length) { return bench.work.random_bag(length, kWrapTableRows); };
  auto rows_of = [](const std::vector<std::vector<uint32_t>>& sample) {
    uint64_t rows = 0;
    for (const auto& bag : sample) rows += bag.size();
    return rows;
  };

  // first sample: the probes at positions 0 to 2, then the three other tables
  Bags bags(1);
  for (uint32_t p = 0; p < kWrapProbes; ++p) bags[0].push_back(bag(kWrapProbeRows));
  for (uint32_t t = kWrapProbes; t < 6; ++t) bags[0].push_back(bag(env.random().range(150, 250)));
  uint64_t last[kWrapProbes];
  for (uint32_t p = 0; p < kWrapProbes; ++p) last[p] = (p + 1) * kWrapProbeRows - 1;

  // the gap, which ends where the first probe's return row comes out at its
  // own distance; the last table drops out of every fifth sample
  const uint64_t returning = last[0] + 1 + kWrapGaps[0];
  uint64_t issued = rows_of(bags[0]);
  while (issued < returning) {
    std::vector<std::vector<uint32_t>> sample(kWrapProbes);
    const uint64_t left = returning - issued;
    for (uint32_t t = kWrapProbes; t < 6; ++t) {
      const bool absent = t == 5 && bags.size() % 5 == 0;
      const uint32_t length = absent ? 0 : env.random().range(150, 250);
      sample.push_back(bag(static_cast<uint32_t>(std::min<uint64_t>(length, left - rows_of(sample)))));
    }
    issued += rows_of(sample);
    bags.push_back(sample);
  }

  // the return: probe bags sized so that each probe's first row lands at its gap
  const size_t return_sample = bags.size();
  std::vector<std::vector<uint32_t>> back;
  uint64_t position = issued;
  for (uint32_t p = 0; p < kWrapProbes; ++p) {
    const uint64_t next = p + 1 < kWrapProbes ? last[p + 1] + 1 + kWrapGaps[p + 1] : position + 16;
    back.push_back(bag(static_cast<uint32_t>(next - position)));
    position = next;
  }
  for (uint32_t t = kWrapProbes; t < 6; ++t) back.push_back(bag(env.random().range(150, 250)));
  bags.push_back(back);
  for (uint32_t s = 0; s < 6; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    for (uint32_t t = 0; t < 6; ++t) {
      sample.push_back(bag(t < kWrapProbes ? env.random().range(1, 8) : env.random().range(100, 200)));
    }
    bags.push_back(sample);
  }

  // the gaps as the block sees them: off-chip rows in sample and table-list order
  uint64_t sequence = 0;
  for (size_t s = 0; s <= return_sample; ++s) {
    for (uint32_t t = 0; t < 6; ++t) {
      const bool probe = t < kWrapProbes;
      if (probe && s > 0 && s < return_sample && !bags[s][t].empty()) env.error("test construction: probe in the gap");
      if (probe && s == return_sample && sequence - last[t] - 1 != kWrapGaps[t]) {
        env.error("test construction: probe " + std::to_string(t) + " returns after " +
                  std::to_string(sequence - last[t] - 1) + " rows");
      }
      sequence += bags[s][t].size();
    }
  }
  std::printf("  %zu samples, %llu off-chip rows before the probes return\n", bags.size(),
              static_cast<unsigned long long>(issued));

  env.submit(bench.job(0x7A0, uses, bags));
  // a short job after it, every table present from its first sample
  Bags after(4);
  for (auto& sample : after) {
    for (uint32_t t = 0; t < 6; ++t) sample.push_back(bag(env.random().range(1, 40)));
  }
  env.submit(bench.job(0x7A1, uses, after));
  finish(env);
  check_landing_idle(env);
}

TestRegistration registration({
    {"sched_window", test_sched_window, 1000000},
    {"sched_tag_wrap", test_sched_tag_wrap, 2500000},
});

}  // namespace

}  // namespace tb
