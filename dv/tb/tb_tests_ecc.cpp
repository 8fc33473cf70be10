#include <algorithm>
#include <cstdio>
#include <cstring>
#include <memory>
#include <set>
#include <stdexcept>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;
using msm::Tier;

uint32_t row_line(Env& env, const msm::MapEntry& entry, uint32_t row, uint32_t offset = 0) {
  const msm::RowLookup lookup = env.model.lookup(entry, row);
  if (lookup.address_error || lookup.tier != Tier::kOnChip || offset >= lookup.lines) {
    throw std::runtime_error("test construction: row " + std::to_string(row) + " line " + std::to_string(offset) +
                             " is not on the tier");
  }
  return static_cast<uint32_t>(lookup.line) + offset;
}

// two bits of a word; with bits = 64 both are data bits, so a raw read shows them
void inject_double(Env& env, uint32_t line, unsigned word, unsigned bits = msm::kCodeBits) {
  const unsigned first = env.random().below(bits);
  const unsigned second = (first + 1 + env.random().below(bits - 1)) % bits;
  env.inject_ecc(line, word, first);
  env.inject_ecc(line, word, second);
}

Line random_line(Env& env) {
  Line data;
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  return data;
}

// strobes of one word: none, some but not all, or all eight bytes
uint64_t word_strobes(Env& env, unsigned word, unsigned bytes) {
  const uint64_t some = env.random().range(1, 254);
  return (bytes == 0 ? 0 : bytes == 8 ? 0xFFull : some) << (8 * word);
}

std::vector<uint32_t> bag_without(Env& env, const std::vector<uint32_t>& rows, uint32_t length,
                                  const std::set<uint32_t>& excluded) {
  std::vector<uint32_t> allowed;
  for (uint32_t row : rows) {
    if (!excluded.count(row)) allowed.push_back(row);
  }
  std::vector<uint32_t> bag;
  for (uint32_t i = 0; i < length; ++i) bag.push_back(allowed[env.random().below(static_cast<uint32_t>(allowed.size()))]);
  return bag;
}

// the stored code of lines without errors, which also checks the backdoor's
// view of the bank layout
void check_clean_lines(Env& env, const std::vector<uint32_t>& lines) {
  for (uint32_t line : lines) {
    if (!env.stored_line_matches(line, false)) env.error("tier line " + std::to_string(line) + " stored with a bad code");
  }
}

// the vectors the model poisons against the bags that read a given row
void check_poisoned_bags(Env& env, const JobRecord& job, const std::set<std::pair<uint32_t, uint32_t>>& bad_rows) {
  for (const auto& vector : job.result.vectors) {
    bool reads_bad = false;
    for (uint32_t index : vector.indices) reads_bad = reads_bad || bad_rows.count({vector.table, index});
    if (vector.poison != reads_bad || (reads_bad && !(vector.cause & msm::kCauseEccUncorr))) {
      env.error("job " + std::to_string(job.result.desc.tag) + " sample " + std::to_string(vector.sample) +
                " table " + std::to_string(vector.table) + ": model poison does not follow the bad rows");
    }
  }
}

