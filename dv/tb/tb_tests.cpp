#include "tb_tests.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <memory>
#include <stdexcept>

#include "msm_fp.h"
#include "tb_scenario.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

// registers

void test_registers(Env& env) {
  start(env, 0);
  for (uint32_t address : {msm::reg::kId, msm::reg::kCtrl, msm::reg::kRingProd, msm::reg::kMergeWindow,
                           msm::reg::kSchedMargin, msm::reg::kMapMeta, msm::reg::kIrqEnable}) {
    env.read_checked(address);
  }
  auto expect_read = [&](uint32_t address, uint32_t value, uint8_t resp) {
    uint8_t seen_resp = 0;
    const uint32_t seen = env.read(address, &seen_resp);
    if (seen != value || seen_resp != resp) {
      char text[160];
      std::snprintf(text, sizeof text, "read 0x%04x: 0x%08x resp %u, expected 0x%08x resp %u", address, seen,
                    seen_resp, value, resp);
      env.error(text);
    }
  };
  expect_read(msm::reg::kStatus, msm::reg::kStatusIdle, 0);
  expect_read(msm::reg::kRingCons, 0, 0);
  expect_read(msm::reg::kIrqStatus, 0, 0);
  expect_read(msm::reg::kErrlogCount, 0, 0);
  expect_read(msm::reg::kErrlogOverflow, 0, 0);
  expect_read(msm::reg::kErrlogHead0, 0, 0);
  expect_read(msm::reg::kErrlogHead1, 0, 0);
  expect_read(msm::reg::kErrlogPop, 0, msm::reg::kSlvErr);
  expect_read(msm::reg::kErrlogPop + 3, 0, msm::reg::kSlvErr);
  expect_read(msm::reg::kEccAddr, 0, 0);
  for (uint32_t address = msm::reg::kOnBusy; address <= msm::reg::kErrors; address += 4) expect_read(address, 0, 0);
  for (uint32_t address = msm::reg::kRowsUpdated; address <= msm::reg::kTbl1Writes; address += 4) {
    expect_read(address, 0, 0);
  }
  // no row has been issued, so no landing line has been in use
  expect_read(msm::reg::kLandOcc, 0, 0);
  expect_read(msm::reg::kLandPeak, 0, 0);
  const uint32_t cycles = env.read(msm::reg::kCycles);
  if (cycles == 0) env.error("CYCLES does not count");

  // unmapped addresses are refused with every strobe pattern; the backward
  // counters end at 0x0494
  for (uint32_t address : {0x001Cu, 0x0028u, 0x00FCu, 0x01C0u, 0x0300u, 0x0408u, 0x040Cu, 0x0428u, 0x043Cu,
                           0x0498u, 0x049Cu, 0x0800u, 0x0FFCu, 0x2000u, 0xFFFCu}) {
    expect_read(address, 0, msm::reg::kSlvErr);
    env.write_checked(address, 0xFFFFFFFF);
    env.write_checked(address, 0xFFFFFFFF, static_cast<uint8_t>(env.random().below(15)));
  }

  // read-only registers refuse writes and keep their value
  std::vector<uint32_t> read_only{msm::reg::kId,           msm::reg::kStatus,          msm::reg::kRingCons,
                                  msm::reg::kErrlogCount,  msm::reg::kErrlogOverflow, msm::reg::kErrlogHead0,
                                  msm::reg::kErrlogHead1,  msm::reg::kEccAddr,        msm::reg::kJobStatus,
                                  msm::reg::kJobStatus + 4 * 37, msm::reg::kJobStatus + 4 * 63};
  for (uint32_t address = msm::reg::kCycles; address <= msm::reg::kErrors; address += 4) read_only.push_back(address);
  for (uint32_t address = msm::reg::kRowsUpdated; address <= msm::reg::kTbl1Writes; address += 4) {
    read_only.push_back(address);
  }
  read_only.push_back(msm::reg::kLandOcc);
  for (uint32_t address : read_only) env.write_checked(address, 0x5A5A5A5A);
  env.write_checked(msm::reg::kId + 2, 0);
  env.read_checked(msm::reg::kId);
  expect_read(msm::reg::kStatus, msm::reg::kStatusIdle, 0);
  expect_read(msm::reg::kRingCons, 0, 0);
  expect_read(msm::reg::kErrlogCount, 0, 0);
  expect_read(msm::reg::kErrlogHead0, 0, 0);
  expect_read(msm::reg::kEccAddr, 0, 0);
  for (uint32_t address = msm::reg::kOnBusy; address <= msm::reg::kErrors; address += 4) expect_read(address, 0, 0);
  for (uint32_t address = msm::reg::kRowsUpdated; address <= msm::reg::kTbl1Writes; address += 4) {
    expect_read(address, 0, 0);
  }
  expect_read(msm::reg::kLandOcc, 0, 0);
  // a LAND_PEAK write takes the lines in use, none here, whatever the data
  env.write_checked(msm::reg::kLandPeak, 0x7FF);
  expect_read(msm::reg::kLandPeak, 0, 0);

  // a write with any strobe low is refused: every partial pattern on every
  // kind of writable register, and on the write-only and W1C registers
  for (uint8_t strobe = 0; strobe < 0xF; ++strobe) {
    env.write_checked(msm::reg::kCtrl, 0xFFFFFFFF, strobe);
    env.write_checked(msm::reg::kMergeWindow, 0x12345678, strobe);
    env.write_checked(msm::reg::kSchedMargin, 0x12345678, strobe);
    env.write_checked(msm::reg::kMapMeta, 0xFFFFFFFF, strobe);
    env.write_checked(msm::reg::kIrqEnable, 0xFFFFFFFF, strobe);
    env.write_checked(msm::reg::kRingProd, 1, strobe);
    env.write_checked(msm::reg::kMapStage + 4 * strobe, 0xA5A5A5A5, strobe);
    env.write_checked(msm::reg::kRing + 64 * 11 + 4 * strobe, 0xA5A5A5A5, strobe);
    env.write_checked(msm::reg::kIrqStatus, 3, strobe);
    env.write_checked(msm::reg::kErrlogPop, 1, strobe);
    env.write_checked(msm::reg::kLandPeak, 0x7FF, strobe);
  }
  for (uint32_t address : {msm::reg::kCtrl, msm::reg::kMergeWindow, msm::reg::kSchedMargin, msm::reg::kMapMeta,
                           msm::reg::kIrqEnable, msm::reg::kRingProd}) {
    env.read_checked(address);
  }
  // full writes then partial ones: the value of the full write stays
  env.write_checked(msm::reg::kMergeWindow, 0x155);
  env.write_checked(msm::reg::kSchedMargin, 0x2AA);
  env.write_checked(msm::reg::kMergeWindow, 0xFFFFFFFF, 0x1);
  env.write_checked(msm::reg::kSchedMargin, 0xFFFFFFFF, 0x2);
  env.read_checked(msm::reg::kMergeWindow);
  env.read_checked(msm::reg::kSchedMargin);
  for (unsigned w = 0; w < 16; ++w) env.write_checked(msm::reg::kMapStage + 4 * w, 0x0F0F0000u + w);
  for (unsigned w = 0; w < 16; ++w) env.write_checked(msm::reg::kMapStage + 4 * w, 0xFFFFFFFF, 0x3);
  for (unsigned w = 0; w < 16; ++w) env.read_checked(msm::reg::kMapStage + 4 * w);
  env.write_checked(msm::reg::kMergeWindow, 0xFFFFFFFF);
  env.read_checked(msm::reg::kMergeWindow);
  env.write_checked(msm::reg::kMapMeta, 0xFFFFFFFF);
  env.read_checked(msm::reg::kMapMeta);
  env.write_checked(msm::reg::kIrqEnable, 0xFFFFFFFF);
  env.read_checked(msm::reg::kIrqEnable);
  env.write_checked(msm::reg::kIrqEnable, 0);
  env.write_checked(msm::reg::kIrqStatus, 3);
  expect_read(msm::reg::kIrqStatus, 0, 0);
  env.write_checked(msm::reg::kErrlogPop, 1);
  expect_read(msm::reg::kErrlogCount, 0, 0);
  expect_read(msm::reg::kErrlogOverflow, 0, 0);

  // address bits 1:0 are ignored
  expect_read(msm::reg::kId + 1, msm::reg::kIdValue, 0);
  expect_read(msm::reg::kId + 3, msm::reg::kIdValue, 0);
  env.write_checked(msm::reg::kIrqEnable + 2, 1);
  env.read_checked(msm::reg::kIrqEnable);
  env.write_checked(msm::reg::kIrqEnable, 0);

  // staging, commit and read-back
  Workload work(env);
  msm::MapEntry entry = mixed_table(work, 200, RowFormat::kBf16, 16, 3);
  entry.ranges[5].base = 0x3FFFFFFFFC0ull;
  env.commit_map(1, 77, entry);
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) env.write_checked(msm::reg::kMapStage + 4 * w, 0xDEAD0000 + w);
  env.write_checked(msm::reg::kMapCmd, 77 | (1u << 8));
  env.read_checked(msm::reg::kMapMeta);
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) env.read_checked(msm::reg::kMapStage + 4 * w);
  // never committed: meta reads 0
  env.write_checked(msm::reg::kMapCmd, 77);
  env.read_checked(msm::reg::kMapMeta);
  // commits with D above 256 or count above 16 are refused
  msm::MapEntry bad = entry;
  bad.dim = 257;
  env.commit_map(0, 3, bad, false);
  bad.dim = 64;
  bad.count = 17;
  env.commit_map(0, 3, bad, false);
  env.write_checked(msm::reg::kMapCmd, 3);
  env.read_checked(msm::reg::kMapMeta);
  // a command write with a strobe low is refused and starts nothing: no
  // read-back into the staging registers and no commit
  env.write_checked(msm::reg::kMapMeta, 0);
  env.write_checked(msm::reg::kMapCmd, 77 | (1u << 8), 0);
  env.write_checked(msm::reg::kMapCmd, 77 | (1u << 8), 0x7);
  env.read_checked(msm::reg::kMapMeta);
  env.read_checked(msm::reg::kMapCmd);
  env.write_checked(msm::reg::kMapMeta, msm::encode_map_meta(entry));
  env.write_checked(msm::reg::kMapCmd, 78 | (1u << 8) | msm::reg::kMapCmdWrite, 0xD);
  env.write_checked(msm::reg::kMapCmd, 78 | (1u << 8));
  env.read_checked(msm::reg::kMapMeta);
  // job ring words read back as written
  for (unsigned w = 0; w < 16; ++w) env.write_checked(msm::reg::kRing + 64 * 9 + 4 * w, 0x01010101u * w);
  for (unsigned w = 0; w < 16; ++w) env.read_checked(msm::reg::kRing + 64 * 9 + 4 * w);
}

