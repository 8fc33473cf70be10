#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <stdexcept>

#include "msm_fp.h"
#include "tb_backward.h"
#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::PoolMode;
using msm::RowFormat;
using msm::Tier;

// one figure as a PERF line; below its target the test fails
void report_figure(Env& env, const std::string& name, double value, double target) {
  const bool met = value >= target;
  std::printf("  PERF %-34s %8.3f target >= %.3f %s\n", name.c_str(), value, target, met ? "PASS" : "MISS");
  if (!met) {
    char text[160];
    std::snprintf(text, sizeof text, "%s %.3f misses its target >= %.3f", name.c_str(), value, target);
    env.error(text);
  }
}

// SGD and Adagrad over FP32, BF16 and FP16 rows on both tiers, FP32 and BF16
// gradients, with and without factors, four jobs back to back
void test_backward_formats(Env& env) {
  Bench bench(env);
  std::vector<std::pair<uint32_t, msm::MapEntry>> tables;
  tables.push_back({20, place_table(bench, 20, 100, {{24, Tier::kOffChip, RowFormat::kFp32},
                                                      {24, Tier::kOnChip, RowFormat::kFp32}})});
  tables.push_back({21, place_table(bench, 21, 128, {{24, Tier::kOnChip, RowFormat::kBf16},
                                                      {24, Tier::kOffChip, RowFormat::kBf16}})});
  tables.push_back({22, place_table(bench, 22, 40, {{24, Tier::kOffChip, RowFormat::kFp16},
                                                     {24, Tier::kOnChip, RowFormat::kFp16},
                                                     {24, Tier::kOffChip, RowFormat::kFp32}})});
  bench.work.flush_tier();
  const struct {
    bool adagrad;
    bool bf16_grad;
    bool factors;
  } runs[] = {{false, false, false}, {false, true, true}, {true, false, true}, {true, true, false}};
  uint32_t tag = 0x9100;
  for (const auto& run : runs) {
    std::vector<GradientTable> gradients;
    for (const auto& [number, entry] : tables) {
      GradientTable table =
          random_gradients(env, number, pick_rows(env, all_rows(entry), 20), 8, env.random().range(16, 64));
      table.factors = run.factors;
      table.state_word = env.random().below(16);
      gradients.push_back(table);
    }
    // before the first job, a correctable word in an on-chip target of
    // tables 21 and 22: a whole line, and outside the strobes of a partial
    // last line, whose read-modify-write reads the line again
    if (tag == 0x9100) {
      for (size_t t = 1; t < gradients.size(); ++t) {
        const msm::MapEntry& entry = tables[t].second;
        for (uint32_t row : gradients[t].rows) {
          const msm::RowLookup lookup = env.model.lookup(entry, row);
          if (lookup.tier != Tier::kOnChip) continue;
          env.inject_ecc(static_cast<uint32_t>(lookup.line) + lookup.lines - 1, 5, env.random().below(64));
          break;
        }
      }
    }
    BackwardJob options;
    options.tag = tag++;
    options.adagrad = run.adagrad;
    options.bf16_grad = run.bf16_grad;
    env.submit(backward_job(env, bench.work, options, gradients), false);
  }
  env.advance_producer();
  finish_backward(env, bench.work);
}

// one row referenced by every sample of a 2,048-sample batch, on each tier
void test_backward_every_sample(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry =
      place_table(bench, 3, 64, {{32, Tier::kOffChip, RowFormat::kBf16}, {32, Tier::kOnChip, RowFormat::kBf16}});
  bench.work.flush_tier();
  GradientTable table;
  table.number = 3;
  table.grad_rows = 2048;
  std::vector<uint32_t> every(2048);
  for (uint32_t s = 0; s < 2048; ++s) every[s] = s;
  table.rows = {1, 7, 40, 41};
  table.refs = {every, {5, 2047}, every, {0}};
  table.factors = true;
  BackwardJob options;
  options.tag = 0x9200;
  options.bf16_grad = true;
  std::vector<GradientTable> tables{table};
  env.submit(backward_job(env, bench.work, options, tables));
  finish_backward(env, bench.work);
  (void)entry;
}

// the same gradient row several times in one bag and across consecutive bags,
// whose reads can merge, and consecutive rows sharing state lines
void test_backward_duplicate_refs(Env& env) {
  Bench bench(env);
  place_table(bench, 8, 128, {{64, Tier::kOffChip, RowFormat::kBf16}, {32, Tier::kOnChip, RowFormat::kFp16}});
  bench.work.flush_tier();
  GradientTable table;
  table.number = 8;
  table.grad_rows = 12;
  for (uint32_t row = 10; row < 80; row += env.random().range(1, 2)) {
    table.rows.push_back(row);
    const uint32_t shared = env.random().below(4);
    std::vector<uint32_t> refs{shared, shared};
    for (uint32_t k = env.random().below(5); k > 0; --k) refs.push_back(env.random().below(12));
    refs.push_back(shared);
    table.refs.push_back(refs);
  }
  BackwardJob options;
  options.tag = 0x9300;
  std::vector<GradientTable> tables{table};
  env.submit(backward_job(env, bench.work, options, tables));
  finish_backward(env, bench.work);
}