// single-bit errors, one corrupted line per job so that ECC_CORR and ECC_ADDR
// are exact, then many at once with every read counted in range
void test_ecc_corrected(Env& env) {
  Bench bench(env);
  const msm::MapEntry bf16 = bench.place(30, 128, {{20, Tier::kOnChip}, {12, Tier::kOffChip}, {20, Tier::kOnChip}});
  const msm::MapEntry int8 = bench.place(31, 100, {{16, Tier::kOnChip, RowFormat::kInt8}});
  bench.work.flush_tier();
  std::vector<uint32_t> all_bf16;
  for (uint32_t r = 0; r < 52; ++r) all_bf16.push_back(r);
  std::vector<uint32_t> all_int8;
  for (uint32_t r = 0; r < 16; ++r) all_int8.push_back(r);
  const std::vector<uint32_t> on_bf16 = rows_on(bf16, Tier::kOnChip);
  std::vector<uint32_t> sample;
  for (uint32_t i = 0; i < 24; ++i) sample.push_back(row_line(env, bf16, on_bf16[env.random().below(40)], i % 4));
  check_clean_lines(env, sample);

  // one line at a time, data or check bit, INT8 tail bytes included
  for (uint32_t round = 0; round < 6; ++round) {
    const bool tail = round == 5;
    const uint32_t row = tail ? env.random().below(16) : on_bf16[env.random().below(40)];
    const uint32_t line = tail ? row_line(env, int8, row, 1) : row_line(env, bf16, row, env.random().below(4));
    const unsigned word = tail ? 7 : env.random().below(8);
    const unsigned bit = round == 2 ? 64 + env.random().below(8) : env.random().below(msm::kCodeBits);
    env.inject_ecc(line, word, bit);
    Bags bags;
    for (uint32_t s = 0; s < 6; ++s) {
      bags.push_back({bag_without(env, all_bf16, env.random().range(1, 10), tail ? std::set<uint32_t>{} : std::set<uint32_t>{row}),
                      bag_without(env, all_int8, env.random().range(0, 4), tail ? std::set<uint32_t>{row} : std::set<uint32_t>{})});
    }
    auto& target = bags[env.random().below(6)][tail ? 1 : 0];
    target.insert(target.begin() + env.random().below(static_cast<uint32_t>(target.size()) + 1), row);
    const uint64_t before = env.ecc_corr_min;
    bench.run(0x300 + round, {TableUse{30}, TableUse{31}}, bags);
    if (env.ecc_corr_min != before + 1) env.error("ECC_CORR did not count the corrected read exactly once");
    if (env.read(msm::reg::kEccAddr) != line) env.error("ECC_ADDR is not the corrected line " + std::to_string(line));
    env.settle_scrubs(true);
    if (!env.stored_line_matches(line, false)) env.error("line " + std::to_string(line) + " not clean after its scrub");
  }

  // many lines, each read by several bags
  std::set<uint32_t> lines;
  for (uint32_t i = 0; i < 12; ++i) {
    const uint32_t line = row_line(env, bf16, on_bf16[env.random().below(40)], env.random().below(4));
    if (!lines.insert(line).second) continue;
    env.inject_ecc(line, env.random().below(8), env.random().below(msm::kCodeBits));
  }
  for (uint32_t pass = 0; pass < 2; ++pass) {
    Bags bags;
    for (uint32_t s = 0; s < 12; ++s) {
      bags.push_back({bag_without(env, all_bf16, env.random().range(4, 24), {}),
                      bag_without(env, all_int8, env.random().range(0, 6), {})});
    }
    bench.run(0x310 + pass, {TableUse{30}, TableUse{31}}, bags);
    env.settle_scrubs(false);
  }
  // a load read corrects what the jobs left
  for (uint32_t line : lines) {
    LoadDriver::Burst burst;
    burst.address = line * 64;
    burst.beats = 1;
    env.load.start(&burst);
    env.wait_until([&] { return burst.done; }, 20000, "load read");
    env.check_load_read(burst);
    env.settle_scrubs(true);
  }
  std::vector<uint32_t> checked(lines.begin(), lines.end());
  check_clean_lines(env, checked);
  finish(env);
  std::printf("  %u corrected reads\n", env.read(msm::reg::kEccCorr));
}

