#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmsm_top.h"
#include "msm_model.h"
#include "msm_regs_model.h"
#include "msm_spec.h"
#include "grad_dump.h"
#include "pool_dump.h"
#include "tb_backdoor.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

// build size, set by the make target to match the -G parameters of the model
#ifndef TB_NUM_BANKS
#define TB_NUM_BANKS 16
#endif
#ifndef TB_LANDING_BYTES
#define TB_LANDING_BYTES 65536
#endif

namespace tb {

constexpr uint32_t kNumBanks = TB_NUM_BANKS;
constexpr uint32_t kTierLines = kNumBanks * 2048;
constexpr uint32_t kLandingLines = TB_LANDING_BYTES / 64;
constexpr uint32_t kMergeWindowReset = kLandingLines * 3 / 16;

using Line = std::array<uint8_t, 64>;

class Env;

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(engine_() % bound) : 0; }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

// knobs of the memory models and the stream sink
struct Traffic {
  uint32_t host_latency_min = 4;
  uint32_t host_latency_max = 40;
  double host_arready = 0.7;
  double host_rgap = 0.2;
  double host_awready = 0.7;
  double host_wready = 0.7;
  uint32_t host_b_latency_max = 20;
  bool host_interleave = true;
  // every read answers after exactly host_fixed_cycles, at full rate and in
  // the order the data becomes ready; write responses take as long
  bool host_fixed_latency = false;
  uint32_t host_fixed_cycles = 400;

  uint32_t table_latency_min = 10;
  uint32_t table_latency_max = 200;
  double table_arready = 0.8;
  double table_rgap = 0.15;
  bool table_interleave = true;
  bool table_fixed_latency = false;
  uint32_t table_fixed_cycles = 400;
  // table-port writes of backward jobs; in fixed mode AW and W are always
  // ready and every write response takes table_fixed_cycles
  double table_awready = 0.8;
  double table_wready = 0.8;
  uint32_t table_b_latency_min = 1;
  uint32_t table_b_latency_max = 80;

  double stream_tready = 0.8;
  double axil_ready = 0.8;
  double load_ready = 0.8;
};

// fails a test with a message; counts messages and prints the first few
class Reporter {
 public:
  void error(uint64_t cycle, const std::string& message);
  void note(const std::string& message);
  uint32_t errors() const { return errors_; }
  void reset() { errors_ = 0; }
  uint32_t shown = 25;

 private:
  uint32_t errors_ = 0;
};

// checks that a channel driven by the block holds valid and payload until ready
class StabilityCheck {
 public:
  explicit StabilityCheck(std::string name) : name_(std::move(name)) {}
  void sample(Env& env, bool valid, bool ready, const std::vector<uint64_t>& payload);
  void reset() { held_ = false; }

 private:
  std::string name_;
  bool held_ = false;
  std::vector<uint64_t> payload_;
};

struct ReadBurst {
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t sent = 0;
  uint64_t ready_cycle = 0;
  uint64_t order = 0;
  uint64_t accept_cycle = 0;
};

// host memory behind m_axi_host: job tables, CSR arrays, output regions
class HostMemory {
 public:
  explicit HostMemory(Env& env) : env_(env), ar_check_("host ar"), aw_check_("host aw"), w_check_("host w") {}
  void reset();
  void drive(Vmsm_top& top);
  void sample(Vmsm_top& top);

  msm::SparseMemory memory{0};
  msm::ErrorMap read_errors;
  msm::ErrorMap write_errors;
  // 64-byte lines the block may read and regions it may write
  std::set<uint64_t> readable_lines;
  std::set<uint64_t> lines_read;
  std::vector<std::pair<uint64_t, uint64_t>> writable;
  uint64_t outstanding() const { return reads_.size() + writes_.size() + responses_.size(); }
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;