// a forward job listing table 5 twice (weighted sum, then mean) and table 9
// once, the backward job whose gradient arrays hold each position's rows, and
// the forward job again on the updated rows
void test_backward_table_twice(Env& env) {
  Bench bench(env);
  const msm::MapEntry five =
      place_table(bench, 5, 48, {{20, Tier::kOffChip, RowFormat::kBf16}, {20, Tier::kOnChip, RowFormat::kFp32}});
  const msm::MapEntry nine = place_table(bench, 9, 64, {{30, Tier::kOffChip, RowFormat::kFp16}});
  const uint32_t batch = 16;
  Bags bags(batch);
  for (uint32_t s = 0; s < batch; ++s) {
    for (uint32_t p = 0; p < 3; ++p) {
      const uint32_t rows = table_rows(p < 2 ? five : nine);
      bags[s].push_back(bench.work.random_bag(env.random().range(0, 6), rows));
    }
  }
  const std::vector<TableUse> uses{{5, PoolMode::kWeightedSum}, {5, PoolMode::kMean}, {9, PoolMode::kSum}};
  const msm::JobDesc forward = bench.job(0x9400, uses, bags);
  const msm::TableDesc weighted = read_table(env, forward, 0);

  // the references of each row: sample s of position p is gradient row p * B + s
  std::map<uint32_t, std::vector<uint32_t>> refs5, factors5, refs9;
  for (uint32_t s = 0; s < batch; ++s) {
    const uint32_t begin = env.host.memory.read32(weighted.offsets + 4ull * s);
    for (size_t i = 0; i < bags[s][0].size(); ++i) {
      refs5[bags[s][0][i]].push_back(s);
      factors5[bags[s][0][i]].push_back(env.host.memory.read32(weighted.weights + 4ull * (begin + i)));
    }
    for (uint32_t row : bags[s][1]) {
      refs5[row].push_back(batch + s);
      factors5[row].push_back(msm::fp32_reciprocal(static_cast<uint32_t>(bags[s][1].size())));
    }
    for (uint32_t row : bags[s][2]) refs9[row].push_back(s);
  }
  GradientTable table5;
  table5.number = 5;
  table5.grad_rows = 2 * batch;
  table5.factors = true;
  for (const auto& [row, refs] : refs5) {
    table5.rows.push_back(row);
    table5.refs.push_back(refs);
    table5.factor_values.push_back(factors5[row]);
  }
  GradientTable table9;
  table9.number = 9;
  table9.grad_rows = batch;
  for (const auto& [row, refs] : refs9) {
    table9.rows.push_back(row);
    table9.refs.push_back(refs);
  }
  std::vector<GradientTable> tables{table5, table9};
  BackwardJob options;
  options.tag = 0x9401;
  options.adagrad = false;
  env.submit(forward, false);
  env.submit(backward_job(env, bench.work, options, tables), false);
  env.submit(bench.job(0x9402, uses, bags), false);
  env.advance_producer();
  finish_backward(env, bench.work);
}

// an error response on the last beat of the last reference of the last row,
// and on the last beat of a middle row's last reference
void test_backward_last_beat_error(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = place_table(bench, 30, 128, {{128, Tier::kOffChip, RowFormat::kBf16}});
  std::vector<GradientTable> tables{random_gradients(env, 30, pick_rows(env, all_rows(entry), 24), 6, 200)};
  tables[0].refs.back().push_back(199);
  tables[0].refs[10].push_back(198);
  BackwardJob options;
  options.tag = 0x9500;
  const msm::JobDesc job = backward_job(env, bench.work, options, tables);
  const msm::BackwardTableDesc& desc = tables[0].desc;
  const uint32_t last_line = msm::gradient_lines(128, false) - 1;
  env.offchip_errors.set(desc.grad_addr + 64ull * (desc.grad_pitch * 199ull + last_line), 2);
  env.offchip_errors.set(desc.grad_addr + 64ull * (desc.grad_pitch * 198ull + last_line), 3);
  env.submit(job);
  finish_backward(env, bench.work);
}

// every row check of the front end: row order (equal and descending, and
// against a row without references), INT8 target, short stride, a row
// crossing a page, a tier row running past the tier, a row beyond the table,
// offsets decreasing and a reference at G
void test_backward_row_checks(Env& env) {
  Bench bench(env);
  Workload& work = bench.work;
  const uint32_t dim = 64;
  msm::MapEntry entry;
  entry.dim = dim;
  entry.count = 6;
  std::vector<uint8_t> row(16 * 64);
  auto off_range = [&](unsigned r, uint32_t last, RowFormat format, uint32_t stride, uint64_t base, uint32_t rows) {
    entry.ranges[r] = msm::Range{last, Tier::kOffChip, format, stride, base};
    const uint32_t lines = msm::row_lines(format, dim);
    for (uint32_t i = 0; i < rows; ++i) {
      work.fill_row(format, dim, row.data(), lines);
      env.offchip.write((base + uint64_t{i} * stride) * 64, row.data(), lines * 64);
    }
  };
  off_range(0, 31, RowFormat::kBf16, 2, work.alloc_offchip_lines(64, 64), 32);
  off_range(1, 39, RowFormat::kInt8, 2, work.alloc_offchip_lines(16, 64), 8);
  off_range(2, 47, RowFormat::kBf16, 1, work.alloc_offchip_lines(16, 64), 8);
  // stride 3 from line 60 of a page: row 49 starts at line 63 and crosses
  off_range(3, 55, RowFormat::kBf16, 3, work.alloc_offchip_lines(128, 64) + 60, 8);
  // the tier's last 7 lines hold rows 56 to 59, and row 59 runs past the end
  const uint32_t end_base = env.tier_lines - 7;
  entry.ranges[4] = msm::Range{59, Tier::kOnChip, RowFormat::kBf16, 2, end_base};
  std::vector<Line> end_lines(7);
  for (auto& line : end_lines) {
    work.fill_row(RowFormat::kBf16, 32, line.data(), 1);
  }
  env.load_lines(end_base, end_lines);
  const uint32_t fp32_base = work.alloc_tier_lines(16 * 4);
  entry.ranges[5] = msm::Range{75, Tier::kOnChip, RowFormat::kFp32, 4, fp32_base};
  std::vector<Line> fp32_lines(64);
  for (auto& line : fp32_lines) work.fill_row(RowFormat::kFp32, 16, line.data(), 1);
  env.load_lines(fp32_base, fp32_lines);
  bench.commit(40, entry);

  std::vector<GradientTable> tables(1);
  GradientTable& table = tables[0];
  table.number = 40;
  table.grad_rows = 40;
  table.rows = {1, 3, 3, 2, 5, 4, 6, 33, 41, 49, 50, 58, 59, 61, 80, 70, 71, 72, 74};
  for (size_t u = 0; u < table.rows.size(); ++u) {
    std::vector<uint32_t> refs(env.random().range(1, 3));
    for (auto& ref : refs) ref = env.random().below(40);
    table.refs.push_back(refs);
  }
  table.refs[4].clear();
  table.refs[6].push_back(40);
  table.refs[6].push_back(41);
  table.end_shift[16] = -static_cast<int64_t>(table.refs[16].size()) - 1;
  BackwardJob options;
  options.tag = 0x9600;
  options.bf16_grad = true;
  env.submit(backward_job(env, work, options, tables));
  finish(env);
  env.check_offchip();
  env.check_tier(0, work.tier_lines_used());
  env.check_tier(end_base, 7);
}