// STATUS reads idle from reset on, with nothing queued
void test_status_after_reset(Env& env) {
  start(env, 0);
  for (uint64_t wait : {0, 10, 100, 1000, 5000}) {
    env.run(wait);
    const uint32_t status = env.read(msm::reg::kStatus);
    if (status != msm::reg::kStatusIdle) {
      env.error("STATUS " + std::to_string(status) + " at cycle " + std::to_string(env.since_reset()) +
                " after reset, expected 1");
    }
  }
}

void test_ring_ownership(Env& env) {
  start(env, 0);
  Workload work(env);
  Scenario scenario;
  scenario.batch = 2;
  scenario.copy = 1;
  const msm::JobDesc job = scenario_job(env, work, scenario);
  env.submit(job);
  // the engine owns entry 0 while it is disabled
  env.write_checked(msm::reg::kRing + 4 * 3, 0x12345678);
  env.read_checked(msm::reg::kRing + 4 * 3);
  env.write_checked(msm::reg::kRing + 64 + 4 * 3, 0x12345678);
  env.write_checked(msm::reg::kRingProd, 0);
  env.write_checked(msm::reg::kRingProd, 66);
  env.read_checked(msm::reg::kRingProd);
  // copy 1 is in use, copy 0 is free
  msm::MapEntry entry = mixed_table(work, 64, RowFormat::kBf16, 2, 8);
  work.flush_tier();
  env.commit_map(1, 200, entry, false);
  env.write_checked(msm::reg::kMapCmd, 200 | (1u << 8));
  env.read_checked(msm::reg::kMapMeta);
  env.commit_map(0, 200, entry);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);
  // after completion the entry and the copy are free again
  env.write_checked(msm::reg::kRing + 4 * 3, 0x12345678);
  env.commit_map(1, 200, entry);
}

void test_bf16_single_table(Env& env) {
  Scenario scenario;
  scenario.batch = 16;
  run_scenario(env, scenario);
}

void test_bf16_26_tables(Env& env) {
  Scenario scenario;
  scenario.tables = 26;
  scenario.batch = 4;
  scenario.min_length = 1;
  scenario.max_length = 64;
  scenario.dims = {128, 64, 256, 100, 32, 1, 17, 200};
  scenario.ranges = 6;
  scenario.rows_per_range = 10;
  run_scenario(env, scenario);
}

void test_many_ranges(Env& env) {
  Bench bench(env);
  std::vector<RangePlan> plan;
  for (uint32_t r = 0; r < 16; ++r) {
    RangePlan range;
    range.rows = env.random().range(1, 5);
    range.tier = r % 3 == 1 ? Tier::kOnChip : Tier::kOffChip;
    plan.push_back(range);
  }
  const msm::MapEntry entry = bench.place(90, 128, plan);
  Bags bags;
  for (uint32_t s = 0; s < 24; ++s) bags.push_back({bench.work.random_bag(env.random().range(0, 20), table_rows(entry))});
  bench.run(0x90, {TableUse{90}}, bags);
}

void test_bag_lengths(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(9, 128, 8, 40);
  const uint32_t lengths[] = {0, 1, 2, 3, 4, 5, 7, 8, 9, 63, 64, 65, 255, 256, 511, 1023, 1024, 0, 1};
  Bags bags;
  for (uint32_t length : lengths) bags.push_back({bench.work.random_bag(length, table_rows(entry))});
  bench.run(0xB00, {TableUse{9}}, bags);
}

void test_one_tier_bags(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(4, 128, 4, 32);
  const auto on = rows_on(entry, Tier::kOnChip);
  const auto off = rows_on(entry, Tier::kOffChip);
  Bags bags;
  for (uint32_t s = 0; s < 24; ++s) {
    const uint32_t length = env.random().range(0, 30);
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < length; ++i) {
      const auto& pool = (s % 3 == 0) ? on : (s % 3 == 1) ? off : (i % 2 ? on : off);
      bag.push_back(pool[env.random().below(static_cast<uint32_t>(pool.size()))]);
    }
    bags.push_back({bag});
  }
  bench.run(0x77, {TableUse{4}}, bags);
}

void test_duplicate_rows(Env& env) {
  Bench bench(env);
  bench.place(12, 128, {{6, Tier::kOffChip}, {4, Tier::kOnChip}});
  Bags bags;
  for (uint32_t s = 0; s < 40; ++s) {
    std::vector<uint32_t> bag;
    const uint32_t length = env.random().range(1, 24);
    for (uint32_t i = 0; i < length; ++i) bag.push_back(env.random().below(3) == 0 ? 2 : env.random().below(10));
    bags.push_back({bag, {1, 1, 1, 7, 7}});
  }
  bench.run(0xD0, {TableUse{12}, TableUse{12}}, bags);
  std::printf("  merges %u of %llu off-chip rows\n", env.read(msm::reg::kMerges),
              static_cast<unsigned long long>(env.expected_rows_off));
}

void test_back_to_back(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 3;
  scenario.batch = 6;
  scenario.tag = 0x100;
  const msm::JobDesc first = scenario_job(env, work, scenario);
  scenario.tag = 0x101;
  scenario.first_table = 50;
  const msm::JobDesc second = scenario_job(env, work, scenario);
  env.submit(first, false);
  env.submit(second, false);
  env.write_checked(msm::reg::kRingProd, 2);
  finish(env);
}

// two queued jobs naming different copies; copy 1 leaves the first job's
// tables unconfigured, so a lookup in the wrong copy shows up as poison
void test_copy_per_job(Env& env) {
  Bench bench(env);
  bench.place_mixed(1, 128, 2, 20);
  bench.place_mixed(2, 64, 2, 20, RowFormat::kBf16, false, 1);
  Bags first_bags;
  Bags second_bags;
  for (uint32_t s = 0; s < 12; ++s) {
    first_bags.push_back({bench.work.random_bag(env.random().range(1, 12), 40)});
    second_bags.push_back({bench.work.random_bag(env.random().range(1, 12), 40)});
  }
  env.submit(bench.job(0xC0, {TableUse{1}}, first_bags), false);
  JobOptions options;
  options.copy = 1;
  env.submit(bench.job(0xC1, {TableUse{2}}, second_bags, options), false);
  env.advance_producer();
  finish(env);
}

void test_stream_backpressure(Env& env) {
  env.traffic.stream_tready = 0.15;
  Scenario scenario;
  scenario.tables = 4;
  scenario.batch = 8;
  start(env);
  Workload work(env);
  env.submit(scenario_job(env, work, scenario));
  // long stalls with tready low
  for (int i = 0; i < 10; ++i) {
    env.sink.hold = true;
    env.run(300 + env.random().below(500));
    env.sink.hold = false;
    env.run(200);
  }
  finish(env);
  const uint32_t stalls = env.read(msm::reg::kOutStall);
  if (stalls == 0) env.error("OUT_STALL did not count the stalls");
}

void test_random_latency(Env& env) {
  env.traffic.table_latency_min = 1;
  env.traffic.table_latency_max = 700;
  env.traffic.table_rgap = 0.4;
  env.traffic.table_arready = 0.5;
  env.traffic.host_latency_max = 300;
  env.traffic.host_rgap = 0.4;
  Scenario scenario;
  scenario.tables = 5;
  scenario.batch = 8;
  scenario.ranges = 2;
  scenario.rows_per_range = 200;
  run_scenario(env, scenario);
}