// a double-bit error poisons exactly the bags that read its row, in stream and
// memory mode, logs them and raises the error interrupt
void test_ecc_uncorrectable(Env& env) {
  Bench bench(env);
  const msm::MapEntry bf16 = bench.place(40, 128, {{16, Tier::kOnChip}, {16, Tier::kOffChip}, {16, Tier::kOnChip}});
  const msm::MapEntry int8 = bench.place(41, 100, {{12, Tier::kOnChip, RowFormat::kInt8}});
  bench.work.flush_tier();
  const std::vector<uint32_t> on_rows = rows_on(bf16, Tier::kOnChip);
  const uint32_t bad_bf16 = on_rows[env.random().below(static_cast<uint32_t>(on_rows.size()))];
  const uint32_t bad_int8 = env.random().below(12);
  const uint32_t bf16_line = row_line(env, bf16, bad_bf16, env.random().below(4));
  // the tail of an INT8 row's last line lies beyond its bytes, yet it is checked
  const uint32_t int8_line = row_line(env, int8, bad_int8, 1);
  inject_double(env, bf16_line, env.random().below(8));
  inject_double(env, int8_line, 7);
  std::set<std::pair<uint32_t, uint32_t>> bad{{40, bad_bf16}, {41, bad_int8}};

  Bags bags;
  std::vector<uint32_t> bf16_all;
  for (uint32_t r = 0; r < 48; ++r) bf16_all.push_back(r);
  std::vector<uint32_t> int8_all;
  for (uint32_t r = 0; r < 12; ++r) int8_all.push_back(r);
  for (uint32_t s = 0; s < 20; ++s) {
    bags.push_back({bag_without(env, bf16_all, env.random().range(1, 12), {bad_bf16}),
                    bag_without(env, int8_all, env.random().range(1, 5), {bad_int8})});
  }
  bags[2][0].push_back(bad_bf16);
  bags[9][0].insert(bags[9][0].begin(), bad_bf16);
  bags[9][0].push_back(bad_bf16);
  bags[13][1].push_back(bad_int8);
  bags[17][0] = {bad_bf16};
  env.submit(bench.job(0x400, {TableUse{40}, TableUse{41}}, bags));
  JobOptions memory;
  memory.memory_mode = true;
  env.submit(bench.job(0x401, {TableUse{40}, TableUse{41}}, bags, memory));
  finish(env);
  for (const auto& job : env.jobs) check_poisoned_bags(env, *job, bad);

  // the error interrupt, raised once enabled and cleared by W1C
  if (!(env.read(msm::reg::kIrqStatus) & msm::reg::kIrqError)) env.error("IRQ_STATUS.error not set by an ECC poison");
  env.write_checked(msm::reg::kIrqEnable, msm::reg::kIrqError);
  env.run(2);
  if (!env.top().o_irq) env.error("o_irq low with error set and enabled");
  env.write_checked(msm::reg::kIrqStatus, msm::reg::kIrqError);
  env.write_checked(msm::reg::kIrqEnable, 0);

  // the stored line keeps its error: a load read returns it raw with SLVERR
  LoadDriver::Burst burst;
  burst.address = bf16_line * 64;
  burst.beats = 1;
  env.load.start(&burst);
  env.wait_until([&] { return burst.done; }, 20000, "load read");
  env.check_load_read(burst);
  if (!env.stored_line_matches(bf16_line, false) || !env.stored_line_matches(int8_line, false)) {
    env.error("an uncorrectable line changed in the tier");
  }
  finish(env);
  std::printf("  %u uncorrectable reads\n", env.read(msm::reg::kEccUncorr));
}

// word 0 correctable and word 3 uncorrectable in one line: the scrub keeps
// word 3 bad; partial load writes over such a line keep the bad word unless
// they cover all eight of its bytes
void test_ecc_mixed_line(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(50, 128, {{16, Tier::kOnChip}, {8, Tier::kOffChip}});
  bench.work.flush_tier();
  std::vector<uint32_t> others;
  for (uint32_t r = 0; r < 24; ++r) others.push_back(r);
  const uint32_t row = env.random().below(16);
  const uint32_t line = row_line(env, entry, row, env.random().below(4));
  env.inject_ecc(line, 0, env.random().below(msm::kCodeBits));
  inject_double(env, line, 3);

  auto syndrome_uncorrectable = [&](uint32_t at, unsigned word) {
    const RawLine raw = env.backdoor.read(at);
    const uint8_t syndrome = msm::secded_check(raw.data[word]) ^ raw.check[word];
    return syndrome != 0 && (__builtin_popcount(syndrome) % 2) == 0;
  };

  for (uint32_t pass = 0; pass < 2; ++pass) {
    Bags bags;
    for (uint32_t s = 0; s < 4; ++s) bags.push_back({bag_without(env, others, env.random().range(1, 8), {row})});
    bags[1 + pass][0].push_back(row);
    bench.run(0x500 + pass, {TableUse{50}}, bags);
    for (const auto& vector : env.jobs.back()->result.vectors) {
      const bool reads = std::count(vector.indices.begin(), vector.indices.end(), row) != 0;
      if (vector.poison != reads) env.error("mixed line: model poison does not follow the row");
    }
    env.settle_scrubs(true);
    if (!syndrome_uncorrectable(line, 3)) env.error("word 3 no longer uncorrectable after the scrub");
  }

  // a second mixed line under partial load writes
  const uint32_t written_row = (row + 1 + env.random().below(15)) % 16;
  const uint32_t target = row_line(env, entry, written_row, env.random().below(4));
  env.inject_ecc(target, 0, env.random().below(msm::kCodeBits));
  inject_double(env, target, 3);
  Line data;
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  // bytes of word 1 and part of word 3: word 3 keeps its stored contents
  const uint64_t partial = (0x7ull << 8) | (0x3Cull << 24);
  if (env.load_write(target * 64, {data}, {partial}) != msm::reg::kSlvErr) {
    env.error("partial write over an uncorrectable word not SLVERR");
  }
  if (!env.stored_line_matches(target, false)) env.error("line after a refused partial write differs from the specification");
  if (!syndrome_uncorrectable(target, 3)) env.error("word 3 repaired by a write that did not cover it");
  Bags bags{{{written_row}}, {bag_without(env, others, 5, {row, written_row})}};
  bench.run(0x510, {TableUse{50}}, bags);
  if (!env.jobs.back()->result.vectors[0].poison) env.error("test construction: row not poisoned");

  // all eight bytes of word 3 and a few of word 5: the word is repaired
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  const uint64_t covering = (0xFFull << 24) | (0x81ull << 40);
  if (env.load_write(target * 64, {data}, {covering}) != msm::reg::kOkay) env.error("covering partial write not OKAY");
  if (!env.stored_line_matches(target, false)) env.error("line after a covering partial write differs");
  // the first mixed line repaired by a full-line write
  for (auto& byte : data) byte = static_cast<uint8_t>(env.random().next());
  if (env.load_write(line * 64, {data}, {~0ull}) != msm::reg::kOkay) env.error("full-line write not OKAY");
  if (!env.stored_line_matches(line, false)) env.error("line after a full-line write differs");
  Bags clean{{{row, written_row}}, {{written_row, row, row}}};
  bench.run(0x511, {TableUse{50}}, clean);
  for (const auto& vector : env.jobs.back()->result.vectors) {
    if (vector.poison) env.error("test construction: repaired rows still poisoned");
  }
}

