#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

// host reads take long enough that the next job's descriptor, table list and
// offsets are still in flight when the current job's last bags leave
void slow_host(Env& env) {
  env.traffic.host_latency_min = 300;
  env.traffic.host_latency_max = 600;
}

std::vector<TableUse> place_tables(Bench& bench, uint32_t first, uint32_t count, uint32_t rows_per_range,
                                   unsigned copy = 0) {
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < count; ++t) {
    const uint32_t dim = 32 + 32 * ((first + t) % 4);
    bench.place_mixed(first + t, dim, 4, rows_per_range, RowFormat::kBf16, t % 2, copy);
    TableUse use{first + t};
    use.mode = static_cast<PoolMode>(t % 3);
    uses.push_back(use);
  }
  return uses;
}

Bags random_bags(Env& env, Workload& work, uint32_t batch, size_t tables, uint32_t rows, uint32_t max_length) {
  Bags bags(batch);
  for (auto& sample : bags) {
    for (size_t t = 0; t < tables; ++t) sample.push_back(work.random_bag(env.random().range(0, max_length), rows));
  }
  return bags;
}

// a good job, one aborted on a table-list read error, another good job
void test_jobs_tlist_error_between(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 10, 4, 24);
  env.submit(bench.job(0x1A0, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30)), false);
  const msm::JobDesc bad = bench.job(0x1A1, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30));
  env.host.read_errors.set(bad.table_list + 64 * (uses.size() - 1), msm::reg::kSlvErr);
  env.submit(bad, false);
  env.submit(bench.job(0x1A2, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30)), false);
  env.advance_producer();
  finish(env);
  if (!env.jobs[1]->result.aborted) env.error("test construction: the middle job was not aborted");
  check_landing_idle(env);
}

// a good job, one naming a table that its copy leaves unconfigured, another
// good job
void test_jobs_unconfigured_between(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 20, 4, 24);
  bench.place_mixed(99, 64, 2, 8, RowFormat::kBf16, false, 1);
  env.submit(bench.job(0x1B0, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30)), false);
  std::vector<TableUse> with_bad = uses;
  with_bad.insert(with_bad.begin() + 2, TableUse{99});
  env.submit(bench.job(0x1B1, with_bad, random_bags(env, bench.work, 10, with_bad.size(), 16, 30)), false);
  env.submit(bench.job(0x1B2, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30)), false);
  env.advance_producer();
  finish(env);
  if (!env.jobs[1]->result.aborted) env.error("test construction: the middle job was not aborted");
  check_landing_idle(env);
}

// empty batches between good jobs, one of them naming an unconfigured table,
// which does not matter with B = 0
void test_jobs_batch_zero_between(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 30, 3, 24);
  env.submit(bench.job(0x1C0, uses, random_bags(env, bench.work, 10, uses.size(), 96, 30)), false);
  env.submit(bench.job(0x1C1, uses, Bags{}), false);
  env.submit(bench.job(0x1C2, uses, random_bags(env, bench.work, 8, uses.size(), 96, 30)), false);
  env.submit(bench.job(0x1C3, {TableUse{250}}, Bags{}), false);
  JobOptions memory;
  memory.memory_mode = true;
  env.submit(bench.job(0x1C4, uses, Bags{}, memory), false);
  env.submit(bench.job(0x1C5, uses, random_bags(env, bench.work, 8, uses.size(), 96, 30), memory), false);
  env.advance_producer();
  finish(env);
  check_landing_idle(env);
}