void test_row_errors(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(20, 128, {{40, Tier::kOffChip}, {10, Tier::kOnChip}});
  const uint64_t base = entry.ranges[0].base;
  const uint32_t stride = entry.ranges[0].stride;
  env.offchip_errors.set((base + 5 * stride + 3) * 64, msm::reg::kSlvErr);   // last line of row 5
  env.offchip_errors.set((base + 9 * stride + 0) * 64, msm::reg::kDecErr);   // first line of row 9
  env.offchip_errors.set((base + 13 * stride + 2) * 64, msm::reg::kSlvErr);  // middle of row 13
  Bags bags;
  bags.push_back({{1, 5, 2, 3, 41, 4}});  // row 5 mid-bag
  bags.push_back({{5}});
  bags.push_back({{0, 1, 2}});
  bags.push_back({{9, 9, 13, 42}});
  bags.push_back({{14, 15, 43}});
  bags.push_back({{5, 6, 7, 8, 10, 11, 12, 41}});
  for (int s = 0; s < 10; ++s) bags.push_back({bench.work.random_bag(12, 50)});
  bench.run(0xE1, {TableUse{20}}, bags);
}

void test_tlist_error(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 3;
  scenario.batch = 3;
  scenario.tag = 0x21;
  const msm::JobDesc bad = scenario_job(env, work, scenario);
  env.host.read_errors.set(bad.table_list + 64, msm::reg::kSlvErr);
  env.submit(bad);
  scenario.tag = 0x22;
  env.submit(scenario_job(env, work, scenario, false));
  finish(env);
}

void test_unconfigured_table(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 2;
  scenario.batch = 3;
  scenario.tag = 0x31;
  msm::JobDesc good = scenario_job(env, work, scenario);
  // the same tables plus one configured only in copy 1
  const msm::MapEntry entry = mixed_table(work, 32, RowFormat::kBf16, 2, 4);
  work.flush_tier();
  env.commit_map(1, 99, entry);
  Bags bags(2, std::vector<std::vector<uint32_t>>{{0, 1}, {2}, {3}});
  JobOptions options;
  options.tag = 0x32;
  env.submit(work.build_job(options, {TableUse{0}, TableUse{99}, TableUse{7}}, bags));
  env.submit(good);
  finish(env);
}

void test_batch_zero(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tag = 0x40;
  msm::JobDesc job = scenario_job(env, work, scenario);
  job.batch = 0;
  env.submit(job);
  // a table that is not configured does not matter with B = 0
  job.tables = 1;
  job.table_list = work.alloc_host(64);
  msm::TableDesc desc;
  desc.table = 250;
  write_table(env, job, 0, desc);
  job.tag = 0x41;
  env.submit(job);
  finish(env);
}

void test_tables_zero(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tag = 0x50;
  msm::JobDesc job = scenario_job(env, work, scenario);
  msm::JobDesc zero = job;
  zero.tables = 0;
  zero.tag = 0x51;
  env.submit(zero);
  msm::JobDesc too_many = job;
  too_many.tables = 257;
  too_many.tag = 0x52;
  env.submit(too_many);
  env.submit(job);
  finish(env);
}

void test_reserved_pool(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 2;
  scenario.tag = 0x60;
  msm::JobDesc good = scenario_job(env, work, scenario);
  Bags bags(2, std::vector<std::vector<uint32_t>>{{0}, {1}});
  TableUse reserved{7};
  reserved.mode_raw = 3;
  JobOptions options;
  options.tag = 0x61;
  env.submit(work.build_job(options, {TableUse{0}, reserved}, bags));
  env.submit(good);
  finish(env);
}

void test_csr_errors(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(30, 64, 2, 50);
  Bags bags;
  for (int s = 0; s < 40; ++s) bags.push_back({bench.work.random_bag(env.random().range(0, 30), 100)});
  bags[33] = {bench.work.random_bag(40, 100)};
  msm::JobDesc job = bench.job(0x70, {TableUse{30}}, bags);
  const msm::TableDesc desc = read_table(env, job);
  // an offsets line in the middle and an indices line near the end
  env.host.read_errors.set((desc.offsets & ~3ull) + 4 * 20, msm::reg::kSlvErr);
  const uint32_t late = env.host.memory.read32((desc.offsets & ~3ull) + 4 * 33);
  env.host.read_errors.set((desc.indices & ~3ull) + 4ull * late, msm::reg::kDecErr);
  // bag 33 spans three index lines: its rows outside the failed line are
  // still fetched, one of them an address error and one a failing row read
  const uint64_t tail = (desc.indices & ~3ull) + 4ull * (late + 39);
  env.host.memory.write32(tail, 100 + env.random().below(50));
  for (uint32_t k = late + 20; k < late + 39; ++k) {
    const msm::RowLookup row = env.model.lookup(entry, env.host.memory.read32((desc.indices & ~3ull) + 4ull * k));
    if (!row.address_error && row.tier == Tier::kOffChip) {
      env.offchip_errors.set(row.line * 64, msm::reg::kSlvErr);
      break;
    }
  }
  env.submit(job);
  finish(env);
}

void test_bag_bad(Env& env) {
  Bench bench(env);
  bench.place_mixed(31, 64, 2, 50);
  Bags bags;
  for (int s = 0; s < 8; ++s) bags.push_back({bench.work.random_bag(10, 100)});
  bags.push_back({bench.work.random_bag(1025, 100)});
  msm::JobDesc job = bench.job(0x71, {TableUse{31}}, bags);
  const msm::TableDesc desc = read_table(env, job);
  // offsets[3] above offsets[4]: bag 3 is bad and bag 2 grows by three indices
  const uint64_t offsets = desc.offsets & ~3ull;
  env.host.memory.write32(offsets + 12, env.host.memory.read32(offsets + 16) + 3);
  env.submit(job);
  finish(env);
}

void test_address_errors(Env& env) {
  start(env);
  Workload work(env);
  std::vector<RangePlan> plan{{20, Tier::kOffChip}, {10, Tier::kOnChip}, {8, Tier::kOffChip}};
  msm::MapEntry entry = work.place(128, plan);
  // range 2 starts two lines before a page end, so its first row (30) crosses
  entry.ranges[2].base = work.alloc_offchip_lines(128, 64) + 62;
  entry.ranges[2].stride = 4;
  for (uint32_t row = 0; row < 8; ++row) {
    std::vector<uint8_t> bytes(4 * 64);
    work.fill_row(RowFormat::kBf16, 128, bytes.data(), 4);
    env.offchip.write((entry.ranges[2].base + 4 * row) * 64, bytes.data(), bytes.size());
  }
  env.commit_map(0, 40, entry);
  // on-chip range that ends past the tier
  msm::MapEntry tail;
  tail.dim = 128;
  tail.count = 1;
  tail.ranges[0] = msm::Range{9, Tier::kOnChip, RowFormat::kBf16, 4, env.tier_lines - 16};
  std::vector<Line> lines(16);
  for (auto& line : lines) {
    for (auto& byte : line) byte = static_cast<uint8_t>(env.random().next() & 0x3F);
  }
  env.load_lines(env.tier_lines - 16, lines);
  env.commit_map(0, 41, tail);
  work.flush_tier();
  Bags bags;
  bags.push_back({{0, 38, 1}, {0, 1}});
  bags.push_back({{30, 31, 2}, {3, 4}});
  bags.push_back({{21, 22}, {2, 3, 5}});
  bags.push_back({{32, 33, 34, 35, 36, 37}, {9}});
  bags.push_back({{0xFFFFFFFFu}, {}});
  JobOptions options;
  options.tag = 0x72;
  env.submit(work.build_job(options, {TableUse{40}, TableUse{41}}, bags));
  finish(env);
}

// jobs alternate copies while the previous job drains; bags drop out of the
// off-chip stream (empty or all on-chip) so the table order changes
void test_map_swap(Env& env) {
  start(env);
  env.traffic.stream_tready = 0.3;
  Workload work(env);
  const uint32_t numbers[] = {3, 8, 13, 21};
  std::array<std::vector<msm::MapEntry>, 2> copies;
  for (unsigned copy = 0; copy < 2; ++copy) {
    for (uint32_t t = 0; t < 4; ++t) {
      copies[copy].push_back(mixed_table(work, 64 + 32 * t, RowFormat::kBf16, 4, 16, (copy + t) % 2));
      env.commit_map(copy, numbers[t], copies[copy].back());
    }
  }
  work.flush_tier();
  auto job_for = [&](unsigned copy, uint32_t tag) {
    Bags bags;
    for (uint32_t s = 0; s < 10; ++s) {
      std::vector<std::vector<uint32_t>> sample;
      for (uint32_t t = 0; t < 4; ++t) {
        const auto on = rows_on(copies[copy][t], Tier::kOnChip);
        const uint32_t kind = env.random().below(4);
        std::vector<uint32_t> bag;
        if (kind == 1) {
          for (int i = 0; i < 5; ++i) bag.push_back(on[env.random().below(static_cast<uint32_t>(on.size()))]);
        } else if (kind != 0) {
          bag = work.random_bag(env.random().range(1, 20), 64);
        }
        sample.push_back(bag);
      }
      bags.push_back(sample);
    }
    JobOptions options;
    options.tag = tag;
    options.copy = copy;
    return work.build_job(options, {TableUse{3}, TableUse{8}, TableUse{13}, TableUse{21}}, bags);
  };
  env.submit(job_for(0, 0x400));
  env.run(200);
  env.submit(job_for(1, 0x401));
  // copy 0 is still named by a draining job: refused when certain
  env.poll_consumer();
  if (env.registers.copy_in_use(0)) {
    env.sink.hold = true;
    env.run(50);
    env.poll_consumer();
    if (env.registers.copy_in_use(0)) {
      env.commit_map(0, 3, copies[1][0], false);
      env.write_checked(msm::reg::kMapCmd, 3);
      env.read_checked(msm::reg::kMapMeta);
      for (unsigned w = 0; w < msm::reg::kStageWords; ++w) env.read_checked(msm::reg::kMapStage + 4 * w);
    }
    env.sink.hold = false;
  }
  env.wait_until([&] {
    env.poll_consumer();
    return !env.registers.copy_in_use(0);
  }, 2000000, "copy 0 to drain");
  // rewrite copy 0 with a new placement of the same tables while copy 1 drains
  for (uint32_t t = 0; t < 4; ++t) {
    copies[0][t] = mixed_table(work, 64 + 32 * t, RowFormat::kBf16, 3, 20, t % 2 == 0);
    env.commit_map(0, numbers[t], copies[0][t]);
  }
  work.flush_tier();
  env.submit(job_for(0, 0x402));
  env.submit(job_for(1, 0x403));
  env.submit(job_for(0, 0x404));
  finish(env);
}