// a load write to a line whose scrub is pending wins over the scrub; the load
// read that finds the error and the write are started 0 to 15 cycles apart
void test_ecc_scrub_write(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(60, 128, {{32, Tier::kOnChip}});
  bench.work.flush_tier();
  uint32_t raced = 0;
  for (uint32_t delay = 0; delay < 16; ++delay) {
    const uint32_t row = delay * 2;
    const uint32_t line = row_line(env, entry, row, env.random().below(4));
    env.inject_ecc(line, env.random().below(8), env.random().below(msm::kCodeBits));
    Line old_data;
    std::memcpy(old_data.data(), env.tier.line(line), 64);

    LoadDriver::Burst read;
    read.id = env.random().below(256);
    read.address = line * 64;
    read.beats = 1;
    LoadDriver::Burst write;
    write.write = true;
    write.id = env.random().below(256);
    write.address = line * 64;
    write.beats = 1;
    write.data.resize(1);
    for (auto& byte : write.data[0]) byte = static_cast<uint8_t>(env.random().next());
    // every fourth write is a read-modify-write, which sees the corrected line
    write.strobes.push_back(delay % 4 == 3 ? 0x00FF00FF00FF00FFull : ~0ull);
    env.load.start(&read);
    env.run(delay);
    env.load.start(&write);
    env.wait_until([&] { return read.done && write.done; }, 20000, "load read and write");

    // the read may see the line before or after the write, and each read that
    // finds the error counts
    Line new_data = old_data;
    for (unsigned i = 0; i < 64; ++i) {
      if ((write.strobes[0] >> i) & 1) new_data[i] = write.data[0][i];
    }
    const bool saw_old = std::memcmp(read.data[0].data(), old_data.data(), 64) == 0;
    const bool saw_new = std::memcmp(read.data[0].data(), new_data.data(), 64) == 0;
    if ((!saw_old && !saw_new) || read.beat_resp[0] != msm::reg::kOkay) {
      env.error("load read racing a write returned neither the old nor the new line");
    }
    raced += saw_old;
    // a full-line write may land before the read; a read-modify-write reads
    // the line itself, so at least one of the two reads finds the error
    const bool partial = write.strobes[0] != ~0ull;
    env.ecc_corr_max += partial ? 2 : 1;
    if (partial) {
      env.ecc_corr_min += 1;
      env.ecc_addr_certain = true;
    }
    env.ecc_addr_candidates.insert(line);
    env.ecc_unread.erase(line);
    env.tier.scrub(line);
    env.note_load_write(write);

    // a late scrub would put the old line back
    env.run(600);
    if (!env.stored_line_matches(line, false)) env.error("line " + std::to_string(line) + " changed after the write");
    std::vector<Line> back;
    if (env.load_read(line * 64, 1, back) != msm::reg::kOkay || back[0] != new_data) {
      env.error("load read after the write response does not return the written line");
    }
  }
  // rows over every written line: exact and never poisoned
  Bags bags;
  for (uint32_t s = 0; s < 8; ++s) bags.push_back({{4 * s, 4 * s + 2, 4 * s + 1}});
  bench.run(0x600, {TableUse{60}}, bags);
  for (const auto& vector : env.jobs.back()->result.vectors) {
    if (vector.poison) env.error("test construction: a written row poisoned");
  }
  std::printf("  %u of 16 racing reads saw the old line\n", raced);
}

