#include <cstdint>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;
using msm::Tier;

// every sample reads table 0 off-chip, table 2 first appears in sample 3 and
// table 1 drops out of sample 15, so the scheduler sees all four update cases
// and table 0 climbs to the highest degree
void test_cover_sched_cases(Env& env) {
  Bench bench(env);
  const uint32_t rows = 64;
  for (uint32_t table = 0; table < 3; ++table) bench.place(table, 128, {{rows, Tier::kOffChip}});
  Bags bags;
  for (uint32_t s = 0; s < 24; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    sample.push_back(bench.work.random_bag(env.random().range(3, 8), rows));
    sample.push_back(s == 15 ? std::vector<uint32_t>{} : bench.work.random_bag(env.random().range(2, 6), rows));
    sample.push_back(s < 3 ? std::vector<uint32_t>{} : bench.work.random_bag(env.random().range(2, 6), rows));
    bags.push_back(sample);
  }
  bench.run(0xC5, {TableUse{0}, TableUse{1}, TableUse{2}}, bags);
}

// full-credit issue against a slow memory: one-line rows run out of landing
// slots and reader entries, sixteen-line rows run out of landing lines
void test_cover_landing_credits(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 600;
  Bench bench(env, msm::reg::kCtrlEnable | msm::reg::kCtrlFullCredit);
  bench.place(5, 32, {{512, Tier::kOffChip}});
  bench.place(6, 256, {{128, Tier::kOffChip, RowFormat::kFp32}});
  Bags bags;
  for (uint32_t s = 0; s < 6; ++s) {
    std::vector<uint32_t> narrow;
    for (uint32_t i = 0; i < 120; ++i) narrow.push_back(s * 80 + i % 80);
    std::vector<uint32_t> wide;
    for (uint32_t i = 0; i < 24; ++i) wide.push_back((s * 24 + i) % 128);
    bags.push_back({narrow, wide});
  }
  bench.run(0xC6, {TableUse{5}, TableUse{6}}, bags);
}

// the stream held low from the start, so every bag slot fills with a closed
// bag before the first vector leaves
void test_cover_output_hold(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(7, 64, 4, 24);
  Bags bags;
  for (uint32_t s = 0; s < 48; ++s) {
    bags.push_back({bench.work.random_bag(env.random().range(0, 6), table_rows(entry)),
                    bench.work.random_bag(env.random().range(0, 6), table_rows(entry))});
  }
  env.sink.hold = true;
  env.submit(bench.job(0xC7, {TableUse{7}, TableUse{7}}, bags));
  env.run(6000);
  env.sink.hold = false;
  finish(env);
}

const TestRegistration registration({
    {"cover_sched_cases", test_cover_sched_cases, 600000},
    {"cover_landing_credits", test_cover_landing_credits, 800000},
    {"cover_output_hold", test_cover_output_hold, 600000},
});

}  // namespace

}  // namespace tb
