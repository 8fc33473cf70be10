#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vopt_tb_top.h"
#include "verilated.h"

namespace {

// one line of a vector file: hexadecimal columns, then the class name
struct Vector {
  std::vector<uint32_t> field;
  std::string name;
  int line;
};

struct Options {
  std::string sqrt_path;
  std::string div_path;
  std::string pack_path;
  std::string step_path;
  bool stall = false;
  uint64_t seed = 1;
  int sqrt_latency = 14;
  int div_latency = 15;
  int step_latency = 38;
  int max_report = 20;
};

bool load_vectors(const std::string& path, size_t columns, std::vector<Vector>& vectors) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path.c_str());
    return false;
  }
  std::string text;
  int line = 0;
  while (std::getline(in, text)) {
    ++line;
    if (text.empty() || text[0] == '#') continue;
    Vector v;
    v.line = line;
    const char* cursor = text.c_str();
    for (size_t column = 0; column < columns; ++column) {
      char* end = nullptr;
      unsigned long value = std::strtoul(cursor, &end, 16);
      if (end == cursor || value > 0xFFFFFFFFul) {
        std::fprintf(stderr, "%s:%d: malformed vector\n", path.c_str(), line);
        return false;
      }
      v.field.push_back(static_cast<uint32_t>(value));
      cursor = end;
    }
    while (*cursor == ' ') ++cursor;
    if (*cursor == '\0') {
      std::fprintf(stderr, "%s:%d: vector without a class\n", path.c_str(), line);
      return false;
    }
    v.name = cursor;
    vectors.push_back(std::move(v));
  }
  if (vectors.empty()) {
    std::fprintf(stderr, "no vectors in %s\n", path.c_str());
    return false;
  }
  return true;
}

bool parse_options(int argc, char** argv, Options& options) {
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> const char* { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--stall") {
      options.stall = true;
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value(), nullptr, 0);
    } else if (arg == "--sqrt") {
      options.sqrt_path = value();
    } else if (arg == "--div") {
      options.div_path = value();
    } else if (arg == "--pack") {
      options.pack_path = value();
    } else if (arg == "--step") {
      options.step_path = value();
    } else if (arg == "--sqrt-latency") {
      options.sqrt_latency = std::atoi(value());
    } else if (arg == "--div-latency") {
      options.div_latency = std::atoi(value());
    } else if (arg == "--step-latency") {
      options.step_latency = std::atoi(value());
    } else if (arg == "--max-report") {
      options.max_report = std::atoi(value());
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      std::fprintf(stderr, "unexpected argument %s\n", arg.c_str());
      return false;
    }
  }
  if (options.sqrt_path.empty() || options.div_path.empty() || options.pack_path.empty() ||
      options.step_path.empty()) {
    std::fprintf(stderr,
                 "usage: %s --sqrt FILE --div FILE --pack FILE --step FILE [--stall] "
                 "[--seed N]\n",
                 argv[0]);
    return false;
  }
  return options.sqrt_latency > 0 && options.div_latency > 0 && options.step_latency > 0;
}

// pass or fail of each vector of one checked output; 0 unchecked, 1 passed, 2 failed
struct Tally {
  const char* name;
  std::vector<uint8_t> status;
  int reported = 0;

  void pass(size_t index) {
    if (status[index] == 0) status[index] = 1;
  }
  bool fail(size_t index, int max_report) {
    status[index] = 2;
    return reported++ < max_report;
  }
  size_t failed() const {
    size_t count = 0;
    for (uint8_t s : status) count += s != 1;
    return count;
  }
};

// a pipeline with an enable: the output after each edge belongs to the
// operand taken latency enabled edges earlier, and holds while i_en is low
struct PipeLane {
  const std::vector<Vector>* vectors;
  int latency;
  size_t result_column;
  Tally tally;
  std::vector<int> captured;
  std::vector<uint32_t> seen;
  size_t next = 0;