// eight lines with a single-bit error each are read through the load port and
// written with full, partial and zero strobes, the writes started from 8
// cycles ahead of the reads to 3 behind; a read that finds the error queues a
// scrub, so some writes land while the scrub of their line waits, and no scrub
// may put the read's data back over a write
void test_ecc_scrub_write_lines(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(62, 128, {{24, Tier::kOnChip}});
  bench.work.flush_tier();
  const uint64_t patterns[] = {~0ull, 0x00000000FFFFFFFFull, 0x5AA5C33C0FF00FF0ull, 0};
  uint32_t after_read = 0;
  uint32_t ahead = 0;
  for (uint32_t round = 0; round < 12; ++round) {
    std::vector<uint32_t> lines;
    for (uint32_t k = 0; k < 8; ++k) lines.push_back(row_line(env, entry, 2 * round + k / 4, k % 4));
    for (uint32_t line : lines) env.inject_ecc(line, env.random().below(8), env.random().below(msm::kCodeBits));

    std::vector<LoadDriver::Burst> reads(8);
    std::vector<LoadDriver::Burst> writes(8);
    for (uint32_t k = 0; k < 8; ++k) {
      reads[k].id = env.random().below(256);
      reads[k].address = lines[k] * 64;
      writes[k].write = true;
      writes[k].id = env.random().below(256);
      writes[k].address = lines[k] * 64;
      writes[k].data.push_back(random_line(env));
      writes[k].strobes.push_back(patterns[(round + k) % 4]);
    }
    // the backdoor shows each cycle whether a scrub has written the read's
    // data back, which tells the writes that landed ahead of their scrub
    std::vector<bool> scrubbed(8, false);
    auto watch = [&] {
      for (uint32_t k = 0; k < 8; ++k) {
        if (!writes[k].done && env.stored_line_matches(lines[k], true)) scrubbed[k] = true;
      }
    };
    // writes take longer through the port than reads, so they start first
    // in most rounds and the two streams cross somewhere in the eight lines
    auto& first = round < 8 ? writes : reads;
    auto& second = round < 8 ? reads : writes;
    for (auto& burst : first) env.load.start(&burst);
    for (uint32_t cycle = 0; cycle < (round < 8 ? 8 - round : round - 8); ++cycle) {
      watch();
      env.run(1);
    }
    for (auto& burst : second) env.load.start(&burst);
    env.wait_until(
        [&] {
          watch();
          return std::all_of(reads.begin(), reads.end(), [](const auto& read) { return read.done; }) &&
                 std::all_of(writes.begin(), writes.end(), [](const auto& write) { return write.done; });
        },
        20000, "load reads and writes");

    // each read saw its line before or after the write; the model takes the
    // two in that order, so the counters follow the order seen
    for (uint32_t k = 0; k < 8; ++k) {
      Line before;
      env.tier.read_line(lines[k], before.data());
      Line after = before;
      const uint64_t strobe = writes[k].strobes[0];
      for (unsigned i = 0; i < 64; ++i) {
        if ((strobe >> i) & 1) after[i] = writes[k].data[0][i];
      }
      const bool saw_new = after != before && reads[k].data.size() == 1 && reads[k].data[0] == after;
      if (saw_new) {
        env.note_load_write(writes[k]);
        env.check_load_read(reads[k]);
      } else {
        env.check_load_read(reads[k]);
        env.note_load_write(writes[k]);
      }
      after_read += !saw_new && strobe != 0;
      ahead += !saw_new && strobe != 0 && !scrubbed[k];
    }

    // a late scrub would put the read's data back
    env.run(300);
    for (uint32_t k = 0; k < 8; ++k) {
      if (writes[k].strobes[0] != 0 && !env.stored_line_matches(lines[k], false)) {
        env.error("line " + std::to_string(lines[k]) + " differs from its write");
      }
    }
    env.settle_scrubs(false);
    env.read_back(lines[0], 8);
    env.settle_scrubs(false);
    env.check_counters();
  }

  // every row read by a bag, exact and never poisoned
  Bags bags;
  for (uint32_t s = 0; s < 6; ++s) bags.push_back({{4 * s, 4 * s + 3, 4 * s + 1, 4 * s + 2}});
  bench.run(0x620, {TableUse{62}}, bags);
  for (const auto& vector : env.jobs.back()->result.vectors) {
    if (vector.poison) env.error("test construction: a written row poisoned");
  }
  std::printf("  %u of 72 writes landed after their line's read, %u of them before any scrub of it\n", after_read,
              ahead);
}

