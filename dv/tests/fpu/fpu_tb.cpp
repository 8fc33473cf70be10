#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vfpu_tb_top.h"
#include "verilated.h"

namespace {

struct Vector {
  uint32_t a;
  uint32_t b;
  uint32_t sum;
  uint32_t prod;
  std::string name;
  int line;
};

struct Options {
  std::string path;
  bool stall = false;
  uint64_t seed = 1;
  int add_latency = 3;
  int mul_latency = 2;
  int max_report = 20;
};

bool load_vectors(const std::string& path, std::vector<Vector>& vectors) {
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
    std::istringstream fields(text);
    Vector v;
    fields >> std::hex >> v.a >> v.b >> v.sum >> v.prod >> v.name;
    if (fields.fail()) {
      std::fprintf(stderr, "%s:%d: malformed vector\n", path.c_str(), line);
      return false;
    }
    v.line = line;
    vectors.push_back(v);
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
    } else if (arg == "--add-latency") {
      options.add_latency = std::atoi(value());
    } else if (arg == "--mul-latency") {
      options.mul_latency = std::atoi(value());
    } else if (arg == "--max-report") {
      options.max_report = std::atoi(value());
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else if (options.path.empty()) {
      options.path = arg;
    } else {
      std::fprintf(stderr, "unexpected argument %s\n", arg.c_str());
      return false;
    }
  }
  if (options.path.empty()) {
    std::fprintf(stderr,
                 "usage: %s VECTORS [--stall] [--seed N] [--add-latency N] [--mul-latency N]\n",
                 argv[0]);
    return false;
  }
  return options.add_latency > 0 && options.mul_latency > 0;
}

// one checked output of the pair under test
struct Lane {
  const char* name;
  int latency;
  uint32_t Vector::*expected;
  std::vector<uint8_t> status;  // 0 unchecked, 1 passed, 2 failed
  std::vector<uint32_t> seen;   // output after each edge
  int reported = 0;
};

void check(Lane& lane, const std::vector<Vector>& vectors, const std::vector<int>& captured,
           uint32_t output, bool stalled, int max_report) {
  if (static_cast<int>(captured.size()) < lane.latency) return;
  int index = captured[captured.size() - lane.latency];
  if (index < 0) return;
  const Vector& v = vectors[index];
  uint32_t expected = v.*lane.expected;
  if (output == expected) {
    if (lane.status[index] == 0) lane.status[index] = 1;
    return;
  }
  if (lane.status[index] != 2 && lane.reported < max_report) {
    std::printf("FAIL %s %s (line %d): a=%08x b=%08x expected=%08x seen=%08x%s\n", lane.name,
                v.name.c_str(), v.line, v.a, v.b, expected, output,
                stalled ? " (while i_en low)" : "");
    ++lane.reported;
  }
  lane.status[index] = 2;
}

// count how many vectors would match at other latencies, to tell a latency
// error apart from an arithmetic one
void latency_hint(const Lane& lane, const std::vector<Vector>& vectors) {
  for (int latency = 1; latency <= 6; ++latency) {
    if (latency == lane.latency) continue;
    size_t matches = 0;
    for (size_t index = 0; index < vectors.size(); ++index) {
      size_t edge = index + latency;
      if (edge - 1 < lane.seen.size() && lane.seen[edge - 1] == vectors[index].*lane.expected)
        ++matches;
    }
    if (matches * 10 > vectors.size() * 9)
      std::printf("note: %s results match at latency %d for %zu of %zu vectors\n", lane.name,
                  latency, matches, vectors.size());
  }
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, options)) return 2;

  std::vector<Vector> vectors;
  if (!load_vectors(options.path, vectors)) return 2;
  if (vectors.empty()) {
    std::printf("no vectors in %s\n0 passed, 1 failed\n", options.path.c_str());
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vfpu_tb_top>(context.get());
  std::mt19937_64 rng(options.seed);

  Lane add{"add", options.add_latency, &Vector::sum, {}, {}, 0};
  Lane mul{"mul", options.mul_latency, &Vector::prod, {}, {}, 0};
  for (Lane* lane : {&add, &mul}) lane->status.assign(vectors.size(), 0);
  const int depth = std::max(add.latency, mul.latency);

  // stream one pair per enabled cycle; a stalled cycle offers random operands
  // that must not enter the pipeline
  std::vector<int> captured;
  size_t next = 0;
  top->i_clk = 0;
  top->i_en = 0;
  top->eval();
  while (captured.size() < vectors.size() + static_cast<size_t>(depth)) {
    bool enable = !options.stall || (rng() % 4) != 0;
    int index = next < vectors.size() ? static_cast<int>(next) : -1;
    top->i_en = enable;
    if (!enable) {
      top->i_a = static_cast<uint32_t>(rng());
      top->i_b = static_cast<uint32_t>(rng());
    } else {
      top->i_a = index >= 0 ? vectors[index].a : 0;
      top->i_b = index >= 0 ? vectors[index].b : 0;
    }
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
    if (enable) {
      captured.push_back(index);
      if (index >= 0) ++next;
    }
    add.seen.push_back(top->o_sum);
    mul.seen.push_back(top->o_prod);
    check(add, vectors, captured, top->o_sum, !enable, options.max_report);
    check(mul, vectors, captured, top->o_prod, !enable, options.max_report);
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  size_t passed = 0;
  size_t failed = 0;
  for (Lane* lane : {&add, &mul}) {
    size_t lane_passed = 0;
    size_t lane_failed = 0;
    for (uint8_t status : lane->status) {
      lane_passed += status == 1;
      lane_failed += status != 1;
    }
    std::printf("%s: %zu vectors, %zu failed%s\n", lane->name, vectors.size(), lane_failed,
                options.stall ? " (random i_en)" : "");
    if (lane_failed && !options.stall) latency_hint(*lane, vectors);
    passed += lane_passed;
    failed += lane_failed;
  }
  std::printf("%zu passed, %zu failed\n", passed, failed);
  return failed ? 1 : 0;
}