  bool done() const {
    return captured.size() >= vectors->size() + static_cast<size_t>(latency);
  }
  // the operand index to drive when enabled, or -1 past the end
  int offer() const { return next < vectors->size() ? static_cast<int>(next) : -1; }
  void clocked(bool enable, int index) {
    if (!enable) return;
    captured.push_back(index);
    if (index >= 0) ++next;
  }
  void check(uint32_t output, bool stalled, int max_report) {
    seen.push_back(output);
    if (static_cast<int>(captured.size()) < latency) return;
    int index = captured[captured.size() - latency];
    if (index < 0) return;
    const Vector& v = (*vectors)[index];
    uint32_t expected = v.field[result_column];
    if (output == expected) {
      tally.pass(index);
      return;
    }
    if (tally.status[index] != 2 && tally.fail(index, max_report)) {
      std::printf("FAIL %s %s (line %d):", tally.name, v.name.c_str(), v.line);
      for (size_t c = 0; c < result_column; ++c) std::printf(" %08x", v.field[c]);
      std::printf(" expected=%08x seen=%08x%s\n", expected, output,
                  stalled ? " (while i_en low)" : "");
    }
    tally.status[index] = 2;
  }
  // without stalls the output after edge k belongs to operand k - latency
  void latency_hint() const {
    for (int other = 1; other <= 40; ++other) {
      if (other == latency) continue;
      size_t matches = 0;
      for (size_t index = 0; index < vectors->size(); ++index) {
        size_t edge = index + other;
        if (edge - 1 < seen.size() && seen[edge - 1] == (*vectors)[index].field[result_column])
          ++matches;
      }
      if (matches * 10 > vectors->size() * 9)
        std::printf("note: %s results match at latency %d for %zu of %zu vectors\n", tally.name,
                    other, matches, vectors->size());
    }
  }
};

