// The expected rows are computed in binary32 with every operation rounded on
// its own, so this file must be built with -ffp-contract=off.

#include "Vtb_optim_top.h"
#include "verilated.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace {

constexpr int LINE_BYTES = 64;
constexpr int TIER_LINES = 32768;
constexpr int TBL_WIDS = 64;
constexpr int STAGE_ENTRIES = 8;
constexpr uint32_t FP32_QNAN = 0x7FC00000u;
constexpr uint16_t BF16_QNAN = 0x7FC0;
constexpr uint16_t FP16_QNAN = 0x7E00;

enum Fmt { FMT_FP32 = 0, FMT_BF16 = 1, FMT_FP16 = 2 };
enum Kind { UPD_JOB = 0, UPD_ROW = 1, UPD_END = 2 };

// err_t bit positions
constexpr uint32_t ERR_ROW_RESP = 1u << 0;
constexpr uint32_t ERR_ECC_UNCORR = 1u << 1;
constexpr uint32_t ERR_CSR_RESP = 1u << 4;
constexpr uint32_t ERR_REF_BAD = 1u << 8;
constexpr uint32_t ERR_WR_RESP = 1u << 12;

using Line = std::array<uint8_t, LINE_BYTES>;

// binary32 arithmetic, NaN results canonical
uint32_t bits_of(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}
float float_of(uint32_t u) {
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}
float canon(float f) { return std::isnan(f) ? float_of(FP32_QNAN) : f; }
float fadd(float a, float b) { return canon(a + b); }
float fsub(float a, float b) { return canon(a - b); }
float fmul(float a, float b) { return canon(a * b); }
float fdiv(float a, float b) { return canon(a / b); }
float fsqrt(float a) { return canon(std::sqrt(a)); }

// exact widening of the 16-bit formats
float bf16_to_float(uint16_t h) { return float_of(uint32_t(h) << 16); }
float fp16_to_float(uint16_t h) {
  uint32_t sign = (h >> 15) & 1u;
  int exp = (h >> 10) & 31;
  int frac = h & 1023;
  if (exp == 31) return float_of((sign << 31) | 0x7F800000u | (uint32_t(frac) << 13));
  float mag = exp == 0 ? std::ldexp(float(frac), -24) : std::ldexp(float(1024 + frac), exp - 25);
  return sign ? -mag : mag;
}

