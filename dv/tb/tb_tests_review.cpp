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

void slow_host(Env& env) {
  env.traffic.host_latency_min = 300;
  env.traffic.host_latency_max = 600;
}

void fixed_memories(Env& env) {
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 400;
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 400;
}

std::vector<TableUse> place_tables(Bench& bench, uint32_t first, uint32_t count, uint32_t ranges,
                                   uint32_t rows_per_range) {
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < count; ++t) {
    const uint32_t dim = 32 + 32 * ((first + t) % 4);
    bench.place_mixed(first + t, dim, ranges, rows_per_range, RowFormat::kBf16, t % 2);
    TableUse use{first + t};
    use.mode = static_cast<PoolMode>(t % 3);
    uses.push_back(use);
  }
  return uses;
}

Bags random_bags(Env& env, Workload& work, uint32_t batch, size_t tables, uint32_t rows, uint32_t min_length,
                 uint32_t max_length) {
  Bags bags(batch);
  for (auto& sample : bags) {
    for (size_t t = 0; t < tables; ++t) {
      sample.push_back(work.random_bag(env.random().range(min_length, max_length), rows));
    }
  }
  return bags;
}

// copies a table's offsets array to a fresh line at the given byte offset
// within it and points the descriptor there
void move_offsets(Env& env, Workload& work, const msm::JobDesc& job, uint32_t position, uint32_t byte_in_line) {
  msm::TableDesc desc = read_table(env, job, position);
  std::vector<uint32_t> offsets(job.batch + 1);
  env.host.memory.read(desc.offsets, offsets.data(), 4 * offsets.size());
  desc.offsets = work.alloc_host(4ull * offsets.size() + 64) + byte_in_line;
  env.host.memory.write(desc.offsets, offsets.data(), 4 * offsets.size());
  write_table(env, job, position, desc);
}

void wait_halted(Env& env) {
  env.wait_until([&] { return (env.read(msm::reg::kStatus) & 3) == 3; }, 2000000, "STATUS.halted");
}

// A (T = 4, B = 512), B (T = 4, B = 8), C (T = 4, B = 512) queued together;
// the sink holds tready low for 20,000 cycles once admission has reached
// A's last samples, so that A's last walk entries wait while B is taken and
// C's list and first offsets rounds are read
void test_review_half_reuse(Env& env) {
  fixed_memories(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 10, 4, 4, 16);
  std::vector<TableUse> reversed(uses.rbegin(), uses.rend());
  const uint32_t rows = 64;
  // the hold starts with the output this many samples before A's last one,
  // so that admission stops on one of A's last samples after the 64 bag
  // slots fill; several positions cover the depth of the walk's queue
  const uint32_t leads[] = {17, 19, 24};
  for (uint32_t pass = 0; pass < 3; ++pass) {
    const uint32_t tag = 0x300 + 0x10 * pass;
    const size_t first_job = env.jobs.size();
    env.submit(bench.job(tag, uses, random_bags(env, bench.work, 512, uses.size(), rows, 0, 2)), false);
    env.submit(bench.job(tag + 1, uses, random_bags(env, bench.work, 8, uses.size(), rows, 0, 2)), false);
    env.submit(bench.job(tag + 2, reversed, random_bags(env, bench.work, 512, reversed.size(), rows, 0, 2)), false);
    const uint64_t before = env.sink.vectors;
    env.advance_producer();

    const uint64_t hold_at = before + 4ull * (512 - leads[pass]);
    env.wait_until([&] { return env.sink.vectors >= hold_at; }, 900000, "A's last samples");
    env.sink.hold = true;
    env.run(20000);
    // the hold is long enough for C's list and first offsets to be read
    const msm::JobResult& last = env.jobs[first_job + 2]->result;
    for (const auto& table : last.table_list) {
      if (!env.host.lines_read.count(table.offsets / 64)) {
        env.error("test construction: C's first offsets were not read during the hold");
        break;
      }
    }
    env.sink.hold = false;
    finish(env);
    for (size_t j = first_job; j < env.jobs.size(); ++j) {
      if (env.jobs[j]->result.aborted) env.error("test construction: a job was aborted");
    }
  }
  check_landing_idle(env);
}

