#include "tb_backward.h"

#include <algorithm>
#include <set>

#include "msm_spec.h"

namespace tb {

uint32_t random_fp32(Random& random, uint32_t low, uint32_t high) {
  return (random.below(2) << 31) | (random.range(low, high) << 23) | static_cast<uint32_t>(random.next() & 0x7FFFFF);
}

// gradient rows, state words and factors of moderate size; the state is never negative
void fill_gradient(Env& env, uint64_t address, uint32_t dim, bool bf16) {
  Random& random = env.random();
  for (uint32_t e = 0; e < dim; ++e) {
    const uint32_t value = random.chance(0.02) ? 0 : random_fp32(random, 112, 130);
    if (bf16) {
      const uint16_t half = static_cast<uint16_t>(value >> 16);
      env.offchip.write(address + 2 * e, &half, 2);
    } else {
      env.offchip.write32(address + 4 * e, value);
    }
  }
}

uint32_t pitch_for(uint32_t dim, bool bf16) {
  uint32_t pitch = 1;
  while (pitch < msm::gradient_lines(dim, bf16)) pitch <<= 1;
  return pitch;
}

// lays out the table list, CSR arrays, gradient arrays and state arrays
msm::JobDesc backward_job(Env& env, Workload& work, const BackwardJob& options, std::vector<GradientTable>& tables) {
  Random& random = env.random();
  msm::JobDesc job;
  job.tag = options.tag;
  job.copy = options.copy;
  job.backward = true;
  job.adagrad = options.adagrad;
  job.bf16_grad = options.bf16_grad;
  job.lr = options.lr;
  job.eps = options.eps;
  job.irq = options.irq;
  job.tables = static_cast<uint32_t>(tables.size());
  job.table_list = work.alloc_host(64ull * std::max<size_t>(tables.size(), 1));

  for (size_t t = 0; t < tables.size(); ++t) {
    GradientTable& table = tables[t];
    const msm::MapEntry& entry = env.model.map(options.copy, table.number);
    const uint32_t dim = std::max<uint32_t>(entry.dim, 1);
    msm::BackwardTableDesc& desc = table.desc;
    desc.table = table.number;
    desc.factors = table.factors;
    desc.unique_count = static_cast<uint32_t>(table.rows.size());

    std::vector<uint32_t> offsets{random.below(8)};
    std::vector<uint32_t> flat(offsets[0], 0xFFFFFFFFu);
    uint32_t largest = 0;
    for (size_t u = 0; u < table.rows.size(); ++u) {
      const auto& refs = u < table.refs.size() ? table.refs[u] : std::vector<uint32_t>{};
      flat.insert(flat.end(), refs.begin(), refs.end());
      for (uint32_t ref : refs) largest = std::max(largest, ref);
      offsets.push_back(static_cast<uint32_t>(flat.size()));
    }
    for (const auto& [u, shift] : table.end_shift) offsets[u + 1] = static_cast<uint32_t>(offsets[u + 1] + shift);
    std::vector<uint32_t> factors(flat.size(), 0x3F800000u);
    if (table.factors) {
      size_t k = offsets.empty() ? 0 : offsets[0];
      for (size_t u = 0; u < table.rows.size(); ++u) {
        const size_t count = u < table.refs.size() ? table.refs[u].size() : 0;
        for (size_t i = 0; i < count && k < factors.size(); ++i, ++k) {
          const bool given = u < table.factor_values.size() && i < table.factor_values[u].size();
          factors[k] = given ? table.factor_values[u][i] : random_fp32(random, 120, 128);
        }
      }
    }
    desc.grad_rows = table.grad_rows ? table.grad_rows : largest + 1;
    desc.grad_pitch = table.pitch ? table.pitch : pitch_for(dim, options.bf16_grad);

    desc.rows = work.alloc_host(4ull * table.rows.size() + 28) + 4 * random.below(8);
    desc.offsets = work.alloc_host(4ull * offsets.size() + 28) + 4 * random.below(8);
    desc.refs = work.alloc_host(4ull * flat.size() + 28) + 4 * random.below(8);
    desc.factors_addr = work.alloc_host(4ull * factors.size() + 28) + 4 * random.below(8);
    if (!table.rows.empty()) env.host.memory.write(desc.rows, table.rows.data(), 4 * table.rows.size());
    env.host.memory.write(desc.offsets, offsets.data(), 4 * offsets.size());
    if (!flat.empty()) env.host.memory.write(desc.refs, flat.data(), 4 * flat.size());
    if (!factors.empty()) env.host.memory.write(desc.factors_addr, factors.data(), 4 * factors.size());

    // gradient array: only the referenced rows are filled
    const uint64_t pitch = desc.grad_pitch;
    uint64_t base = work.alloc_offchip_lines(pitch * desc.grad_rows + 64, 64);
    if (table.below_page) base += 64 - pitch;
    desc.grad_addr = base * 64;
    std::set<uint32_t> referenced;
    for (const auto& refs : table.refs) referenced.insert(refs.begin(), refs.end());
    for (uint32_t ref : referenced) {
      if (ref < desc.grad_rows) fill_gradient(env, desc.grad_addr + 64 * pitch * ref, dim, options.bf16_grad);
    }

    // state array: the words of the rows trained here
    uint32_t last_row = 0;
    for (uint32_t row : table.rows) last_row = std::max(last_row, row);
    const uint64_t state_lines = (4ull * (uint64_t{last_row} + 1) + 64 * 2) / 64;
    desc.state_addr = table.state_at ? table.state_at
                                     : work.alloc_offchip_lines(state_lines, 1) * 64 + 4 * table.state_word;
    for (uint32_t row : table.rows) {
      if (table.keep_state) break;
      const uint32_t state = random.chance(0.05) ? 0 : random_fp32(random, 110, 130) & 0x7FFFFFFFu;
      env.offchip.write32(desc.state_addr + 4ull * row, state);
    }

    uint8_t raw[64];
    msm::encode_backward_table(desc, raw);
    env.host.memory.write(job.table_list + 64 * t, raw, 64);
  }
  return job;
}

// distinct rows of a table in ascending order
std::vector<uint32_t> pick_rows(Env& env, const std::vector<uint32_t>& candidates, uint32_t count) {
  std::vector<uint32_t> pool = candidates;
  for (size_t i = 0; i + 1 < pool.size(); ++i) std::swap(pool[i], pool[i + env.random().below(pool.size() - i)]);
  pool.resize(std::min<size_t>(count, pool.size()));
  std::sort(pool.begin(), pool.end());
  return pool;
}

std::vector<uint32_t> all_rows(const msm::MapEntry& entry) {
  std::vector<uint32_t> rows(table_rows(entry));
  for (uint32_t r = 0; r < rows.size(); ++r) rows[r] = r;
  return rows;
}

// unique rows with 1 to max_refs references each, drawn from grad_rows rows
GradientTable random_gradients(Env& env, uint32_t number, const std::vector<uint32_t>& rows, uint32_t max_refs,
                               uint32_t grad_rows) {
  GradientTable table;
  table.number = number;
  table.rows = rows;
  table.grad_rows = grad_rows;
  for (size_t u = 0; u < rows.size(); ++u) {
    std::vector<uint32_t> refs(env.random().range(1, max_refs));
    for (auto& ref : refs) ref = env.random().below(grad_rows);
    table.refs.push_back(refs);
  }
  return table;
}

// every job complete, then every off-chip line a backward job wrote and the
// tier lines the test placed, against the model
void finish_backward(Env& env, Workload& work, bool counters) {
  finish(env, counters);
  env.check_offchip();
  env.check_tier(0, work.tier_lines_used());
}

msm::MapEntry place_table(Bench& bench, uint32_t number, uint32_t dim, const std::vector<RangePlan>& plan,
                          unsigned copy) {
  return bench.place(number, dim, plan, copy);
}

}  // namespace tb
