#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <set>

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

constexpr RowFormat kFp8Formats[] = {RowFormat::kE4m3, RowFormat::kE5m2};
constexpr int32_t kEdgeOffsets[] = {msm::kMinExpOffset, 0, msm::kMaxExpOffset};
constexpr uint32_t kFormatShift = 27;
constexpr uint32_t kFormatMask = 7u << kFormatShift;
constexpr uint32_t kExpOffsetShift = 14;

// row elements in place, the rest of the row's lines random, so that bytes
// past D must be ignored
void write_row(Env& env, const msm::MapEntry& entry, uint32_t row, const std::vector<uint8_t>& elements) {
  const msm::RowLookup lookup = env.model.lookup(entry, row);
  if (lookup.address_error) {
    env.error("test construction: row " + std::to_string(row) + " has an address error");
    return;
  }
  std::vector<uint8_t> bytes(64ull * lookup.lines);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(env.random().next());
  std::memcpy(bytes.data(), elements.data(), std::min(elements.size(), bytes.size()));
  if (lookup.tier == Tier::kOffChip) {
    env.offchip.write(lookup.line * 64, bytes.data(), bytes.size());
    return;
  }
  std::vector<Line> lines(lookup.lines);
  for (uint32_t l = 0; l < lookup.lines; ++l) std::memcpy(lines[l].data(), &bytes[64ull * l], 64);
  env.load_lines(static_cast<uint32_t>(lookup.line), lines);
}

using CodeFunction = std::function<uint8_t(uint32_t row, uint32_t element, RowFormat format)>;

// every row of the entry's FP8 ranges; pending tier rows go first so that
// they cannot overwrite these later
void write_fp8_rows(Bench& bench, const msm::MapEntry& entry, const CodeFunction& code) {
  bench.work.flush_tier();
  uint32_t first = 0;
  for (uint32_t r = 0; r < entry.count; ++r) {
    const msm::Range& range = entry.ranges[r];
    if (is_fp8(range.format)) {
      for (uint32_t row = first; row <= range.last_row; ++row) {
        std::vector<uint8_t> elements(entry.dim);
        for (uint32_t e = 0; e < entry.dim; ++e) elements[e] = code(row, e, range.format);
        write_row(bench.env, entry, row, elements);
      }
    }
    first = range.last_row + 1;
  }
}

// encodings

// a 256-element table per format and offset, four rows on each tier: every
// code in element order, every code with its sign flipped, random finite
// codes and every code in reverse order
void test_fp8_encodings(Env& env) {
  Bench bench(env);
  struct Table {
    uint32_t number;
    msm::MapEntry entry;
  };
  std::vector<Table> tables;
  for (RowFormat format : kFp8Formats) {
    for (int32_t offset : kEdgeOffsets) {
      const uint32_t number = 16 + static_cast<uint32_t>(tables.size());
      const msm::MapEntry entry =
          bench.place(number, 256, {{4, Tier::kOffChip, format}, {4, Tier::kOnChip, format}}, 0, offset);
      tables.push_back({number, entry});
    }
  }
  for (const auto& table : tables) {
    write_fp8_rows(bench, table.entry, [&bench](uint32_t row, uint32_t e, RowFormat format) -> uint8_t {
      switch (row % 4) {
        case 0: return static_cast<uint8_t>(e);
        case 1: return static_cast<uint8_t>(e ^ 0x80);
        case 2: return bench.work.fp8_element(format, kFp8Finite);
        default: return static_cast<uint8_t>(255 - e);
      }
    });
  }

  // single rows give each code's value exactly; pairs cancel, and longer
  // bags wrap the four partials
  Bags bags;
  const std::vector<std::vector<uint32_t>> shapes{{0}, {4}, {1}, {5}, {3}, {7},
                                                  {0, 4}, {0, 1}, {4, 5}, {}, {2, 6, 3, 7, 2}};
  std::vector<TableUse> uses;
  for (const auto& table : tables) {
    for (PoolMode mode : {PoolMode::kSum, PoolMode::kMean, PoolMode::kWeightedSum}) {
      uses.push_back({table.number, mode});
    }
  }
  for (const auto& shape : shapes) bags.push_back(std::vector<std::vector<uint32_t>>(uses.size(), shape));
  for (uint32_t length : {6u, 11u}) {
    std::vector<std::vector<uint32_t>> sample;
    for (size_t t = 0; t < uses.size(); ++t) sample.push_back(bench.work.random_bag(length, 8));
    bags.push_back(sample);
  }

  JobOptions fp32_out;
  JobOptions bf16_out;
  bf16_out.bf16_out = true;
  env.submit(bench.job(0x8E01, uses, bags, fp32_out));
  env.submit(bench.job(0x8E02, uses, bags, bf16_out));
  finish(env);

  // NaN and infinity codes reach the output
  uint32_t nan_lanes = 0;
  uint32_t infinite_lanes = 0;
  for (const auto& vector : env.jobs.front()->result.vectors) {
    for (size_t b = 0; b + 4 <= vector.data.size(); b += 4) {
      uint32_t word;
      std::memcpy(&word, &vector.data[b], 4);
      if (word == msm::kCanonicalNan) ++nan_lanes;
      if ((word & 0x7FFFFFFF) == 0x7F800000) ++infinite_lanes;
    }
  }
  std::printf("  FP32 lanes: %u canonical NaN, %u infinite\n", nan_lanes, infinite_lanes);
  if (nan_lanes == 0 || infinite_lanes == 0) env.error("test construction: no NaN or no infinite result");
}