// one job of T = 8 whose offsets arrays start at a different word of their
// first line in every table, bags of 0 to 2 rows, and a few malformed bags
void test_review_unaligned_offsets(Env& env) {
  env.traffic.host_latency_min = 4;
  env.traffic.host_latency_max = 300;
  Bench bench(env);
  const auto uses = place_tables(bench, 30, 8, 4, 12);
  const uint32_t batch = 200;
  const msm::JobDesc job = bench.job(0x320, uses, random_bags(env, bench.work, batch, uses.size(), 48, 0, 2));
  const uint32_t starts[] = {0, 4, 32, 60, 8, 44, 20, 56};
  for (uint32_t t = 0; t < 8; ++t) move_offsets(env, bench.work, job, t, starts[t]);

  // an offset far above its neighbours makes the bag before it too long and
  // the bag after it negative
  Random& random = env.random();
  uint32_t bad = 0;
  for (uint32_t t = 0; t < 8; t += 3) {
    const msm::TableDesc desc = read_table(env, job, t);
    const uint32_t sample = random.range(1, batch - 1);
    env.host.memory.write32(desc.offsets + 4ull * sample, 0x00F00000u + random.below(1000));
    ++bad;
  }
  env.submit(job);
  finish(env);
  uint32_t logged = 0;
  for (const auto& entry : env.jobs.back()->result.log) logged += (entry.cause & msm::kCauseBagBad) != 0;
  if (logged < 2 * bad) env.error("test construction: fewer bag_bad entries expected than malformed bags made");
  check_landing_idle(env);
}

// a long job A, then X aborted or empty, then good jobs C and D, for each
// kind of X: unconfigured table, table-list error response, T = 0, and
// three jobs of B = 0
void test_review_abort_between(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 40, 2, 4, 16);
  const std::vector<TableUse> one{uses[0]};
  for (uint32_t kind = 0; kind < 4; ++kind) {
    const uint32_t tag = 0x340 + 0x10 * kind;
    const size_t first_job = env.jobs.size();
    env.submit(bench.job(tag, one, random_bags(env, bench.work, 2000, 1, 64, 0, 2)), false);
    switch (kind) {
      case 0: {
        std::vector<TableUse> with_bad = uses;
        with_bad.push_back(TableUse{200});
        env.submit(bench.job(tag + 1, with_bad, random_bags(env, bench.work, 6, with_bad.size(), 64, 0, 4)), false);
        break;
      }
      case 1: {
        const msm::JobDesc bad = bench.job(tag + 1, uses, random_bags(env, bench.work, 6, uses.size(), 64, 0, 4));
        env.host.read_errors.set(bad.table_list + 64 * (uses.size() - 1), msm::reg::kSlvErr);
        env.submit(bad, false);
        break;
      }
      case 2:
        env.submit(bench.job(tag + 1, {}, Bags(6)), false);
        break;
      default:
        for (uint32_t j = 0; j < 3; ++j) env.submit(bench.job(tag + 1 + j, uses, Bags{}), false);
        break;
    }
    env.submit(bench.job(tag + 8, uses, random_bags(env, bench.work, 10, uses.size(), 64, 0, 4)), false);
    env.submit(bench.job(tag + 9, uses, random_bags(env, bench.work, 10, uses.size(), 64, 0, 4)), false);
    env.advance_producer();
    finish(env);
    const bool aborts = kind < 3;
    if (env.jobs[first_job + 1]->result.aborted != aborts) {
      env.error("test construction: the job after A was " + std::string(aborts ? "not " : "") + "aborted");
    }
  }
  check_landing_idle(env);
}

// three jobs of T = 256 with different lists, each list read while the job
// before is walked
void test_review_max_tables_overlap(Env& env) {
  slow_host(env);
  Bench bench(env);
  const uint32_t count = 32;
  std::vector<TableUse> placed;
  for (uint32_t t = 0; t < count; ++t) {
    const uint32_t dim = 32 * (1 + t % 8);
    bench.place_mixed(100 + t, dim, 2, 8, RowFormat::kBf16, t % 2);
    TableUse use{100 + t};
    use.mode = static_cast<PoolMode>(t % 3);
    placed.push_back(use);
  }
  const uint32_t steps[] = {7, 5, 11};
  const uint32_t batches[] = {3, 2, 2};
  std::vector<msm::JobDesc> descs;
  for (uint32_t j = 0; j < 3; ++j) {
    std::vector<TableUse> list;
    for (uint32_t t = 0; t < 256; ++t) list.push_back(placed[(t * steps[j] + j) % count]);
    descs.push_back(bench.job(0x380 + j, list, random_bags(env, bench.work, batches[j], list.size(), 16, 0, 2)));
    env.submit(descs.back(), false);
  }
  env.advance_producer();
  const uint64_t last_line = descs[1].table_list / 64 + 255;
  const size_t first_vectors = env.jobs[0]->result.vectors.size();
  env.wait_until([&] { return env.host.lines_read.count(last_line) || env.sink.vectors >= first_vectors; }, 900000,
                 "the second job's table-list read");
  if (env.sink.vectors >= first_vectors) {
    env.error("test construction: the first job ended before the second list was read");
  }
  finish(env);
  check_landing_idle(env);
}