struct Issued {
  size_t index;
  uint64_t edge;
};

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, options)) return 2;

  std::vector<Vector> sqrt_vectors;
  std::vector<Vector> div_vectors;
  std::vector<Vector> pack_vectors;
  std::vector<Vector> step_vectors;
  if (!load_vectors(options.sqrt_path, 2, sqrt_vectors) ||
      !load_vectors(options.div_path, 3, div_vectors) ||
      !load_vectors(options.pack_path, 3, pack_vectors) ||
      !load_vectors(options.step_path, 8, step_vectors)) {
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vopt_tb_top>(context.get());
  std::mt19937_64 rng(options.seed);
  auto random_word = [&]() { return static_cast<uint32_t>(rng()); };
  auto stall = [&]() { return options.stall && rng() % 4 == 0; };

  PipeLane sqrt_lane{&sqrt_vectors, options.sqrt_latency, 1, {"sqrt", {}, 0}, {}, {}, 0};
  PipeLane div_lane{&div_vectors, options.div_latency, 2, {"div", {}, 0}, {}, {}, 0};
  sqrt_lane.tally.status.assign(sqrt_vectors.size(), 0);
  div_lane.tally.status.assign(div_vectors.size(), 0);
  Tally bf16_tally{"bf16", std::vector<uint8_t>(pack_vectors.size(), 0), 0};
  Tally fp16_tally{"fp16", std::vector<uint8_t>(pack_vectors.size(), 0), 0};
  Tally step_tally{"step", std::vector<uint8_t>(step_vectors.size(), 0), 0};
  int protocol_errors = 0;

  // step stream: vectors wait in order; a reset drops what is in flight, and
  // those vectors go back to the front of the queue to be sent again
  std::deque<size_t> step_waiting;
  for (size_t i = 0; i < step_vectors.size(); ++i) step_waiting.push_back(i);
  std::deque<Issued> step_flight;
  std::vector<size_t> reset_points;
  if (options.stall) reset_points = {step_vectors.size() / 3, 2 * step_vectors.size() / 3};
  size_t step_sent = 0;
  int reset_left = 0;
  bool first_after_reset = false;
  int resets_done = 0;

  size_t pack_next = 0;
  uint64_t edge = 0;
  const uint64_t edge_limit = 4 * (sqrt_vectors.size() + div_vectors.size() +
                                   pack_vectors.size() + step_vectors.size()) + 1000;

  top->i_clk = 0;
  top->i_rst_n = 0;
  for (int i = 0; i < 4; ++i) {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  }
  top->i_rst_n = 1;
  first_after_reset = true;

  while (!(sqrt_lane.done() && div_lane.done() && pack_next >= pack_vectors.size() &&
           step_waiting.empty() && step_flight.empty() && reset_left == 0)) {
    if (edge > edge_limit) {
      std::printf("FAIL simulation did not finish within %llu cycles\n",
                  static_cast<unsigned long long>(edge_limit));
      ++protocol_errors;
      break;
    }

    // square root and division; a stalled cycle offers random operands
    bool sqrt_en = !stall();
    int sqrt_index = sqrt_lane.offer();
    top->i_sqrt_en = sqrt_en;
    top->i_sqrt_a =
        !sqrt_en ? random_word() : sqrt_index >= 0 ? sqrt_vectors[sqrt_index].field[0] : 0;
    bool div_en = !stall();
    int div_index = div_lane.offer();
    top->i_div_en = div_en;
    top->i_div_a = !div_en ? random_word() : div_index >= 0 ? div_vectors[div_index].field[0] : 0;
    top->i_div_b = !div_en ? random_word() : div_index >= 0 ? div_vectors[div_index].field[1] : 0;

    // step: a reset starts once the stream reaches each reset point
    if (reset_left == 0 && !reset_points.empty() && step_sent >= reset_points.front()) {
      reset_points.erase(reset_points.begin());
      reset_left = 1 + static_cast<int>(rng() % 5);
      ++resets_done;
    }
    bool in_reset = reset_left > 0;
    // The optimizer, lr and eps of a job hold while any of its rows is in the
    // step, so a vector of another job waits until the step has drained.
    const Vector* held = step_flight.empty() ? nullptr : &step_vectors[step_flight.back().index];
    auto same_job = [&](const Vector& v) {
      return held == nullptr || (v.field[3] == held->field[3] && v.field[4] == held->field[4] &&
                                 (v.field[5] & 1) == (held->field[5] & 1));
    };
    bool step_valid = false;
    size_t step_index = 0;
    if (!in_reset && !step_waiting.empty() && same_job(step_vectors[step_waiting.front()]) &&
        (first_after_reset || !stall())) {
      step_valid = true;
      step_index = step_waiting.front();
      step_waiting.pop_front();
    }
    first_after_reset = false;
    top->i_rst_n = !in_reset;
    top->i_step_valid = step_valid || (in_reset && (rng() & 1));
    if (step_valid) {
      const Vector& v = step_vectors[step_index];
      top->i_step_q = v.field[0];
      top->i_step_state = v.field[1];
      top->i_step_recip = v.field[2];
      top->i_step_lr = v.field[3];
      top->i_step_eps = v.field[4];
      top->i_step_optim = v.field[5] & 1;
      top->i_step_side = static_cast<uint32_t>(step_index);
    } else {
      top->i_step_q = random_word();
      top->i_step_state = random_word();
      top->i_step_recip = random_word();
      top->i_step_lr = random_word();
      top->i_step_eps = random_word();
      top->i_step_optim = random_word() & 1;
      top->i_step_side = random_word();
      if (held != nullptr && !in_reset) {
        top->i_step_lr = held->field[3];
        top->i_step_eps = held->field[4];
        top->i_step_optim = held->field[5] & 1;
      }
    }

    // pack is combinational: check before the edge
    bool swap = false;
    size_t pack_index = pack_next;
    if (pack_index < pack_vectors.size()) {
      swap = rng() & 1;
      top->i_pack_value = pack_vectors[pack_index].field[0];
      top->i_pack_swap = swap;
    }
    top->i_clk = 0;
    top->eval();
    if (pack_index < pack_vectors.size()) {
      const Vector& v = pack_vectors[pack_index];
      uint32_t bf16 = swap ? top->o_pack_half1 : top->o_pack_half0;
      uint32_t fp16 = swap ? top->o_pack_half0 : top->o_pack_half1;
      for (auto [tally, seen, expected] :
           {std::tuple<Tally*, uint32_t, uint32_t>{&bf16_tally, bf16, v.field[1]},
            std::tuple<Tally*, uint32_t, uint32_t>{&fp16_tally, fp16, v.field[2]}}) {
        if (seen == expected) {
          tally->pass(pack_index);
        } else if (tally->fail(pack_index, options.max_report)) {
          std::printf("FAIL %s %s (line %d): value=%08x expected=%04x seen=%04x\n", tally->name,
                      v.name.c_str(), v.line, v.field[0], expected, seen);
        }
      }
      ++pack_next;
    }

    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
    ++edge;

    sqrt_lane.clocked(sqrt_en, sqrt_index);
    div_lane.clocked(div_en, div_index);
    sqrt_lane.check(top->o_sqrt_root, !sqrt_en, options.max_report);
    div_lane.check(top->o_div_quot, !div_en, options.max_report);

    if (in_reset) {
      // everything in flight is lost; send it again after the reset
      for (auto it = step_flight.rbegin(); it != step_flight.rend(); ++it)
        step_waiting.push_front(it->index);
      step_flight.clear();
      if (top->o_step_valid) {
        std::printf("FAIL step: o_valid high after a reset edge\n");
        ++protocol_errors;
      }
      if (--reset_left == 0) first_after_reset = true;
      continue;
    }
    if (step_valid) {
      step_flight.push_back({step_index, edge});
      ++step_sent;
    }
    if (top->o_step_valid) {
      if (step_flight.empty()) {
        if (protocol_errors++ < options.max_report)
          std::printf("FAIL step: o_valid with nothing in flight at cycle %llu\n",
                      static_cast<unsigned long long>(edge));
        continue;
      }
      Issued sent = step_flight.front();
      step_flight.pop_front();
      const Vector& v = step_vectors[sent.index];
      uint64_t latency = edge - sent.edge + 1;
      bool ok = top->o_step_side == static_cast<uint32_t>(sent.index) &&
                latency == static_cast<uint64_t>(options.step_latency) &&
                top->o_step_state == v.field[6] && top->o_step_rate == v.field[7];
      if (ok) {
        step_tally.pass(sent.index);
      } else if (step_tally.fail(sent.index, options.max_report)) {
        std::printf(
            "FAIL step %s (line %d): q=%08x state=%08x recip=%08x lr=%08x eps=%08x optim=%u "
            "expected state=%08x rate=%08x side=%08zx latency %d, seen state=%08x rate=%08x "
            "side=%08x latency %llu\n",
            v.name.c_str(), v.line, v.field[0], v.field[1], v.field[2], v.field[3], v.field[4],
            v.field[5], v.field[6], v.field[7], sent.index, options.step_latency,
            top->o_step_state, top->o_step_rate, top->o_step_side,
            static_cast<unsigned long long>(latency));
      }
    } else if (!step_flight.empty() &&
               edge - step_flight.front().edge + 1 >= static_cast<uint64_t>(options.step_latency)) {
      size_t index = step_flight.front().index;
      step_flight.pop_front();
      if (step_tally.fail(index, options.max_report))
        std::printf("FAIL step %s (line %d): no o_valid %d cycles after i_valid\n",
                    step_vectors[index].name.c_str(), step_vectors[index].line,
                    options.step_latency);
    }
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  size_t passed = 0;
  size_t failed = 0;
  const char* mode = options.stall ? " (random i_en, valid gaps, resets)" : "";
  for (PipeLane* lane : {&sqrt_lane, &div_lane}) {
    size_t lane_failed = lane->tally.failed();
    std::printf("%s: %zu vectors, %zu failed%s\n", lane->tally.name, lane->vectors->size(),
                lane_failed, mode);
    if (lane_failed && !options.stall) lane->latency_hint();
    passed += lane->vectors->size() - lane_failed;
    failed += lane_failed;
  }
  for (Tally* tally : {&bf16_tally, &fp16_tally, &step_tally}) {
    size_t tally_failed = tally->failed();
    std::printf("%s: %zu vectors, %zu failed%s\n", tally->name, tally->status.size(),
                tally_failed, tally == &step_tally ? mode : "");
    passed += tally->status.size() - tally_failed;
    failed += tally_failed;
  }
  if (options.stall && resets_done != 2) {
    std::printf("FAIL step: %d of 2 resets made\n", resets_done);
    ++protocol_errors;
  }
  failed += protocol_errors;
  std::printf("%zu passed, %zu failed\n", passed, failed);
  return failed ? 1 : 0;
}
