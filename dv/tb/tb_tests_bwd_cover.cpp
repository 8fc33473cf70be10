#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_backward.h"
#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;
using msm::Tier;

// table-port bursts as the peers took them
struct Burst {
  uint64_t cycle = 0;
  uint64_t line = 0;
  uint32_t lines = 0;
};

struct PortTrace {
  std::vector<Burst> reads;
  std::vector<Burst> writes;
};

void trace_ports(Env& env, PortTrace& trace) {
  env.extra_outputs = [&env, &trace](Vmsm_top& t) {
    if (env.in_reset) return;
    if (t.m_axi_tbl0_arvalid && t.m_axi_tbl0_arready) {
      trace.reads.push_back({env.now(), t.m_axi_tbl0_araddr / 64, t.m_axi_tbl0_arlen + 1u});
    }
    if (t.m_axi_tbl1_arvalid && t.m_axi_tbl1_arready) {
      trace.reads.push_back({env.now(), t.m_axi_tbl1_araddr / 64, t.m_axi_tbl1_arlen + 1u});
    }
    if (t.m_axi_tbl0_awvalid && t.m_axi_tbl0_awready) {
      trace.writes.push_back({env.now(), t.m_axi_tbl0_awaddr / 64, t.m_axi_tbl0_awlen + 1u});
    }
    if (t.m_axi_tbl1_awvalid && t.m_axi_tbl1_awready) {
      trace.writes.push_back({env.now(), t.m_axi_tbl1_awaddr / 64, t.m_axi_tbl1_awlen + 1u});
    }
  };
}

uint64_t read_beats(Env& env) { return env.table0.beats + env.table1.beats; }

// every unique row of the table gets references of its own, so that a
// gradient line read names its bag
void private_refs(GradientTable& table, uint32_t min_refs, uint32_t max_refs, Env& env) {
  uint32_t next = 0;
  table.refs.clear();
  for (size_t u = 0; u < table.rows.size(); ++u) {
    std::vector<uint32_t> refs(env.random().range(min_refs, max_refs));
    for (auto& ref : refs) ref = next++;
    table.refs.push_back(refs);
  }
  table.grad_rows = next;
}