// a job queued while stopped and halted; then the block is reset alone and
// accessed in the first cycle after the reset
void test_review_stopped_prod(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 60, 3, 4, 8);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  wait_halted(env);

  env.submit(bench.job(0x3A0, uses, random_bags(env, bench.work, 4, uses.size(), 32, 0, 4)));
  if ((env.read(msm::reg::kStatus) & 3) != 3) env.error("STATUS.halted cleared by a RING_PROD write while stopped");
  uint32_t requests = 0;
  for (uint32_t i = 0; i < 2000; ++i) {
    env.cycle();
    requests += env.top().m_axi_host_arvalid;
  }
  if (requests) env.error("host ar: a read was requested with CTRL.stop set and the ring advanced");
  if ((env.read(msm::reg::kStatus) & 3) != 3) env.error("STATUS.halted 0 after a RING_PROD write while stopped");
  if (env.host.outstanding()) env.error("a host transaction is outstanding while halted");
  env.poll_consumer();
  if (env.jobs_done != 0) env.error("a job completed while stopped");
  check_not_taken(env, *env.jobs[0]);

  env.reset_block_alone();
  RegisterDriver::Access access;
  access.address = msm::reg::kId;
  env.axil.start(&access, true);
  LoadDriver::Burst write;
  write.write = true;
  write.id = 5;
  write.address = 64 * 300;
  write.data.resize(1);
  for (auto& byte : write.data[0]) byte = static_cast<uint8_t>(env.random().next());
  write.strobes.assign(1, ~0ull);
  env.load.start(&write);
  env.wait_until([&] { return access.done && write.done; }, 5000, "first-cycle accesses");
  if (access.read_data != msm::reg::kIdValue || access.resp) env.error("register read in the first cycle failed");
  if (write.resp) env.error("load write in the first cycle failed");
  env.tier.write_line(300, write.data[0].data(), ~0ull);

  // the queued job was discarded and the maps cleared; the block runs a new one
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  const auto again = place_tables(bench, 63, 3, 4, 8);
  bench.run(0x3A1, again, random_bags(env, bench.work, 6, again.size(), 32, 0, 4));
  check_landing_idle(env);
}

// stop while job K's table list is being read, K's first descriptor naming
// a table with D = 0; once halted the descriptor is rewritten to a
// configured table and K runs with it
void test_review_list_rewrite(Env& env) {
  slow_host(env);
  Bench bench(env);
  const auto uses = place_tables(bench, 70, 4, 4, 16);
  const msm::JobDesc running = bench.job(0x3C0, uses, random_bags(env, bench.work, 16, uses.size(), 64, 0, 30));
  const msm::JobDesc next = bench.job(0x3C1, uses, random_bags(env, bench.work, 6, uses.size(), 64, 0, 30));
  env.submit(running, false);
  env.submit(next, false);

  // the model expects the good list; the ring sees a bad first descriptor
  const msm::TableDesc good = read_table(env, next, 0);
  msm::TableDesc bad = good;
  bad.table = 250;
  write_table(env, next, 0, bad);
  env.advance_producer();

  const size_t running_vectors = env.jobs[0]->result.vectors.size();
  env.wait_until([&] { return env.host.lines_read.count(next.table_list / 64) || env.sink.vectors >= running_vectors; },
                 2000000, "job K's table-list read");
  if (env.sink.vectors >= running_vectors) env.error("test construction: the running job ended before K was read");
  const uint64_t requested = env.now();
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  if (env.now() - requested >= env.traffic.host_latency_min) {
    env.error("test construction: K's list read may have completed before the stop");
  }
  wait_halted(env);
  env.poll_consumer();
  if (env.jobs_done != 1) env.error(std::to_string(env.jobs_done) + " jobs completed at STATUS.halted, expected 1");
  check_not_taken(env, *env.jobs[1]);

  write_table(env, next, 0, good);
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish(env);
  check_landing_idle(env);
}

const TestRegistration registration({
    {"review_half_reuse", test_review_half_reuse, 1000000},
    {"review_unaligned_offsets", test_review_unaligned_offsets, 400000},
    {"review_abort_between", test_review_abort_between, 1000000},
    {"review_max_tables_overlap", test_review_max_tables_overlap, 600000},
    {"review_stopped_prod", test_review_stopped_prod, 300000},
    {"review_list_rewrite", test_review_list_rewrite, 600000},
});

}  // namespace

}  // namespace tb