// row lengths of one to four lines, with odd and even line counts, on both
// tiers and in both formats, at random offsets
void test_fp8_row_lengths(Env& env) {
  Bench bench(env);
  const uint32_t dims[] = {1, 63, 64, 65, 128, 129, 192, 256};
  std::vector<TableUse> uses;
  const PoolMode modes[] = {PoolMode::kSum, PoolMode::kMean, PoolMode::kWeightedSum};
  for (uint32_t d = 0; d < 8; ++d) {
    const uint32_t number = 100 + d;
    bench.place(number, dims[d],
                {{5, Tier::kOffChip, RowFormat::kE4m3},
                 {5, Tier::kOnChip, RowFormat::kE5m2},
                 {5, Tier::kOffChip, RowFormat::kE5m2},
                 {5, Tier::kOnChip, RowFormat::kE4m3}},
                0, random_exp_offset(env));
    uses.push_back({number, modes[d % 3]});
  }
  Bags bags(6);
  for (auto& sample : bags) {
    for (size_t t = 0; t < uses.size(); ++t) sample.push_back(bench.work.random_bag(env.random().range(0, 16), 20));
  }
  JobOptions bf16_out;
  bf16_out.bf16_out = true;
  env.submit(bench.job(0x8E10, uses, bags));
  env.submit(bench.job(0x8E11, uses, bags, bf16_out));
  finish(env);
}

// every format in one table on both tiers; the offset of the FP8 ranges must
// leave the other formats' rows alone
void test_fp8_mixed_formats(Env& env) {
  Bench bench(env);
  const RowFormat formats[] = {RowFormat::kFp32, RowFormat::kBf16, RowFormat::kE4m3,
                               RowFormat::kFp16, RowFormat::kInt8, RowFormat::kE5m2};
  std::vector<RangePlan> plan;
  for (uint32_t r = 0; r < 12; ++r) plan.push_back({4, r % 2 ? Tier::kOnChip : Tier::kOffChip, formats[r / 2]});
  std::vector<TableUse> uses;
  uint32_t number = 140;
  for (int32_t offset : {msm::kMaxExpOffset, msm::kMinExpOffset, -7}) {
    bench.place(number, 100, plan, 0, offset);
    uses.push_back({number, PoolMode::kSum});
    uses.push_back({number, PoolMode::kWeightedSum});
    ++number;
  }
  // one row of each range alone, then bags across the formats
  Bags bags;
  for (uint32_t r = 0; r < 12; ++r) {
    bags.push_back(std::vector<std::vector<uint32_t>>(uses.size(), std::vector<uint32_t>{4 * r + r % 4}));
  }
  for (uint32_t s = 0; s < 6; ++s) {
    std::vector<std::vector<uint32_t>> sample;
    for (size_t t = 0; t < uses.size(); ++t) sample.push_back(bench.work.random_bag(env.random().range(2, 20), 48));
    bags.push_back(sample);
  }
  bench.run(0x8E20, uses, bags);
}