// a load read of a line with one correctable and one uncorrectable word: SLVERR,
// the one word corrected and the other as stored, one count in each counter,
// ECC_ADDR set, nothing logged, and a scrub that repairs only the correctable
// word; then a burst over a clean, a mixed, a correctable and an uncorrectable
// line, each beat answered by its own line
void test_ecc_mixed_load_read(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(52, 128, {{16, Tier::kOnChip}, {8, Tier::kOffChip}});
  bench.work.flush_tier();
  std::set<std::pair<uint32_t, uint32_t>> bad;
  for (uint32_t round = 0; round < 4; ++round) {
    const uint32_t row = 3 * round;
    const uint32_t first = row_line(env, entry, row, 0);
    const unsigned good = env.random().below(8);
    const unsigned broken = (good + 1 + env.random().below(7)) % 8;
    env.inject_ecc(first + 1, good, round == 0 ? 64 + env.random().below(8) : env.random().below(64));
    inject_double(env, first + 1, broken, 64);
    env.inject_ecc(first + 2, env.random().below(8), env.random().below(msm::kCodeBits));
    inject_double(env, first + 3, env.random().below(8));
    bad.insert({52, row});

    env.read_back(first + 1, 1);
    env.check_counters();
    env.settle_scrubs(true);
    if (!env.stored_line_matches(first + 1, false)) env.error("mixed line after its scrub differs from the model");
    env.read_back(first, 4);
    env.check_counters();
    env.settle_scrubs(true);
    env.check_error_log();
  }

  // bags over the rows: those with a bad line poisoned and logged, the rest exact
  Bags bags;
  for (uint32_t s = 0; s < 8; ++s) {
    bags.push_back({{env.random().below(24), 3 * (s % 4), env.random().below(24)}, {3 * (s % 4) + 1}});
  }
  bench.run(0x520, {TableUse{52}, TableUse{52}}, bags);
  for (const auto& job : env.jobs) check_poisoned_bags(env, *job, bad);
}

