#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_scenario.h"
#include "tb_tests.h"
#include "tb_workload.h"

namespace tb {

namespace {

using msm::RowFormat;

constexpr uint32_t kFillerTable = 5;
constexpr uint32_t kWrappedTable = 6;
constexpr unsigned kHeldPerSide = 4;

uint32_t ring_word(unsigned entry, unsigned word) { return msm::reg::kRing + 64 * (entry & 63) + 4 * word; }

msm::JobDesc small_job(Env& env, Workload& work, uint32_t table, unsigned copy, uint32_t tag) {
  Bags bags(env.random().range(1, 3));
  for (auto& sample : bags) sample.push_back(work.random_bag(env.random().range(0, 6), 16));
  JobOptions options;
  options.tag = tag;
  options.copy = copy;
  return work.build_job(options, {TableUse{table}}, bags);
}

void expect_refused(Env& env, uint32_t address, uint32_t data, const char* what) {
  if (env.write_checked(address, data) != msm::reg::kSlvErr) env.error(std::string(what) + " was not refused");
}

// small jobs of copy 0 run to completion until RING_PROD and RING_CONS reach
// the given index
void run_fillers(Env& env, Workload& work, uint32_t index, uint32_t& tag) {
  while (env.registers.producer() != index) {
    const uint32_t left = (index - env.registers.producer()) & 0x7F;
    const uint32_t count = std::min(left, env.random().range(8, 40));
    for (uint32_t k = 0; k < count; ++k) env.submit(small_job(env, work, kFillerTable, 0, tag++), false);
    env.advance_producer();
    env.wait_jobs();
  }
}

// with the stream held, jobs of copy 0 fill the entries from RING_CONS up to
// 63 and jobs of copy 1 the entries past the wrap, so copy 1 is named only
// by owned entries below RING_CONS mod 64
void check_wrapped_window(Env& env, Workload& work, const msm::MapEntry& replacement, uint32_t& tag) {
  const uint32_t consumer = env.registers.consumer();
  const unsigned first = consumer & 63;
  if (first + kHeldPerSide != 64) env.error("test construction: the window does not wrap past entry 63");
  env.sink.hold = true;
  for (unsigned k = 0; k < kHeldPerSide; ++k) env.submit(small_job(env, work, kFillerTable, 0, tag++), false);
  for (unsigned k = 0; k < kHeldPerSide; ++k) env.submit(small_job(env, work, kWrappedTable, 1, tag++), false);
  env.advance_producer();
  env.run(3000);
  env.poll_consumer();
  if (env.registers.consumer() != consumer) env.error("test construction: a job completed with the stream held");

  // owned entries on both sides of the wrap
  const unsigned wrapped = (first + kHeldPerSide + 1) & 63;
  const unsigned unwrapped = first + 1;
  for (unsigned entry : {wrapped, unwrapped}) {
    if (!env.registers.owned(entry)) env.error("test construction: entry " + std::to_string(entry) + " is not owned");
    const uint32_t word = env.registers.ring(entry)[0];
    expect_refused(env, ring_word(entry, 0), word ^ 0x000100FFu, "a write to an owned ring entry");
    env.read_checked(ring_word(entry, 0));
    expect_refused(env, ring_word(entry, 1), env.registers.ring(entry)[1] + 1, "a write to an owned ring entry");
    env.read_checked(ring_word(entry, 1));
  }

  // the copy that only the wrapped entries name
  if (env.commit_map(1, kWrappedTable, replacement, false)) env.error("a commit to copy 1 in use was accepted");
  env.write_checked(msm::reg::kMapCmd, kWrappedTable | (1u << 8));
  env.read_checked(msm::reg::kMapMeta);
  for (unsigned w = 0; w < msm::reg::kStageWords; ++w) env.read_checked(msm::reg::kMapStage + 4 * w);

  // free entries just past RING_PROD and just below RING_CONS
  for (unsigned entry : {(first + 2 * kHeldPerSide) & 63, (first + 63) & 63}) {
    if (env.registers.owned(entry)) env.error("test construction: entry " + std::to_string(entry) + " is owned");
    if (env.write_checked(ring_word(entry, 3), 0xC0DE0000u | entry) != msm::reg::kOkay) {
      env.error("a write to free ring entry " + std::to_string(entry) + " was refused");
    }
    env.read_checked(ring_word(entry, 3));
  }

  env.sink.hold = false;
  env.wait_jobs();
}

// more than 64 jobs, then writes into an owned window that wraps past entry
// 63, once with RING_PROD past 64 and once past 127
void test_ring_wrap_ownership(Env& env) {
  start(env);
  Workload work(env);
  const msm::MapEntry filler = mixed_table(work, 16, RowFormat::kBf16, 2, 8);
  env.commit_map(0, kFillerTable, filler);
  const msm::MapEntry wrapped = mixed_table(work, 32, RowFormat::kBf16, 4, 4, true);
  env.commit_map(1, kWrappedTable, wrapped);
  const msm::MapEntry replacement = mixed_table(work, 32, RowFormat::kBf16, 2, 8);
  work.flush_tier();

  uint32_t tag = 0x5000;
  for (uint32_t consumer : {64u - kHeldPerSide, 128u - kHeldPerSide}) {
    run_fillers(env, work, consumer, tag);
    check_wrapped_window(env, work, replacement, tag);
  }
  std::printf("  %u jobs\n", tag - 0x5000);
  finish(env);

  // every job has completed: the entries and copy 1 are free again
  const unsigned entry = (env.registers.consumer() + 1) & 63;
  if (env.write_checked(ring_word(entry, 0), 0) != msm::reg::kOkay) env.error("a write to a free entry was refused");
  env.commit_map(1, kWrappedTable, replacement);
}

// reset falls while the register host and the load-port host present
// requests; nothing may be accepted, and accesses in the first cycle after
// the reset complete
void test_reset_ports_quiet(Env& env) {
  start(env);
  Workload work(env);
  Scenario scenario;
  scenario.tables = 4;
  scenario.batch = 12;
  env.submit(scenario_job(env, work, scenario));
  scenario.tag = 2;
  scenario.memory_mode = true;
  env.submit(scenario_job(env, work, scenario, false));

  // a ring word and a tier line that a write taken at the reset would change
  const unsigned entry = 40;
  const uint32_t old_word = 0x0DD0'0000u | entry;
  const uint32_t presented_word = 0xBAD0'0000u | entry;
  env.write_checked(ring_word(entry, 3), old_word);
  const uint32_t line = work.alloc_tier_lines(2);
  std::vector<Line> old_lines(1);
  Line presented_line;
  for (auto& byte : old_lines[0]) byte = static_cast<uint8_t>(env.random().next());
  for (auto& byte : presented_line) byte = static_cast<uint8_t>(env.random().next());
  env.load_write(64 * line, old_lines, {~0ull});

  env.run(1500);
  env.poll_consumer();
  if (env.jobs_done == env.jobs.size()) env.error("test construction: traffic ended before the reset");

  uint32_t reset_cycle = 0;
  std::string taken;
  env.extra_inputs = [&](Vmsm_top& t) {
    if (!env.in_reset || reset_cycle != 0) return;
    t.s_axil_arvalid = 1;
    t.s_axil_araddr = ring_word(entry, 3);
    t.s_axil_awvalid = 1;
    t.s_axil_awaddr = ring_word(entry, 3);
    t.s_axil_wvalid = 1;
    t.s_axil_wdata = presented_word;
    t.s_axil_wstrb = 0xF;
    t.s_axi_load_awvalid = 1;
    t.s_axi_load_awid = 0x5A;
    t.s_axi_load_awaddr = 64 * line;
    t.s_axi_load_awlen = 0;
    t.s_axi_load_awsize = 6;
    t.s_axi_load_awburst = 1;
    t.s_axi_load_wvalid = 1;
    set_wide(t.s_axi_load_wdata, presented_line.data());
    t.s_axi_load_wstrb = ~0ull;
    t.s_axi_load_wlast = 1;
    t.s_axi_load_arvalid = 1;
    t.s_axi_load_arid = 0xA5;
    t.s_axi_load_araddr = 64 * line;
    t.s_axi_load_arlen = 0;
    t.s_axi_load_arsize = 6;
    t.s_axi_load_arburst = 1;
  };
  env.extra_outputs = [&](Vmsm_top& t) {
    if (!env.in_reset) return;
    if (reset_cycle++ != 0) return;
    const std::pair<const char*, bool> readies[] = {
        {"s_axil_arready", t.s_axil_arready},         {"s_axil_awready", t.s_axil_awready},
        {"s_axil_wready", t.s_axil_wready},           {"s_axi_load_awready", t.s_axi_load_awready},
        {"s_axi_load_wready", t.s_axi_load_wready},   {"s_axi_load_arready", t.s_axi_load_arready},
    };
    for (const auto& [name, value] : readies) {
      if (value) taken += std::string(taken.empty() ? "" : ", ") + name;
    }
  };
  env.reset_all();
  env.extra_inputs = nullptr;
  env.extra_outputs = nullptr;
  if (reset_cycle == 0) env.error("test construction: no cycle ran in reset");
  if (!taken.empty()) env.error("transfers accepted in the cycle reset fell: " + taken);

  // first cycle after reset: register read and write, load read and write
  RegisterDriver::Access read;
  read.address = ring_word(entry, 3);
  RegisterDriver::Access write;
  write.write = true;
  write.address = ring_word(entry + 1, 4);
  write.data = 0x600D0000u | entry;
  env.axil.start(&read, true);
  env.axil.start(&write, true);
  LoadDriver::Burst load_read;
  load_read.id = 4;
  load_read.address = 64 * line;
  LoadDriver::Burst load_write;
  load_write.write = true;
  load_write.id = 3;
  load_write.address = 64 * (line + 1);
  load_write.data.resize(1);
  for (auto& byte : load_write.data[0]) byte = static_cast<uint8_t>(env.random().next());
  load_write.strobes.assign(1, ~0ull);
  env.load.start(&load_read);
  env.load.start(&load_write);
  env.wait_until([&] { return read.done && write.done && load_read.done && load_write.done; }, 5000,
                 "first-cycle accesses");

  char text[160];
  if (read.resp != msm::reg::kOkay) env.error("register read in the first cycle: response " + std::to_string(read.resp));
  // ring contents are unknown after a reset, but the value presented as reset
  // fell must not have been written
  if (read.read_data == presented_word) env.error("a register write presented as reset fell was written");
  if (env.registers.write(write.address, write.data, 0xF) != write.resp) {
    std::snprintf(text, sizeof text, "register write in the first cycle: response %u", write.resp);
    env.error(text);
  }
  env.read_checked(write.address);
  env.check_load_read(load_read);
  env.note_load_write(load_write);
  std::vector<Line> back;
  env.load_read(64 * (line + 1), 1, back);
  if (back.size() != 1 || back[0] != load_write.data[0]) env.error("load data written in the first cycle did not read back");

  // the block runs a job after the reset; maps were cleared by it
  env.write_checked(msm::reg::kCtrl, msm::reg::kCtrlEnable);
  scenario.tag = 3;
  scenario.memory_mode = false;
  env.submit(scenario_job(env, work, scenario));
  finish(env);
}

const TestRegistration registration({
    {"ring_wrap_ownership", test_ring_wrap_ownership, 1500000},
    {"reset_ports_quiet", test_reset_ports_quiet, 600000},
});

}  // namespace

}  // namespace tb