 private:
  struct WriteBurst {
    uint32_t id = 0;
    uint64_t address = 0;
    uint32_t beats = 0;
    uint32_t received = 0;
    bool error = false;
  };
  struct Response {
    uint32_t id;
    uint8_t resp;
    uint64_t ready_cycle;
  };
  Env& env_;
  std::vector<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<Response> responses_;
  std::optional<size_t> presenting_;
  bool arready_ = false;
  bool awready_ = false;
  bool wready_ = false;
  uint64_t order_ = 0;
  StabilityCheck ar_check_;
  StabilityCheck aw_check_;
  StabilityCheck w_check_;
};

struct TablePins {
  CData* arid;
  QData* araddr;
  CData* arlen;
  CData* arsize;
  CData* arburst;
  CData* arvalid;
  CData* arready;
  CData* rid;
  VlWide<16>* rdata;
  CData* rresp;
  CData* rlast;
  CData* rvalid;
  CData* rready;
  CData* awid;
  QData* awaddr;
  CData* awlen;
  CData* awsize;
  CData* awburst;
  CData* awvalid;
  CData* awready;
  VlWide<16>* wdata;
  QData* wstrb;
  CData* wlast;
  CData* wvalid;
  CData* wready;
  CData* bid;
  CData* bresp;
  CData* bvalid;
  CData* bready;
};

// a write burst as a table port took it: address, beats and strobes
struct TableWrite {
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  std::vector<msm::LineBytes> data;
  std::vector<uint64_t> strobes;
  uint8_t resp = 0;
};

// one off-chip table port; both ports read and write the same off-chip memory
class TableMemory {
 public:
  TableMemory(Env& env, unsigned port)
      : env_(env),
        port_(port),
        ar_check_("tbl" + std::to_string(port) + " ar"),
        aw_check_("tbl" + std::to_string(port) + " aw"),
        w_check_("tbl" + std::to_string(port) + " w") {}
  void bind(const TablePins& pins) { pins_ = pins; }
  void reset();
  void drive();
  void sample();
  uint64_t outstanding() const { return reads_.size() + writes_outstanding(); }
  uint64_t writes_outstanding() const { return aw_pending_.size() + w_ahead_.size() + responses_.size(); }

  // writes: bursts accepted on AW, responses accepted on B
  uint64_t write_bursts = 0;
  uint64_t write_responses = 0;
  uint32_t peak_write_ids = 0;

  uint64_t beats = 0;
  uint64_t bursts = 0;
  uint32_t peak_outstanding = 0;
  // cycles from AR to RLAST, the longest since the model was built
  uint64_t latency_max = 0;

 private:
  Env& env_;
  unsigned port_;
  TablePins pins_{};
  std::vector<ReadBurst> reads_;
  std::set<uint32_t> ids_;
  std::optional<size_t> presenting_;
  bool arready_ = false;
  uint64_t order_ = 0;
  StabilityCheck ar_check_;

  struct WriteBeat {
    msm::LineBytes data{};
    uint64_t strobe = 0;
    bool last = false;
  };
  struct WriteResponse {
    uint32_t id = 0;
    uint8_t resp = 0;
    uint64_t ready_cycle = 0;
  };
  void pair_write_data();
  std::deque<TableWrite> aw_pending_;
  std::deque<WriteBeat> w_ahead_;
  std::vector<WriteResponse> responses_;
  std::set<uint32_t> write_ids_;
  std::optional<size_t> b_presenting_;
  bool awready_ = false;
  bool wready_ = false;
  StabilityCheck aw_check_;
  StabilityCheck w_check_;
};

// AXI4-Lite manager on the register port, one write and one read at a time,
// each on its own channels, so a read may overlap a write
class RegisterDriver {
 public:
  explicit RegisterDriver(Env& env) : env_(env), b_check_("axil b"), r_check_("axil r") {}
  struct Access {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xF;
    bool done = false;
    uint8_t resp = 0;
    uint32_t read_data = 0;
  };
  void reset();
  void start(Access* access, bool immediate = false);
  bool busy() const { return write_ != nullptr || read_ != nullptr; }
  void drive(Vmsm_top& top);
  void sample(Vmsm_top& top);