// few rows, many references: FP8 rows merge in flight and repeat in a bag
void test_fp8_duplicate_rows(Env& env) {
  Bench bench(env);
  bench.place(12, 128,
              {{6, Tier::kOffChip, RowFormat::kE5m2},
               {4, Tier::kOnChip, RowFormat::kE4m3},
               {3, Tier::kOffChip, RowFormat::kE4m3}},
              0, msm::kMinExpOffset);
  bench.place(13, 64, {{4, Tier::kOffChip, RowFormat::kE4m3}}, 0, msm::kMaxExpOffset);
  Bags bags;
  for (uint32_t s = 0; s < 40; ++s) {
    std::vector<uint32_t> bag;
    const uint32_t length = env.random().range(1, 24);
    for (uint32_t i = 0; i < length; ++i) bag.push_back(env.random().below(3) == 0 ? 2 : env.random().below(13));
    bags.push_back({bag, {11, 11, 1, 11}, bench.work.random_bag(env.random().range(1, 8), 4)});
  }
  bench.run(0x8E30, {TableUse{12}, TableUse{12, PoolMode::kMean}, TableUse{13}}, bags);
  std::printf("  merges %u of %llu off-chip rows\n", env.read(msm::reg::kMerges),
              static_cast<unsigned long long>(env.expected_rows_off));
}

// vectors and bitmap written to memory, BF16 mean of both formats
void test_fp8_memory_mode(Env& env) {
  Bench bench(env);
  std::vector<TableUse> uses;
  for (uint32_t t = 0; t < 2; ++t) {
    const RowFormat format = kFp8Formats[t];
    bench.place(30 + t, t ? 200 : 96, {{8, Tier::kOnChip, format}, {8, Tier::kOffChip, format}}, 0,
                random_exp_offset(env));
    uses.push_back({30 + t, PoolMode::kMean});
    uses.push_back({30 + t, PoolMode::kWeightedSum});
  }
  Bags bags(10);
  for (auto& sample : bags) {
    for (size_t t = 0; t < uses.size(); ++t) sample.push_back(bench.work.random_bag(env.random().range(0, 12), 16));
  }
  JobOptions options;
  options.memory_mode = true;
  options.bf16_out = true;
  bench.run(0x8E40, uses, bags, options);
}

// registers

// map entry (meta and every stage word) read back through MAP_CMD, against
// the model and against the words committed
void check_read_back(Env& env, unsigned copy, uint32_t number, uint32_t meta,
                     const std::array<uint32_t, msm::reg::kStageWords>& words) {
  env.write_checked(msm::reg::kMapMeta, 0);
  env.write_checked(msm::reg::kMapCmd, number | (copy << 8));
  env.read_checked(msm::reg::kMapMeta);
  const uint32_t seen_meta = env.read(msm::reg::kMapMeta);
  char text[160];
  if (seen_meta != meta) {
    std::snprintf(text, sizeof text, "table %u copy %u: MAP_META 0x%08x, committed 0x%08x", number, copy, seen_meta,
                  meta);
    env.error(text);
  }
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) {
    env.read_checked(msm::reg::kMapStage + 4 * w);
    const uint32_t seen = env.read(msm::reg::kMapStage + 4 * w);
    if (seen != words[w]) {
      std::snprintf(text, sizeof text, "table %u copy %u: MAP_STAGE[%u] 0x%08x, committed 0x%08x", number, copy, w,
                    seen, words[w]);
      env.error(text);
    }
  }
}

uint8_t commit_raw(Env& env, unsigned copy, uint32_t number, uint32_t meta,
                   const std::array<uint32_t, msm::reg::kStageWords>& words) {
  env.write_checked(msm::reg::kMapMeta, meta);
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) env.write_checked(msm::reg::kMapStage + 4 * w, words[w]);
  return env.write_checked(msm::reg::kMapCmd, number | (copy << 8) | msm::reg::kMapCmdWrite);
}