void first_cycle_accesses(Env& env) {
  // register, load write and load read presented in the first cycle after reset
  RegisterDriver::Access access;
  access.address = msm::reg::kId;
  env.axil.start(&access, true);
  LoadDriver::Burst write;
  write.write = true;
  write.id = 3;
  write.address = 64 * 100;
  write.beats = 2;
  write.data.resize(2);
  for (auto& line : write.data) {
    for (auto& byte : line) byte = static_cast<uint8_t>(env.random().next());
  }
  write.strobes.assign(2, ~0ull);
  // the read takes a loaded line without injected errors, because a line
  // never written holds unknown words whose ECC outcome nothing predicts
  auto clean = [&](uint32_t line) {
    return line != 100 && line != 101 && env.tier.written(line) && !env.tier.correctable(line) &&
           !env.tier.uncorrectable(line);
  };
  uint32_t read_line = 200;
  for (uint32_t line = 0; !clean(read_line) && line < env.tier.lines(); ++line) read_line = line;
  if (!clean(read_line)) {
    env.error("test construction: no loaded tier line for the first-cycle read");
    return;
  }
  LoadDriver::Burst read;
  read.id = 4;
  read.address = 64 * read_line;
  read.beats = 1;
  env.load.start(&write);
  env.load.start(&read);
  env.wait_until([&] { return access.done && write.done && read.done; }, 5000, "first-cycle accesses");
  if (access.read_data != msm::reg::kIdValue || access.resp) env.error("register read in the first cycle failed");
  if (write.resp) env.error("load write in the first cycle failed");
  env.check_load_read(read);
  env.tier.write_line(100, write.data[0].data(), ~0ull);
  env.tier.write_line(101, write.data[1].data(), ~0ull);
  std::vector<Line> back;
  env.load_read(64 * 100, 2, back);
  if (back.size() != 2 || back[0] != write.data[0] || back[1] != write.data[1]) {
    env.error("load data written in the first cycle did not read back");
  }
}

void test_reset_mid_traffic(Env& env) {
  Scenario scenario;
  scenario.tables = 6;
  scenario.batch = 16;
  start(env);
  Workload work(env);
  env.submit(scenario_job(env, work, scenario));
  env.run(3000);
  env.host.read_errors.clear();
  env.reset_all();
  first_cycle_accesses(env);
  // maps were cleared by the reset
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  scenario.tag = 2;
  env.submit(scenario_job(env, work, scenario));
  finish(env);
}

void test_stop_idle_reset(Env& env) {
  Scenario scenario;
  scenario.tables = 4;
  scenario.batch = 6;
  start(env);
  Workload work(env);
  env.submit(scenario_job(env, work, scenario));
  for (uint32_t j = 2; j <= 8; ++j) {
    scenario.tag = j;
    env.submit(scenario_job(env, work, scenario, false));
  }
  env.run(300);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  env.wait_until([&] { return (env.read(msm::reg::kStatus) & 3) == 3; }, 2000000, "STATUS.halted");
  env.poll_consumer();
  const size_t done = env.jobs_done;
  env.run(500);
  env.poll_consumer();
  if (env.jobs_done != done) env.error("a job completed after STATUS.halted");
  std::printf("  %zu of %zu jobs completed before the reset\n", env.jobs_done, env.jobs.size());
  if (env.jobs_done == env.jobs.size()) env.error("test construction: no job was left queued at the stop");
  // a job not completed was never taken: its table list may have been read
  // and discarded, but nothing else
  for (size_t j = env.jobs_done; j < env.jobs.size(); ++j) check_not_taken(env, *env.jobs[j]);
  env.reset_block_alone();
  first_cycle_accesses(env);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  scenario.tag = 9;
  env.submit(scenario_job(env, work, scenario));
  finish(env);
}

void test_memory_mode(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 3;
  scenario.batch = 30;
  scenario.memory_mode = true;
  scenario.ranges = 2;
  scenario.rows_per_range = 30;
  scenario.dims = {128, 48, 256};
  msm::JobDesc job = scenario_job(env, work, scenario);
  // errors on many off-chip rows: more than 32 poisoned bags
  for (uint32_t t = 0; t < 3; ++t) {
    const msm::MapEntry& entry = env.model.map(0, (t * 7) % 256);
    for (uint32_t r = 0; r < entry.count; ++r) {
      if (entry.ranges[r].tier != Tier::kOffChip) continue;
      for (uint32_t row = 0; row < 30; row += 4) {
        env.offchip_errors.set((entry.ranges[r].base + uint64_t{row} * entry.ranges[r].stride) * 64, msm::reg::kSlvErr);
      }
    }
  }
  env.submit(job);
  scenario.tag = 2;
  scenario.bf16_out = true;
  env.submit(scenario_job(env, work, scenario, false));
  finish(env);
  uint32_t poisoned = 0;
  for (const auto& record : env.jobs) poisoned += record->result.stats.poisoned_bags;
  std::printf("  %u poisoned bags\n", poisoned);
  if (poisoned <= 32) env.error("test construction: error log not filled");
}

void test_output_write_error(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 2;
  scenario.batch = 10;
  scenario.memory_mode = true;
  msm::JobDesc job = scenario_job(env, work, scenario);
  env.host.write_errors.set(job.out_addr + 64 * 5, msm::reg::kSlvErr);
  env.submit(job);
  scenario.tag = 2;
  env.submit(scenario_job(env, work, scenario, false));
  finish(env);
}

// tables 60 and 61 share row storage with D 64 (2 lines) and D 128 (4 lines)
void test_shared_storage(Env& env) {
  Bench bench(env);
  const msm::MapEntry longer = mixed_table(bench.work, 128, RowFormat::kBf16, 2, 32);
  msm::MapEntry shorter = longer;
  shorter.dim = 64;
  bench.commit(60, shorter);
  bench.commit(61, longer);
  Bags bags;
  for (uint32_t s = 0; s < 30; ++s) {
    const auto bag = bench.work.random_bag(env.random().range(1, 8), 16);
    bags.push_back({bag, bag, bench.work.random_bag(3, 16), bag});
  }
  bench.run(0x600, {TableUse{60}, TableUse{61}, TableUse{60}, TableUse{61}}, bags);
}

// two tables on the same off-chip lines, the longer row first in every
// sample, and an error response on a line that only the longer row covers;
// the shorter row never joins the longer read, so only the longer row's bags
// are poisoned
void test_shared_storage_row_error(Env& env) {
  Bench bench(env);
  const msm::MapEntry longer = bench.place(62, 128, {{16, Tier::kOffChip}});
  msm::MapEntry shorter = longer;
  shorter.dim = 32;
  bench.commit(63, shorter);
  const msm::Range& range = longer.ranges[0];
  for (uint32_t row = 0; row < 16; row += 3) {
    env.offchip_errors.set((range.base + row * range.stride + 3) * 64, msm::reg::kSlvErr);
  }
  Bags bags;
  for (uint32_t row = 0; row < 16; ++row) bags.push_back({{row}, {row}});
  bench.run(0x620, {TableUse{62}, TableUse{63}}, bags);
}

// off-chip rows drawn from small tables, so that many rows join reads in
// flight from far back, with memory latency up to 1,200 cycles; STATUS.idle
// must rise once RING_CONS shows the last job complete and the landing buffer
// has freed its slots
void test_idle_after_merges(Env& env) {
  env.traffic.table_latency_min = 1;
  env.traffic.table_latency_max = 1200;
  Bench bench(env);
  if (!env.has_setting("merge_window")) env.write_checked(msm::reg::kMergeWindow, 2047);
  const uint32_t dims[] = {128, 200, 17};
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < 3; ++t) {
    bench.place(64 + t, dims[t], {{24, Tier::kOffChip}});
    uses.push_back(TableUse{64 + t});
  }
  for (uint32_t j = 0; j < 3; ++j) {
    Bags bags(8);
    for (auto& sample : bags) {
      for (uint32_t t = 0; t < 3; ++t) sample.push_back(bench.work.random_bag(env.random().range(0, 40), 24));
    }
    env.submit(bench.job(0x640 + j, uses, bags));
  }
  const uint32_t last = (env.registers.consumer() + 3) & 0x7F;
  env.wait_until([&] { return (env.read(msm::reg::kRingCons) & 0x7F) == last; }, 300000, "job completion");
  finish(env);
}