 private:
  Env& env_;
  Access* write_ = nullptr;
  Access* read_ = nullptr;
  bool aw_sent_ = false;
  bool w_sent_ = false;
  bool ar_sent_ = false;
  uint32_t aw_delay_ = 0;
  uint32_t w_delay_ = 0;
  uint32_t ar_delay_ = 0;
  bool bready_ = false;
  bool rready_ = false;
  StabilityCheck b_check_;
  StabilityCheck r_check_;
};

// AXI4 manager on the load port; several bursts may be outstanding on each
// channel, and responses must come back in the order the bursts were accepted
class LoadDriver {
 public:
  explicit LoadDriver(Env& env) : env_(env), b_check_("load b"), r_check_("load r") {}
  struct Burst {
    bool write = false;
    uint32_t id = 0;
    uint32_t address = 0;
    uint32_t beats = 1;
    uint32_t size = 6;
    uint32_t burst = 1;
    std::vector<Line> data;
    std::vector<uint64_t> strobes;
    bool done = false;
    uint8_t resp = 0;
    std::vector<uint8_t> beat_resp;
  };
  void reset();
  void start(Burst* burst);
  bool busy() const { return !aw_queue_.empty() || !w_queue_.empty() || !b_queue_.empty() || !ar_queue_.empty() ||
                             !r_queue_.empty(); }
  void drive(Vmsm_top& top);
  void sample(Vmsm_top& top);
  // most bursts accepted and not yet answered, per channel
  size_t peak_writes = 0;
  size_t peak_reads = 0;

 private:
  Env& env_;
  std::deque<Burst*> aw_queue_;
  std::deque<Burst*> w_queue_;
  std::deque<Burst*> b_queue_;
  std::deque<Burst*> ar_queue_;
  std::deque<Burst*> r_queue_;
  uint32_t w_sent_ = 0;
  uint32_t r_received_ = 0;
  bool bready_ = false;
  bool rready_ = false;
  bool wvalid_ = false;
  StabilityCheck b_check_;
  StabilityCheck r_check_;
};

// a vector's rows as the block read them, for the pooled-result dump
struct DumpEntry {
  PoolDump::Vector header;
  std::vector<PoolDump::Row> rows;
};

struct ExpectedPacket {
  uint32_t tag = 0;
  uint32_t rows = 0;
  const msm::ExpectedVector* vector = nullptr;
  unsigned copy = 0;
  const DumpEntry* dump = nullptr;
};

// AXI4-Stream sink with random backpressure and the vector scoreboard
class StreamSink {
 public:
  explicit StreamSink(Env& env) : env_(env), t_check_("stream") {}
  void reset();
  void drive(Vmsm_top& top);
  void sample(Vmsm_top& top);
  void expect(const ExpectedPacket& packet) { expected_.push_back(packet); }
  size_t pending() const { return expected_.size(); }
  bool hold = false;
  bool print_packets = false;
  uint64_t stall_cycles = 0;
  uint64_t vectors = 0;
  uint64_t rows = 0;
  uint64_t beats = 0;

 private:
  Env& env_;
  std::deque<ExpectedPacket> expected_;
  uint32_t beat_ = 0;
  uint32_t packet_tuser_ = 0;
  uint32_t packet_word_ = 0;
  bool described_ = false;
  uint32_t observed_beats_ = 0;
  std::vector<uint8_t> packet_data_;
  bool tready_ = false;
  StabilityCheck t_check_;
};

// a submitted job and what the model expects of it
struct JobRecord {
  msm::JobResult result;
  unsigned entry = 0;
  bool completed = false;
  bool write_error = false;
  std::vector<DumpEntry> dump;
  // backward writes seen on the table ports and answered there
  std::vector<bool> write_seen;
  std::vector<bool> write_answered;
  size_t writes_seen = 0;
};