// Narrowing by search: the largest format value not above the magnitude, then
// the midpoint to the next one decides, ties to the even encoding. Values and
// midpoints are exact in double.
double fp16_value(int code) {
  if (code >= 0x7C00) return 65536.0;
  int exp = code >> 10;
  int frac = code & 1023;
  return exp == 0 ? std::ldexp(double(frac), -24) : std::ldexp(double(1024 + frac), exp - 25);
}
double bf16_value(int code) {
  if (code >= 0x7F80) return std::ldexp(1.0, 128);
  return double(float_of(uint32_t(code) << 16));
}
template <typename ValueOf>
uint16_t narrow(float f, int inf_code, uint16_t qnan, ValueOf value_of) {
  if (std::isnan(f)) return qnan;
  uint16_t sign = std::signbit(f) ? 0x8000 : 0;
  double mag = std::fabs(double(f));
  if (mag >= value_of(inf_code)) return sign | uint16_t(inf_code);
  int lo = 0;
  int hi = inf_code;
  while (hi - lo > 1) {
    int mid = (lo + hi) / 2;
    if (value_of(mid) <= mag) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  double half_way = (value_of(lo) + value_of(lo + 1)) / 2.0;
  int code = lo;
  if (mag > half_way || (mag == half_way && (lo & 1))) code = lo + 1;
  return sign | uint16_t(code);
}
uint16_t float_to_fp16(float f) { return narrow(f, 0x7C00, FP16_QNAN, fp16_value); }
uint16_t float_to_bf16(float f) { return narrow(f, 0x7F80, BF16_QNAN, bf16_value); }

int parity(uint64_t value) { return __builtin_parityll(value); }
int port_hash(uint64_t line) { return parity(line >> 6); }

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t bits() { return gen(); }
  int range(int lo, int hi) { return lo + int(gen() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return double(gen() >> 11) * 0x1.0p-53 < p; }
  float normal_float(int exp_lo, int exp_hi) {
    uint32_t sign = uint32_t(gen() & 1) << 31;
    uint32_t exp = uint32_t(range(exp_lo, exp_hi) + 127);
    return float_of(sign | (exp << 23) | uint32_t(gen() & 0x7FFFFF));
  }
};

struct Bag {
  int job = 0;
  int slot = 0;
  int table = 0;
  int uniq = 0;
  bool on_chip = false;
  Fmt fmt = FMT_FP32;
  int dim = 1;
  uint64_t line = 0;
  int lines = 1;
  uint64_t state_line = 0;
  int state_word = 0;
  std::vector<float> w;
  std::vector<float> g;
  float state = 0.0f;
  bool tgt_poison = false;
  bool st_poison = false;
  uint32_t grad_err = 0;
  std::vector<uint32_t> grad_err_beats;
  std::vector<bool> tgt_poison_beats;
  bool skip = false;
  uint32_t cause = 0;
  bool sent_off = false;
  bool record_taken = false;
};

struct Job {
  int tag = 0;
  bool adagrad = false;
  float lr = 0.0f;
  float eps = 0.0f;
  int first_bag = 0;
  int bags = 0;
  bool realistic = true;
};

struct Record {
  int kind;
  int job;
  int bag;
  uint32_t junk;
};

struct TBeat {
  int bag;
  bool state;
  int fmt;
  int beat;
  bool last;
  bool poison;
  std::array<uint32_t, 64> data;
};

struct GBeat {
  int bag;
  int beat;
  bool last;
  uint32_t err;
  std::array<uint32_t, 16> data;
};

struct Burst {
  int port;
  uint64_t line;
  int beats;
  uint32_t info;
  int got;
  uint64_t due;
};

struct LogEntry {
  int tag;
  int sample;
  int table;
  uint32_t cause;
  bool operator<(const LogEntry &o) const {
    return std::tie(tag, sample, table, cause) < std::tie(o.tag, o.sample, o.table, o.cause);
  }
  bool operator==(const LogEntry &o) const {
    return tag == o.tag && sample == o.sample && table == o.table && cause == o.cause;
  }
};

struct Config {
  double upd_rate = 0.7;
  double on_rate = 0.9;
  double off_rate = 0.4;
  double grad_rate = 0.6;
  double wr_ready = 0.7;
  double tw_ready = 0.7;
  double b_rate = 0.5;
  double wr_err = 0.02;
  int b_min = 1;
  int b_latency = 40;
  int tw_latency = 6;
};

class Bench {
 public:
  Bench(uint64_t seed, bool verbose) : rng_(seed), verbose_(verbose) {
    top_ = new Vtb_optim_top;
    clear_inputs();
  }
  ~Bench() {
    top_->final();
#if VM_COVERAGE
    top_->contextp()->coveragep()->write();
#endif
    delete top_;
  }

  int errors = 0;

  void fail(const std::string &what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors++;
  }

  // one job of random bags
  void make_job(int count, bool adagrad, const std::vector<int> &dims, const std::vector<int> &fmts,
                double on_share, bool realistic, double poison_rate) {
    Job job;
    job.tag = int((tag_base_ + jobs_.size()) & 0xFFFF);
    job.adagrad = adagrad;
    job.lr = rng_.chance(0.05) ? rng_.normal_float(-2, 3) : rng_.normal_float(-10, -1);
    job.lr = std::fabs(job.lr);
    job.eps = rng_.chance(0.05) ? 0.0f : std::fabs(rng_.normal_float(-30, -5));
    job.first_bag = int(bags_.size());
    job.bags = count;
    job.realistic = realistic;
    int job_index = int(jobs_.size());

    // bag slots continue or jump, as forward jobs between would leave them
    if (rng_.chance(0.5)) next_slot_ = (next_slot_ + rng_.range(1, 63)) % 64;
    uint64_t state_addr = (uint64_t(1) << 47) | ((rng_.bits() & ((uint64_t(1) << 46) - 1)) & ~uint64_t(3));
    uint64_t row_x = rng_.bits() & 0xFFFFF;
    int table = rng_.range(0, 255);
    int uniq = 0;

    records_.push_back({UPD_JOB, job_index, -1, uint32_t(rng_.bits())});
    for (int i = 0; i < count; i++) {
      Bag bag;
      bag.job = job_index;
      bag.slot = next_slot_;
      next_slot_ = (next_slot_ + 1) % 64;
      if (rng_.chance(0.1)) table = rng_.range(0, 255);
      bag.table = table;
      uniq += rng_.range(1, 3);
      bag.uniq = uniq & 0xFFFFFF;
      bag.on_chip = rng_.chance(on_share);
      bag.fmt = Fmt(fmts[rng_.range(0, int(fmts.size()) - 1)]);
      bag.dim = dims[rng_.range(0, int(dims.size()) - 1)];
      int elem_bytes = bag.fmt == FMT_FP32 ? 4 : 2;
      int row_bytes = bag.dim * elem_bytes;
      bag.lines = (row_bytes + LINE_BYTES - 1) / LINE_BYTES;
      bag.line = bag.on_chip ? tier_row(bag.lines) : off_row(bag.lines);
      row_x += uint64_t(rng_.range(1, 3));
      uint64_t state_byte = (state_addr + 4 * row_x) & ((uint64_t(1) << 48) - 1);
      bag.state_line = state_byte >> 6;
      bag.state_word = int((state_byte >> 2) & 15);

      // row contents in memory, elements and the bytes around them
      auto &mem = bag.on_chip ? tier_ : off_;
      auto &expect = bag.on_chip ? tier_expect_ : off_expect_;
      for (int l = 0; l < bag.lines; l++) {
        Line line;
        for (auto &b : line) b = uint8_t(rng_.bits());
        mem[bag.line + l] = line;
        expect[bag.line + l] = line;
      }
      bag.w.resize(bag.dim);
      for (int e = 0; e < bag.dim; e++) {
        float value;
        uint32_t raw;
        if (bag.fmt == FMT_FP32) {
          value = row_value();
          raw = bits_of(value);
          put_bytes(mem, bag.line, 4 * e, raw, 4);
        } else {
          uint16_t code = bag.fmt == FMT_BF16 ? float_to_bf16(row_value()) : half_code();
          raw = code;
          put_bytes(mem, bag.line, 2 * e, raw, 2);
          value = bag.fmt == FMT_BF16 ? bf16_to_float(code) : fp16_to_float(code);
        }
        bag.w[e] = value;
      }
      for (int l = 0; l < bag.lines; l++) expect[bag.line + l] = mem[bag.line + l];

      if (adagrad) {
        if (!off_.count(bag.state_line)) {
          Line line;
          for (auto &b : line) b = uint8_t(rng_.bits());
          off_[bag.state_line] = line;
          off_expect_[bag.state_line] = line;
        }
        bag.state = state_value();
        put_bytes(off_, bag.state_line, 4 * bag.state_word, bits_of(bag.state), 4);
        put_bytes(off_expect_, bag.state_line, 4 * bag.state_word, bits_of(bag.state), 4);
      }

      bag.g.resize(bag.dim);
      for (auto &v : bag.g) v = grad_value();

      // poison on some beats only, so the union over the bag matters
      int tgt_beats = target_beats(bag);
      int grad_beats = (bag.dim + 15) / 16;
      bag.tgt_poison_beats.assign(tgt_beats, false);
      bag.grad_err_beats.assign(grad_beats, 0);
      if (rng_.chance(poison_rate)) {
        bag.tgt_poison = true;
        bag.tgt_poison_beats[rng_.range(0, tgt_beats - 1)] = true;
      }
      if (adagrad && rng_.chance(poison_rate)) bag.st_poison = true;
      if (rng_.chance(poison_rate)) {
        static const uint32_t causes[] = {ERR_ROW_RESP, ERR_ECC_UNCORR, ERR_REF_BAD, ERR_CSR_RESP};
        int beats = rng_.range(1, grad_beats);
        for (int k = 0; k < beats; k++) {
          uint32_t c = causes[rng_.range(0, 3)];
          bag.grad_err_beats[rng_.range(0, grad_beats - 1)] |= c;
        }
        for (auto c : bag.grad_err_beats) bag.grad_err |= c;
      }
      bag.cause = bag.grad_err;
      if (bag.tgt_poison) bag.cause |= bag.on_chip ? ERR_ECC_UNCORR : ERR_ROW_RESP;
      if (bag.st_poison) bag.cause |= ERR_ROW_RESP;
      bag.skip = bag.cause != 0;

      int index = int(bags_.size());
      bags_.push_back(bag);
      records_.push_back({UPD_ROW, job_index, index, 0});
      expect_update(job, bags_.back());
    }
    records_.push_back({UPD_END, job_index, -1, uint32_t(rng_.bits())});
    jobs_.push_back(job);
  }

  // drive everything until every queued job is done
  bool run(const Config &config, uint64_t reset_at = 0) {
    config_ = config;
    uint64_t idle_cycles = 0;
    while (done_jobs_ < int(jobs_.size())) {
      if (reset_at != 0 && cycle_ == reset_at) {
        mid_reset();
        return errors == 0;
      }
      step();
      if (progress_) {
        idle_cycles = 0;
      } else if (++idle_cycles > 20000) {
        fail("no progress for 20000 cycles");
        return false;
      }
      if (errors > 20) return false;
    }
    return errors == 0;
  }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) {
      tick_raw();
      if (top_->o_upd_ready || top_->o_on_tb_ready || top_->o_off_tb_ready || top_->o_gb_ready ||
          top_->o_wr_valid || top_->o_tw_valid || top_->o_bwd_done_valid || top_->o_log_valid) {
        fail("handshake output active in reset");
      }
    }
    top_->i_rst_n = 1;
  }

  // conflicts the arbitration checker counted since the last call
  int arb_conflicts() {
    int count = int(top_->o_arb_conflicts - arb_conflicts_seen_);
    arb_conflicts_seen_ = top_->o_arb_conflicts;
    return count;
  }
  void check_arbitration() {
    if (top_->o_arb_errors != arb_errors_seen_) {
      fail(std::to_string(top_->o_arb_errors - arb_errors_seen_) + " staging arbitration errors");
      arb_errors_seen_ = top_->o_arb_errors;
    }
  }

  bool idle() const { return top_->o_idle; }
  uint64_t cycle() const { return cycle_; }

  // gradient beats taken per cycle between two bags of the last job
  double grad_rate(int from, int to) const {
    uint64_t start = grad_first_[from];
    uint64_t end = grad_last_[to];
    int beats = 0;
    for (int b = from; b <= to; b++) beats += (bags_[b].dim + 15) / 16;
    return double(beats) / double(end - start + 1);
  }
  int bag_count() const { return int(bags_.size()); }

  // An off-chip or tier line that differs from the model's expectation.
  void check_memory() {
    compare(off_, off_expect_, "table memory");
    compare(tier_, tier_expect_, "tier");
  }

  void print_stats() const {
    int adagrad = 0, on_chip = 0;
    int fmts[3] = {0, 0, 0};
    for (auto &bag : bags_) {
      adagrad += jobs_[bag.job].adagrad;
      on_chip += bag.on_chip;
      fmts[bag.fmt]++;
    }
    std::printf("  %zu bags (%d adagrad, %d on-chip; fp32 %d, bf16 %d, fp16 %d), %d updated, %d skipped, "
                "%zu write errors, %zu log entries\n",
                bags_.size(), adagrad, on_chip, fmts[0], fmts[1], fmts[2], updated_, skip_pulses_,
                expect_wr_errors_.size(), logs_.size());
  }

  void check_logs() {
    std::vector<LogEntry> skips;
    std::multiset<LogEntry> writes;
    for (auto &e : logs_) {
      if (e.cause & ERR_WR_RESP) {
        writes.insert(e);
      } else {
        skips.push_back(e);
      }
    }
    if (skips.size() != expect_skips_.size()) {
      fail("skip log entries " + std::to_string(skips.size()) + ", expected " +
           std::to_string(expect_skips_.size()));
    } else {
      for (size_t i = 0; i < skips.size(); i++) {
        if (!(skips[i] == expect_skips_[i])) {
          char text[200];
          std::snprintf(text, sizeof text, "skip entry %zu: tag %x u %d table %d cause %x, expected %x %d %d %x",
                        i, skips[i].tag, skips[i].sample, skips[i].table, skips[i].cause,
                        expect_skips_[i].tag, expect_skips_[i].sample, expect_skips_[i].table,
                        expect_skips_[i].cause);
          fail(text);
        }
      }
    }
    if (writes != expect_wr_errors_) {
      fail("write error log entries " + std::to_string(writes.size()) + ", expected " +
           std::to_string(expect_wr_errors_.size()));
    }
    if (skip_pulses_ != int(expect_skips_.size())) fail("skip pulses differ from skipped bags");
    if (updated_ != int(bags_.size()) - int(expect_skips_.size()) - reset_lost_) {
      fail("row updated pulses " + std::to_string(updated_));
    }
  }

 private:
  Vtb_optim_top *top_;
  Rng rng_;
  bool verbose_;
  Config config_;
  uint64_t cycle_ = 0;
  uint32_t arb_conflicts_seen_ = 0;
  uint32_t arb_errors_seen_ = 0;
  bool progress_ = false;
  int next_slot_ = 0;
  uint64_t tag_base_ = rng_.bits();

  std::vector<Job> jobs_;
  std::vector<Bag> bags_;
  std::deque<Record> records_;
  std::unordered_map<uint64_t, Line> off_, off_expect_, tier_, tier_expect_;
  std::set<uint64_t> used_pages_;
  std::set<int> used_tier_;

  // streams
  std::deque<TBeat> on_q_, off_q_;
  std::deque<GBeat> grad_q_;
  int next_on_bag_ = 0, next_off_bag_ = 0, next_grad_bag_ = 0;
  bool upd_valid_ = false, on_valid_ = false, off_valid_ = false, grad_valid_ = false;
  int active_job_ = 0;
  int done_jobs_ = 0;

  // write side
  bool in_burst_ = false;
  Burst burst_{};
  std::vector<Burst> outstanding_[2];
  std::deque<uint64_t> tw_due_;
  std::vector<uint64_t> grad_first_, grad_last_;

  std::vector<LogEntry> logs_, expect_skips_;
  std::multiset<LogEntry> expect_wr_errors_;
  bool job_wr_error_ = false;
  int skip_pulses_ = 0, updated_ = 0, reset_lost_ = 0;

  float row_value() {
    if (rng_.chance(0.02)) return 0.0f;
    if (rng_.chance(0.01)) return float_of(uint32_t(rng_.bits() & 0x807FFFFF));
    return rng_.normal_float(-8, 8);
  }
  uint16_t half_code() {
    uint16_t code = uint16_t(rng_.bits());
    if ((code & 0x7C00) == 0x7C00) code &= 0xBBFF;
    return code;
  }
  float grad_value() {
    if (rng_.chance(0.03)) return 0.0f;
    if (rng_.chance(0.01)) return float_of(uint32_t(rng_.bits() & 0x807FFFFF));
    if (rng_.chance(0.002)) return float_of(0x7F800000u | uint32_t(rng_.bits() & 0x80000000u));
    if (rng_.chance(0.002)) return rng_.normal_float(60, 70);
    return rng_.normal_float(-14, 3);
  }
  float state_value() {
    if (rng_.chance(0.05)) return 0.0f;
    if (rng_.chance(0.01)) return -rng_.normal_float(-4, 2);
    return std::fabs(rng_.normal_float(-10, 8));
  }

  uint64_t off_row(int lines) {
    for (;;) {
      uint64_t page = rng_.bits() & ((uint64_t(1) << 34) - 1);
      if (used_pages_.insert(page).second) return page * 64 + uint64_t(rng_.range(0, 64 - lines));
    }
  }
  uint64_t tier_row(int lines) {
    for (;;) {
      int start = rng_.range(0, TIER_LINES - lines);
      bool clash = false;
      for (int l = 0; l < lines; l++) clash |= used_tier_.count(start + l) != 0;
      if (clash) continue;
      for (int l = 0; l < lines; l++) used_tier_.insert(start + l);
      return uint64_t(start);
    }
  }

  static void put_bytes(std::unordered_map<uint64_t, Line> &mem, uint64_t line, int byte, uint32_t value,
                        int count) {
    for (int k = 0; k < count; k++) {
      int at = byte + k;
      mem[line + at / LINE_BYTES][at % LINE_BYTES] = uint8_t(value >> (8 * k));
    }
  }

  static int target_beats(const Bag &bag) {
    int per_beat = bag.fmt == FMT_FP32 ? 32 : 64;
    return (bag.dim + per_beat - 1) / per_beat;
  }

  // expected row and state after the update
  void expect_update(const Job &job, const Bag &bag) {
    if (bag.skip) {
      expect_skips_.push_back({job.tag, bag.uniq, bag.table, bag.cause});
      return;
    }
    float rate = job.lr;
    if (job.adagrad) {
      float part[16][4];
      for (auto &lane : part)
        for (auto &p : lane) p = 0.0f;
      for (int e = 0; e < bag.dim; e++) {
        int lane = e % 16;
        int beat = e / 16;
        part[lane][beat % 4] = fadd(part[lane][beat % 4], fmul(bag.g[e], bag.g[e]));
      }
      std::vector<float> level(16);
      for (int lane = 0; lane < 16; lane++) {
        level[lane] = fadd(fadd(part[lane][0], part[lane][1]), fadd(part[lane][2], part[lane][3]));
      }
      while (level.size() > 1) {
        std::vector<float> next(level.size() / 2);
        for (size_t i = 0; i < next.size(); i++) next[i] = fadd(level[2 * i], level[2 * i + 1]);
        level = next;
      }
      float q = level[0];
      float recip = 1.0f / float(bag.dim);
      float state = fadd(bag.state, fmul(q, recip));
      rate = fdiv(job.lr, fadd(fsqrt(state), job.eps));
      put_bytes(off_expect_, bag.state_line, 4 * bag.state_word, bits_of(state), 4);
    }
    auto &expect = bag.on_chip ? tier_expect_ : off_expect_;
    for (int e = 0; e < bag.dim; e++) {
      float updated = fsub(bag.w[e], fmul(rate, bag.g[e]));
      if (bag.fmt == FMT_FP32) {
        put_bytes(expect, bag.line, 4 * e, bits_of(updated), 4);
      } else if (bag.fmt == FMT_BF16) {
        put_bytes(expect, bag.line, 2 * e, float_to_bf16(updated), 2);
      } else {
        put_bytes(expect, bag.line, 2 * e, float_to_fp16(updated), 2);
      }
    }
  }

  void compare(std::unordered_map<uint64_t, Line> &mem, std::unordered_map<uint64_t, Line> &expect,
               const char *what) {
    int shown = 0;
    for (auto &[line, data] : mem) {
      auto it = expect.find(line);
      if (it == expect.end()) {
        fail(std::string(what) + ": write to a line outside every row");
        continue;
      }
      if (data != it->second) {
        for (int b = 0; b < LINE_BYTES && shown < 4; b++) {
          if (data[b] != it->second[b]) {
            char text[160];
            std::snprintf(text, sizeof text, "%s line %llx byte %d: %02x, expected %02x", what,
                          (unsigned long long)line, b, data[b], it->second[b]);
            fail(text);
            shown++;
            break;
          }
        }
        if (shown >= 4) return;
      }
    }
  }

  void clear_inputs() {
    top_->i_upd_valid = 0;
    top_->i_on_tb_valid = 0;
    top_->i_off_tb_valid = 0;
    top_->i_gb_valid = 0;
    top_->i_wr_ready = 0;
    top_->i_tw_ready = 0;
    top_->i_wr_done = 0;
    top_->i_wr_err = 0;
    top_->i_tw_done = 0;
  }

  void tick_raw() {
    top_->contextp()->time(cycle_);
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
  }

  // beats of a bag as the reducers and the merger deliver them
  void queue_bag_beats(int index) {
    Bag &bag = bags_[index];
    const Job &job = jobs_[bag.job];
    int per_beat = bag.fmt == FMT_FP32 ? 32 : 64;
    int beats = target_beats(bag);
    for (int b = 0; b < beats; b++) {
      TBeat beat{};
      beat.bag = bag.slot;
      beat.state = false;
      beat.fmt = bag.fmt;
      beat.beat = b;
      beat.last = b == beats - 1;
      beat.poison = bag.tgt_poison_beats[b];
      for (int l = 0; l < 64; l++) {
        int e = b * per_beat + l;
        beat.data[l] = l < per_beat && e < bag.dim ? bits_of(bag.w[e]) : uint32_t(rng_.bits());
      }
      if (bag.on_chip) {
        on_q_.push_back(beat);
      } else {
        off_q_.push_back(beat);
        off_queued_++;
      }
    }
    if (job.adagrad) {
      TBeat beat{};
      beat.bag = bag.slot;
      beat.state = true;
      beat.fmt = FMT_FP32;
      beat.beat = 0;
      beat.last = true;
      beat.poison = bag.st_poison;
      const Line &line = off_[bag.state_line];
      for (int l = 0; l < 64; l++) {
        if (l < 16) {
          beat.data[l] = uint32_t(line[4 * l]) | uint32_t(line[4 * l + 1]) << 8 |
                         uint32_t(line[4 * l + 2]) << 16 | uint32_t(line[4 * l + 3]) << 24;
        } else {
          beat.data[l] = uint32_t(rng_.bits());
        }
      }
      off_q_.push_back(beat);
      off_queued_++;
    }
    off_end_[index] = off_queued_;
    int grad_beats = (bag.dim + 15) / 16;
    for (int b = 0; b < grad_beats; b++) {
      GBeat beat{};
      beat.bag = bag.slot;
      beat.beat = b;
      beat.last = b == grad_beats - 1;
      beat.err = bag.grad_err_beats[b];
      for (int l = 0; l < 16; l++) {
        int e = 16 * b + l;
        if (bag.grad_err != 0) {
          beat.data[l] = 0;
        } else {
          beat.data[l] = e < bag.dim ? bits_of(bag.g[e]) : uint32_t(rng_.bits());
        }
      }
      grad_q_.push_back(beat);
    }
  }

  void step() {
    progress_ = false;
    auto &t = *top_;

    // records
    if (!upd_valid_ && !records_.empty() && rng_.chance(config_.upd_rate)) upd_valid_ = true;
    t.i_upd_valid = upd_valid_;
    if (upd_valid_) {
      const Record &r = records_.front();
      const Job &job = jobs_[r.job];
      t.i_upd_kind = r.kind;
      t.i_upd_tag = job.tag;
      t.i_upd_optim = job.adagrad;
      t.i_upd_lr = bits_of(job.lr);
      t.i_upd_eps = bits_of(job.eps);
      if (r.kind == UPD_ROW) {
        const Bag &bag = bags_[r.bag];
        t.i_upd_bag = bag.slot;
        t.i_upd_table = bag.table;
        t.i_upd_uniq = bag.uniq;
        t.i_upd_tier = bag.on_chip;
        t.i_upd_fmt = bag.fmt;
        t.i_upd_dim = bag.dim & 0x1FF;
        t.i_upd_line = bag.line;
        t.i_upd_lines = bag.lines;
        t.i_upd_state_line = bag.state_line;
        t.i_upd_state_word = bag.state_word;
      } else {
        t.i_upd_bag = r.junk & 63;
        t.i_upd_dim = (r.junk >> 8) & 0x1FF;
      }
    }

    // beats of bags whose record is in and whose job may run
    while (next_on_bag_ < int(bags_.size()) && bags_[next_on_bag_].record_taken &&
           bags_[next_on_bag_].job <= active_job_) {
      queue_bag_beats(next_on_bag_);
      next_on_bag_++;
    }

    drive_tbeat(on_q_, on_valid_, config_.on_rate, true);
    drive_tbeat(off_q_, off_valid_, config_.off_rate, false);

    // gradients, in realistic jobs after the bag's off-chip beats
    bool grad_allowed = !grad_q_.empty();
    if (grad_allowed) {
      int bag_index = next_grad_bag_;
      const Job &job = jobs_[bags_[bag_index].job];
      if (job.realistic && !bags_[bag_index].sent_off) grad_allowed = false;
    }
    if (!grad_valid_ && grad_allowed && rng_.chance(config_.grad_rate)) grad_valid_ = true;
    t.i_gb_valid = grad_valid_;
    if (grad_valid_) {
      const GBeat &beat = grad_q_.front();
      t.i_gb_bag = beat.bag;
      t.i_gb_beat = beat.beat;
      t.i_gb_last = beat.last;
      t.i_gb_err = beat.err;
      for (int w = 0; w < 16; w++) t.i_gb_data[w] = beat.data[w];
    }

    // write side readiness and responses
    t.i_wr_ready = rng_.chance(config_.wr_ready);
    t.i_tw_ready = rng_.chance(config_.tw_ready);
    uint32_t done = 0, err = 0;
    for (int port = 0; port < 2; port++) {
      auto &list = outstanding_[port];
      std::vector<int> due;
      for (int i = 0; i < int(list.size()); i++)
        if (list[i].due <= cycle_) due.push_back(i);
      if (!due.empty() && rng_.chance(config_.b_rate)) {
        int pick = due[rng_.range(0, int(due.size()) - 1)];
        Burst b = list[pick];
        list.erase(list.begin() + pick);
        done |= 1u << port;
        bool failed = rng_.chance(config_.wr_err);
        if (failed) {
          err |= 1u << port;
          expect_wr_errors_.insert({jobs_[active_job_].tag, int(b.info & 0xFFFFFF), int(b.info >> 24),
                                    ERR_WR_RESP});
          job_wr_error_ = true;
        }
        (port == 0 ? t.i_wr_info0 : t.i_wr_info1) = b.info;
      }
    }
    t.i_wr_done = done;
    t.i_wr_err = err;
    t.i_tw_done = !tw_due_.empty() && tw_due_.front() <= cycle_;
    if (t.i_tw_done) tw_due_.pop_front();

    // sample the handshakes of this cycle
    t.contextp()->time(cycle_);
    t.i_clk = 0;
    t.eval();
    bool upd_take = t.i_upd_valid && t.o_upd_ready;
    bool on_take = t.i_on_tb_valid && t.o_on_tb_ready;
    bool off_take = t.i_off_tb_valid && t.o_off_tb_ready;
    bool grad_take = t.i_gb_valid && t.o_gb_ready;
    bool wr_take = t.o_wr_valid && t.i_wr_ready;
    bool tw_take = t.o_tw_valid && t.i_tw_ready;
    if (wr_take) take_wr();
    if (tw_take) take_tw();
    if (t.o_log_valid) {
      logs_.push_back({int(t.o_log_tag), int(t.o_log_sample), int(t.o_log_table), uint32_t(t.o_log_cause)});
      progress_ = true;
      // every entry is a skipped bag or a write error response already given
      if (logs_.size() > expect_skips_.size() + expect_wr_errors_.size()) {
        fail("log entry beyond the skipped bags and write errors");
      }
    }
    if (t.o_row_updated) updated_++;
    if (t.o_skip) {
      skip_pulses_++;
    }
    if (t.o_bwd_done_valid) job_done(uint32_t(t.o_bwd_done_err));
    t.i_clk = 1;
    t.eval();
    cycle_++;

    if (upd_take) {
      const Record &r = records_.front();
      if (r.kind == UPD_ROW) bags_[r.bag].record_taken = true;
      records_.pop_front();
      upd_valid_ = false;
    }
    if (on_take) {
      on_q_.pop_front();
      on_valid_ = false;
    }
    if (off_take) {
      off_q_.pop_front();
      off_valid_ = false;
      off_sent_++;
    }
    mark_off_sent();
    if (grad_take) {
      const GBeat &beat = grad_q_.front();
      int index = next_grad_bag_;
      if (beat.beat == 0) grad_first_[index] = cycle_;
      if (beat.last) {
        grad_last_[index] = cycle_;
        next_grad_bag_++;
      }
      grad_q_.pop_front();
      grad_valid_ = false;
    }
    progress_ |= upd_take || on_take || off_take || grad_take || wr_take || tw_take || t.i_wr_done ||
                 t.i_tw_done;
  }

  // a bag's off-chip beats are all sent once the off stream has passed them
  uint64_t off_queued_ = 0;
  uint64_t off_sent_ = 0;
  int off_marked_ = 0;
  std::vector<uint64_t> off_end_;

  void mark_off_sent() {
    while (off_marked_ < next_on_bag_ && off_sent_ >= off_end_[off_marked_]) {
      bags_[off_marked_].sent_off = true;
      off_marked_++;
    }
  }

  void drive_tbeat(std::deque<TBeat> &queue, bool &valid, double rate, bool on) {
    auto &t = *top_;
    if (!valid && !queue.empty() && rng_.chance(rate)) valid = true;
    if (on) {
      t.i_on_tb_valid = valid;
    } else {
      t.i_off_tb_valid = valid;
    }
    if (!valid) return;
    const TBeat &beat = queue.front();
    if (on) {
      t.i_on_tb_bag = beat.bag;
      t.i_on_tb_fmt = beat.fmt;
      t.i_on_tb_beat = beat.beat;
      t.i_on_tb_last = beat.last;
      t.i_on_tb_poison = beat.poison;
      for (int w = 0; w < 64; w++) t.i_on_tb_data[w] = beat.data[w];
    } else {
      t.i_off_tb_bag = beat.bag;
      t.i_off_tb_state = beat.state;
      t.i_off_tb_fmt = beat.fmt;
      t.i_off_tb_beat = beat.beat;
      t.i_off_tb_last = beat.last;
      t.i_off_tb_poison = beat.poison;
      for (int w = 0; w < 64; w++) t.i_off_tb_data[w] = beat.data[w];
    }
  }

  void apply(std::unordered_map<uint64_t, Line> &mem, uint64_t line, uint64_t strb, const uint32_t *data) {
    Line &target = mem[line];
    for (int b = 0; b < LINE_BYTES; b++) {
      if ((strb >> b) & 1) target[b] = uint8_t(data[b / 4] >> (8 * (b % 4)));
    }
  }

  void take_wr() {
    auto &t = *top_;
    if (t.o_wr_first) {
      if (in_burst_) fail("burst starts inside a burst");
      burst_ = Burst{int(t.o_wr_port), uint64_t(t.o_wr_line), int(t.o_wr_beats), uint32_t(t.o_wr_info), 0, 0};
      in_burst_ = true;
      if (burst_.port != port_hash(burst_.line)) fail("burst on the wrong port");
      if (burst_.beats < 1 || burst_.beats > 16) fail("burst length out of range");
      if ((burst_.line % 64) + uint64_t(burst_.beats) > 64) fail("burst crosses 4 KB");
      if (outstanding_[burst_.port].size() >= TBL_WIDS) fail("more than 64 writes outstanding on a port");
      peak_outstanding = std::max(peak_outstanding, int(outstanding_[burst_.port].size()) + 1);
    } else if (!in_burst_) {
      fail("write beat outside a burst");
      return;
    }
    uint32_t data[16];
    for (int w = 0; w < 16; w++) data[w] = t.o_wr_data[w];
    apply(off_, burst_.line + uint64_t(burst_.got), uint64_t(t.o_wr_strb), data);
    burst_.got++;
    bool last = burst_.got == burst_.beats;
    if (bool(t.o_wr_last) != last) fail("wlast does not match the burst length");
    if (last) {
      burst_.due = cycle_ + uint64_t(rng_.range(config_.b_min, config_.b_latency));
      outstanding_[burst_.port].push_back(burst_);
      in_burst_ = false;
    }
  }

  void take_tw() {
    auto &t = *top_;
    uint32_t data[16];
    for (int w = 0; w < 16; w++) data[w] = t.o_tw_data[w];
    uint64_t line = uint64_t(t.o_tw_line);
    if (line >= TIER_LINES) fail("tier write beyond the tier");
    apply(tier_, line, uint64_t(t.o_tw_strb), data);
    uint64_t due = cycle_ + uint64_t(rng_.range(1, config_.tw_latency));
    if (!tw_due_.empty()) due = std::max(due, tw_due_.back() + 1);
    tw_due_.push_back(due);
  }

  void job_done(uint32_t err) {
    if (done_jobs_ >= int(jobs_.size())) {
      fail("job done without a job");
      return;
    }
    uint32_t expect = job_wr_error_ ? ERR_WR_RESP : 0;
    if (err != expect) fail("job status " + std::to_string(err) + ", expected " + std::to_string(expect));
    for (int port = 0; port < 2; port++)
      if (!outstanding_[port].empty()) fail("job done with writes outstanding");
    if (!tw_due_.empty()) fail("job done with tier writes outstanding");
    if (verbose_) std::printf("job %d done at cycle %llu\n", done_jobs_, (unsigned long long)cycle_);
    job_wr_error_ = false;
    done_jobs_++;
    active_job_ = done_jobs_;
  }

 public:
  void prepare_marks() {
    grad_first_.assign(bags_.size(), 0);
    grad_last_.assign(bags_.size(), 0);
    off_end_.resize(bags_.size(), 0);
  }

  void mark_job_start() {
    updated_before_job_ = updated_;
    skips_before_job_ = skip_pulses_;
  }

  // A reset shared with the peers: every queue and response in flight is gone.
  // The rows of the interrupted job (the last one queued) are left undefined,
  // so the model takes whatever they hold, and later jobs use rows of their own.
  int last_reset_outstanding = 0;
  int peak_outstanding = 0;

  void mid_reset() {
    last_reset_outstanding = int(outstanding_[0].size() + outstanding_[1].size() + tw_due_.size());
    reset(4);
    const Job &job = jobs_[done_jobs_];
    for (int b = job.first_bag; b < job.first_bag + job.bags; b++) {
      const Bag &bag = bags_[b];
      auto &mem = bag.on_chip ? tier_ : off_;
      auto &expect = bag.on_chip ? tier_expect_ : off_expect_;
      for (int l = 0; l < bag.lines; l++) expect[bag.line + l] = mem[bag.line + l];
      if (job.adagrad) off_expect_[bag.state_line] = off_[bag.state_line];
    }
    auto of_job = [&](const LogEntry &e) { return e.tag == job.tag; };
    logs_.erase(std::remove_if(logs_.begin(), logs_.end(), of_job), logs_.end());
    expect_skips_.erase(std::remove_if(expect_skips_.begin(), expect_skips_.end(), of_job), expect_skips_.end());
    for (auto it = expect_wr_errors_.begin(); it != expect_wr_errors_.end();) {
      it = of_job(*it) ? expect_wr_errors_.erase(it) : std::next(it);
    }
    updated_ = updated_before_job_;
    skip_pulses_ = skips_before_job_;
    reset_lost_ += job.bags;

    records_.clear();
    on_q_.clear();
    off_q_.clear();
    grad_q_.clear();
    outstanding_[0].clear();
    outstanding_[1].clear();
    tw_due_.clear();
    in_burst_ = false;
    upd_valid_ = on_valid_ = off_valid_ = grad_valid_ = false;
    job_wr_error_ = false;
    next_on_bag_ = next_grad_bag_ = off_marked_ = int(bags_.size());
    off_sent_ = off_queued_;
    done_jobs_++;
    active_job_ = done_jobs_;
  }

  bool check_idle(int within) {
    for (int i = 0; i < within; i++) {
      if (top_->o_idle) return true;
      clear_inputs();
      tick_raw();
    }
    return top_->o_idle;
  }

 private:
  int updated_before_job_ = 0;
  int skips_before_job_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg == "+verbose") verbose = true;
  }

  // subnormal arithmetic must not flush in the reference
  volatile float tiny = 1e-40f;
  if (tiny * 1.0f == 0.0f || std::sqrt(tiny) == 0.0f) {
    std::printf("ERROR reference flushes subnormals\n");
    return 1;
  }

  Bench bench(seed, verbose);
  Rng pick(seed * 7919 + 1);
  bench.reset(5);
  bench.prepare_marks();

  const std::vector<int> all_fmts = {FMT_FP32, FMT_BF16, FMT_FP16};
  std::vector<int> all_dims;
  for (int d = 1; d <= 256; d++) all_dims.push_back(d);
  const std::vector<int> edge_dims = {1, 2, 15, 16, 17, 31, 32, 33, 63, 64, 65, 127, 128, 129, 255, 256};
  int failures = 0;

  // a run with bags on both tiers must make the reducers meet at the staging
  auto run = [&](const char *name, const Config &config, bool both_tiers) {
    bench.prepare_marks();
    bool ok = bench.run(config);
    if (ok && !bench.check_idle(8)) {
      bench.fail("not idle after the job");
      ok = false;
    }
    bench.check_memory();
    bench.check_logs();
    bench.check_arbitration();
    int conflicts = bench.arb_conflicts();
    if (both_tiers && conflicts == 0) bench.fail("no staging conflict between the reducers");
    ok = ok && bench.errors == 0;
    std::printf("%s %s (%d bags, cycle %llu, %d staging conflicts)\n", ok ? "PASS" : "FAIL", name,
                bench.bag_count(), (unsigned long long)bench.cycle(), conflicts);
    failures += !ok;
  };

  // random jobs: both optimizers, every format, D from 1 to 256, targets on
  // both tiers; two jobs a run, so the second job's records wait behind the
  // first job's end
  Config config;
  for (int j = 0; j < 5; j++) {
    for (int k = 0; k < 2; k++) {
      bool adagrad = (j + k) % 2 == 1;
      bench.make_job(pick.range(40, 90), adagrad, j == 0 ? edge_dims : all_dims, all_fmts, 0.5, k == 0, 0.06);
    }
    config.wr_ready = 0.3 + 0.15 * j;
    config.off_rate = 0.2 + 0.15 * j;
    config.grad_rate = 0.9 - 0.1 * j;
    run("random sgd and adagrad", config, true);
  }

  // on-chip targets far ahead of off-chip ones, so the staging fills from both reducers
  {
    Config ahead;
    ahead.on_rate = 1.0;
    ahead.off_rate = 0.15;
    ahead.grad_rate = 0.9;
    bench.mark_job_start();
    bench.make_job(120, true, edge_dims, all_fmts, 0.7, false, 0.03);
    run("on-chip targets ahead", ahead, true);
  }

  // error storm on the write responses
  {
    Config storm;
    storm.wr_err = 0.3;
    storm.wr_ready = 0.9;
    storm.b_latency = 200;
    storm.b_rate = 0.3;
    bench.mark_job_start();
    bench.make_job(80, true, {1, 16, 17, 64}, all_fmts, 0.2, true, 0.1);
    run("write errors", storm, false);
  }

  // write responses held back past 64 bursts a port, half of them failing
  {
    Config held;
    held.upd_rate = 1.0;
    held.on_rate = 1.0;
    held.off_rate = 1.0;
    held.grad_rate = 1.0;
    held.wr_ready = 1.0;
    held.b_min = 800;
    held.b_latency = 1200;
    held.b_rate = 1.0;
    held.wr_err = 0.5;
    bench.make_job(300, false, {1, 16}, {FMT_FP32, FMT_BF16}, 0.0, true, 0.0);
    run("write responses held back", held, false);
    std::printf("  at most %d writes outstanding on a port\n", bench.peak_outstanding);
    if (bench.peak_outstanding < 60) bench.fail("the held-back responses did not fill a port");
  }

  // reset in the middle of a job with writes outstanding, then a clean job
  {
    Config config_reset;
    config_reset.b_latency = 100;
    bench.mark_job_start();
    bench.make_job(60, true, all_dims, all_fmts, 0.5, true, 0.05);
    bench.prepare_marks();
    bench.run(config_reset, bench.cycle() + 700);
    std::printf("reset with %d writes outstanding\n", bench.last_reset_outstanding);
    if (bench.last_reset_outstanding == 0) bench.fail("reset found no write outstanding");
    if (!bench.check_idle(4)) bench.fail("not idle after reset");
    bench.mark_job_start();
    bench.make_job(40, false, all_dims, all_fmts, 0.5, true, 0.05);
    Config after = config;
    after.upd_rate = 1.0;
    run("reset mid-job, then a job", after, true);
  }

  // one-beat rows back to back: SGD with on-chip targets at the merger's rate
  {
    Config fast;
    fast.upd_rate = 1.0;
    fast.on_rate = 1.0;
    fast.off_rate = 1.0;
    fast.grad_rate = 1.0;
    fast.wr_ready = 1.0;
    fast.tw_ready = 1.0;
    fast.wr_err = 0.0;
    bench.mark_job_start();
    int first = bench.bag_count();
    bench.make_job(300, false, {16}, {FMT_FP32}, 1.0, false, 0.0);
    run("one-beat rows", fast, false);
    double rate = bench.grad_rate(first + 50, first + 250);
    std::printf("%s one-beat rows: %.3f gradient beats per cycle (at least 0.95)\n", rate >= 0.95 ? "PASS" : "FAIL",
                rate);
    failures += rate < 0.95;
  }

  // 128-element BF16 rows with Adagrad, all off-chip, 400-cycle write responses
  {
    Config wide;
    wide.upd_rate = 1.0;
    wide.on_rate = 1.0;
    wide.off_rate = 1.0;
    wide.grad_rate = 1.0;
    wide.wr_ready = 1.0;
    wide.tw_ready = 1.0;
    wide.wr_err = 0.0;
    wide.b_latency = 400;
    wide.b_rate = 1.0;
    bench.mark_job_start();
    int first = bench.bag_count();
    bench.make_job(150, true, {128}, {FMT_BF16}, 0.0, false, 0.0);
    run("128-element adagrad rows", wide, false);
    double rate = bench.grad_rate(first + 30, first + 130);
    std::printf("%s 128-element adagrad rows: %.3f gradient beats per cycle (at least 0.95)\n",
                rate >= 0.95 ? "PASS" : "FAIL", rate);
    failures += rate < 0.95;
  }

  bench.print_stats();
  std::printf("%s optim seed %llu\n", failures == 0 ? "PASS" : "FAIL", (unsigned long long)seed);
  return failures == 0 ? 0 : 1;
}
