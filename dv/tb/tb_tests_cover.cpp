#include <cstdint>
#include <cstdio>
#include <optional>
#include <string>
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

// the stream held low from the start of a 96-bag job, so the front end runs
// out of bag slots while no vector can leave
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

// a table list of 20 descriptors that starts three lines before a 4 KB page
// ends, so its first burst stops at the page
void test_cover_tlist_page(Env& env) {
  Bench bench(env);
  std::vector<TableUse> uses;
  for (uint32_t table = 0; table < 20; ++table) {
    bench.place_mixed(table, 32, 2, 12);
    uses.push_back(TableUse{table});
  }
  Bags bags;
  for (uint32_t s = 0; s < 3; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    for (uint32_t table = 0; table < 20; ++table) sample.push_back(bench.work.random_bag(env.random().range(0, 4), 24));
    bags.push_back(sample);
  }
  msm::JobDesc job = bench.job(0xC8, uses, bags);
  std::vector<uint8_t> list(64 * 20);
  env.host.memory.read(job.table_list, list.data(), list.size());
  const uint64_t page = (bench.work.alloc_host(3 * 4096) + 4095) / 4096 * 4096;
  job.table_list = page + 4096 - 3 * 64;
  env.host.memory.write(job.table_list, list.data(), list.size());
  env.submit(job);
  finish(env);
}

// four jobs queued at once while the stream is held, so the first job's bags
// stall on bag slots with the later jobs waiting behind it
void test_cover_job_queue(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(3, 64, 2, 30);
  for (uint32_t j = 0; j < 4; ++j) {
    Bags bags;
    for (uint32_t s = 0; s < (j == 0 ? 600u : 3u); ++s) {
      bags.push_back({bench.work.random_bag(env.random().range(0, 4), table_rows(entry))});
    }
    env.submit(bench.job(0xC90 + j, {TableUse{3}}, bags), false);
  }
  env.sink.hold = true;
  env.advance_producer();
  env.run(8000);
  env.sink.hold = false;
  finish(env);
}

// INT8 rows whose scale is an infinity or a NaN, some with a zero element
void test_cover_int8_scales(Env& env) {
  Bench bench(env);
  const uint32_t dim = 64;
  const msm::MapEntry entry = bench.place(8, dim, {{32, Tier::kOffChip, RowFormat::kInt8}});
  const msm::Range& range = entry.ranges[0];
  const uint16_t scales[] = {0x7C00, 0xFC00, 0x7E00, 0xFD01};
  for (uint32_t row = 0; row < 16; ++row) {
    const uint64_t address = (range.base + uint64_t{row} * range.stride) * 64;
    const uint16_t scale = scales[row % 4];
    env.offchip.write(address + 4 * ((dim + 3) / 4), &scale, 2);
    if (row % 8 < 4) {
      const uint8_t zero = 0;
      env.offchip.write(address + row % 4, &zero, 1);
    }
  }
  Bags bags;
  for (uint32_t s = 0; s < 16; ++s) {
    bags.push_back({{s, static_cast<uint32_t>(16 + s)}});
  }
  bags.push_back({bench.work.random_bag(12, 32)});
  bench.run(0xCA, {TableUse{8}}, bags);
}

// table reads that take longer than the read engine's latency probe counts
void test_cover_long_latency(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 1100;
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(2, 128, 2, 30);
  Bags bags;
  for (uint32_t s = 0; s < 6; ++s) bags.push_back({bench.work.random_bag(env.random().range(1, 10), table_rows(entry))});
  bench.run(0xCB, {TableUse{2}}, bags);
}

