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

TestRegistration registration({
    {"sched_window", test_sched_window, 1000000},
});

}  // namespace

}  // namespace tb
