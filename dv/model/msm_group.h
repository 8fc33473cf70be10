#pragma once

#include <cstddef>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "msm_model.h"

namespace msm {

constexpr unsigned kMaxInstances = 8;
constexpr uint32_t kPartitionLines = 128;
constexpr uint32_t kTimeoutReset = 0x00100000;

// 16-bit sequence numbers by serial arithmetic: a is older than b when
// (b - a) mod 2^16 lies in 1 to 2^15 - 1
bool seq_older(uint32_t a, uint32_t b);

// why a home failed a source for a job; several bits where the timing
// leaves the choice open
enum FailReason : uint32_t {
  kFailMismatch = 1u << 0,
  kFailNewer = 1u << 1,
  kFailTimeout = 1u << 2,
};

// a failure of one source for one job at a home, logged once
struct SourceFailure {
  size_t job = 0;
  uint32_t tag = 0;
  uint32_t seq = 0;
  unsigned source = 0;
  // the bag first answered with the failure
  uint32_t sample = 0;
  uint32_t position = 0;
  uint32_t table = 0;
  uint32_t reasons = 0;
  // false when the timing decides whether the source fails at this bag
  bool certain = true;
};

// resolve() takes the jobs submitted so far as all that the group runs, and
// assumes that no member keeps a home waiting past the timeout while it
// still has a packet or marker to send. Where the timing decides between
// outcomes of a home vector, the others are in its alternatives and its
// error-log entry is left out of the job's log.
class GroupModel {
 public:
  // one item that a member sends a home: a job marker or a partial
  struct Item {
    bool marker = false;
    uint32_t seq = 0;
    uint32_t sample = 0;
    uint32_t position = 0;
    uint32_t lines = 0;
    bool empty = false;
    bool poison = false;
    size_t job = 0;
    size_t bag = 0;
  };

  explicit GroupModel(unsigned instances, uint32_t tier_lines = 32768);

  unsigned instances() const { return static_cast<unsigned>(models_.size()); }
  ReferenceModel& model(unsigned instance) { return *models_[instance]; }
  const ReferenceModel& model(unsigned instance) const { return *models_[instance]; }
  // XCHG_PEERS (reset: every instance but self) and XCHG_TIMEOUT (0 waits forever)
  void set_peers(unsigned instance, uint32_t mask) { peers_[instance] = mask & 0xFF; }
  void set_timeout(unsigned instance, uint32_t cycles) { timeout_[instance] = cycles; }
  // keep the rows of sharded bags for rows()
  void collect_rows(bool on);

  // a job taken from one instance's ring, reduced at once against the
  // memories as they are now; returns its number on that instance
  size_t submit(unsigned instance, const JobDesc& job, const ModelMemories& memories);
  void resolve();

  size_t jobs(unsigned instance) const { return resolved_[instance].size(); }
  const JobResult& job(unsigned instance, size_t index) const { return resolved_[instance][index]; }
  const std::vector<SourceFailure>& failures(unsigned instance) const { return failures_[instance]; }
  // markers and partials from one instance to another in the order sent; a
  // partial's data is job(source, item.job).member_bags[item.bag].values
  const std::vector<Item>& sent(unsigned source, unsigned home) const { return streams_[source][home]; }
  // the first vector that the instance may never send; false when none
  bool stalled(unsigned instance, size_t& job, size_t& vector) const;
  // every row that a resolved, clean home vector sums, the home's own first
  // and then each member's in ascending instance number
  std::vector<ReducedRow> rows(unsigned instance, size_t job, size_t vector) const;

  // follow every timing, also where the job orders alone decide the outcome
  bool always_explore = false;
  // states of one home and source beyond which the exploration gives up
  size_t explore_limit = 2000000;
  std::vector<std::string> faults;

  // one step of a home toward a source: its current job changes, or a
  // combine request that names the source asks for its packet
  struct Event {
    bool request = false;
    uint32_t seq = 0;
    uint32_t sample = 0;
    uint32_t position = 0;
    uint32_t lines = 0;
    size_t index = 0;
  };
  // the answers a request may get: the item consumed, or a failure (reason 0
  // for a source already failed for the job)
  struct Answer {
    bool fail = false;
    uint32_t reason = 0;
    size_t item = 0;
    bool operator<(const Answer& other) const {
      return std::tie(fail, reason, item) < std::tie(other.fail, other.reason, other.item);
    }
    bool operator==(const Answer& other) const {
      return fail == other.fail && reason == other.reason && item == other.item;
    }
  };
  struct PairOutcome {
    std::vector<std::vector<Answer>> answers;
    std::vector<bool> stuck;
    bool explored = false;
  };
  // the head rules of one home toward one source, by event
  PairOutcome run_pair(const std::vector<Event>& events, const std::vector<Item>& stream, uint32_t timeout,
                       bool explore);

 private:
  struct Request {
    size_t job = 0;
    size_t bag = 0;
    uint32_t seq = 0;
    uint32_t mask = 0;
  };

  std::vector<std::unique_ptr<ReferenceModel>> models_;
  std::vector<uint32_t> peers_;
  std::vector<uint32_t> timeout_;
  std::vector<std::vector<JobResult>> reduced_;
  std::vector<std::vector<JobResult>> resolved_;
  std::vector<std::vector<SourceFailure>> failures_;
  std::vector<std::vector<std::vector<Item>>> streams_;
  std::vector<std::pair<size_t, size_t>> stall_;
  // packets consumed into each clean home vector: (source, job, bag)
  std::map<std::tuple<unsigned, size_t, size_t>, std::vector<std::tuple<unsigned, size_t, size_t>>> consumed_;

  bool deterministic(const std::vector<Event>& events, const std::vector<Item>& stream) const;
  PairOutcome follow(const std::vector<Event>& events, const std::vector<Item>& stream, uint32_t timeout) const;
  PairOutcome explore(const std::vector<Event>& events, const std::vector<Item>& stream, uint32_t timeout);
  ExpectedVector combine(unsigned home, const Request& request, const std::vector<std::pair<unsigned, Answer>>& choice,
                         const std::vector<std::vector<std::vector<Item>>>& streams, bool& poisoned_here);
};

}  // namespace msm