// job j on copy 0 and j + 1 on copy 1 with the tiers of every table swapped;
// copy 0 is rewritten as soon as j completes, while j + 1 drains, and job
// j + 2 on the new copy 0 is queued behind it
void test_jobs_copy_boundary(Env& env) {
  slow_host(env);
  env.traffic.stream_tready = 0.5;
  Bench bench(env);
  const uint32_t numbers[] = {40, 41, 42, 43};
  std::vector<TableUse> uses;
  for (unsigned copy = 0; copy < 2; ++copy) {
    for (uint32_t t = 0; t < 4; ++t) bench.place_mixed(numbers[t], 64 + 32 * t, 4, 24, RowFormat::kBf16, (copy + t) % 2, copy);
  }
  for (uint32_t t = 0; t < 4; ++t) uses.push_back(TableUse{numbers[t]});
  JobOptions on_copy1;
  on_copy1.copy = 1;
  env.submit(bench.job(0x1D0, uses, random_bags(env, bench.work, 8, uses.size(), 96, 30)), false);
  env.submit(bench.job(0x1D1, uses, random_bags(env, bench.work, 24, uses.size(), 96, 40), on_copy1), false);
  env.advance_producer();

  env.wait_until([&] {
    env.poll_consumer();
    return !env.registers.copy_in_use(0);
  }, 2000000, "job on copy 0 to complete");
  for (uint32_t t = 0; t < 4; ++t) {
    bench.commit(numbers[t], mixed_table(bench.work, 16 + 48 * t, RowFormat::kBf16, 3, 20, t % 2 == 0));
  }
  env.submit(bench.job(0x1D2, uses, random_bags(env, bench.work, 8, uses.size(), 60, 30)));
  env.poll_consumer();
  if (env.jobs_done > 1) env.error("test construction: the job on copy 1 completed before copy 0 was rewritten");
  finish(env);
  check_landing_idle(env);
}

// CTRL.stop while the job after the running one is being prefetched: the
// running job completes, the next is not started and nothing is left
// outstanding, and the next runs once the stop is cleared
void test_jobs_stop_prefetch(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 50, 4, 24);
  const msm::JobDesc running = bench.job(0x1E0, uses, random_bags(env, bench.work, 12, uses.size(), 96, 30));
  const msm::JobDesc next = bench.job(0x1E1, uses, random_bags(env, bench.work, 6, uses.size(), 96, 30));
  env.submit(running, false);
  env.submit(next, false);
  env.advance_producer();
  // the stop goes out once the next job's table list has been requested
  // while the running job still has vectors to send
  const size_t running_vectors = env.jobs[0]->result.vectors.size();
  env.wait_until([&] { return env.host.lines_read.count(next.table_list / 64) || env.sink.vectors >= running_vectors; },
                 2000000, "the next job's table-list read");
  if (env.sink.vectors >= running_vectors) env.error("test construction: the running job ended before the next was read");
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  env.wait_until([&] { return (env.read(msm::reg::kStatus) & 3) == 3; }, 2000000, "STATUS.halted");
  env.poll_consumer();
  if (env.jobs_done != 1) {
    env.error(std::to_string(env.jobs_done) + " jobs completed at STATUS.halted, expected the running one only");
  }
  if (env.host.outstanding() || env.table0.outstanding() || env.table1.outstanding()) {
    env.error("a transaction is outstanding at STATUS.halted");
  }
  check_not_taken(env, *env.jobs[1]);
  env.run(2000);
  env.poll_consumer();
  if (env.jobs_done != 1) env.error("a job completed while stopped");
  if (env.sink.vectors != env.jobs[0]->result.vectors.size()) env.error("vectors of the next job left while stopped");
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);
  check_landing_idle(env);
}

// many small jobs, stream and memory output mixed, bags of 0 to 8 rows
void test_random_job_stream(Env& env) {
  slow_host(env);
  Bench bench(env);
  Random& random = env.random();
  const auto uses = place_tables(bench, 60, 3, 8);
  const uint32_t count = 48;
  for (uint32_t j = 0; j < count; ++j) {
    std::vector<TableUse> tables(uses.begin(), uses.begin() + random.range(1, 3));
    JobOptions options;
    options.memory_mode = random.chance(0.5);
    options.bf16_out = random.chance(0.5);
    env.submit(bench.job(0x1F00 + j, tables, random_bags(env, bench.work, random.range(1, 4), tables.size(), 32, 8),
                         options),
               false);
  }
  env.advance_producer();
  finish(env);
  uint32_t memory_jobs = 0;
  for (const auto& record : env.jobs) memory_jobs += record->result.desc.memory_mode;
  std::printf("  %u jobs, %u in memory mode\n", count, memory_jobs);
  check_landing_idle(env);
}

const TestRegistration registration({
    {"jobs_tlist_error_between", test_jobs_tlist_error_between, 600000},
    {"jobs_unconfigured_between", test_jobs_unconfigured_between, 600000},
    {"jobs_batch_zero_between", test_jobs_batch_zero_between, 600000},
    {"jobs_copy_boundary", test_jobs_copy_boundary, 1000000},
    {"jobs_stop_prefetch", test_jobs_stop_prefetch, 600000},
    {"random_job_stream", test_random_job_stream, 1500000},
});

}  // namespace

}  // namespace tb