// error responses on the unique-row, offsets, references and factors reads,
// on target rows, state lines and gradient rows, and an uncorrectable word in
// a tier target
void test_backward_read_errors(Env& env) {
  Bench bench(env);
  Random& random = env.random();
  const msm::MapEntry entry = place_table(
      bench, 41, 32, {{64, Tier::kOffChip, RowFormat::kFp32}, {64, Tier::kOnChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  std::vector<GradientTable> tables{random_gradients(env, 41, pick_rows(env, all_rows(entry), 96), 4, 64)};
  tables[0].factors = true;
  BackwardJob options;
  options.tag = 0x9700;
  const msm::JobDesc job = backward_job(env, bench.work, options, tables);
  const msm::BackwardTableDesc& desc = tables[0].desc;
  const uint32_t count = desc.unique_count;
  env.host.read_errors.set(desc.rows + 4ull * (count / 4), 2);
  env.host.read_errors.set(desc.offsets + 4ull * (count / 2), 3);
  env.host.read_errors.set(desc.refs + 4ull * (count * 2), 2);
  env.host.read_errors.set(desc.factors_addr + 4ull * (count * 2 + 40), 2);
  // an off-chip target, a state line, a gradient row
  const uint32_t target = tables[0].rows[count * 3 / 4];
  const msm::RowLookup target_row = env.model.lookup(entry, target);
  if (target_row.tier == Tier::kOffChip) env.offchip_errors.set((target_row.line + 1) * 64, 2);
  env.offchip_errors.set(desc.state_addr + 4ull * tables[0].rows[count - 3], 3);
  env.offchip_errors.set(desc.grad_addr + 64ull * desc.grad_pitch * tables[0].refs[5][0], 2);
  // two flipped bits in one word of an on-chip target row
  for (uint32_t row : tables[0].rows) {
    const msm::RowLookup lookup = env.model.lookup(entry, row);
    if (lookup.tier == Tier::kOnChip && random.chance(0.3)) {
      const uint32_t line = static_cast<uint32_t>(lookup.line) + random.below(lookup.lines);
      const unsigned word = random.below(8);
      env.inject_ecc(line, word, 3);
      env.inject_ecc(line, word, 40);
      break;
    }
  }
  env.submit(job);
  finish(env);
  env.check_offchip();
  env.check_tier(0, bench.work.tier_lines_used());
}

// error responses on row writes and on a state line's writes: the job ends
// with wr_resp, each failed burst is logged and the row still counts as updated
void test_backward_write_errors(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = place_table(bench, 42, 100, {{64, Tier::kOffChip, RowFormat::kBf16}});
  std::vector<GradientTable> tables{random_gradients(env, 42, pick_rows(env, all_rows(entry), 40), 3, 32)};
  BackwardJob options;
  options.tag = 0x9800;
  const msm::JobDesc job = backward_job(env, bench.work, options, tables);
  const msm::BackwardTableDesc& desc = tables[0].desc;
  for (uint32_t u : {3u, 17u, 39u}) {
    const msm::RowLookup lookup = env.model.lookup(entry, tables[0].rows[u]);
    env.offchip_write_errors.set((lookup.line + lookup.lines - 1) * 64, u == 17 ? 3 : 2);
  }
  env.offchip_write_errors.set(desc.state_addr + 4ull * tables[0].rows[25], 2);
  env.submit(job);
  // a second job, on rows the first did not train, runs as usual
  std::vector<uint32_t> untrained;
  for (uint32_t row : all_rows(entry)) {
    if (!std::binary_search(tables[0].rows.begin(), tables[0].rows.end(), row)) untrained.push_back(row);
  }
  std::vector<GradientTable> again{random_gradients(env, 42, pick_rows(env, untrained, 8), 3, 32)};
  options.tag = 0x9801;
  options.adagrad = false;
  env.submit(backward_job(env, bench.work, options, again));
  finish(env);
  env.check_offchip();
}

// forward, backward, forward, backward, forward on the same rows, all queued
// at once: each forward job sees the rows as the jobs before it left them
void test_backward_forward_sequence(Env& env) {
  Bench bench(env);
  const msm::MapEntry wide = place_table(
      bench, 50, 128, {{16, Tier::kOffChip, RowFormat::kBf16}, {16, Tier::kOnChip, RowFormat::kBf16}});
  const msm::MapEntry narrow = place_table(
      bench, 51, 16, {{16, Tier::kOnChip, RowFormat::kFp32}, {16, Tier::kOffChip, RowFormat::kFp16}});
  bench.work.flush_tier();
  const std::vector<TableUse> uses{{50, PoolMode::kSum}, {51, PoolMode::kMean}};
  auto forward = [&](uint32_t tag) {
    Bags bags(6);
    for (auto& sample : bags) {
      sample.push_back(bench.work.random_bag(env.random().range(1, 12), 32));
      sample.push_back(bench.work.random_bag(env.random().range(1, 12), 32));
    }
    env.submit(bench.job(tag, uses, bags), false);
  };
  auto backward = [&](uint32_t tag, bool adagrad) {
    std::vector<GradientTable> tables{random_gradients(env, 50, pick_rows(env, all_rows(wide), 20), 5, 24),
                                      random_gradients(env, 51, pick_rows(env, all_rows(narrow), 20), 5, 24)};
    BackwardJob options;
    options.tag = tag;
    options.adagrad = adagrad;
    options.bf16_grad = !adagrad;
    env.submit(backward_job(env, bench.work, options, tables), false);
  };
  forward(0x9900);
  backward(0x9901, true);
  forward(0x9902);
  backward(0x9903, false);
  forward(0x9904);
  env.advance_producer();
  finish_backward(env, bench.work);
}

// table 60 placed differently in the two copies; the jobs alternate copies
// around backward jobs, so each forward job sees its own copy's storage
void test_backward_map_swap(Env& env) {
  Bench bench(env);
  const std::vector<RangePlan> plan{{24, Tier::kOffChip, RowFormat::kBf16}, {16, Tier::kOnChip, RowFormat::kFp16}};
  const msm::MapEntry first = place_table(bench, 60, 96, plan, 0);
  const msm::MapEntry second = place_table(bench, 60, 96, plan, 1);
  bench.work.flush_tier();
  const std::vector<TableUse> uses{{60, PoolMode::kSum}};
  auto forward = [&](uint32_t tag, unsigned copy) {
    Bags bags(4);
    for (auto& sample : bags) sample.push_back(bench.work.random_bag(env.random().range(1, 10), 40));
    JobOptions options;
    options.copy = copy;
    env.submit(bench.job(tag, uses, bags, options), false);
  };
  auto backward = [&](uint32_t tag, unsigned copy) {
    std::vector<GradientTable> tables{
        random_gradients(env, 60, pick_rows(env, all_rows(copy ? second : first), 16), 4, 16)};
    BackwardJob options;
    options.tag = tag;
    options.copy = copy;
    env.submit(backward_job(env, bench.work, options, tables), false);
  };
  forward(0x9A00, 0);
  backward(0x9A01, 1);
  forward(0x9A02, 1);
  forward(0x9A03, 0);
  backward(0x9A04, 0);
  forward(0x9A05, 1);
  forward(0x9A06, 0);
  env.advance_producer();
  finish_backward(env, bench.work);
}

// groups of 16 on-chip targets with one off-chip reference each ahead of
// an off-chip target, at long table latency: the on-chip reducer runs far
// ahead and the staging fills from both reducers
void test_backward_staging(Env& env) {
  env.traffic.table_latency_min = 300;
  env.traffic.table_latency_max = 500;
  Bench bench(env);
  std::vector<RangePlan> plan;
  for (uint32_t group = 0; group < 8; ++group) {
    plan.push_back({16, Tier::kOnChip, group % 2 ? RowFormat::kFp32 : RowFormat::kFp16});
    plan.push_back({4, Tier::kOffChip, RowFormat::kBf16});
  }
  place_table(bench, 70, 64, plan);
  bench.work.flush_tier();
  GradientTable table;
  table.number = 70;
  table.grad_rows = 64;
  for (uint32_t group = 0; group < 8; ++group) {
    const uint32_t first = group * 20;
    for (uint32_t k = 0; k < 16; ++k) {
      table.rows.push_back(first + k);
      table.refs.push_back({env.random().below(64)});
    }
    for (uint32_t k = 16; k < 16 + 1 + group % 2; ++k) {
      table.rows.push_back(first + k);
      table.refs.push_back({env.random().below(64), env.random().below(64)});
    }
  }
  BackwardJob options;
  options.tag = 0x9B00;
  std::vector<GradientTable> tables{table};
  env.submit(backward_job(env, bench.work, options, tables));
  finish_backward(env, bench.work);
}

// 256-element FP32 rows trained with Adagrad on both tiers, 16-line rows
// and 16-line FP32 gradients
void test_backward_adagrad_wide(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = place_table(
      bench, 80, 256, {{20, Tier::kOnChip, RowFormat::kFp32}, {20, Tier::kOffChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  std::vector<GradientTable> tables{random_gradients(env, 80, pick_rows(env, all_rows(entry), 30), 5, 40)};
  tables[0].factors = true;
  BackwardJob options;
  options.tag = 0x9C00;
  env.submit(backward_job(env, bench.work, options, tables));
  finish_backward(env, bench.work);
}

// one-line rows and one-line gradients, every row of a run trained, at full
// port rate: the optimizer takes a row per cycle and state lines are shared
// by 16 consecutive rows
void test_backward_one_beat_rows(Env& env) {
  env.traffic.table_arready = 1.0;
  env.traffic.table_rgap = 0.0;
  env.traffic.table_awready = 1.0;
  env.traffic.table_wready = 1.0;
  env.traffic.host_arready = 1.0;
  env.traffic.host_rgap = 0.0;
  Bench bench(env);
  place_table(bench, 90, 16, {{256, Tier::kOffChip, RowFormat::kFp32, 1}, {160, Tier::kOnChip, RowFormat::kBf16}});
  place_table(bench, 91, 32, {{200, Tier::kOffChip, RowFormat::kBf16, 1}});
  bench.work.flush_tier();
  GradientTable sixteen;
  sixteen.number = 90;
  sixteen.grad_rows = 32;
  for (uint32_t row = 40; row < 360; ++row) {
    sixteen.rows.push_back(row);
    sixteen.refs.push_back({env.random().below(32)});
  }
  GradientTable thirty_two;
  thirty_two.number = 91;
  thirty_two.grad_rows = 16;
  for (uint32_t row = 0; row < 200; ++row) {
    thirty_two.rows.push_back(row);
    thirty_two.refs.push_back({row % 16});
  }
  BackwardJob options;
  options.tag = 0x9D00;
  options.bf16_grad = true;
  std::vector<GradientTable> tables{sixteen, thirty_two};
  env.submit(backward_job(env, bench.work, options, tables));
  finish_backward(env, bench.work);
}

// a reset of the block and its peers while a backward job has writes
// outstanding: the block is idle after it, every line outside the job's
// rows and states is intact, and a rerun on restored tables matches the model
void test_backward_reset(Env& env) {
  env.traffic.table_b_latency_min = 200;
  env.traffic.table_b_latency_max = 400;
  Bench bench(env);
  const std::vector<RangePlan> plan{{96, Tier::kOffChip, RowFormat::kBf16}, {64, Tier::kOnChip, RowFormat::kFp32}};
  const msm::MapEntry entry = place_table(bench, 100, 64, plan);
  bench.work.flush_tier();
  std::vector<GradientTable> tables{random_gradients(env, 100, pick_rows(env, all_rows(entry), 120), 4, 48)};
  BackwardJob options;
  options.tag = 0x9E00;
  const msm::JobDesc job = backward_job(env, bench.work, options, tables);

  // the lines the job writes, as they are before it
  const msm::JobResult preview = env.model.run_job(job, env.memories());
  std::map<uint64_t, uint64_t> strobes;
  for (const auto& write : preview.writes) {
    for (size_t b = 0; b < write.data.size(); ++b) strobes[write.address / 64 + b] |= write.strobes[b];
  }
  std::map<uint64_t, Line> offchip_before;
  for (const auto& [line, strobe] : strobes) env.offchip.read(line * 64, offchip_before[line].data(), 64);
  std::map<uint32_t, Line> tier_before;
  for (const auto& write : preview.tier_writes) {
    std::memcpy(tier_before[write.line].data(), env.tier.line(write.line), 64);
  }
  env.submit(job);

  env.wait_until([&] { return env.table0.write_bursts + env.table1.write_bursts >= 12; }, 400000, "writes of the job");
  env.wait_until([&] { return env.table0.writes_outstanding() + env.table1.writes_outstanding() > 0; }, 4000,
                 "a write outstanding");
  const uint64_t made = env.table0.write_bursts + env.table1.write_bursts;
  env.reporter.note("reset with " + std::to_string(made) + " of " + std::to_string(preview.writes.size()) +
                    " writes accepted");
  if (made >= preview.writes.size()) env.error("test construction: every write made before the reset");
  env.reset_all();
  env.check_idle();

  // outside the job: every off-chip byte but the job's strobed ones, and the
  // tier lines the job does not write
  for (const auto& [line, strobe] : strobes) {
    env.offchip_expected.restore(line, offchip_before[line].data());
    env.offchip_expected.write(line, nullptr, strobe, true, env.offchip);
  }
  env.check_offchip();
  uint32_t first = 0;
  for (const auto& [line, unused] : tier_before) {
    (void)unused;
    if (line > first) env.check_tier(first, line - first);
    first = line + 1;
  }
  if (bench.work.tier_lines_used() > first) env.check_tier(first, bench.work.tier_lines_used() - first);

  // the host restores the job's rows and states, enables the block and
  // commits the map again, then reruns the job
  for (const auto& [line, data] : offchip_before) env.restore_offchip_line(line, data.data());
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  bench.commit(100, entry);
  for (const auto& [line, data] : tier_before) env.load_lines(line, {data});
  env.submit(job);
  finish_backward(env, bench.work);
  const uint64_t updated = env.jobs.back()->result.stats.rows_updated;
  if (updated != preview.stats.rows_updated) env.error("the rerun updates a different number of rows");
}

// CTRL.stop while a backward job runs: the job completes, and the job after
// it either was taken already and completes, or is not taken until the stop
// is cleared
void test_backward_stop(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = place_table(
      bench, 110, 128, {{64, Tier::kOffChip, RowFormat::kBf16}, {32, Tier::kOnChip, RowFormat::kBf16}});
  bench.work.flush_tier();
  std::vector<GradientTable> tables{random_gradients(env, 110, pick_rows(env, all_rows(entry), 80), 6, 64)};
  BackwardJob options;
  options.tag = 0x9F00;
  env.submit(backward_job(env, bench.work, options, tables), false);
  Bags bags(4);
  for (auto& sample : bags) sample.push_back(bench.work.random_bag(8, 96));
  env.submit(bench.job(0x9F01, {{110, PoolMode::kSum}}, bags), false);
  env.advance_producer();
  env.wait_until([&] { return env.table0.write_bursts + env.table1.write_bursts > 0; }, 400000, "the first write");
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable | msm::reg::kCtrlStop);
  env.wait_until([&] { return (env.read(msm::reg::kStatus) & msm::reg::kStatusHalted) != 0; }, 400000,
                 "STATUS.halted");
  env.poll_consumer();
  if (env.jobs_done == 0) env.error("the backward job did not complete after the stop");
  if (env.table0.outstanding() + env.table1.outstanding() + env.host.outstanding()) {
    env.error("STATUS.halted with a transaction outstanding");
  }
  if (env.jobs_done == 1) {
    env.reporter.note("the forward job was not taken before the stop");
    check_not_taken(env, *env.jobs[1]);
  } else {
    env.reporter.note("the forward job was taken before the stop");
  }
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  finish_backward(env, bench.work);
}

// gradient arrays at every pitch, each starting in the last pitch of a 4 KB
// page so its first row ends at the boundary, then jobs with a bad pitch or
// alignment in their second descriptor, aborted between good jobs
void test_backward_pitches(Env& env) {
  Bench bench(env);
  const uint32_t pitches[] = {1, 2, 4, 8, 16};
  std::vector<GradientTable> tables;
  for (uint32_t k = 0; k < 5; ++k) {
    const uint32_t number = 120 + k;
    // FP32 gradients of exactly the pitch, or shorter for the last table
    const uint32_t dim = k == 4 ? 40 : 16 * pitches[k];
    const msm::MapEntry entry = place_table(
        bench, number, dim, {{12, Tier::kOffChip, RowFormat::kBf16}, {12, Tier::kOnChip, RowFormat::kBf16}});
    GradientTable table = random_gradients(env, number, pick_rows(env, all_rows(entry), 10), 3, 8);
    table.refs[0].push_back(0);
    table.refs[1].push_back(1);
    table.pitch = pitches[k];
    table.below_page = true;
    tables.push_back(table);
  }
  bench.work.flush_tier();
  BackwardJob options;
  options.tag = 0xA000;
  options.bf16_grad = false;
  std::vector<GradientTable> good = tables;
  env.submit(backward_job(env, bench.work, options, good), false);

  // bad descriptors: pitch 3, 0 and 24, a pitch below the gradient's 8
  // lines, and a pitch-8 array starting 4 lines into an 8-line block
  place_table(bench, 126, 128, {{8, Tier::kOffChip, RowFormat::kBf16}});
  auto bad_job = [&](uint32_t tag, uint32_t pitch, uint32_t line_offset) {
    std::vector<GradientTable> pair{tables[0], random_gradients(env, 126, {1, 2}, 2, 4)};
    pair[1].pitch = pitch == 3 || pitch == 0 || pitch == 24 ? 16 : pitch;
    BackwardJob bad = options;
    bad.tag = tag;
    msm::JobDesc job = backward_job(env, bench.work, bad, pair);
    msm::BackwardTableDesc desc = pair[1].desc;
    if (pitch == 3 || pitch == 0 || pitch == 24) desc.grad_pitch = pitch;
    desc.grad_addr += 64ull * line_offset;
    uint8_t raw[64];
    msm::encode_backward_table(desc, raw);
    env.host.memory.write(job.table_list + 64, raw, 64);
    env.submit(job, false);
  };
  bad_job(0xA001, 3, 0);
  bad_job(0xA002, 0, 0);
  bad_job(0xA003, 24, 0);
  bad_job(0xA004, 4, 0);
  bad_job(0xA005, 8, 4);
  options.tag = 0xA006;
  std::vector<GradientTable> again{random_gradients(env, 126, {0, 3, 5}, 3, 8)};
  env.submit(backward_job(env, bench.work, options, again), false);
  env.advance_producer();
  finish_backward(env, bench.work);
  for (size_t j = 1; j <= 5; ++j) {
    if (!env.jobs[j]->result.aborted) env.error("test construction: a bad pitch or alignment was accepted by the model");
  }
}

// host read IDs of a backward job between two forward jobs: table lists on
// 0, offsets on 1, references with the indices on 2, factors with the
// weights on 3 and unique rows on 4, each stream in job order
void test_backward_host_ids(Env& env) {
  Bench bench(env);
  struct Request {
    uint32_t id;
    uint64_t line;
    uint32_t beats;
  };
  std::vector<Request> requests;
  env.extra_outputs = [&](Vmsm_top& t) {
    if (!env.in_reset && t.m_axi_host_arvalid && t.m_axi_host_arready) {
      requests.push_back({t.m_axi_host_arid, t.m_axi_host_araddr / 64, t.m_axi_host_arlen + 1u});
    }
  };
  const msm::MapEntry first = place_table(
      bench, 140, 64, {{40, Tier::kOffChip, RowFormat::kBf16}, {20, Tier::kOnChip, RowFormat::kFp16}});
  const msm::MapEntry second = place_table(bench, 141, 32, {{60, Tier::kOffChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  const std::vector<TableUse> uses{{140, PoolMode::kWeightedSum}, {141, PoolMode::kSum}};
  auto forward = [&](uint32_t tag) {
    Bags bags(6);
    for (auto& sample : bags) {
      sample.push_back(bench.work.random_bag(env.random().range(1, 10), 60));
      sample.push_back(bench.work.random_bag(env.random().range(1, 10), 60));
    }
    env.submit(bench.job(tag, uses, bags), false);
  };
  forward(0xA300);
  std::vector<GradientTable> tables{random_gradients(env, 140, pick_rows(env, all_rows(first), 30), 6, 40),
                                    random_gradients(env, 141, pick_rows(env, all_rows(second), 30), 6, 40)};
  tables[0].factors = true;
  BackwardJob options;
  options.tag = 0xA301;
  env.submit(backward_job(env, bench.work, options, tables), false);
  forward(0xA302);
  env.advance_producer();
  finish_backward(env, bench.work);
  env.extra_outputs = nullptr;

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
      const uint32_t begin = env.host.memory.read32(table.offsets);
      const uint32_t end = env.host.memory.read32(table.offsets + 4ull * result.desc.batch);
      claim(table.offsets, table.offsets + 4ull * (result.desc.batch + 1), 1, j);
      claim(table.indices + 4ull * begin, table.indices + 4ull * end, 2, j);
      if (table.mode == PoolMode::kWeightedSum) claim(table.weights + 4ull * begin, table.weights + 4ull * end, 3, j);
    }
    for (const auto& table : result.backward_list) {
      const uint32_t begin = env.host.memory.read32(table.offsets);
      const uint32_t end = env.host.memory.read32(table.offsets + 4ull * table.unique_count);
      claim(table.offsets, table.offsets + 4ull * (table.unique_count + 1), 1, j);
      claim(table.refs + 4ull * begin, table.refs + 4ull * end, 2, j);
      if (table.factors) claim(table.factors_addr + 4ull * begin, table.factors_addr + 4ull * end, 3, j);
      claim(table.rows, table.rows + 4ull * table.unique_count, 4, j);
    }
  }
  std::array<size_t, 5> latest{};
  std::array<uint32_t, 5> counts{};
  uint32_t reported = 0;
  for (const auto& request : requests) {
    for (uint32_t beat = 0; beat < request.beats; ++beat) {
      const auto found = owner.find(request.line + beat);
      char text[160];
      std::string problem;
      if (found == owner.end()) {
        std::snprintf(text, sizeof text, "host ar: line 0x%llx belongs to no array",
                      static_cast<unsigned long long>((request.line + beat) * 64));
      } else if (request.id != found->second.first) {
        std::snprintf(text, sizeof text, "host ar: id %u for line 0x%llx of stream %u (job %zu)", request.id,
                      static_cast<unsigned long long>((request.line + beat) * 64), found->second.first,
                      found->second.second);
      } else if (found->second.second < latest[request.id]) {
        std::snprintf(text, sizeof text, "host ar: stream %u reads job %zu after job %zu", request.id,
                      found->second.second, latest[request.id]);
      } else {
        latest[request.id] = found->second.second;
        continue;
      }
      if (reported++ < 8) env.error(text);
      break;
    }
    if (request.id < 5) ++counts[request.id];
  }
  std::printf("  host reads per stream: %u %u %u %u %u\n", counts[0], counts[1], counts[2], counts[3], counts[4]);
  for (uint32_t stream = 0; stream < 5; ++stream) {
    if (!counts[stream]) env.error("test construction: no read on host stream " + std::to_string(stream));
  }
}

// rounds of three short backward jobs on one off-chip table, queued with one
// RING_PROD write each round, so the front end takes the later jobs' arrays
// while the first still runs
void test_backward_job_queue(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = place_table(bench, 150, 64, {{32, Tier::kOffChip, RowFormat::kBf16}});
  uint32_t tag = 0xA400;
  for (uint32_t round = 0; round < 20; ++round) {
    for (uint32_t j = 0; j < 3; ++j) {
      std::vector<GradientTable> tables{
          random_gradients(env, 150, pick_rows(env, all_rows(entry), env.random().range(4, 6)), 3, 16)};
      BackwardJob options;
      options.tag = tag++;
      options.adagrad = round % 2 == 1;
      env.submit(backward_job(env, bench.work, options, tables), false);
    }
    env.advance_producer();
    env.wait_jobs();
  }
  finish_backward(env, bench.work);
}

// a stream of forward and backward jobs over shared tables, queued a few at
// a time, with random latency and backpressure on every port; with errors,
// read errors, uncorrectable tier words and CSR errors, and write errors in
// the last job only, since a row whose write failed is unknown afterwards
void random_backward(Env& env, bool errors) {
  Random& random = env.random();
  env.traffic.table_latency_min = random.range(4, 60);
  env.traffic.table_latency_max = env.traffic.table_latency_min + random.range(0, 300);
  env.traffic.table_arready = 0.3 + 0.7 * random.below(100) / 100.0;
  env.traffic.table_awready = 0.2 + 0.8 * random.below(100) / 100.0;
  env.traffic.table_wready = 0.2 + 0.8 * random.below(100) / 100.0;
  env.traffic.table_b_latency_max = random.range(1, 300);
  env.traffic.stream_tready = 0.3 + 0.7 * random.below(100) / 100.0;
  Bench bench(env);
  const RowFormat formats[] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kFp16};
  // rows of these ranges are pooled by the forward jobs and skipped as
  // targets of the backward ones
  const RowFormat untrained[] = {RowFormat::kInt8, RowFormat::kE4m3, RowFormat::kE5m2};
  std::vector<msm::MapEntry> entries;
  const uint32_t tables = 3;
  for (uint32_t t = 0; t < tables; ++t) {
    const uint32_t dims[] = {24, 64, 100, 128, 256, 16};
    const uint32_t dim = dims[random.below(6)];
    std::vector<RangePlan> plan;
    for (uint32_t r = random.range(1, 5); r > 0; --r) {
      RangePlan range;
      range.rows = random.range(4, tier_scaled(24));
      range.tier = random.chance(0.5) ? Tier::kOnChip : Tier::kOffChip;
      if (random.chance(0.15)) {
        range.format = untrained[random.below(env.fp8_draws ? 3 : 1)];
      } else {
        range.format = formats[random.below(3)];
      }
      plan.push_back(range);
    }
    entries.push_back(bench.place(130 + t, dim, plan, 0, random_exp_offset(env)));
  }
  bench.work.flush_tier();

  const uint32_t jobs = 10;
  for (uint32_t j = 0; j < jobs; ++j) {
    const bool last = j + 1 == jobs;
    const bool backward = last || random.chance(0.5);
    if (!backward) {
      std::vector<TableUse> uses;
      const uint32_t first = random.below(tables);
      for (uint32_t k = random.range(1, 3); k > 0; --k) {
        uses.push_back({130 + (first + k) % tables, static_cast<PoolMode>(random.below(3))});
      }
      Bags bags(random.range(1, 6));
      for (auto& sample : bags) {
        for (const auto& use : uses) {
          sample.push_back(bench.work.random_bag(random.range(0, 16), table_rows(entries[use.number - 130])));
        }
      }
      JobOptions options;
      options.bf16_out = random.chance(0.5);
      env.submit(bench.job(0xA100 + j, uses, bags, options), false);
    } else {
      std::vector<GradientTable> gradients;
      for (uint32_t t = 0; t < tables; ++t) {
        if (!random.chance(0.7) && !gradients.empty()) continue;
        const auto& entry = entries[t];
        GradientTable table =
            random_gradients(env, 130 + t, pick_rows(env, all_rows(entry), random.range(1, 20)), 6, random.range(4, 40));
        table.factors = random.chance(0.5);
        table.state_word = random.below(16);
        table.below_page = random.chance(0.3);
        gradients.push_back(table);
      }
      BackwardJob options;
      options.tag = 0xA100 + j;
      options.adagrad = random.chance(0.6);
      options.bf16_grad = random.chance(0.5);
      const msm::JobDesc job = backward_job(env, bench.work, options, gradients);
      if (errors) {
        // the jobs before were modelled without these errors
        env.advance_producer();
        env.wait_jobs();
        for (const auto& table : gradients) {
          const msm::BackwardTableDesc& desc = table.desc;
          const msm::MapEntry& entry = entries[table.number - 130];
          for (size_t u = 0; u < table.rows.size(); ++u) {
            const msm::RowLookup row = env.model.lookup(entry, table.rows[u]);
            if (row.address_error) continue;
            if (row.tier == Tier::kOffChip && random.chance(env.setting("row_error_rate", 0.05))) {
              env.offchip_errors.set((row.line + random.below(row.lines)) * 64, random.chance(0.5) ? 2 : 3);
            }
            if (row.tier == Tier::kOnChip && random.chance(env.setting("ecc_double_rate", 0.03))) {
              const uint32_t line = static_cast<uint32_t>(row.line) + random.below(row.lines);
              const unsigned word = random.below(8);
              env.inject_ecc(line, word, random.below(32));
              env.inject_ecc(line, word, 32 + random.below(32));
            }
            if (options.adagrad && random.chance(0.02)) env.offchip_errors.set(desc.state_addr + 4ull * table.rows[u], 2);
            if (random.chance(env.setting("csr_error_rate", 0.02))) {
              env.host.read_errors.set(desc.refs + 4ull * random.below(64), 2);
            }
            if (last && row.tier == Tier::kOffChip && random.chance(env.setting("write_error_rate", 0.1))) {
              env.offchip_write_errors.set((row.line + random.below(row.lines)) * 64, random.chance(0.5) ? 2 : 3);
            }
          }
          if (random.chance(0.05)) {
            const uint32_t ref = random.below(desc.grad_rows);
            env.offchip_errors.set(desc.grad_addr + 64ull * desc.grad_pitch * ref, 2);
          }
        }
      }
      env.submit(job, false);
    }
    if (random.chance(0.4) || last) env.advance_producer();
    if (random.chance(0.3)) env.run(random.range(100, 3000));
  }
  finish_backward(env, bench.work);
}

void test_random_backward_stream(Env& env) { random_backward(env, false); }
void test_random_backward_errors(Env& env) { random_backward(env, true); }

// the backward target workload: 26 all off-chip tables of 128-element BF16
// rows, Adagrad, FP32 gradients, 1 to 8 references per row, 400 cycles on
// every port at full rate
void test_perf_backward(Env& env) {
  env.traffic.table_fixed_latency = true;
  env.traffic.table_fixed_cycles = 400;
  env.traffic.host_fixed_latency = true;
  env.traffic.host_fixed_cycles = 400;
  env.traffic.stream_tready = 1.0;
  Bench bench(env);
  Workload& work = bench.work;
  const uint32_t tables = 26;
  const uint32_t rows_per_table = 1u << 20;
  const uint32_t unique_per_table = 64;
  const uint32_t grad_rows = 4096;
  std::vector<GradientTable> gradients;
  for (uint32_t t = 0; t < tables; ++t) {
    // rows are drawn far apart, so only the trained rows are written
    msm::MapEntry entry;
    entry.dim = 128;
    entry.count = 1;
    entry.ranges[0] = msm::Range{rows_per_table - 1, Tier::kOffChip, RowFormat::kBf16, 4,
                                 work.alloc_offchip_lines(4ull * rows_per_table, 64)};
    bench.commit(t, entry);
    std::set<uint32_t> picked;
    while (picked.size() < unique_per_table) picked.insert(env.random().below(rows_per_table));
    GradientTable table = random_gradients(env, t, {picked.begin(), picked.end()}, 8, grad_rows);
    std::vector<uint8_t> row(256);
    for (uint32_t x : table.rows) {
      work.fill_row(RowFormat::kBf16, 128, row.data(), 4);
      env.offchip.write((entry.ranges[0].base + 4ull * x) * 64, row.data(), 256);
    }
    gradients.push_back(table);
  }
  BackwardJob options;
  options.tag = 0xA200;
  env.submit(backward_job(env, work, options, gradients));

  env.wait_until([&] { return env.table0.bursts + env.table1.bursts > 0; }, 200000, "first row read");
  env.run(3000);
  const uint64_t window = 20000;
  const uint64_t beats0 = env.table0.beats;
  const uint64_t beats1 = env.table1.beats;
  const uint64_t writes = env.table0.write_bursts + env.table1.write_bursts;
  const uint64_t begin = env.now();
  env.run(window);
  const uint64_t cycles = env.now() - begin;
  const double port0 = double(env.table0.beats - beats0) / cycles;
  const double port1 = double(env.table1.beats - beats1) / cycles;
  env.poll_consumer();
  if (env.jobs_done != 0) env.error("test construction: the job ended inside the measurement window");
  report_figure(env, "tbl0 read-bus use default", port0, 0.85);
  report_figure(env, "tbl1 read-bus use default", port1, 0.85);
  std::printf("  PERF %-34s %8.3f\n", "write bursts per cycle default",
              double(env.table0.write_bursts + env.table1.write_bursts - writes) / cycles);
  std::printf("  PERF %-34s %8u\n", "write ids peak default", std::max(env.table0.peak_write_ids, env.table1.peak_write_ids));
  finish(env, false);
  env.check_offchip();
}

const TestRegistration registration({
    {"backward_formats", test_backward_formats, 1500000},
    {"backward_every_sample", test_backward_every_sample, 1500000},
    {"backward_duplicate_refs", test_backward_duplicate_refs, 800000},
    {"backward_table_twice", test_backward_table_twice, 800000},
    {"backward_last_beat_error", test_backward_last_beat_error, 800000},
    {"backward_row_checks", test_backward_row_checks, 800000},
    {"backward_read_errors", test_backward_read_errors, 800000},
    {"backward_write_errors", test_backward_write_errors, 800000},
    {"backward_forward_sequence", test_backward_forward_sequence, 1000000},
    {"backward_map_swap", test_backward_map_swap, 1000000},
    {"backward_staging", test_backward_staging, 1000000},
    {"backward_adagrad_wide", test_backward_adagrad_wide, 800000},
    {"backward_one_beat_rows", test_backward_one_beat_rows, 800000},
    {"backward_reset", test_backward_reset, 1200000},
    {"backward_stop", test_backward_stop, 1000000},
    {"backward_pitches", test_backward_pitches, 1000000},
    {"backward_host_ids", test_backward_host_ids, 1000000},
    {"backward_job_queue", test_backward_job_queue, 1000000},
    {"random_backward_stream", test_random_backward_stream, 1500000},
    {"random_backward_errors", test_random_backward_errors, 1500000},
    {"perf_backward", test_perf_backward, 400000},
});

}  // namespace

}  // namespace tb