void test_same_row_1024(Env& env) {
  Bench bench(env);
  bench.place_mixed(70, 128, 2, 4);
  Bags bags;
  bags.push_back({std::vector<uint32_t>(1024, 2)});
  bags.push_back({std::vector<uint32_t>(1024, 5)});
  bags.push_back({std::vector<uint32_t>(1024, 2)});
  bench.run(0x700, {TableUse{70}}, bags);
}

void test_load_port(Env& env) {
  start(env);
  Random& random = env.random();
  auto random_lines = [&](size_t count) {
    std::vector<Line> lines(count);
    for (auto& line : lines) {
      for (auto& byte : line) byte = static_cast<uint8_t>(random.next());
    }
    return lines;
  };
  const uint32_t first = 4000;
  env.load_lines(first, random_lines(64));
  // word, byte and scattered strobes
  for (int i = 0; i < 20; ++i) {
    const uint32_t line = first + random.below(64);
    const uint32_t beats = random.range(1, 3);
    if (line + beats > first + 64) continue;
    std::vector<uint64_t> strobes;
    for (uint32_t b = 0; b < beats; ++b) {
      const uint32_t kind = random.below(4);
      strobes.push_back(kind == 0 ? 0xFFull << (8 * random.below(8))
                        : kind == 1 ? 1ull << random.below(64)
                        : kind == 2 ? random.next()
                                    : 0);
    }
    if (env.load_write(line * 64, random_lines(beats), strobes) != msm::reg::kOkay) env.error("partial load write refused");
  }
  std::vector<Line> back;
  for (uint32_t line = first; line < first + 64; line += 16) {
    if (env.load_read(line * 64, 16, back) != msm::reg::kOkay) env.error("load read failed");
    for (uint32_t i = 0; i < back.size(); ++i) {
      if (std::memcmp(back[i].data(), env.tier.line(line + i), 64) != 0) {
        env.error("load read of line " + std::to_string(line + i) + " differs from what was written");
      }
    }
  }
  // illegal size and addresses beyond the tier
  if (env.load_write(first * 64, random_lines(1), {~0ull}, 5) != msm::reg::kSlvErr) env.error("size 5 write not SLVERR");
  if (env.load_read(first * 64, 1, back, 6, 2) != msm::reg::kSlvErr) env.error("WRAP read not SLVERR");
  if (env.load_write(env.tier_lines * 64, random_lines(2), {~0ull, ~0ull}) != msm::reg::kDecErr) {
    env.error("write past the tier not DECERR");
  }
  if (env.load_read(env.tier_lines * 64, 1, back) != msm::reg::kDecErr) env.error("read past the tier not DECERR");
  for (uint32_t line = first; line < first + 64; line += 32) {
    env.load_read(line * 64, 32, back);
    for (uint32_t i = 0; i < back.size(); ++i) {
      if (std::memcmp(back[i].data(), env.tier.line(line + i), 64) != 0) {
        env.error("line " + std::to_string(line + i) + " changed by a refused write");
      }
    }
  }
  // rows read from the partially written lines
  msm::MapEntry entry;
  entry.dim = 128;
  entry.count = 1;
  entry.ranges[0] = msm::Range{15, Tier::kOnChip, RowFormat::kBf16, 4, first};
  env.commit_map(0, 80, entry);
  Workload work(env);
  Bags bags;
  for (int s = 0; s < 8; ++s) bags.push_back({work.random_bag(6, 16)});
  JobOptions options;
  options.tag = 0x800;
  env.submit(work.build_job(options, {TableUse{80}}, bags));
  finish(env);
}

// several load bursts of 1 to 64 beats outstanding on each channel at once,
// none crossing 4 KB; bursts in flight together touch disjoint lines, so
// each result is defined
void test_load_bursts(Env& env) {
  start(env);
  Random& random = env.random();
  const uint32_t tail = env.tier_lines - 8;
  uint32_t next_line = random.below(64);
  auto region = [&](uint32_t beats) {
    if (next_line % 64 + beats > 64) next_line = (next_line / 64 + 1) * 64;
    const uint32_t first = next_line;
    next_line += beats + random.below(4);
    if (next_line > tail) throw std::runtime_error("test construction: load regions past the tier");
    return first;
  };
  auto write_burst = [&](uint32_t line, uint32_t beats, bool partial) {
    auto burst = std::make_unique<LoadDriver::Burst>();
    burst->write = true;
    burst->id = random.below(256);
    burst->address = line * 64 + (random.chance(0.3) ? random.below(64) : 0);
    burst->beats = beats;
    burst->data.resize(beats);
    for (auto& data : burst->data) {
      for (auto& byte : data) byte = static_cast<uint8_t>(random.next());
    }
    for (uint32_t b = 0; b < beats; ++b) {
      burst->strobes.push_back(!partial ? ~0ull : random.chance(0.2) ? ~0ull : random.chance(0.2) ? 0 : random.next());
    }
    return burst;
  };
  auto read_burst = [&](uint32_t line, uint32_t beats) {
    auto burst = std::make_unique<LoadDriver::Burst>();
    burst->id = random.below(256);
    burst->address = line * 64 + (random.chance(0.3) ? random.below(64) : 0);
    burst->beats = beats;
    return burst;
  };
  auto lengths = [&](uint32_t count) {
    std::vector<uint32_t> beats{64, 1};
    while (beats.size() < count) beats.push_back(random.chance(0.5) ? random.range(2, 16) : random.range(17, 64));
    return beats;
  };
  struct Placed {
    uint32_t line;
    uint32_t beats;
  };
  using Bursts = std::vector<std::unique_ptr<LoadDriver::Burst>>;
  auto run = [&](Bursts& bursts, uint8_t expected, const char* what) {
    for (auto& burst : bursts) env.load.start(burst.get());
    env.wait_until([&] {
      return std::all_of(bursts.begin(), bursts.end(), [](const auto& burst) { return burst->done; });
    }, 400000, what);
    for (auto& burst : bursts) {
      if (burst->write) {
        if (burst->resp != expected) {
          env.error(std::string(what) + ": write id " + std::to_string(burst->id) + " response " +
                    std::to_string(burst->resp) + ", expected " + std::to_string(expected));
        }
        env.note_load_write(*burst);
      }
    }
    for (auto& burst : bursts) {
      if (!burst->write) env.check_load_read(*burst);
    }
  };

  // full-line writes, six outstanding
  std::vector<Placed> first;
  Bursts bursts;
  for (uint32_t beats : lengths(6)) {
    first.push_back({region(beats), beats});
    bursts.push_back(write_burst(first.back().line, beats, false));
  }
  run(bursts, msm::reg::kOkay, "full-line load writes");

  // reads of those lines beside writes of new lines
  std::vector<Placed> second;
  bursts.clear();
  for (const auto& placed : first) bursts.push_back(read_burst(placed.line, placed.beats));
  for (uint32_t beats : lengths(5)) {
    second.push_back({region(beats), beats});
    bursts.push_back(write_burst(second.back().line, beats, false));
  }
  run(bursts, msm::reg::kOkay, "load reads beside writes");

  // the tier ends on a 4 KB boundary, so a legal burst either ends at the
  // last line or lies wholly beyond the tier
  bursts.clear();
  bursts.push_back(write_burst(tail, 8, false));
  run(bursts, msm::reg::kOkay, "load write up to the last line");
  bursts.clear();
  bursts.push_back(write_burst(env.tier_lines, 16, false));
  run(bursts, msm::reg::kDecErr, "load write past the tier");
  bursts.clear();
  bursts.push_back(read_burst(tail, 8));
  bursts.push_back(read_burst(env.tier_lines + 8, 16));
  run(bursts, msm::reg::kOkay, "load reads up to and past the tier end");

  // partial strobes on written lines beside reads of other lines
  bursts.clear();
  for (const auto& placed : second) bursts.push_back(write_burst(placed.line, placed.beats, true));
  for (const auto& placed : first) {
    const uint32_t skip = random.below(placed.beats);
    bursts.push_back(read_burst(placed.line + skip, placed.beats - skip));
  }
  run(bursts, msm::reg::kOkay, "partial load writes beside reads");

  // everything read back, eight reads outstanding
  bursts.clear();
  for (const auto& set : {first, second}) {
    for (const auto& placed : set) bursts.push_back(read_burst(placed.line, placed.beats));
  }
  run(bursts, msm::reg::kOkay, "load read-back");
  std::printf("  at most %zu writes and %zu reads outstanding\n", env.load.peak_writes, env.load.peak_reads);
}

