#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "tb_env.h"
#include "tb_scenario.h"
#include "tb_workload.h"

namespace tb {

constexpr uint32_t kLearningRate = 0x3C23D70A;  // 0.01
constexpr uint32_t kEpsilon = 0x3A83126F;       // 0.001

// the unique rows of one table in a backward job and their references
struct GradientTable {
  uint32_t number = 0;
  std::vector<uint32_t> rows;
  std::vector<std::vector<uint32_t>> refs;
  // factors per reference, drawn at random when empty and factors is set
  bool factors = false;
  std::vector<std::vector<uint32_t>> factor_values;
  // G, taken as one past the largest reference when 0
  uint32_t grad_rows = 0;
  // lines per gradient row, the smallest allowed when 0
  uint32_t pitch = 0;
  // the array starts in the last pitch of a 4 KB page
  bool below_page = false;
  // state array starts this many words into its first line
  uint32_t state_word = 0;
  // state array at this byte address instead of lines of its own, when nonzero
  uint64_t state_at = 0;
  // the state words are left as an earlier job wrote them
  bool keep_state = false;
  // offsets[u + 1] moved by this many references (malformed bags)
  std::map<uint32_t, int64_t> end_shift;
  msm::BackwardTableDesc desc;
};

struct BackwardJob {
  uint32_t tag = 0;
  unsigned copy = 0;
  bool adagrad = true;
  bool bf16_grad = false;
  uint32_t lr = kLearningRate;
  uint32_t eps = kEpsilon;
  bool irq = false;
};

uint32_t random_fp32(Random& random, uint32_t low, uint32_t high);

// gradient rows, state words and factors of moderate size; the state is never negative
void fill_gradient(Env& env, uint64_t address, uint32_t dim, bool bf16);
uint32_t pitch_for(uint32_t dim, bool bf16);

// lays out the table list, CSR arrays, gradient arrays and state arrays
msm::JobDesc backward_job(Env& env, Workload& work, const BackwardJob& options, std::vector<GradientTable>& tables);

// distinct rows of a table in ascending order
std::vector<uint32_t> pick_rows(Env& env, const std::vector<uint32_t>& candidates, uint32_t count);
std::vector<uint32_t> all_rows(const msm::MapEntry& entry);

// unique rows with 1 to max_refs references each, drawn from grad_rows rows
GradientTable random_gradients(Env& env, uint32_t number, const std::vector<uint32_t>& rows, uint32_t max_refs,
                               uint32_t grad_rows);

// every job complete, then every off-chip line a backward job wrote and the
// tier lines the test placed, against the model
void finish_backward(Env& env, Workload& work, bool counters = true);

msm::MapEntry place_table(Bench& bench, uint32_t number, uint32_t dim, const std::vector<RangePlan>& plan,
                          unsigned copy = 0);

}  // namespace tb