// zero-strobe and partial-strobe write beats over lines with a correctable
// word, an uncorrectable word or both, one beat at a time and in bursts
void test_ecc_write_strobes(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(53, 128, {{24, Tier::kOnChip}});
  bench.work.flush_tier();
  auto lines_of = [&](uint32_t row) {
    std::vector<uint32_t> lines;
    for (uint32_t l = 0; l < 4; ++l) lines.push_back(row_line(env, entry, row, l));
    return lines;
  };
  auto settled = [&](const std::vector<uint32_t>& lines, const char* what) {
    env.run(300);
    for (uint32_t line : lines) {
      if (!env.stored_line_matches(line, false)) {
        env.error(std::string(what) + ": line " + std::to_string(line) + " differs from the model");
      }
    }
    env.check_counters();
  };

  // zero strobes over a correctable, an uncorrectable and a mixed line, one
  // beat at a time and in one burst
  for (uint32_t row : {0u, 1u}) {
    const std::vector<uint32_t> lines = lines_of(row);
    env.inject_ecc(lines[0], env.random().below(8), env.random().below(msm::kCodeBits));
    inject_double(env, lines[1], env.random().below(8));
    env.inject_ecc(lines[2], 2, env.random().below(msm::kCodeBits));
    inject_double(env, lines[2], 6, 64);
    if (row == 0) {
      for (uint32_t k = 0; k < 3; ++k) env.load_write(lines[k] * 64, {random_line(env)}, {0});
    } else {
      env.load_write(lines[0] * 64, {random_line(env), random_line(env), random_line(env), random_line(env)},
                     {0, 0, 0, ~0ull});
    }
    settled(lines, "zero-strobe beat");
  }

  // a zero-strobe beat just behind the corrected read of its line
  const std::vector<uint32_t> chased = lines_of(2);
  for (uint32_t k = 0; k < 4; ++k) {
    env.inject_ecc(chased[k], env.random().below(8), env.random().below(msm::kCodeBits));
    LoadDriver::Burst read;
    read.id = env.random().below(256);
    read.address = chased[k] * 64;
    LoadDriver::Burst write;
    write.write = true;
    write.id = env.random().below(256);
    write.address = chased[k] * 64;
    write.data.push_back(random_line(env));
    write.strobes.push_back(0);
    env.load.start(&read);
    env.run(k);
    env.load.start(&write);
    env.wait_until([&] { return read.done && write.done; }, 20000, "load read and zero-strobe write");
    env.check_load_read(read);
    env.note_load_write(write);
    env.settle_scrubs(true);
  }
  env.check_counters();

  // partial beats: correctable word only; uncorrectable word with none, some
  // and all of its bytes strobed; mixed lines likewise
  for (uint32_t row : {3u, 4u}) {
    const std::vector<uint32_t> lines = lines_of(row);
    const bool mixed = row == 4;
    for (uint32_t k = 0; k < 4; ++k) {
      const unsigned broken = env.random().below(8);
      const unsigned good = (broken + 1 + env.random().below(7)) % 8;
      if (k == 0 || mixed) env.inject_ecc(lines[k], good, env.random().below(msm::kCodeBits));
      if (k > 0) inject_double(env, lines[k], broken, 64);
      uint64_t strobe = k == 0 ? 0 : word_strobes(env, broken, k == 1 ? 0 : k == 2 ? 4 : 8);
      strobe |= word_strobes(env, good, 4);
      const uint8_t seen = env.load_write(lines[k] * 64, {random_line(env)}, {strobe});
      if ((seen == msm::reg::kSlvErr) != (k == 2)) {
        env.error("partial beat " + std::to_string(k) + (mixed ? " over a mixed line" : "") + ": response " +
                  std::to_string(seen));
      }
    }
    settled(lines, "partial beat");
  }

  // one burst of a dropping partial beat, a full beat, a zero-strobe beat and
  // a partial beat over a correctable line: SLVERR, each line by its beat
  const std::vector<uint32_t> mixed_burst = lines_of(5);
  env.inject_ecc(mixed_burst[0], 1, env.random().below(msm::kCodeBits));
  inject_double(env, mixed_burst[0], 4, 64);
  env.inject_ecc(mixed_burst[1], env.random().below(8), env.random().below(msm::kCodeBits));
  inject_double(env, mixed_burst[2], env.random().below(8));
  env.inject_ecc(mixed_burst[3], 7, env.random().below(msm::kCodeBits));
  const uint64_t dropping = word_strobes(env, 4, 4) | word_strobes(env, 1, 4);
  env.load_write(mixed_burst[0] * 64, {random_line(env), random_line(env), random_line(env), random_line(env)},
                 {dropping, ~0ull, 0, word_strobes(env, 7, 4) | word_strobes(env, 0, 8)});
  settled(mixed_burst, "mixed burst");

  // what is left, read back and used by bags
  std::set<std::pair<uint32_t, uint32_t>> bad;
  for (uint32_t row = 0; row < 6; ++row) {
    env.read_back(row_line(env, entry, row, 0), 4);
    env.settle_scrubs(false);
    for (uint32_t line : lines_of(row)) {
      if (env.tier.uncorrectable(line)) bad.insert({53, row});
    }
  }
  env.check_counters();
  env.check_error_log();
  Bags bags;
  for (uint32_t s = 0; s < 6; ++s) bags.push_back({{s, 6 + env.random().below(18), 5 - s}});
  bench.run(0x530, {TableUse{53}}, bags);
  for (const auto& job : env.jobs) check_poisoned_bags(env, *job, bad);
}