void test_interrupts(Env& env) {
  start(env);
  env.write_checked(msm::reg::kIrqEnable, msm::reg::kIrqJobDone);
  Workload work(env);
  Scenario scenario;
  scenario.batch = 2;
  msm::JobDesc quiet = scenario_job(env, work, scenario);
  env.submit(quiet);
  env.wait_jobs();
  if (env.read(msm::reg::kIrqStatus) != 0) env.error("job_done set by a job with irq_en 0");
  if (env.top().o_irq) env.error("o_irq high with no status set");
  msm::JobDesc loud = quiet;
  loud.irq = true;
  loud.tag = 9;
  env.submit(loud);
  env.wait_jobs();
  if (env.read(msm::reg::kIrqStatus) != msm::reg::kIrqJobDone) env.error("job_done not set");
  env.run(2);
  if (!env.top().o_irq) env.error("o_irq low with job_done set and enabled");
  env.write_checked(msm::reg::kIrqStatus, msm::reg::kIrqJobDone);
  env.run(2);
  if (env.top().o_irq) env.error("o_irq high after the W1C clear");
  // an error sets IRQ_STATUS.error, which raises o_irq once enabled
  msm::JobDesc bad = quiet;
  bad.tables = 0;
  bad.tag = 10;
  env.submit(bad);
  env.wait_jobs();
  env.run(2);
  if (env.top().o_irq) env.error("o_irq high for a disabled status bit");
  if (env.read(msm::reg::kIrqStatus) != msm::reg::kIrqError) env.error("IRQ_STATUS.error not set by an aborted job");
  env.write_checked(msm::reg::kIrqEnable, msm::reg::kIrqError);
  env.run(2);
  if (!env.top().o_irq) env.error("o_irq low with error set and enabled");
  env.write_checked(msm::reg::kIrqStatus, msm::reg::kIrqError);
  finish(env);
}


// MERGE_WINDOW 0 turns merging off without changing any result
void test_merge_disabled(Env& env) {
  Bench bench(env);
  env.write_checked(msm::reg::kMergeWindow, 0);
  bench.place(12, 128, {{6, Tier::kOffChip}, {4, Tier::kOnChip}});
  Bags bags;
  for (uint32_t s = 0; s < 30; ++s) bags.push_back({bench.work.random_bag(env.random().range(1, 24), 8), {1, 1, 1, 2}});
  bench.run(0xD1, {TableUse{12}, TableUse{12}}, bags);
  if (env.read(msm::reg::kMerges) != 0) env.error("MERGES counted with MERGE_WINDOW 0");
}

// scheduler margin and full-credit settings never change results
void test_sched_settings(Env& env) {
  Scenario scenario;
  scenario.tables = 6;
  scenario.batch = 6;
  scenario.ranges = 2;
  scenario.rows_per_range = 300;
  start(env);
  Workload work(env);
  const msm::JobDesc job = scenario_job(env, work, scenario);
  for (uint32_t setting = 0; setting < 4; ++setting) {
    env.write_checked(msm::reg::kSchedMargin, setting % 2 ? 0x7FF : 0);
    env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | (setting >= 2 ? msm::reg::kCtrlFullCredit : 0));
    msm::JobDesc copy = job;
    copy.tag = 0x300 + setting;
    env.submit(copy);
    env.wait_jobs();
  }
  finish(env);
}

// more jobs than ring entries, so both indices wrap
void test_ring_wrap(Env& env) {
  start(env);
  Workload work(env);
  const msm::MapEntry entry = mixed_table(work, 16, RowFormat::kBf16, 2, 8);
  env.commit_map(0, 5, entry);
  work.flush_tier();
  std::vector<msm::JobDesc> jobs;
  for (uint32_t j = 0; j < 20; ++j) {
    Bags bags(env.random().range(1, 3));
    for (auto& sample : bags) sample.push_back(work.random_bag(env.random().range(0, 4), 16));
    JobOptions options;
    options.tag = 0x1000 + j;
    options.memory_mode = j % 5 == 4;
    jobs.push_back(work.build_job(options, {TableUse{5}}, bags));
  }
  // fill the ring in bursts of up to 64 and keep it busy across both wraps
  uint32_t submitted = 0;
  for (uint32_t round = 0; round < 9; ++round) {
    const uint32_t count = round == 2 ? 64 : env.random().range(1, 30);
    for (uint32_t k = 0; k < count; ++k) {
      msm::JobDesc job = jobs[(submitted + k) % jobs.size()];
      job.tag = 0x2000 + submitted + k;
      env.submit(job, false);
    }
    submitted += count;
    env.advance_producer();
    env.wait_jobs();
  }
  std::printf("  %u jobs\n", submitted);
  finish(env);
}

// T = 256 with the most table descriptors a list can hold
void test_max_tables(Env& env) {
  Bench bench(env);
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < 16; ++t) bench.place_mixed(t, 16 + 16 * (t % 4), 2, 4);
  for (uint32_t t = 0; t < 256; ++t) uses.push_back(TableUse{(t * 5) % 16});
  Bags bags(2);
  for (auto& sample : bags) {
    for (uint32_t t = 0; t < 256; ++t) sample.push_back(bench.work.random_bag(env.random().range(0, 3), 8));
  }
  bench.run(0x256, uses, bags);
}

// CSR arrays and output regions that straddle 4 KB pages
void test_page_edges(Env& env) {
  Bench bench(env);
  Workload& work = bench.work;
  bench.place_mixed(6, 128, 2, 30);
  Bags bags;
  for (uint32_t s = 0; s < 20; ++s) bags.push_back({work.random_bag(env.random().range(0, 70), 60)});
  JobOptions options;
  options.memory_mode = true;
  msm::JobDesc job = bench.job(0x4E, {TableUse{6}}, bags, options);
  // move the arrays so each starts 8 bytes before a page boundary
  msm::TableDesc desc = read_table(env, job);
  const uint64_t page = (work.alloc_host(3 * 4096 + 8192) + 4095) & ~4095ull;
  std::vector<uint8_t> bytes(4096);
  env.host.memory.read(desc.offsets & ~3ull, bytes.data(), 4 * 21);
  env.host.memory.write(page + 4096 - 8, bytes.data(), 4 * 21);
  bytes.resize(8192);
  env.host.memory.read(desc.indices & ~3ull, bytes.data(), 8192);
  env.host.memory.write(page + 2 * 4096 - 8, bytes.data(), 8192);
  desc.offsets = page + 4096 - 8;
  desc.indices = page + 2 * 4096 - 8;
  write_table(env, job, 0, desc);
  const uint64_t out = (work.alloc_host(16384 + 4096) + 4095) & ~4095ull;
  job.out_addr = out + 4096 - 3 * 64;
  env.host.memory.fill(job.out_addr, 0xA5, 64 * 8 * 20);
  env.submit(job);
  finish(env);
}

// weight lines that answer with an error poison only their bags
void test_weight_errors(Env& env) {
  Bench bench(env);
  bench.place_mixed(33, 64, 2, 50);
  Bags bags;
  for (int s = 0; s < 30; ++s) bags.push_back({bench.work.random_bag(env.random().range(0, 30), 100)});
  TableUse use{33};
  use.mode = PoolMode::kWeightedSum;
  msm::JobDesc job = bench.job(0x73, {use}, bags);
  const msm::TableDesc desc = read_table(env, job);
  const uint32_t at = env.host.memory.read32((desc.offsets & ~3ull) + 4 * 12);
  env.host.read_errors.set((desc.weights & ~3ull) + 4ull * at, msm::reg::kSlvErr);
  env.submit(job);
  finish(env);
}

// the error log is popped while poisoned bags keep arriving
void test_error_log_drain(Env& env) {
  Bench bench(env);
  bench.place_mixed(44, 32, 2, 20);
  Bags bags;
  for (int s = 0; s < 50; ++s) bags.push_back({bench.work.random_bag(env.random().range(1, 4), 60)});
  env.submit(bench.job(0x74, {TableUse{44}}, bags));
  // indices past row 39 are address errors: about two thirds of the bags
  while (env.jobs_done < env.jobs.size()) {
    env.run(60);
    env.drain_error_log();
    env.poll_consumer();
  }
  finish(env);
}

// formats and modes beyond BF16 sum

void test_fp32_rows(Env& env) {
  Scenario scenario;
  scenario.format = RowFormat::kFp32;
  scenario.dims = {256, 16, 100};
  scenario.tables = 3;
  run_scenario(env, scenario);
}

void test_fp16_rows(Env& env) {
  Scenario scenario;
  scenario.format = RowFormat::kFp16;
  scenario.dims = {128, 64, 7};
  scenario.tables = 3;
  run_scenario(env, scenario);
}

void test_int8_rows(Env& env) {
  Scenario scenario;
  scenario.format = RowFormat::kInt8;
  scenario.dims = {128, 256, 61, 1};
  scenario.tables = 4;
  run_scenario(env, scenario);
}

void test_mean_pool(Env& env) {
  Scenario scenario;
  scenario.modes = {PoolMode::kMean};
  scenario.tables = 2;
  scenario.batch = 12;
  run_scenario(env, scenario);
}

void test_weighted_pool(Env& env) {
  Scenario scenario;
  scenario.modes = {PoolMode::kWeightedSum};
  scenario.tables = 2;
  scenario.batch = 12;
  run_scenario(env, scenario);
}