// a memory-mode job of 1,100 vectors writes its poison bitmap in mid-job
// as well as at the end, against slow write channels
void test_cover_memory_bitmap(Env& env) {
  env.traffic.host_wready = 0.3;
  env.traffic.host_awready = 0.3;
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(6, 16, 2, 20);
  Bags bags;
  for (uint32_t s = 0; s < 550; ++s) {
    bags.push_back({bench.work.random_bag(env.random().range(0, 2), table_rows(entry)),
                    bench.work.random_bag(env.random().range(0, 2), table_rows(entry))});
  }
  JobOptions options;
  options.memory_mode = true;
  bench.run(0xCC, {TableUse{6}, TableUse{6}}, bags, options);
}

// five tables of full 1,024-row bags of sixteen-line rows, so more than
// 65,535 lines pass between two bags of one table
void test_cover_long_interval(Env& env) {
  Bench bench(env);
  std::vector<TableUse> uses;
  for (uint32_t table = 0; table < 5; ++table) {
    bench.place(table, 256, {{16, Tier::kOffChip, RowFormat::kFp32}});
    uses.push_back(TableUse{table});
  }
  Bags bags;
  for (uint32_t s = 0; s < 2; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    for (uint32_t table = 0; table < 5; ++table) sample.push_back(bench.work.random_bag(1024, 16));
    bags.push_back(sample);
  }
  bench.run(0xCD, uses, bags);
}

// a register write with every strobe high, its response checked against the
// register model, sent without the driver's random delays
void write_now(Env& env, uint32_t address, uint32_t data) {
  const uint8_t predicted = env.registers.write(address, data, 0xF);
  RegisterDriver::Access access;
  access.write = true;
  access.address = address;
  access.data = data;
  env.axil.start(&access, true);
  env.wait_until([&] { return access.done; }, 20000, "register write response");
  if (access.resp != predicted) {
    char text[120];
    std::snprintf(text, sizeof text, "write 0x%04x: response %u, expected %u", address, access.resp, predicted);
    env.error(text);
  }
}

void wait_halted(Env& env) {
  env.wait_until(
      [&] {
        return (env.read(msm::reg::kStatus) & (msm::reg::kStatusIdle | msm::reg::kStatusHalted)) ==
               (msm::reg::kStatusIdle | msm::reg::kStatusHalted);
      },
      2000000, "STATUS.halted");
}

// a read of a job-ring word and of IRQ_ENABLE sent zero to three cycles after
// a write of the same register, so that the two meet inside the block, returns
// the old or the new value, and a later read returns the new one
void test_cover_register_overlap(Env& env) {
  env.traffic.axil_ready = 1.0;
  start(env);
  Random& random = env.random();
  const uint32_t ring_word = msm::reg::kRing + 64 * 5 + 4 * 3;
  env.write_checked(ring_word, static_cast<uint32_t>(random.next()));
  for (uint32_t lag = 0; lag < 4; ++lag) {
    for (uint32_t address : {ring_word, msm::reg::kIrqEnable}) {
      std::optional<uint32_t> old_value;
      env.registers.read(address, old_value);
      const uint32_t data = static_cast<uint32_t>(random.next());
      const uint8_t write_resp = env.registers.write(address, data, 0xF);
      std::optional<uint32_t> new_value;
      const uint8_t read_resp = env.registers.read(address, new_value);
      if (!old_value || !new_value) {
        env.error("test construction: the register model does not hold the register");
        return;
      }

      RegisterDriver::Access write;
      write.write = true;
      write.address = address;
      write.data = data;
      RegisterDriver::Access read;
      read.address = address;
      env.axil.start(&write, true);
      env.run(lag);
      env.axil.start(&read, true);
      env.wait_until([&] { return write.done && read.done; }, 20000, "overlapping write and read");

      char text[160];
      if (write.resp != write_resp || read.resp != read_resp) {
        std::snprintf(text, sizeof text, "0x%04x lag %u: responses %u and %u, expected %u and %u", address, lag,
                      write.resp, read.resp, write_resp, read_resp);
        env.error(text);
      }
      if (read.read_data != *old_value && read.read_data != *new_value) {
        std::snprintf(text, sizeof text, "0x%04x lag %u: read 0x%08x, neither the old 0x%08x nor the new 0x%08x",
                      address, lag, read.read_data, *old_value, *new_value);
        env.error(text);
      }
      env.read_checked(address);
    }
  }
  finish(env);
}