// on-chip targets with 12 to 16 references of their own each, at 400 to 600
// cycles of table latency, so the targets run far ahead of the oldest bag's
// gradients. The reduced landing buffer keeps a quarter of the rows in flight,
// so there the bags have 4 to 6 references. A state write follows its bag's pairing, so a gradient read well
// before the state write of the bag eight places earlier shows a target
// brought to a full staging.
void test_backward_staging_long_onchip(Env& env) {
  env.traffic.table_latency_min = 400;
  env.traffic.table_latency_max = 600;
  Bench bench(env);
  // rows 17 apart, so that every state line holds one trained row
  const uint32_t spacing = 17;
  const uint32_t bags = 40;
  const msm::MapEntry entry = place_table(
      bench, 200, 32, {{spacing * bags / 2, Tier::kOnChip, RowFormat::kFp16},
                       {spacing * bags / 2, Tier::kOnChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  GradientTable table;
  table.number = 200;
  const uint32_t offset = env.random().below(spacing);
  for (uint32_t u = 0; u < bags; ++u) table.rows.push_back(u * spacing + offset);
  const bool reduced = kLandingLines < 1024;
  private_refs(table, reduced ? 4 : 12, reduced ? 6 : 16, env);
  BackwardJob options;
  options.tag = 0xB100;
  options.bf16_grad = true;
  std::vector<GradientTable> tables{table};
  const msm::JobDesc job = backward_job(env, bench.work, options, tables);
  const msm::BackwardTableDesc& desc = tables[0].desc;
  for (uint32_t row : table.rows) {
    if (env.model.lookup(entry, row).tier != Tier::kOnChip) env.error("test construction: an off-chip target");
  }

  PortTrace trace;
  trace_ports(env, trace);
  env.submit(job);
  finish_backward(env, bench.work);
  env.extra_outputs = nullptr;

  // bag of each gradient line and of each state line
  std::map<uint64_t, uint32_t> gradient_bag;
  std::map<uint64_t, uint32_t> state_bag;
  for (uint32_t u = 0; u < bags; ++u) {
    for (uint32_t ref : table.refs[u]) gradient_bag[desc.grad_addr / 64 + uint64_t{desc.grad_pitch} * ref] = u;
    state_bag[(desc.state_addr + 4ull * table.rows[u]) / 64] = u;
  }
  if (state_bag.size() != bags) env.error("test construction: two trained rows share a state line");
  std::vector<uint64_t> first_read(bags, ~0ull);
  std::vector<uint64_t> state_write(bags, ~0ull);
  for (const Burst& read : trace.reads) {
    const auto found = gradient_bag.find(read.line);
    if (found != gradient_bag.end()) first_read[found->second] = std::min(first_read[found->second], read.cycle);
  }
  for (const Burst& write : trace.writes) {
    const auto found = state_bag.find(write.line);
    if (found != state_bag.end()) state_write[found->second] = std::min(state_write[found->second], write.cycle);
  }
  // the margin covers the tier read of a target and the step from pairing to
  // the state write
  const uint64_t margin = 150;
  uint32_t lead = 0;
  for (uint32_t j = 0; j < bags; ++j) {
    if (state_write[j] == ~0ull) continue;
    for (uint32_t k = j + 1; k < bags; ++k) {
      if (first_read[k] != ~0ull && first_read[k] + margin <= state_write[j]) lead = std::max(lead, k - j);
    }
  }
  std::printf("  targets dispatched up to %u bags ahead of an unpaired bag\n", lead);
  if (lead < 8) {
    env.error("test construction: the targets ran only " + std::to_string(lead) +
              " bags ahead, so the staging never filled from the on-chip side");
  }
}

// off-chip targets with 10 to 16 references each and both write channels held
// until the read buses go quiet. An off-chip target reaches the staging only
// after the gradients of every earlier bag, so the staging fills from the
// off-chip side only while the optimizer stops pairing, here because it cannot
// write.
void test_backward_staging_long_offchip(Env& env) {
  env.traffic.table_latency_min = 100;
  env.traffic.table_latency_max = 300;
  env.traffic.table_awready = 0.0;
  env.traffic.table_wready = 0.0;
  Bench bench(env);
  const msm::MapEntry entry = place_table(
      bench, 201, 128, {{64, Tier::kOffChip, RowFormat::kBf16}, {32, Tier::kOffChip, RowFormat::kFp16}});
  // references of its own for every row, so that no read merges and the
  // lines of the job are several times the landing buffer
  GradientTable table;
  table.number = 201;
  table.rows = pick_rows(env, all_rows(entry), 48);
  private_refs(table, 10, 16, env);
  table.factors = true;
  std::vector<GradientTable> tables{table};
  BackwardJob options;
  options.tag = 0xB200;
  env.submit(backward_job(env, bench.work, options, tables));
  const uint64_t lines = env.jobs.back()->result.stats.lines_offchip;
  const uint64_t bags = env.jobs.back()->result.stats.bags;

  uint64_t last = read_beats(env);
  uint64_t quiet = 0;
  const uint64_t begin = env.now();
  while (quiet < 1500 && env.now() - begin < 200000) {
    env.run(100);
    quiet = read_beats(env) == last ? quiet + 100 : 0;
    last = read_beats(env);
  }
  const uint64_t held = env.now() - begin;
  const uint64_t writes = env.table0.write_bursts + env.table1.write_bursts;
  if (quiet < 1500) env.error("test construction: the reads never stopped while the writes were held");
  if (writes != 0) env.error("a write burst was accepted while awready was held low");
  env.traffic.table_awready = 0.8;
  env.traffic.table_wready = 0.8;
  finish_backward(env, bench.work);
  std::printf("  %llu bags of %llu lines; writes held %llu cycles, reads quiet after %llu of %llu beats\n",
              static_cast<unsigned long long>(bags), static_cast<unsigned long long>(lines),
              static_cast<unsigned long long>(held), static_cast<unsigned long long>(last),
              static_cast<unsigned long long>(read_beats(env)));
  if (read_beats(env) <= last) env.error("test construction: every row was read before the writes were released");
}

// unique rows with 1,023, 1,024, 1,025 and 2,049 references on both tiers,
// 1,024 and 1,025 copies of one gradient row, and short rows between them,
// so that reference chunks of 1,024 end inside, at and just past a bag
void test_backward_long_bags(Env& env) {
  Bench bench(env);
  const msm::MapEntry mixed = place_table(
      bench, 202, 16, {{16, Tier::kOffChip, RowFormat::kFp32}, {16, Tier::kOnChip, RowFormat::kFp16}});
  place_table(bench, 203, 32, {{24, Tier::kOffChip, RowFormat::kBf16}});
  bench.work.flush_tier();
  auto random_refs = [&](uint32_t count, uint32_t rows) {
    std::vector<uint32_t> refs(count);
    for (auto& ref : refs) ref = env.random().below(rows);
    return refs;
  };
  GradientTable first;
  first.number = 202;
  first.grad_rows = 256;
  first.rows = {2, 5, 6, 9, 17, 20, 25};
  for (uint32_t count : {1023u, 1024u, 1u, 1025u, 2049u, 3u, 1024u}) first.refs.push_back(random_refs(count, 256));
  GradientTable second;
  second.number = 203;
  second.grad_rows = 64;
  second.factors = true;
  second.rows = {0, 3, 4, 11, 23};
  second.refs = {std::vector<uint32_t>(1024, 17), {1, 2}, std::vector<uint32_t>(1025, 40), random_refs(1024, 64),
                 {63}};
  BackwardJob options;
  options.tag = 0xB300;
  options.bf16_grad = true;
  std::vector<GradientTable> tables{first, second};
  env.submit(backward_job(env, bench.work, options, tables));
  const msm::JobResult& result = env.jobs.back()->result;
  std::printf("  %llu rows updated, %llu gradient and target reads\n",
              static_cast<unsigned long long>(result.stats.rows_updated),
              static_cast<unsigned long long>(result.stats.rows_offchip + result.stats.rows_onchip));
  if (result.stats.rows_updated != first.rows.size() + second.rows.size()) {
    env.error("test construction: the model skips a long bag");
  }
  if (env.model.lookup(mixed, 17).tier != Tier::kOnChip || env.model.lookup(mixed, 9).tier != Tier::kOffChip) {
    env.error("test construction: the long bags are not on both tiers");
  }
  finish_backward(env, bench.work);
}

// Adagrad state words of adjacent unique rows in one 64-byte line, within a
// table and across tables: the state arrays of tables 204, 205 and 207 lie
// back to back, so the last trained row of 204 and the first of 205 share a
// line as consecutive bags, and the last of 205 and the first of 207 share one
// with the single row of table 206 between them. A second job on the same
// rows reads the states the first one wrote.
void test_backward_state_lines(Env& env) {
  Bench bench(env);
  Workload& work = bench.work;
  const msm::MapEntry a = place_table(
      bench, 204, 64, {{30, Tier::kOffChip, RowFormat::kBf16}, {10, Tier::kOnChip, RowFormat::kBf16}});
  const msm::MapEntry c = place_table(
      bench, 205, 16, {{8, Tier::kOnChip, RowFormat::kFp32}, {12, Tier::kOffChip, RowFormat::kFp32}});
  place_table(bench, 206, 32, {{16, Tier::kOffChip, RowFormat::kFp16}});
  place_table(
      bench, 207, 128, {{6, Tier::kOffChip, RowFormat::kFp16}, {6, Tier::kOnChip, RowFormat::kBf16}});
  work.flush_tier();
  const uint64_t state = work.alloc_offchip_lines(8, 64) * 64;
  const uint64_t state_c = state + 4ull * table_rows(a);
  const uint64_t state_d = state_c + 4ull * table_rows(c);

  for (uint32_t run = 0; run < 2; ++run) {
    GradientTable ta;
    ta.number = 204;
    for (uint32_t row = 20; row < 40; ++row) ta.rows.push_back(row);
    GradientTable tc;
    tc.number = 205;
    tc.rows = all_rows(c);
    GradientTable tb;
    tb.number = 206;
    tb.rows = {7};
    GradientTable td;
    td.number = 207;
    td.rows = {0, 1, 2, 3, 6, 7, 8, 11};
    std::vector<GradientTable> tables{ta, tc, tb, td};
    for (auto& table : tables) {
      table.refs.clear();
      for (size_t u = 0; u < table.rows.size(); ++u) {
        std::vector<uint32_t> refs(env.random().range(1, 4));
        for (auto& ref : refs) ref = env.random().below(24);
        table.refs.push_back(refs);
      }
      table.grad_rows = 24;
    }
    tables[0].state_at = state;
    tables[1].state_at = state_c;
    tables[3].state_at = state_d;
    // the second run, with factors, starts from the states the first one wrote
    for (auto& table : tables) {
      table.factors = run == 1;
      table.keep_state = run == 1 && table.state_at != 0;
    }
    BackwardJob options;
    options.tag = 0xB400 + run;
    const msm::JobDesc job = backward_job(env, work, options, tables);

    // consecutive bags in job order whose state words fall in one line
    std::vector<std::pair<uint32_t, uint64_t>> order;
    for (const auto& table : tables) {
      for (uint32_t row : table.rows) order.push_back({table.number, (table.desc.state_addr + 4ull * row) / 64});
    }
    uint32_t within = 0;
    bool across = false;
    bool between = false;
    for (size_t k = 1; k < order.size(); ++k) {
      if (order[k].second != order[k - 1].second) continue;
      if (order[k].first == order[k - 1].first) {
        ++within;
      } else {
        across = true;
      }
    }
    for (size_t k = 2; k < order.size(); ++k) {
      if (order[k].second == order[k - 2].second && order[k - 1].first != order[k].first &&
          order[k - 1].second != order[k].second) {
        between = true;
      }
    }
    std::printf("  run %u: %u pairs of consecutive rows in one state line, across tables %s, with a row between %s\n",
                run, within, across ? "yes" : "no", between ? "yes" : "no");
    if (within < 20 || !across || !between) env.error("test construction: the state lines are not shared as planned");
    env.submit(job);
    finish_backward(env, work);
  }
}

// SGD over one-line off-chip rows with one one-line gradient each and write
// responses held 2,000 to 2,500 cycles: each port has all 64 write IDs in
// flight and the optimizer waits on the empty pool, then the rest drain
void test_backward_write_id_pool(Env& env) {
  env.traffic.table_awready = 1.0;
  env.traffic.table_wready = 1.0;
  env.traffic.table_b_latency_min = 2000;
  env.traffic.table_b_latency_max = 2500;
  Bench bench(env);
  // six pages of rows, so both ports take writes
  place_table(bench, 208, 16, {{384, Tier::kOffChip, RowFormat::kFp32, 1}});
  GradientTable table;
  table.number = 208;
  table.grad_rows = 32;
  for (uint32_t row = 0; row < 384; ++row) {
    table.rows.push_back(row);
    table.refs.push_back({env.random().below(32)});
  }
  BackwardJob options;
  options.tag = 0xB500;
  options.adagrad = false;
  std::vector<GradientTable> tables{table};
  env.submit(backward_job(env, bench.work, options, tables));
  const msm::JobResult& result = env.jobs.back()->result;
  std::printf("  model writes per port: %llu %llu\n", static_cast<unsigned long long>(result.stats.writes[0]),
              static_cast<unsigned long long>(result.stats.writes[1]));
  finish_backward(env, bench.work);
  std::printf("  write ids in flight at most: port 0 %u, port 1 %u\n", env.table0.peak_write_ids,
              env.table1.peak_write_ids);
  for (unsigned port = 0; port < 2; ++port) {
    const uint32_t peak = port ? env.table1.peak_write_ids : env.table0.peak_write_ids;
    if (result.stats.writes[port] < 128) env.error("test construction: a port gets too few writes to fill its pool");
    if (peak > 64) env.error("more than 64 writes outstanding on table port " + std::to_string(port));
    if (peak < 64) {
      env.error("table port " + std::to_string(port) + " never had all 64 write IDs in flight (at most " +
                std::to_string(peak) + ")");
    }
  }
}

// a table whose ranges give every row check of the front end, and rows
// enough on both tiers for one short job per skip cause
struct SkipTable {
  msm::MapEntry entry;
  std::vector<uint32_t> offchip_rows;
  std::vector<uint32_t> onchip_rows;
  uint32_t int8_row = 0;
  uint32_t short_stride_row = 0;
  uint32_t page_crossing_row = 0;
  uint32_t past_tier_row = 0;
  uint32_t beyond_row = 0;
};

SkipTable skip_table(Bench& bench, uint32_t number) {
  Env& env = bench.env;
  Workload& work = bench.work;
  const uint32_t dim = 64;
  SkipTable table;
  msm::MapEntry& entry = table.entry;
  entry.dim = dim;
  entry.count = 6;
  std::vector<uint8_t> row(16 * 64);
  uint32_t first = 0;
  auto off_range = [&](unsigned r, uint32_t rows, RowFormat format, uint32_t stride, uint64_t base) {
    entry.ranges[r] = msm::Range{first + rows - 1, Tier::kOffChip, format, stride, base};
    const uint32_t lines = msm::row_lines(format, dim);
    for (uint32_t i = 0; i < rows; ++i) {
      work.fill_row(format, dim, row.data(), lines);
      env.offchip.write((base + uint64_t{i} * stride) * 64, row.data(), lines * 64);
    }
    first += rows;
  };
  // rows 0 to 159 off-chip, two lines each
  off_range(0, 160, RowFormat::kBf16, 2, work.alloc_offchip_lines(320, 64));
  for (uint32_t r = 0; r < 160; ++r) table.offchip_rows.push_back(r);
  // rows 160 to 255 on-chip
  const uint32_t tier_base = work.alloc_tier_lines(96 * 2);
  entry.ranges[1] = msm::Range{255, Tier::kOnChip, RowFormat::kBf16, 2, tier_base};
  std::vector<Line> lines(96 * 2);
  for (auto& line : lines) work.fill_row(RowFormat::kBf16, 32, line.data(), 1);
  env.load_lines(tier_base, lines);
  for (uint32_t r = 160; r < 256; ++r) table.onchip_rows.push_back(r);
  first = 256;
  table.int8_row = first + 2;
  off_range(2, 4, RowFormat::kInt8, 2, work.alloc_offchip_lines(16, 64));
  table.short_stride_row = first + 1;
  off_range(3, 4, RowFormat::kBf16, 1, work.alloc_offchip_lines(16, 64));
  // stride 3 from line 60 of a page: the second row starts at line 63 and crosses
  table.page_crossing_row = first + 1;
  off_range(4, 4, RowFormat::kBf16, 3, work.alloc_offchip_lines(128, 64) + 60);
  // the tier's last three lines: the second row runs past the end
  const uint32_t end_base = env.tier_lines - 3;
  entry.ranges[5] = msm::Range{first + 1, Tier::kOnChip, RowFormat::kBf16, 2, end_base};
  std::vector<Line> end_lines(3);
  for (auto& line : end_lines) work.fill_row(RowFormat::kBf16, 32, line.data(), 1);
  env.load_lines(end_base, end_lines);
  table.past_tier_row = first + 1;
  table.beyond_row = first + 2 + 7;
  bench.commit(number, entry);
  return table;
}

// one short job per skip cause, each with one faulty row among clean rows of
// both tiers, or for the CSR causes one failing line of an array; after each
// job the status, the log, the counters and the skipped rows' lines are
// checked before the next job starts
void test_backward_skip_causes(Env& env) {
  Bench bench(env);
  const uint32_t number = 209;
  const SkipTable layout = skip_table(bench, number);
  std::vector<uint32_t> offchip = layout.offchip_rows;
  std::vector<uint32_t> onchip = layout.onchip_rows;
  // rows are taken spread out, so that their state words lie in lines of their own
  auto take = [&](std::vector<uint32_t>& pool) {
    const uint32_t row = pool.front();
    pool.erase(pool.begin());
    return row;
  };
  auto spread = [](std::vector<uint32_t>& pool) {
    std::vector<uint32_t> order;
    for (uint32_t phase = 0; phase < 17; ++phase) {
      for (size_t k = phase; k < pool.size(); k += 17) order.push_back(pool[k]);
    }
    pool = order;
  };
  spread(offchip);
  spread(onchip);

  enum class Fault {
    kRefBad, kRowOrder, kTargetFmt, kStrideShort, kPageCross, kPastTier, kBeyond, kOffsetsDown, kTooMany,
    kRowsResp, kOffsetsResp, kRefsResp, kFactorsResp, kTargetResp, kStateResp, kGradientResp, kEccUncorr,
    kRowWrite, kStateWrite
  };
  const struct {
    Fault fault;
    const char* name;
    uint32_t cause;
  } cases[] = {
      {Fault::kRefBad, "ref_bad", msm::kCauseRefBad},
      {Fault::kRowOrder, "row_order", msm::kCauseRowOrder},
      {Fault::kTargetFmt, "target_fmt", msm::kCauseTargetFmt},
      {Fault::kStrideShort, "stride_short", msm::kCauseStrideShort},
      {Fault::kPageCross, "row_addr page", msm::kCauseRowAddr},
      {Fault::kPastTier, "row_addr tier end", msm::kCauseRowAddr},
      {Fault::kBeyond, "row_addr beyond the table", msm::kCauseRowAddr},
      {Fault::kOffsetsDown, "bag_bad offsets decreasing", msm::kCauseBagBad},
      {Fault::kTooMany, "bag_bad over 16,777,215 references", msm::kCauseBagBad},
      {Fault::kRowsResp, "csr_resp unique rows", msm::kCauseCsrResp},
      {Fault::kOffsetsResp, "csr_resp offsets", msm::kCauseCsrResp},
      {Fault::kRefsResp, "csr_resp references", msm::kCauseCsrResp},
      {Fault::kFactorsResp, "csr_resp factors", msm::kCauseCsrResp},
      {Fault::kTargetResp, "row_resp target", msm::kCauseRowResp},
      {Fault::kStateResp, "row_resp state line", msm::kCauseRowResp},
      {Fault::kGradientResp, "row_resp gradient", msm::kCauseRowResp},
      {Fault::kEccUncorr, "ecc_uncorr", msm::kCauseEccUncorr},
      {Fault::kRowWrite, "wr_resp row", msm::kCauseWrResp},
      {Fault::kStateWrite, "wr_resp state", msm::kCauseWrResp},
  };

  PortTrace trace;
  trace_ports(env, trace);
  uint32_t tag = 0xB600;
  for (const auto& test : cases) {
    const Fault fault = test.fault;
    // three clean rows on each tier around the faulty one, in ascending order
    std::vector<uint32_t> rows;
    for (uint32_t k = 0; k < 3; ++k) {
      rows.push_back(take(offchip));
      rows.push_back(take(onchip));
    }
    uint32_t faulty = 0;
    bool added = true;
    switch (fault) {
      case Fault::kTargetFmt: faulty = layout.int8_row; break;
      case Fault::kStrideShort: faulty = layout.short_stride_row; break;
      case Fault::kPageCross: faulty = layout.page_crossing_row; break;
      case Fault::kPastTier: faulty = layout.past_tier_row; break;
      case Fault::kBeyond: faulty = layout.beyond_row; break;
      case Fault::kEccUncorr: faulty = take(onchip); break;
      case Fault::kTargetResp: case Fault::kRowWrite: faulty = take(offchip); break;
      default: added = false; break;
    }
    if (added) rows.push_back(faulty);
    std::sort(rows.begin(), rows.end());
    const size_t position = added ? std::find(rows.begin(), rows.end(), faulty) - rows.begin() : rows.size() / 2;
    if (fault == Fault::kRowOrder) rows.insert(rows.begin() + static_cast<long>(position), rows[position]);
    const bool last = fault == Fault::kOffsetsDown || fault == Fault::kTooMany;
    const size_t u = last ? rows.size() - 1 : position;

    GradientTable table;
    table.number = number;
    table.rows = rows;
    uint32_t next = 0;
    for (size_t k = 0; k < rows.size(); ++k) {
      table.refs.push_back({next, next + 1});
      next += 2;
    }
    table.grad_rows = next;
    table.factors = fault == Fault::kFactorsResp;
    if (fault == Fault::kRefBad) table.refs[u].push_back(next);
    if (fault == Fault::kOffsetsDown) table.end_shift[static_cast<uint32_t>(u)] = -3;
    if (fault == Fault::kTooMany) table.end_shift[static_cast<uint32_t>(u)] = 0x1000000 - 2;

    BackwardJob options;
    options.tag = tag++;
    options.adagrad = true;
    std::vector<GradientTable> tables{table};
    const msm::JobDesc job = backward_job(env, bench.work, options, tables);
    const msm::BackwardTableDesc& desc = tables[0].desc;
    const msm::RowLookup target = env.model.lookup(layout.entry, rows[u]);
    switch (fault) {
      case Fault::kRowsResp: env.host.read_errors.set(desc.rows + 4ull * u, 2); break;
      case Fault::kOffsetsResp: env.host.read_errors.set(desc.offsets + 4ull * (u + 1), 3); break;
      case Fault::kRefsResp: env.host.read_errors.set(desc.refs + 4ull * (env.host.memory.read32(desc.offsets + 4ull * u) + 1), 2); break;
      case Fault::kFactorsResp:
        env.host.read_errors.set(desc.factors_addr + 4ull * env.host.memory.read32(desc.offsets + 4ull * u), 3);
        break;
      case Fault::kTargetResp: env.offchip_errors.set((target.line + target.lines - 1) * 64, 2); break;
      case Fault::kStateResp: env.offchip_errors.set(desc.state_addr + 4ull * rows[u], 3); break;
      case Fault::kGradientResp:
        env.offchip_errors.set(desc.grad_addr + 64ull * desc.grad_pitch * table.refs[u][1], 2);
        break;
      case Fault::kEccUncorr: {
        const uint32_t line = static_cast<uint32_t>(target.line) + 1;
        env.inject_ecc(line, 6, 9);
        env.inject_ecc(line, 6, 50);
        break;
      }
      case Fault::kRowWrite: env.offchip_write_errors.set(target.line * 64, 2); break;
      case Fault::kStateWrite: env.offchip_write_errors.set(desc.state_addr + 4ull * rows[u], 3); break;
      default: break;
    }

    // the off-chip lines of every row of the job before it runs
    std::map<uint64_t, Line> before;
    for (uint32_t row : rows) {
      const msm::RowLookup lookup = env.model.lookup(layout.entry, row);
      if (lookup.address_error || lookup.tier != Tier::kOffChip) continue;
      for (uint32_t l = 0; l < lookup.lines; ++l) env.offchip.read((lookup.line + l) * 64, before[lookup.line + l].data(), 64);
    }
    const uint32_t skipped_before = env.read(msm::reg::kRowsSkipped);
    trace.reads.clear();
    env.submit(job);
    const msm::JobResult& result = env.jobs.back()->result;
    std::set<uint32_t> updated;
    for (const auto& write : result.writes) {
      if (!write.state) updated.insert(rows[write.unique]);
    }
    for (const auto& write : result.tier_writes) {
      for (uint32_t row : rows) {
        const msm::RowLookup lookup = env.model.lookup(layout.entry, row);
        if (!lookup.address_error && lookup.tier == Tier::kOnChip && write.line >= lookup.line &&
            write.line < lookup.line + lookup.lines) {
          updated.insert(row);
        }
      }
    }
    std::map<uint64_t, Line> untouched;
    std::vector<std::pair<uint32_t, uint32_t>> untouched_tier;
    std::set<uint32_t> unwritten;
    for (uint32_t row : rows) {
      if (updated.count(row) || !unwritten.insert(row).second) continue;
      const msm::RowLookup lookup = env.model.lookup(layout.entry, row);
      if (lookup.address_error) continue;
      if (lookup.tier == Tier::kOffChip) {
        for (uint32_t l = 0; l < lookup.lines; ++l) untouched[lookup.line + l] = before[lookup.line + l];
      } else {
        untouched_tier.push_back({static_cast<uint32_t>(lookup.line), lookup.lines});
      }
    }

    // lines the job must not read: every line of a row that fails a row
    // check, and the gradient rows of references at or above G or whose
    // reference or factor came in a failed beat
    std::map<uint64_t, const char*> unread;
    std::set<uint32_t> checked;
    for (const auto& entry : result.log) {
      if (entry.source == msm::LogSource::kRow) checked.insert(entry.sample);
    }
    std::set<uint64_t> state_lines;
    for (uint32_t k = 0; k < rows.size(); ++k) {
      if (!checked.count(k)) state_lines.insert((desc.state_addr + 4ull * rows[k]) / 64);
    }
    const uint32_t gradient_lines = msm::gradient_lines(layout.entry.dim, false);
    auto gradient_unread = [&](uint32_t ref) {
      for (uint32_t l = 0; l < gradient_lines; ++l) unread[desc.grad_addr / 64 + uint64_t{desc.grad_pitch} * ref + l] = "gradient";
    };
    for (uint32_t k = 0; k < rows.size(); ++k) {
      if (checked.count(k)) {
        const msm::RowLookup lookup = env.model.lookup(layout.entry, rows[k]);
        if (lookup.tier == Tier::kOffChip && std::count(rows.begin(), rows.end(), rows[k]) == 1) {
          for (uint32_t l = 0; l < lookup.lines; ++l) unread[lookup.line + l] = "target";
        }
        const uint64_t state_line = (desc.state_addr + 4ull * rows[k]) / 64;
        if (!state_lines.count(state_line)) unread[state_line] = "state";
        for (uint32_t ref : table.refs[k]) gradient_unread(ref);
        continue;
      }
      const uint32_t begin = env.host.memory.read32(desc.offsets + 4ull * k);
      for (size_t i = 0; i < table.refs[k].size(); ++i) {
        const uint32_t ref = table.refs[k][i];
        const bool failed = env.host.read_errors.any(desc.refs + 4ull * (begin + i), 4) ||
                            (table.factors && env.host.read_errors.any(desc.factors_addr + 4ull * (begin + i), 4));
        if (failed || ref >= desc.grad_rows) gradient_unread(ref);
      }
    }

    // the stimulus gives exactly the cause under test
    bool single = !result.log.empty();
    for (const auto& entry : result.log) single = single && entry.cause == test.cause;
    const bool write_case = test.cause == msm::kCauseWrResp;
    if (!single || (write_case != (result.err == msm::kCauseWrResp)) || (!write_case && result.err) ||
        (write_case && result.stats.rows_skipped) || (!write_case && !result.stats.rows_skipped)) {
      env.error(std::string("test construction: case ") + test.name + " does not give its cause alone");
    }

    env.wait_jobs();
    env.drain_error_log();
    uint32_t logged = 0;
    for (const auto& entry : env.log_seen) logged |= entry.cause;
    const size_t entries = env.log_seen.size();
    finish(env);
    env.check_offchip();
    for (const auto& [first, count] : untouched_tier) env.check_tier(first, count);
    for (const auto& [line, data] : untouched) {
      Line now{};
      env.offchip.read(line * 64, now.data(), 64);
      if (now != data) {
        char text[160];
        std::snprintf(text, sizeof text, "case %s: line 0x%llx of a row not updated was written", test.name,
                      static_cast<unsigned long long>(line * 64));
        env.error(text);
      }
    }
    for (const Burst& read : trace.reads) {
      for (uint64_t line = read.line; line < read.line + read.lines; ++line) {
        const auto found = unread.find(line);
        if (found == unread.end()) continue;
        char text[160];
        std::snprintf(text, sizeof text, "case %s: %s line 0x%llx was read", test.name, found->second,
                      static_cast<unsigned long long>(line * 64));
        env.error(text);
      }
    }
    const uint32_t skipped = env.read(msm::reg::kRowsSkipped);
    const uint32_t status = env.read(msm::reg::kJobStatus + 4 * env.jobs.back()->entry) & msm::kCauseMask;
    std::printf("  %-36s JOB_STATUS 0x%04x, %zu log entries of causes 0x%04x, ROWS_SKIPPED +%u, %zu rows unwritten, "
                "%zu lines unread\n",
                test.name, status, entries, logged, skipped - skipped_before, unwritten.size(), unread.size());
  }
  env.extra_outputs = nullptr;
  env.check_tier(0, bench.work.tier_lines_used());
}

const TestRegistration registration({
    {"backward_staging_long_onchip", test_backward_staging_long_onchip, 600000},
    {"backward_staging_long_offchip", test_backward_staging_long_offchip, 600000},
    {"backward_long_bags", test_backward_long_bags, 600000},
    {"backward_state_lines", test_backward_state_lines, 600000},
    {"backward_write_id_pool", test_backward_write_id_pool, 600000},
    {"backward_skip_causes", test_backward_skip_causes, 1200000},
});

}  // namespace

}  // namespace tb