void test_bf16_output(Env& env) {
  Scenario scenario;
  scenario.bf16_out = true;
  scenario.tables = 3;
  scenario.dims = {128, 33, 256};
  run_scenario(env, scenario);
}

// infinities of both signs, NaNs with payloads and subnormals in every format
void test_special_values(Env& env) {
  start(env);
  Workload work(env);
  work.special_values = true;
  const RowFormat formats[] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kFp16, RowFormat::kInt8};
  std::vector<msm::JobDesc> jobs;
  for (uint32_t j = 0; j < 4; ++j) {
    Scenario scenario;
    scenario.tables = 2;
    scenario.batch = 12;
    scenario.max_length = 60;
    scenario.format = formats[j];
    scenario.modes = {PoolMode::kSum, j % 2 ? PoolMode::kWeightedSum : PoolMode::kMean};
    scenario.bf16_out = j % 2;
    scenario.first_table = 40 * j;
    scenario.tag = 0x500 + j;
    jobs.push_back(scenario_job(env, work, scenario));
  }
  for (const auto& job : jobs) env.submit(job);
  finish(env);
  uint32_t nan_vectors = 0;
  for (const auto& record : env.jobs) {
    for (const auto& vector : record->result.vectors) {
      for (size_t b = 0; b + 4 <= vector.data.size(); b += 4) {
        uint32_t word;
        std::memcpy(&word, &vector.data[b], 4);
        if (word == msm::kCanonicalNan || (word & 0xFFFF) == 0x7FC0 || (word >> 16) == 0x7FC0) {
          ++nan_vectors;
          break;
        }
      }
    }
  }
  std::printf("  %u vectors hold a NaN\n", nan_vectors);
  if (nan_vectors == 0) env.error("test construction: no NaN result");
}

void test_random_mix(Env& env) {
  start(env);
  Workload work(env);
  Random& random = env.random();
  // every map is written before the first job is queued, since a queued
  // job locks its copy
  std::vector<msm::JobDesc> jobs;
  for (uint32_t j = 0; j < 3; ++j) {
    Scenario scenario;
    scenario.tables = random.range(1, 6);
    scenario.batch = random.range(1, 6);
    scenario.format = random_format(env);
    scenario.exp_offsets = {random_exp_offset(env), random_exp_offset(env), random_exp_offset(env)};
    scenario.modes = {static_cast<PoolMode>(random.below(3)), static_cast<PoolMode>(random.below(3))};
    scenario.bf16_out = random.chance(0.5);
    scenario.memory_mode = random.chance(0.4);
    scenario.dims = {random.range(1, 256), random.range(1, 256)};
    scenario.rows_per_range = tier_scaled(scenario.rows_per_range);
    scenario.first_table = 40 * j;
    scenario.tag = 0x900 + j;
    jobs.push_back(scenario_job(env, work, scenario));
  }
  for (const auto& job : jobs) env.submit(job);
  finish(env);
}

void random_bf16_jobs(Env& env, bool mixed_copies) {
  start(env);
  Workload work(env);
  Random& random = env.random();
  env.traffic.stream_tready = 0.3 + 0.7 * (random.below(100) / 100.0);
  env.traffic.table_latency_max = random.range(20, 600);
  const unsigned fixed_copy = random.below(2);
  std::vector<msm::JobDesc> jobs;
  for (uint32_t j = 0; j < 3; ++j) {
    Scenario scenario;
    scenario.tables = random.range(1, 8);
    scenario.batch = random.range(1, 8);
    scenario.memory_mode = random.chance(0.3);
    scenario.dims = {random.range(1, 256), 128, random.range(1, 256)};
    scenario.ranges = random.range(1, 16);
    scenario.rows_per_range = random.range(1, 30);
    scenario.first_table = 60 * j;
    scenario.copy = mixed_copies ? random.below(2) : fixed_copy;
    scenario.tag = 0xA00 + j;
    jobs.push_back(scenario_job(env, work, scenario));
  }
  for (const auto& job : jobs) env.submit(job);
  finish(env);
}

void test_random_bf16_sum(Env& env) { random_bf16_jobs(env, true); }
void test_random_bf16_one_copy(Env& env) { random_bf16_jobs(env, false); }

// random jobs with random error injection on every source the model covers
void test_random_errors(Env& env) {
  start(env);
  Workload work(env);
  Random& random = env.random();
  env.traffic.stream_tready = 0.4 + 0.6 * (random.below(100) / 100.0);
  std::vector<msm::JobDesc> jobs;
  for (uint32_t j = 0; j < 3; ++j) {
    Scenario scenario;
    scenario.tables = random.range(1, 5);
    scenario.batch = random.range(2, 10);
    scenario.format = random_format(env);
    scenario.exp_offsets = {random_exp_offset(env), random_exp_offset(env), random_exp_offset(env)};
    scenario.modes = {static_cast<PoolMode>(random.below(3)), static_cast<PoolMode>(random.below(3))};
    scenario.memory_mode = random.chance(0.4);
    scenario.bf16_out = random.chance(0.5);
    scenario.dims = {random.range(1, 256), random.range(1, 256)};
    scenario.ranges = random.range(1, 8);
    scenario.rows_per_range = random.range(2, tier_scaled(20));
    scenario.first_table = 60 * j;
    scenario.tag = 0xB00 + j;
    scenario.max_length = 30;
    jobs.push_back(scenario_job(env, work, scenario));
  }
  // indices past the last range
  for (const auto& job : jobs) {
    for (uint32_t t = 0; t < job.tables; ++t) {
      const msm::TableDesc desc = read_table(env, job, t);
      const msm::MapEntry& entry = env.model.map(job.copy, desc.table);
      const uint32_t first = env.host.memory.read32(desc.offsets & ~3ull);
      const uint32_t last = env.host.memory.read32((desc.offsets & ~3ull) + 4ull * job.batch);
      for (uint32_t k = first; k < last; ++k) {
        const uint64_t address = (desc.indices & ~3ull) + 4ull * k;
        if (random.chance(env.setting("index_oob_rate", 0.02))) {
          env.host.memory.write32(address, table_rows(entry) + random.below(5));
        }
        if (random.chance(env.setting("csr_error_rate", 0.005))) {
          env.host.read_errors.set(address, random.chance(0.5) ? 2 : 3);
        }
        // off-chip row lines that answer with an error
        const msm::RowLookup row = env.model.lookup(entry, env.host.memory.read32(address));
        if (!row.address_error && row.tier == Tier::kOffChip && random.chance(env.setting("row_error_rate", 0.03))) {
          env.offchip_errors.set((row.line + random.below(row.lines)) * 64, random.chance(0.5) ? 2 : 3);
        }
      }
      if (random.chance(env.setting("offsets_error_rate", 0.2))) {
        env.host.read_errors.set((desc.offsets & ~3ull) + 4ull * random.below(job.batch + 1), 2);
      }
    }
    if (job.memory_mode && random.chance(env.setting("write_error_rate", 0.3))) {
      env.host.write_errors.set(job.out_addr + 64 * random.below(4), 2);
    }
  }
  if (random.chance(env.setting("tlist_error_rate", 0.3))) env.host.read_errors.set(jobs[1].table_list, 2);
  for (const auto& job : jobs) env.submit(job);
  finish(env);
}

// a reset of the block and its peers at a random point of random traffic
void test_random_reset(Env& env) {
  start(env);
  Workload work(env);
  Random& random = env.random();
  Scenario scenario;
  scenario.tables = random.range(1, 6);
  scenario.batch = random.range(4, 12);
  scenario.memory_mode = random.chance(0.5);
  scenario.dims = {random.range(1, 256), 128};
  env.submit(scenario_job(env, work, scenario));
  scenario.tag = 2;
  env.submit(scenario_job(env, work, scenario, false));
  env.run(random.range(1, 4000));
  env.reset_all(random.range(1, 20));
  first_cycle_accesses(env);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  scenario.tag = 3;
  env.submit(scenario_job(env, work, scenario));
  finish(env);
}

// performance on the requirements' workload

// one figure as a PERF line; a figure on the wrong side of its target fails
void report(Env& env, const std::string& name, double value, double target, bool at_least) {
  const bool met = at_least ? value >= target : value <= target;
  std::printf("  PERF %-34s %8.3f target %s %.3f %s\n", name.c_str(), value, at_least ? ">=" : "<=", target,
              met ? "PASS" : "MISS");
  if (!met) {
    char text[160];
    std::snprintf(text, sizeof text, "%s %.3f misses its target %s %.3f", name.c_str(), value, at_least ? ">=" : "<=",
                  target);
    env.error(text);
  }
}

void measure(const std::string& name, double value) { std::printf("  PERF %-34s %8.3f\n", name.c_str(), value); }

