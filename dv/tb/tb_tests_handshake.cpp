#include <array>
#include <string>
#include <vector>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;

// Vectors of one or two FP32 beats from bags that are mostly empty or a
// single row, so the output stage takes last beats in consecutive cycles and
// slot credits return one a cycle. The first job runs at full output rate,
// the second with the stream held often enough to fill every bag slot.
void test_handshake_short_bags(Env& env) {
  start(env);
  Workload work(env);
  const uint32_t dims[] = {1, 16, 17, 16};
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < 4; ++t) {
    const msm::MapEntry entry = mixed_table(work, dims[t], RowFormat::kFp32, 2, 16, t % 2 == 1);
    env.commit_map(0, 50 + t, entry);
    uses.push_back(TableUse{50 + t});
  }
  work.flush_tier();

  for (uint32_t pass = 0; pass < 2; ++pass) {
    env.traffic.stream_tready = pass == 0 ? 1.0 : 0.25;
    Bags bags(512);
    for (auto& sample : bags) {
      for (size_t t = 0; t < uses.size(); ++t) {
        const uint32_t pick = env.random().below(20);
        const uint32_t length = pick < 12 ? 0 : pick < 19 ? 1 : 2;
        sample.push_back(work.random_bag(length, 32));
      }
    }
    JobOptions options;
    options.tag = 0x500 + pass;
    env.submit(work.build_job(options, uses, bags));
    finish(env);
  }
}

// Map read-backs of the copy a running job looks up, and commits to the other
// copy, one after another on the register port, so that map commands keep
// meeting the job's lookups at the map's single port. Both copies hold the
// same tables, and each copy is rewritten with its own entries, so the jobs'
// results do not depend on where the commands fall.
void test_handshake_map_commands(Env& env) {
  start(env);
  env.traffic.stream_tready = 0.5;
  Workload work(env);
  const uint32_t numbers[] = {5, 9, 14, 22};
  std::array<std::vector<msm::MapEntry>, 2> copies;
  for (uint32_t t = 0; t < 4; ++t) {
    const msm::MapEntry entry = mixed_table(work, 32 + 32 * t, RowFormat::kBf16, 4, 12, t % 2 == 0);
    for (unsigned copy = 0; copy < 2; ++copy) {
      copies[copy].push_back(entry);
      env.commit_map(copy, numbers[t], entry);
    }
  }
  work.flush_tier();

  std::vector<TableUse> uses;
  for (uint32_t number : numbers) uses.push_back(TableUse{number});
  for (unsigned copy = 0; copy < 2; ++copy) {
    Bags bags(384);
    for (auto& sample : bags) {
      for (size_t t = 0; t < uses.size(); ++t) sample.push_back(work.random_bag(env.random().range(0, 6), 48));
    }
    JobOptions options;
    options.tag = 0x510 + copy;
    options.copy = copy;
    env.submit(work.build_job(options, uses, bags));

    uint32_t readbacks = 0;
    uint32_t commits = 0;
    while (env.jobs_done < env.jobs.size()) {
      const uint32_t t = env.random().below(4);
      if (env.random().below(8) == 0) {
        env.commit_map(1 - copy, numbers[t], copies[1 - copy][t]);
        ++commits;
      } else {
        env.write_checked(msm::reg::kMapCmd, numbers[t] | (copy << 8));
        env.read_checked(msm::reg::kMapMeta);
        env.read_checked(msm::reg::kMapStage + 4 * env.random().below(msm::reg::kStageWords));
        ++readbacks;
      }
      env.poll_consumer();
    }
    if (readbacks < 100 || commits < 2) {
      env.error("test construction: " + std::to_string(readbacks) + " read-backs and " + std::to_string(commits) +
                " commits while the job ran");
    }
    finish(env);
  }
}

const TestRegistration registration({
    {"handshake_short_bags", test_handshake_short_bags, 600000},
    {"handshake_map_commands", test_handshake_map_commands, 1500000},
});

}  // namespace

}  // namespace tb