class Env {
 public:
  Env(uint64_t seed, const std::vector<std::string>& plusargs);
  ~Env();

  // clock and reset
  void cycle();
  void run(uint64_t cycles);
  bool wait_until(const std::function<bool()>& condition, uint64_t limit, const char* what);
  void reset_all() { reset_all(reset_length); }
  void reset_all(uint32_t cycles);
  void reset_block_alone() { reset_block_alone(reset_length); }
  void reset_block_alone(uint32_t cycles);
  // cycles of a reset whose length the test leaves open (+reset_cycles=N)
  uint32_t reset_length = 8;
  uint64_t now() const { return cycle_; }
  uint64_t since_reset() const { return cycle_ - reset_release_; }

  // register port
  uint8_t write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  uint32_t read(uint32_t address, uint8_t* resp = nullptr);
  // a write whose response the register model predicts; any mismatch fails
  uint8_t write_checked(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  void read_checked(uint32_t address);

  // placement map and tier
  bool commit_map(unsigned copy, unsigned table, const msm::MapEntry& entry, bool expect_ok = true);
  void load_lines(uint32_t first_line, const std::vector<Line>& lines);
  uint8_t load_write(uint32_t address, const std::vector<Line>& data, const std::vector<uint64_t>& strobes,
                     uint32_t size = 6, uint32_t burst = 1);
  uint8_t load_read(uint32_t address, uint32_t beats, std::vector<Line>& data, uint32_t size = 6,
                    uint32_t burst = 1);
  // tier image after a completed load write; a completed load read against it
  // returns the response the specification gives the burst
  uint8_t note_load_write(const LoadDriver::Burst& burst);
  void check_load_read(const LoadDriver::Burst& burst);
  // a load read of consecutive lines in one burst, checked beat by beat
  void read_back(uint32_t first_line, uint32_t beats);

  // on-chip tier errors injected through the backdoor and the counters they move
  void inject_ecc(uint32_t line, unsigned word, unsigned bit);
  void note_tier_read(uint32_t line, uint32_t reads = 1);
  // a load-port beat's read as the model gives it, before the beat's write
  void note_tier_access(uint32_t line, const msm::TierAccess& access, uint32_t reads = 1);
  // stored line against the image, its injected errors and, with scrubbed,
  // its correctable words rewritten
  bool stored_line_matches(uint32_t line, bool scrubbed);
  // waits for the scrubs of the lines read so far; a line may also keep its
  // error (dropped scrub) unless every scrub must have landed
  void settle_scrubs(bool expect_clean, uint64_t limit = 4000);

  // jobs
  unsigned submit(const msm::JobDesc& job, bool advance = true);
  void advance_producer();
  bool wait_jobs(uint64_t limit = 2000000);
  void poll_consumer();
  void drain_error_log();
  void check_error_log();
  void check_counters();
  // cycles that STATUS.idle may take to rise after the last completion while
  // the landing buffer frees its slots
  static constexpr uint64_t kIdleWait = 2048;
  void check_idle();
  void describe_bag(unsigned copy, const msm::ExpectedVector& vector);

  // backward jobs: a write burst as a table port took it (before its data is
  // stored) and its response as the block accepted it
  void note_table_write(unsigned port, const TableWrite& write);
  void note_write_response(unsigned port, uint32_t id);
  // off-chip memory and the tier against what the model expects: every line
  // a backward job wrote or should have written, and the tier lines given
  void check_offchip();
  void check_tier(uint32_t first_line, uint32_t lines);
  // a line put back by the host after a reset left a backward job's rows undefined
  void restore_offchip_line(uint64_t line, const uint8_t* data);

  // pooled-result dump of the vectors as they leave the block (+pooldump=FILE)
  void dump_vector(const DumpEntry& entry, const uint8_t* out, size_t bytes);
  void close_dump();

  Vmsm_top& top() { return *top_; }
  Random& random() { return random_; }
  // the random tests draw FP8 row formats unless +fp8=0 is given
  bool fp8_draws = true;
  Traffic traffic;
  Reporter reporter;
  msm::ReferenceModel model;
  msm::RegisterModel registers;
  HostMemory host;
  msm::SparseMemory offchip{0};
  msm::ErrorMap offchip_errors;
  msm::ErrorMap offchip_write_errors;
  msm::LineOverlay offchip_expected;
  msm::TierImage tier;
  StreamSink sink;
  TableMemory table0;
  TableMemory table1;
  RegisterDriver axil;
  LoadDriver load;

  std::vector<std::unique_ptr<JobRecord>> jobs;
  size_t jobs_done = 0;
  uint32_t staged_jobs = 0;
  uint32_t tier_lines;
  bool in_reset = false;
  uint64_t watchdog = 3000000;
  // a test's own stimulus, applied over the port drivers' inputs every cycle,
  // and its view of the outputs as the peers sample them before the edge
  std::function<void(Vmsm_top&)> extra_inputs;
  std::function<void(Vmsm_top&)> extra_outputs;

  // counter base values since the last reset
  uint64_t expected_errors = 0;
  uint64_t expected_bags = 0;
  uint64_t expected_rows_on = 0;
  uint64_t expected_rows_off = 0;
  uint64_t expected_rows_updated = 0;
  uint64_t expected_rows_skipped = 0;
  std::array<uint64_t, 2> expected_writes{0, 0};
  std::vector<msm::LogEntry> expected_log;
  uint64_t expected_ecc_uncorr = 0;
  uint64_t ecc_corr_min = 0;
  uint64_t ecc_corr_max = 0;
  TierBackdoor backdoor{kNumBanks};
  // correctable lines not read since the error was injected: their next read
  // is certainly corrected
  std::set<uint32_t> ecc_unread;
  // ECC_ADDR: the last value known, and the lines read with a correctable
  // word since then (certain marks that at least one was corrected)
  uint32_t ecc_addr = 0;
  std::set<uint32_t> ecc_addr_candidates;
  bool ecc_addr_certain = false;
  std::vector<msm::LogEntry> log_seen;

  // soak settings given as +set=NAME=VALUE[,NAME=VALUE...]; a traffic knob
  // holds against the test's own choice, the others are read where used
  // (the register settings by write_checked, see apply_register_settings)
  double setting(const std::string& name, double fallback) const;
  bool has_setting(const std::string& name) const { return settings_.count(name) != 0; }

  msm::ModelMemories memories() const {
    return msm::ModelMemories{&host.memory,       &host.read_errors, &offchip, &offchip_errors, &tier,
                              &offchip_expected, &offchip_write_errors};
  }
  void error(const std::string& message) { reporter.error(cycle_, message); }

 private:
  void check_reset_outputs();
  void complete_through(uint32_t consumer);
  std::vector<DumpEntry> dump_entries(const msm::JobResult& result);

  void parse_settings(const std::string& text);
  // full_credit joins every CTRL write; MERGE_WINDOW and SCHED_MARGIN are
  // written before the first CTRL write after each reset, because the reset
  // returns them to their reset values
  uint32_t apply_register_settings(uint32_t ctrl);
  void check_register_settings();

  void dump_gradients(const msm::JobResult& result);

  std::unique_ptr<PoolDump> pool_dump_;
  std::unique_ptr<GradDump> grad_dump_;
  // the job record and write of each table-port write ID in flight
  std::map<std::pair<unsigned, uint32_t>, std::pair<JobRecord*, size_t>> write_owner_;
  std::map<std::string, double> settings_;
  std::vector<std::function<void()>> traffic_settings_;
  bool register_settings_due_ = false;
  uint32_t resets_ = 0;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmsm_top> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t reset_release_ = 0;
  uint32_t reset_cycles_ = 0;
};

void set_wide(VlWide<16>& wide, const uint8_t* bytes);
void get_wide(const VlWide<16>& wide, uint8_t* bytes);

}  // namespace tb