// format 6 or 7 in a valid range refuses the commit and leaves the entry as
// it was; at or beyond count the format is not checked
void test_fp8_format_refused(Env& env) {
  Bench bench(env);
  const uint32_t number = 90;
  const msm::MapEntry entry = bench.place(number, 64,
                                        {{8, Tier::kOffChip, RowFormat::kBf16},
                                         {8, Tier::kOnChip, RowFormat::kE4m3},
                                         {8, Tier::kOffChip, RowFormat::kE5m2}},
                                        0, -5);
  const uint32_t meta = msm::encode_map_meta(entry);
  const auto words = msm::encode_map_word(entry);
  check_read_back(env, 0, number, meta, words);

  Bags bags(6);
  for (auto& sample : bags) {
    sample = {bench.work.random_bag(env.random().range(1, 10), 24), bench.work.random_bag(5, 24)};
  }
  const std::vector<TableUse> uses{{number, PoolMode::kSum}, {number, PoolMode::kWeightedSum}};
  bench.run(0x8E50, uses, bags);

  // a bad entry that would change every vector: another D, offset and base
  msm::MapEntry other = bench.work.place(32, {{8, Tier::kOffChip, RowFormat::kE5m2},
                                              {8, Tier::kOffChip, RowFormat::kE4m3},
                                              {8, Tier::kOffChip, RowFormat::kFp32}});
  other.exp_offset = 9;
  char text[160];
  for (uint32_t format : {6u, 7u}) {
    for (uint32_t count : {3u, 16u}) {
      for (uint32_t r : {0u, count - 1}) {
        msm::MapEntry bad = other;
        bad.count = count;
        for (uint32_t k = 3; k < count; ++k) bad.ranges[k] = msm::Range{24 + k, Tier::kOffChip, RowFormat::kBf16, 1, 0};
        auto bad_words = msm::encode_map_word(bad);
        bad_words[3 * r + 2] = (bad_words[3 * r + 2] & ~kFormatMask) | (format << kFormatShift);
        const uint32_t command_before = env.read(msm::reg::kMapCmd);
        const uint8_t resp = commit_raw(env, 0, number, msm::encode_map_meta(bad), bad_words);
        if (resp != msm::reg::kSlvErr) {
          std::snprintf(text, sizeof text, "commit with fmt %u in range %u of %u: response %u, expected SLVERR", format,
                        r, count, resp);
          env.error(text);
        }
        env.read_checked(msm::reg::kMapMeta);
        env.read_checked(msm::reg::kMapStage + 4 * (3 * r + 2));
        env.read_checked(msm::reg::kMapCmd);
        const uint32_t command_after = env.read(msm::reg::kMapCmd);
        if ((command_after & 0x3FF) != (command_before & 0x3FF)) {
          std::snprintf(text, sizeof text, "refused commit changed MAP_CMD from 0x%08x to 0x%08x", command_before,
                        command_after);
          env.error(text);
        }
        check_read_back(env, 0, number, meta, words);
      }
    }
  }
  bench.run(0x8E51, uses, bags);

  // formats 6 and 7 past count are accepted and read back as written
  msm::MapEntry wide = entry;
  auto wide_words = msm::encode_map_word(wide);
  for (uint32_t r = wide.count; r < msm::kRanges; ++r) {
    wide_words[3 * r] = 0xFFFFFF00u + r;
    wide_words[3 * r + 2] = ((6u + r % 2) << kFormatShift) | (r << 8);
  }
  const uint8_t resp = commit_raw(env, 1, number, meta, wide_words);
  if (resp != msm::reg::kOkay) {
    env.error("commit with fmt 6 and 7 only at and beyond count: response " + std::to_string(resp) + ", expected OKAY");
  }
  check_read_back(env, 1, number, meta, wide_words);
  JobOptions copy_one;
  copy_one.copy = 1;
  bench.run(0x8E52, uses, bags, copy_one);
}