// random jobs with a few single- and double-bit errors injected into the
// tier lines of each job before it runs
void test_random_ecc(Env& env) {
  start(env);
  Workload work(env);
  for (uint32_t round = 0; round < 3; ++round) {
    Scenario scenario;
    scenario.tables = 4;
    scenario.batch = 10;
    scenario.ranges = 4;
    scenario.rows_per_range = tier_scaled(24);
    scenario.first_table = 11 * round;
    scenario.tag = 0x700 + round;
    scenario.memory_mode = round == 1;
    scenario.dims = {128, 64, 200};
    const msm::JobDesc job = scenario_job(env, work, scenario);
    std::vector<uint32_t> lines;
    for (uint32_t t = 0; t < scenario.tables; ++t) {
      const msm::MapEntry& entry = env.model.map(0, (scenario.first_table + t * 7) % 256);
      for (uint32_t row : rows_on(entry, Tier::kOnChip)) {
        const msm::RowLookup lookup = env.model.lookup(entry, row);
        for (uint32_t l = 0; l < lookup.lines; ++l) lines.push_back(static_cast<uint32_t>(lookup.line) + l);
      }
    }
    // about one line in a hundred corrected, one in four hundred poisoning
    uint32_t single = 0;
    uint32_t doubled = 0;
    for (uint32_t line : lines) {
      if (env.tier.faulty_lines().size() > 64) break;
      if (env.random().chance(env.setting("ecc_single_rate", 0.01))) {
        env.inject_ecc(line, env.random().below(8), env.random().below(msm::kCodeBits));
        ++single;
      } else if (env.random().chance(env.setting("ecc_double_rate", 0.0025))) {
        inject_double(env, line, env.random().below(8));
        ++doubled;
      }
    }
    env.submit(job);
    finish(env);
    env.settle_scrubs(false);
    std::printf("  job %u: %u single and %u double errors in %zu lines\n", job.tag, single, doubled, lines.size());
  }
}

// a bag of eight sixteen-line on-chip rows with a single-bit error on every
// line, so 128 corrected lines are read back to back, each the first read
// after its error and counted once in ECC_CORR
void test_ecc_corrected_burst(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(33, 256, {{8, Tier::kOnChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  for (uint32_t row = 0; row < 8; ++row) {
    for (uint32_t offset = 0; offset < 16; ++offset) {
      env.inject_ecc(row_line(env, entry, row, offset), env.random().below(8), env.random().below(msm::kCodeBits));
    }
  }
  if (env.ecc_unread.size() != 128) env.error("test construction: 128 corrupted lines expected");
  Bags bags(1);
  bags[0].push_back({0, 1, 2, 3, 4, 5, 6, 7});
  bench.run(0x330, {TableUse{33}}, bags);
  if (!env.ecc_unread.empty()) env.error("test construction: a corrupted line was not read");
  env.settle_scrubs(false);
}

// the same bag with a double-bit error on every line: 128 uncorrectable lines
// back to back, each counted in ECC_UNCORR, and the bag poisoned
void test_ecc_uncorrectable_burst(Env& env) {
  Bench bench(env);
  const msm::MapEntry entry = bench.place(34, 256, {{8, Tier::kOnChip, RowFormat::kFp32}});
  bench.work.flush_tier();
  std::set<std::pair<uint32_t, uint32_t>> bad;
  for (uint32_t row = 0; row < 8; ++row) {
    for (uint32_t offset = 0; offset < 16; ++offset) inject_double(env, row_line(env, entry, row, offset), env.random().below(8));
    bad.insert({34, row});
  }
  const uint64_t before = env.expected_ecc_uncorr;
  Bags bags(1);
  bags[0].push_back({0, 1, 2, 3, 4, 5, 6, 7});
  bench.run(0x331, {TableUse{34}}, bags);
  if (env.expected_ecc_uncorr != before + 128) env.error("test construction: not every corrupted line was read once");
  for (const auto& job : env.jobs) check_poisoned_bags(env, *job, bad);
}

const TestRegistration registration({
    {"ecc_corrected", test_ecc_corrected, 600000},
    {"ecc_uncorrectable", test_ecc_uncorrectable, 400000},
    {"ecc_mixed_line", test_ecc_mixed_line, 400000},
    {"ecc_scrub_write", test_ecc_scrub_write, 400000},
    {"ecc_scrub_write_lines", test_ecc_scrub_write_lines, 600000},
    {"ecc_mixed_load_read", test_ecc_mixed_load_read, 400000},
    {"ecc_write_strobes", test_ecc_write_strobes, 400000},
    {"random_ecc", test_random_ecc, 600000},
    {"ecc_corrected_burst", test_ecc_corrected_burst, 300000},
    {"ecc_uncorrectable_burst", test_ecc_uncorrectable_burst, 300000},
});

}  // namespace

}  // namespace tb
