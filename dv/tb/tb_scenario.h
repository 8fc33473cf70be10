#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"
#include "tb_workload.h"

namespace tb {

void start(Env& env, uint32_t ctrl = msm::reg::kCtrlEnable);
void finish(Env& env, bool counters = true);

// with every job complete no landing line is in use: LAND_OCC holds still
// and a LAND_PEAK write leaves it at 0
void check_landing_idle(Env& env);

// a job not taken has had at most its table list read
void check_not_taken(Env& env, const JobRecord& job);

// a table with alternating off-chip and on-chip ranges
msm::MapEntry mixed_table(Workload& work, uint32_t dim, msm::RowFormat format, uint32_t ranges,
                          uint32_t rows_per_range, bool onchip_first = false, int32_t exp_offset = 0);

// a row format of the random tests: one of all six, or of the four older
// ones when the FP8 draws are turned off (+fp8=0)
msm::RowFormat random_format(Env& env);
// a table's exponent offset, -16 to 15
int32_t random_exp_offset(Env& env);

// rows per range for random tables, smaller at the reduced tier size so that
// three jobs of on-chip ranges fit in the tier
uint32_t tier_scaled(uint32_t rows);

uint32_t table_rows(const msm::MapEntry& entry);

// rows of one tier of a mixed table
std::vector<uint32_t> rows_on(const msm::MapEntry& entry, msm::Tier tier);

// several tables of one format on both tiers, random bags
struct Scenario {
  uint32_t tables = 1;
  uint32_t batch = 8;
  uint32_t min_length = 0;
  uint32_t max_length = 40;
  std::vector<uint32_t> dims{128};
  msm::RowFormat format = msm::RowFormat::kBf16;
  // exponent offset of table t, taken in turn like dims
  std::vector<int32_t> exp_offsets{0};
  std::vector<msm::PoolMode> modes{msm::PoolMode::kSum};
  bool bf16_out = false;
  bool memory_mode = false;
  uint32_t ranges = 4;
  uint32_t rows_per_range = 24;
  unsigned copy = 0;
  uint32_t first_table = 0;
  uint32_t tag = 1;
};

// table descriptor at a position of a job's table list in host memory
msm::TableDesc read_table(Env& env, const msm::JobDesc& job, uint32_t position = 0);
void write_table(Env& env, const msm::JobDesc& job, uint32_t position, const msm::TableDesc& desc);

msm::JobDesc scenario_job(Env& env, Workload& work, const Scenario& scenario, bool configure = true);
void run_scenario(Env& env, const Scenario& scenario);

// the frame of most directed tests: the block reset and enabled, tables
// placed and committed, jobs built from explicit bags, then the checks of
// finish() once every job has completed
class Bench {
 public:
  explicit Bench(Env& env, uint32_t ctrl = msm::reg::kCtrlEnable);

  msm::MapEntry place(uint32_t number, uint32_t dim, const std::vector<RangePlan>& plan, unsigned copy = 0,
                      int32_t exp_offset = 0);
  msm::MapEntry place_mixed(uint32_t number, uint32_t dim, uint32_t ranges, uint32_t rows_per_range,
                            msm::RowFormat format = msm::RowFormat::kBf16, bool onchip_first = false,
                            unsigned copy = 0, int32_t exp_offset = 0);
  msm::MapEntry commit(uint32_t number, const msm::MapEntry& entry, unsigned copy = 0);

  // loads pending tier rows, then lays out the job's CSR arrays
  msm::JobDesc job(uint32_t tag, const std::vector<TableUse>& tables, const Bags& bags, JobOptions options = {});

  // one job submitted and run to completion with every check
  void run(uint32_t tag, const std::vector<TableUse>& tables, const Bags& bags, JobOptions options = {});

  Env& env;
  Workload work;
};

}  // namespace tb