void perf_run(Env& env, double onchip_share, bool full_credit) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 400;
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 400;
  env.traffic.stream_tready = 1.0;
  start(env, msm::reg::kCtrlEnable | (full_credit ? msm::reg::kCtrlFullCredit : 0));
  Workload work(env);
  const uint32_t tables = 26;
  const uint32_t onchip_rows = 48;
  const uint32_t offchip_rows = 1u << 20;
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < tables; ++t) {
    std::vector<RangePlan> plan;
    if (onchip_share > 0) plan.push_back({onchip_rows, Tier::kOnChip});
    // off-chip rows are never read back to back, so their data is left unwritten
    msm::MapEntry entry = work.place(128, plan);
    msm::Range& off = entry.ranges[entry.count];
    off.last_row = (entry.count ? entry.ranges[entry.count - 1].last_row + 1 : 0) + offchip_rows - 1;
    off.tier = Tier::kOffChip;
    off.format = RowFormat::kBf16;
    off.stride = 4;
    off.base = work.alloc_offchip_lines(4ull * offchip_rows, 64);
    ++entry.count;
    env.commit_map(0, t, entry);
    uses.push_back(TableUse{t});
  }
  work.flush_tier();

  // a stream of jobs sized so that every 20,000-cycle window holds several
  // job boundaries at the target rates (about 0.43 rows per cycle all
  // off-chip, 0.9 on the mix)
  const uint32_t jobs = 8;
  const uint32_t batch = onchip_share > 0 ? 6 : 3;
  for (uint32_t j = 0; j < jobs; ++j) {
    Bags bags(batch);
    for (uint32_t s = 0; s < batch; ++s) {
      for (uint32_t t = 0; t < tables; ++t) {
        const uint32_t length = env.random().range(1, 64);
        std::vector<uint32_t> bag;
        for (uint32_t i = 0; i < length; ++i) {
          const bool on = onchip_share > 0 && env.random().chance(onchip_share);
          bag.push_back(on ? env.random().below(onchip_rows)
                           : (onchip_share > 0 ? onchip_rows : 0) + env.random().below(offchip_rows));
        }
        bags[s].push_back(bag);
      }
    }
    JobOptions options;
    options.tag = 0xF00 + j;
    env.submit(work.build_job(options, uses, bags), false);
  }
  env.advance_producer();

  // warm-up: from the first row read, 3,000 cycles
  env.wait_until([&] { return env.table0.bursts + env.table1.bursts > 0; }, 200000, "first row read");
  env.run(3000);
  const uint64_t window = 20000;
  const uint64_t beats0 = env.table0.beats;
  const uint64_t beats1 = env.table1.beats;
  const uint64_t rows = env.sink.rows;
  const uint32_t busy = env.read(msm::reg::kOffBusy);
  const uint32_t wait = env.read(msm::reg::kOffWait);
  const uint32_t consumer = env.read(msm::reg::kRingCons);
  // the occupancy window lies inside the CYCLES window and the peak window
  // holds both, so the mean can never exceed the peak
  env.write_checked(msm::reg::kLandPeak, 0);
  const uint32_t cycles_start = env.read(msm::reg::kCycles);
  const uint32_t occupancy_start = env.read(msm::reg::kLandOcc);
  const uint64_t begin = env.now();
  env.run(window);
  const uint64_t cycles = env.now() - begin;
  const uint32_t occupancy_end = env.read(msm::reg::kLandOcc);
  const uint32_t cycles_end = env.read(msm::reg::kCycles);
  const uint32_t peak = env.read(msm::reg::kLandPeak);
  const double port0 = double(env.table0.beats - beats0) / cycles;
  const double port1 = double(env.table1.beats - beats1) / cycles;
  const double reduced = double(env.sink.rows - rows) / cycles;
  const uint32_t busy_delta = env.read(msm::reg::kOffBusy) - busy;
  const uint32_t wait_delta = env.read(msm::reg::kOffWait) - wait;
  const uint32_t boundaries = (env.read(msm::reg::kRingCons) - consumer) & 0x7F;
  if (env.sink.pending() == 0) env.error("test construction: workload ended inside the measurement window");
  if (boundaries < 2) {
    env.error("test construction: " + std::to_string(boundaries) + " job boundaries inside the window, expected 2 or more");
  }

  const std::string mode = full_credit ? " full_credit" : " default";
  if (onchip_share == 0) {
    report(env, "tbl0 read-bus use" + mode, port0, 0.85, true);
    report(env, "tbl1 read-bus use" + mode, port1, 0.85, true);
  } else {
    report(env, "rows reduced per cycle" + mode, reduced, 0.9, true);
  }
  if (busy_delta == 0) env.error("OFF_BUSY did not count in the window");
  report(env, "off-chip unlanded wait" + mode, busy_delta ? double(wait_delta) / busy_delta : 1.0, 0.10, false);

  const uint32_t occupancy_cycles = cycles_end - cycles_start;
  const uint32_t occupancy = occupancy_end - occupancy_start;
  measure("landing mean lines" + mode, occupancy_cycles ? double(occupancy) / occupancy_cycles : 0.0);
  measure("landing peak lines" + mode, peak);
  measure("job boundaries in window" + mode, boundaries);
  if (occupancy == 0) env.error("LAND_OCC did not count with off-chip rows in flight");
  if (peak > kLandingLines) env.error("LAND_PEAK " + std::to_string(peak) + " above the landing lines");
  if (uint64_t{peak} * occupancy_cycles < occupancy) {
    env.error("LAND_PEAK " + std::to_string(peak) + " below the mean occupancy of the window");
  }
  finish(env, false);
  check_landing_idle(env);
}

void test_perf_offchip(Env& env) { perf_run(env, 0.0, false); }
void test_perf_offchip_full_credit(Env& env) { perf_run(env, 0.0, true); }
void test_perf_mixed(Env& env) { perf_run(env, 0.5, false); }
void test_perf_mixed_full_credit(Env& env) { perf_run(env, 0.5, true); }

}  // namespace

static std::vector<TestCase>& registered_cases() {
  static std::vector<TestCase> cases;
  return cases;
}

TestRegistration::TestRegistration(std::vector<TestCase> cases) {
  auto& all = registered_cases();
  all.insert(all.end(), cases.begin(), cases.end());
}

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = [] {
    std::vector<TestCase> list{
      {"registers", test_registers, 400000},
      {"status_after_reset", test_status_after_reset, 100000},
      {"ring_ownership", test_ring_ownership, 400000},
      {"bf16_single_table", test_bf16_single_table, 400000},
      {"bf16_26_tables", test_bf16_26_tables, 600000},
      {"bag_lengths", test_bag_lengths, 600000},
      {"many_ranges", test_many_ranges, 400000},
      {"one_tier_bags", test_one_tier_bags, 400000},
      {"duplicate_rows", test_duplicate_rows, 400000},
      {"back_to_back", test_back_to_back, 400000},
      {"copy_per_job", test_copy_per_job, 400000},
      {"stream_backpressure", test_stream_backpressure, 600000},
      {"random_latency", test_random_latency, 600000},
      {"row_errors", test_row_errors, 400000},
      {"tlist_error", test_tlist_error, 400000},
      {"unconfigured_table", test_unconfigured_table, 400000},
      {"batch_zero", test_batch_zero, 400000},
      {"tables_zero", test_tables_zero, 400000},
      {"reserved_pool", test_reserved_pool, 400000},
      {"csr_errors", test_csr_errors, 400000},
      {"bag_bad", test_bag_bad, 400000},
      {"address_errors", test_address_errors, 400000},
      {"map_swap", test_map_swap, 800000},
      {"reset_mid_traffic", test_reset_mid_traffic, 600000},
      {"stop_idle_reset", test_stop_idle_reset, 600000},
      {"memory_mode", test_memory_mode, 600000},
      {"output_write_error", test_output_write_error, 400000},
      {"shared_storage", test_shared_storage, 400000},
      {"shared_storage_row_error", test_shared_storage_row_error, 400000},
      {"idle_after_merges", test_idle_after_merges, 600000},
      {"same_row_1024", test_same_row_1024, 400000},
      {"load_port", test_load_port, 400000},
      {"load_bursts", test_load_bursts, 600000},
      {"merge_disabled", test_merge_disabled, 400000},
      {"sched_settings", test_sched_settings, 600000},
      {"ring_wrap", test_ring_wrap, 1500000},
      {"max_tables", test_max_tables, 600000},
      {"page_edges", test_page_edges, 400000},
      {"weight_errors", test_weight_errors, 400000},
      {"error_log_drain", test_error_log_drain, 400000},
      {"interrupts", test_interrupts, 400000},
      {"fp32_rows", test_fp32_rows, 400000},
      {"fp16_rows", test_fp16_rows, 400000},
      {"int8_rows", test_int8_rows, 400000},
      {"mean_pool", test_mean_pool, 400000},
      {"weighted_pool", test_weighted_pool, 400000},
      {"bf16_output", test_bf16_output, 400000},
      {"special_values", test_special_values, 400000},
      {"random_mix", test_random_mix, 600000},
      {"random_bf16_sum", test_random_bf16_sum, 600000},
      {"random_bf16_one_copy", test_random_bf16_one_copy, 600000},
      {"random_errors", test_random_errors, 600000},
      {"random_reset", test_random_reset, 600000},
      {"perf_offchip", test_perf_offchip, 300000},
      {"perf_offchip_full_credit", test_perf_offchip_full_credit, 300000},
      {"perf_mixed", test_perf_mixed, 300000},
      {"perf_mixed_full_credit", test_perf_mixed_full_credit, 300000},
    };
    const auto& more = registered_cases();
    list.insert(list.end(), more.begin(), more.end());
    return list;
  }();
  return cases;
}

}  // namespace tb