// exp_offset in MAP_META and through a commit and read-back, and the ID
void test_fp8_exp_offset(Env& env) {
  Bench bench(env, 0);
  char text[160];
  const uint32_t id = env.read(msm::reg::kId);
  if (id != msm::reg::kIdValue) {
    std::snprintf(text, sizeof text, "ID 0x%08x, expected 0x%08x", id, msm::reg::kIdValue);
    env.error(text);
  }
  env.read_checked(msm::reg::kMapMeta);
  const uint32_t reset_meta = env.read(msm::reg::kMapMeta);
  if (((reset_meta >> kExpOffsetShift) & 0x1F) != 0) env.error("MAP_META.exp_offset not 0 after reset");

  // MAP_META keeps count, D and exp_offset, bits 18:0
  for (uint32_t value : {0xFFFFFFFFu, 0x0007C000u, 0x00004000u, 0x00040000u}) {
    env.write_checked(msm::reg::kMapMeta, value);
    env.read_checked(msm::reg::kMapMeta);
  }

  std::vector<int32_t> offsets(std::begin(kEdgeOffsets), std::end(kEdgeOffsets));
  offsets.push_back(-1);
  offsets.push_back(random_exp_offset(env));
  for (size_t i = 0; i < offsets.size(); ++i) {
    for (unsigned copy = 0; copy < 2; ++copy) {
      const uint32_t number = 200 + static_cast<uint32_t>(i);
      msm::MapEntry entry =
          bench.work.place(64, {{4, Tier::kOffChip, RowFormat::kE5m2}, {4, Tier::kOffChip, RowFormat::kBf16}});
      entry.exp_offset = copy ? offsets[offsets.size() - 1 - i] : offsets[i];
      bench.commit(number, entry, copy);
      const uint32_t meta = msm::encode_map_meta(entry);
      const uint32_t field = static_cast<uint32_t>(entry.exp_offset) & 0x1F;
      if (((meta >> kExpOffsetShift) & 0x1F) != field) env.error("test construction: exp_offset not encoded");
      check_read_back(env, copy, number, meta, msm::encode_map_word(entry));
    }
  }
  // an entry never committed reads meta 0
  env.write_checked(msm::reg::kMapMeta, 0x0007FFFF);
  env.write_checked(msm::reg::kMapCmd, 250);
  env.read_checked(msm::reg::kMapMeta);
  if (env.read(msm::reg::kMapMeta) != 0) env.error("meta of a table never committed does not read 0");
}

// backward

// targets in FP8 ranges are skipped with target_fmt while the other targets
// of the same job are updated
void test_fp8_backward_skip(Env& env) {
  Bench bench(env);
  const uint32_t number = 60;
  const msm::MapEntry entry = bench.place(number, 64,
                                        {{16, Tier::kOffChip, RowFormat::kBf16},
                                         {8, Tier::kOffChip, RowFormat::kE4m3},
                                         {8, Tier::kOnChip, RowFormat::kE5m2},
                                         {16, Tier::kOnChip, RowFormat::kFp32},
                                         {8, Tier::kOnChip, RowFormat::kE4m3},
                                         {8, Tier::kOffChip, RowFormat::kE5m2}},
                                        0, 3);
  bench.work.flush_tier();

  std::set<uint32_t> fp8_rows;
  for (uint32_t row = 0; row < table_rows(entry); ++row) {
    if (is_fp8(env.model.lookup(entry, row).format)) fp8_rows.insert(row);
  }
  uint32_t tag = 0x8E60;
  for (bool adagrad : {false, true}) {
    std::vector<GradientTable> tables{random_gradients(env, number, pick_rows(env, all_rows(entry), 28), 4, 40)};
    BackwardJob options;
    options.tag = tag++;
    options.adagrad = adagrad;
    const msm::JobDesc job = backward_job(env, bench.work, options, tables);
    env.submit(job);
    const msm::JobResult& result = env.jobs.back()->result;

    // the model skips exactly the FP8 targets, each with target_fmt alone
    std::set<uint32_t> skipped;
    for (const auto& log : result.log) {
      if (log.source == msm::LogSource::kRow && log.cause == msm::kCauseTargetFmt) {
        skipped.insert(tables[0].rows[log.sample]);
      }
    }
    std::set<uint32_t> expected;
    for (uint32_t row : tables[0].rows) {
      if (fp8_rows.count(row)) expected.insert(row);
    }
    if (expected.empty() || expected.size() == tables[0].rows.size()) {
      env.error("test construction: the job needs FP8 and other targets");
    }
    if (skipped != expected) env.error("model: the skipped rows are not the FP8 targets");
    finish_backward(env, bench.work);
    std::printf("  job 0x%x: %zu of %zu targets in FP8 ranges\n", options.tag, expected.size(), tables[0].rows.size());
  }
}

const TestRegistration registration({
    {"fp8_encodings", test_fp8_encodings, 800000},
    {"fp8_row_lengths", test_fp8_row_lengths, 600000},
    {"fp8_mixed_formats", test_fp8_mixed_formats, 600000},
    {"fp8_duplicate_rows", test_fp8_duplicate_rows, 600000},
    {"fp8_memory_mode", test_fp8_memory_mode, 600000},
    {"fp8_format_refused", test_fp8_format_refused, 800000},
    {"fp8_exp_offset", test_fp8_exp_offset, 400000},
    {"fp8_backward_skip", test_fp8_backward_skip, 800000},
});

}  // namespace

}  // namespace tb