// stops that land at every step of a job's intake, first while a third job
// waits for a table-descriptor half behind a stalled job and a queued one,
// then one cycle later each time after the RING_PROD write of a single job
// whose table list answers after a fixed latency. A job is either taken and
// complete at STATUS.halted, or left with at most its table list read and run
// once intake reopens.
void test_cover_stop_intake(Env& env) {
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 40;
  env.traffic.axil_ready = 1.0;
  Bench bench(env);
  const msm::MapEntry entry = bench.place_mixed(4, 64, 2, 24);
  const uint32_t rows = table_rows(entry);

  Bags long_bags;
  for (uint32_t s = 0; s < 600; ++s) long_bags.push_back({bench.work.random_bag(env.random().range(0, 3), rows)});
  env.submit(bench.job(0xCE0, {TableUse{4}}, long_bags), false);
  for (uint32_t j = 1; j < 3; ++j) {
    Bags bags;
    for (uint32_t s = 0; s < 3; ++s) bags.push_back({bench.work.random_bag(env.random().range(0, 3), rows)});
    env.submit(bench.job(0xCE0 + j, {TableUse{4}}, bags), false);
  }
  env.sink.hold = true;
  env.advance_producer();
  env.run(8000);
  const JobRecord& waiting = *env.jobs[2];
  if (!env.host.lines_read.count(env.jobs[1]->result.desc.table_list / 64) ||
      env.host.lines_read.count(waiting.result.desc.table_list / 64)) {
    env.error("test construction: the third job is not waiting for a descriptor half");
  }
  write_now(env, msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  env.run(200);
  env.sink.hold = false;
  wait_halted(env);
  env.poll_consumer();
  if (env.jobs_done != 2) env.error(std::to_string(env.jobs_done) + " jobs completed at STATUS.halted, expected 2");
  check_not_taken(env, waiting);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);

  uint32_t taken = 0;
  uint32_t left = 0;
  for (uint32_t lag = 0; lag < 100; ++lag) {
    Bags bags;
    for (uint32_t s = 0; s < 2; ++s) bags.push_back({bench.work.random_bag(env.random().range(1, 4), rows)});
    env.submit(bench.job(0xD00 + lag, {TableUse{4}}, bags), false);
    const size_t done_before = env.jobs_done;
    env.advance_producer();
    env.run(lag);
    write_now(env, msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
    wait_halted(env);
    env.poll_consumer();
    if (env.jobs_done == done_before + 1) {
      ++taken;
    } else {
      ++left;
      check_not_taken(env, *env.jobs.back());
    }
    env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
    finish(env);
  }
  std::printf("  %u jobs taken before the stop, %u left in the ring\n", taken, left);
  if (!taken || !left) env.error("test construction: the stops did not span the intake of a job");
  check_landing_idle(env);
}

const TestRegistration registration({
    {"cover_sched_cases", test_cover_sched_cases, 600000},
    {"cover_landing_credits", test_cover_landing_credits, 800000},
    {"cover_output_hold", test_cover_output_hold, 600000},
    {"cover_tlist_page", test_cover_tlist_page, 400000},
    {"cover_job_queue", test_cover_job_queue, 600000},
    {"cover_int8_scales", test_cover_int8_scales, 400000},
    {"cover_long_latency", test_cover_long_latency, 600000},
    {"cover_memory_bitmap", test_cover_memory_bitmap, 800000},
    {"cover_long_interval", test_cover_long_interval, 1500000},
    {"cover_register_overlap", test_cover_register_overlap, 200000},
    {"cover_stop_intake", test_cover_stop_intake, 2000000},
});

}  // namespace

}  // namespace tb
