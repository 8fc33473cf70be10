#include "msm_group.h"

#include <algorithm>
#include <functional>
#include <set>
#include <unordered_set>

#include "msm_fp.h"
#include "msm_spec.h"

namespace msm {

namespace {

constexpr int32_t kNone = -1;

bool seq_newer(uint32_t a, uint32_t b) { return seq_older(b, a); }

uint32_t data_lines(uint32_t dim) { return (dim + 15) / 16; }

uint32_t item_lines(const GroupModel::Item& item) {
  return item.marker ? 0 : 1 + (item.empty || item.poison ? 0 : item.lines);
}

bool matches(const GroupModel::Item& item, const GroupModel::Event& event) {
  return item.sample == event.sample && item.position == event.position &&
         (item.empty || item.poison || item.lines == event.lines);
}

struct State {
  uint32_t event = 0;
  uint32_t head = 0;
  uint32_t arrived = 0;
  int32_t started = kNone;
  int32_t fail = kNone;
  bool operator==(const State& other) const {
    return event == other.event && head == other.head && arrived == other.arrived && started == other.started &&
           fail == other.fail;
  }
};

struct StateHash {
  size_t operator()(const State& state) const {
    uint64_t key = (uint64_t{state.event} << 40) ^ (uint64_t{state.head} << 20) ^ state.arrived;
    key ^= (uint64_t(uint32_t(state.started)) << 17) ^ (uint64_t(uint32_t(state.fail)) << 49);
    return std::hash<uint64_t>()(key * 0x9E3779B97F4A7C15ull);
  }
};

void add_answer(std::vector<GroupModel::Answer>& answers, const GroupModel::Answer& answer) {
  if (std::find(answers.begin(), answers.end(), answer) == answers.end()) answers.push_back(answer);
}

}  // namespace

bool seq_older(uint32_t a, uint32_t b) {
  const uint32_t distance = (b - a) & 0xFFFF;
  return distance >= 1 && distance < 0x8000;
}

GroupModel::GroupModel(unsigned instances, uint32_t tier_lines) {
  if (instances < 2 || instances > kMaxInstances) {
    faults.push_back("a group has 2 to 8 instances, not " + std::to_string(instances));
    instances = std::max(2u, std::min(instances, kMaxInstances));
  }
  for (unsigned i = 0; i < instances; ++i) {
    models_.push_back(std::make_unique<ReferenceModel>(tier_lines));
    models_.back()->set_table_decoder(decode_table);
    models_.back()->set_backward_decoder(decode_backward_table);
    models_.back()->set_instance(i);
    peers_.push_back(0xFF & ~(1u << i));
    timeout_.push_back(kTimeoutReset);
  }
  reduced_.resize(instances);
  resolved_.resize(instances);
  streams_.assign(instances, std::vector<std::vector<Item>>(instances));
  failures_.resize(instances);
  stall_.assign(instances, {SIZE_MAX, SIZE_MAX});
}

void GroupModel::collect_rows(bool on) {
  for (auto& model : models_) model->collect_rows = on;
}

size_t GroupModel::submit(unsigned instance, const JobDesc& job, const ModelMemories& memories) {
  ReferenceModel& model = *models_[instance];
  reduced_[instance].push_back(model.run_job(job, memories));
  for (const auto& fault : model.faults) faults.push_back("instance " + std::to_string(instance) + ": " + fault);
  model.faults.clear();
  resolved_[instance].push_back(reduced_[instance].back());
  return reduced_[instance].size() - 1;
}

bool GroupModel::stalled(unsigned instance, size_t& job, size_t& vector) const {
  job = stall_[instance].first;
  vector = stall_[instance].second;
  return job != SIZE_MAX;
}

// both sides take their jobs in sequence order: then a request meets, after
// the older packets, either its own job's next packet or a newer job, and
// the timing cannot change the answer
bool GroupModel::deterministic(const std::vector<Event>& events, const std::vector<Item>& stream) const {
  bool first = true;
  uint32_t last = 0;
  for (const Event& event : events) {
    if (event.request) continue;
    if (!first && !seq_newer(event.seq, last)) return false;
    first = false;
    last = event.seq;
  }
  first = true;
  for (const Item& item : stream) {
    if (!item.marker) continue;
    if (!first && !seq_newer(item.seq, last)) return false;
    first = false;
    last = item.seq;
  }
  return true;
}

GroupModel::PairOutcome GroupModel::follow(const std::vector<Event>& events, const std::vector<Item>& stream,
                                           uint32_t timeout) const {
  PairOutcome outcome;
  outcome.answers.resize(events.size());
  outcome.stuck.assign(events.size(), false);
  size_t next = 0;
  int32_t started = kNone;
  int32_t fail = kNone;
  for (size_t e = 0; e < events.size(); ++e) {
    const Event& event = events[e];
    if (!event.request) continue;
    const int32_t seq = static_cast<int32_t>(event.seq);
    if (fail == seq) {
      outcome.answers[e].push_back(Answer{true, 0, 0});
      continue;
    }

    // older packets are dropped, markers up to this job taken
    while (next < stream.size()) {
      const Item& item = stream[next];
      if (item.marker && !seq_newer(item.seq, event.seq)) {
        started = static_cast<int32_t>(item.seq);
      } else if (item.marker || !seq_older(item.seq, event.seq)) {
        break;
      }
      ++next;
    }

    if (next < stream.size()) {
      const Item& item = stream[next];
      if (!item.marker && item.seq == event.seq) {
        if (matches(item, event)) {
          outcome.answers[e].push_back(Answer{false, 0, next});
        } else {
          outcome.answers[e].push_back(Answer{true, kFailMismatch, 0});
          fail = seq;
        }
        ++next;
      } else {
        outcome.answers[e].push_back(Answer{true, kFailNewer, 0});
        fail = seq;
      }
    } else if (started == seq && timeout != 0) {
      outcome.answers[e].push_back(Answer{true, kFailTimeout, 0});
      fail = seq;
    } else {
      outcome.stuck[e] = true;
      break;
    }
  }
  return outcome;
}

// every interleaving of the source's arrivals, the background drain and the
// home's steps. The receive buffer is taken to return credit at once, which
// allows every timing the real credit loop allows and some more.
GroupModel::PairOutcome GroupModel::explore(const std::vector<Event>& events, const std::vector<Item>& stream,
                                            uint32_t timeout) {
  PairOutcome outcome;
  outcome.explored = true;
  outcome.answers.resize(events.size());
  outcome.stuck.assign(events.size(), false);
  const uint32_t end = static_cast<uint32_t>(stream.size());

  // current job before each event
  std::vector<int32_t> current(events.size() + 1, kNone);
  for (size_t e = 0; e < events.size(); ++e) {
    current[e + 1] = events[e].request ? current[e] : static_cast<int32_t>(events[e].seq);
  }

  auto settle = [&](State state) {
    while (state.head < state.arrived && stream[state.head].marker) ++state.head;
    return state;
  };
  auto occupancy = [&](const State& state) {
    uint32_t lines = 0;
    for (uint32_t i = state.head; i < state.arrived; ++i) {
      if (!stream[i].marker && static_cast<int32_t>(stream[i].seq) != state.fail) lines += item_lines(stream[i]);
    }
    return lines;
  };

  std::unordered_set<State, StateHash> seen;
  std::vector<State> stack{State{}};
  seen.insert(State{});
  auto visit = [&](const State& raw) {
    const State state = settle(raw);
    if (seen.insert(state).second) stack.push_back(state);
  };

  while (!stack.empty()) {
    if (seen.size() > explore_limit) {
      faults.push_back("exchange exploration stopped after " + std::to_string(explore_limit) + " states");
      break;
    }
    const State state = stack.back();
    stack.pop_back();
    if (state.event >= events.size()) continue;
    const bool empty = state.head >= state.arrived;

    // arrival
    if (state.arrived < end) {
      const Item& item = stream[state.arrived];
      State next = state;
      ++next.arrived;
      if (item.marker) {
        const int32_t seq = static_cast<int32_t>(item.seq);
        if (state.started == kNone || seq_newer(item.seq, static_cast<uint32_t>(state.started))) {
          next.started = seq;
          visit(next);
        } else {
          // the newest marker or the latest one: either reading is followed
          visit(next);
          next.started = seq;
          visit(next);
        }
      } else if (occupancy(state) + item_lines(item) <= kPartitionLines) {
        if (empty && static_cast<int32_t>(item.seq) == state.fail) next.head = next.arrived;
        visit(next);
      }
    }

    // background drain
    if (!empty) {
      const Item& head = stream[state.head];
      const int32_t now = current[state.event];
      if ((now != kNone && seq_older(head.seq, static_cast<uint32_t>(now))) ||
          static_cast<int32_t>(head.seq) == state.fail) {
        State next = state;
        ++next.head;
        visit(next);
      }
    }

    // home
    const Event& event = events[state.event];
    const int32_t seq = static_cast<int32_t>(event.seq);
    State next = state;
    ++next.event;
    if (!event.request) {
      visit(next);
      // a failure may or may not outlive the job it was for
      if (state.fail != kNone && state.fail != seq) {
        next.fail = kNone;
        visit(next);
      }
      continue;
    }
    auto answer = [&](const Answer& given) { add_answer(outcome.answers[state.event], given); };
    if (state.fail == seq) {
      answer(Answer{true, 0, 0});
      visit(next);
    } else if (!empty) {
      const Item& head = stream[state.head];
      if (seq_older(head.seq, event.seq)) {
        State dropped = state;
        ++dropped.head;
        visit(dropped);
      } else if (head.seq == event.seq) {
        ++next.head;
        if (matches(head, event)) {
          answer(Answer{false, 0, state.head});
        } else {
          answer(Answer{true, kFailMismatch, 0});
          next.fail = seq;
        }
        visit(next);
      } else {
        answer(Answer{true, kFailNewer, 0});
        next.fail = seq;
        visit(next);
      }
    } else if (state.started != kNone && seq_newer(static_cast<uint32_t>(state.started), event.seq)) {
      answer(Answer{true, kFailNewer, 0});
      next.fail = seq;
      visit(next);
    } else if (state.arrived == end) {
      if (state.started == seq && timeout != 0) {
        answer(Answer{true, kFailTimeout, 0});
        next.fail = seq;
        visit(next);
      } else {
        outcome.stuck[state.event] = true;
      }
    }
  }
  for (auto& answers : outcome.answers) std::sort(answers.begin(), answers.end());
  return outcome;
}

GroupModel::PairOutcome GroupModel::run_pair(const std::vector<Event>& events, const std::vector<Item>& stream,
                                             uint32_t timeout, bool explore_all) {
  if (!explore_all && deterministic(events, stream)) return follow(events, stream, timeout);
  return explore(events, stream, timeout);
}

ExpectedVector GroupModel::combine(unsigned home, const Request& request,
                                   const std::vector<std::pair<unsigned, Answer>>& choice,
                                   const std::vector<std::vector<std::vector<Item>>>& streams, bool& poisoned_here) {
  const JobResult& reduced = reduced_[home][request.job];
  const MemberBag& bag = reduced.member_bags[request.bag];
  ExpectedVector vector = reduced.vectors[bag.vector];
  vector.pending = false;
  uint32_t cause = bag.cause;
  std::vector<const std::vector<uint32_t>*> operands;
  if (bag.rows) operands.push_back(&bag.values);
  for (const auto& [source, answer] : choice) {
    if (answer.fail) {
      cause |= kCauseXchgFail;
      continue;
    }
    const Item& item = streams[source][home][answer.item];
    const MemberBag& partial = reduced_[source][item.job].member_bags[item.bag];
    if (item.poison) {
      cause |= kCauseRemotePoison;
    } else if (!item.empty) {
      if (partial.dim != bag.dim) {
        faults.push_back("instance " + std::to_string(source) + " sends table " + std::to_string(bag.table) +
                         " with D " + std::to_string(partial.dim) + " to a home with D " + std::to_string(bag.dim));
      }
      operands.push_back(&partial.values);
    }
  }
  poisoned_here = cause != 0 && bag.cause == 0;
  vector.cause = cause;
  vector.poison = cause != 0;
  if (cause) {
    shape_vector(vector, bag.dim, reduced.desc.bf16_out, nullptr);
    return vector;
  }

  // home first, then the members in ascending instance number, each add rounded
  std::vector<uint32_t> values(bag.dim, 0);
  for (size_t k = 0; k < operands.size(); ++k) {
    for (uint32_t e = 0; e < bag.dim; ++e) {
      const uint32_t operand = e < operands[k]->size() ? (*operands[k])[e] : 0;
      values[e] = k == 0 ? operand : fp32_add(values[e], operand);
    }
  }
  const TableDesc& table = reduced.table_list[bag.position];
  if (table.mode == PoolMode::kMean && bag.length > 0) mean_scale(values, bag.length);
  shape_vector(vector, bag.dim, reduced.desc.bf16_out, &values);
  return vector;
}

void GroupModel::resolve() {
  const unsigned count = instances();
  failures_.assign(count, {});
  stall_.assign(count, {SIZE_MAX, SIZE_MAX});
  consumed_.clear();
  for (unsigned i = 0; i < count; ++i) resolved_[i] = reduced_[i];

  // what every member sends every home, in its own job order
  streams_.assign(count, std::vector<std::vector<Item>>(count));
  auto& streams = streams_;
  for (unsigned source = 0; source < count; ++source) {
    bool blocked = false;
    for (size_t j = 0; j < reduced_[source].size() && !blocked; ++j) {
      const JobResult& result = reduced_[source][j];
      if (result.aborted || result.desc.backward || result.member_bags.empty()) continue;
      const uint32_t seq = result.desc.seq & 0xFFFF;
      for (unsigned home = 0; home < count; ++home) {
        if (home != source && ((peers_[source] >> home) & 1)) streams[source][home].push_back(Item{true, seq});
      }
      for (size_t b = 0; b < result.member_bags.size(); ++b) {
        const MemberBag& bag = result.member_bags[b];
        if (bag.home == source) continue;
        if (bag.home >= count || !((peers_[source] >> bag.home) & 1)) {
          faults.push_back("instance " + std::to_string(source) + " has a partial for instance " +
                           std::to_string(bag.home) + ", which is not its peer");
          blocked = true;
          break;
        }
        Item item;
        item.seq = seq;
        item.sample = bag.sample;
        item.position = bag.position;
        item.lines = data_lines(bag.dim);
        item.poison = bag.cause != 0;
        item.empty = !item.poison && !bag.rows;
        item.job = j;
        item.bag = b;
        streams[source][bag.home].push_back(item);
      }
    }
  }

  for (unsigned home = 0; home < count; ++home) {
    // combine requests in bag order
    std::vector<Request> requests;
    for (size_t j = 0; j < reduced_[home].size(); ++j) {
      const JobResult& result = reduced_[home][j];
      for (size_t b = 0; b < result.member_bags.size(); ++b) {
        const MemberBag& bag = result.member_bags[b];
        if (bag.home != home) continue;
        requests.push_back(Request{j, b, result.desc.seq & 0xFFFF, bag.members & 0xFF & ~(1u << home)});
        if (requests.back().mask >> count) {
          faults.push_back("instance " + std::to_string(home) + " waits on a member beyond the group");
        }
      }
    }

    // the answers of each source, request by request
    std::vector<std::vector<std::vector<Answer>>> answers(count);
    std::vector<std::vector<bool>> stuck(count);
    for (unsigned source = 0; source < count; ++source) {
      if (source == home) continue;
      std::vector<Event> events;
      std::vector<size_t> event_of(requests.size(), SIZE_MAX);
      bool first = true;
      uint32_t current = 0;
      for (size_t k = 0; k < requests.size(); ++k) {
        const Request& request = requests[k];
        if (first || request.seq != current) events.push_back(Event{false, request.seq});
        first = false;
        current = request.seq;
        if (!((request.mask >> source) & 1)) continue;
        const MemberBag& bag = reduced_[home][request.job].member_bags[request.bag];
        event_of[k] = events.size();
        events.push_back(Event{true, request.seq, bag.sample, bag.position, data_lines(bag.dim), k});
      }
      const PairOutcome outcome = run_pair(events, streams[source][home], timeout_[home], always_explore);
      answers[source].resize(requests.size());
      stuck[source].assign(requests.size(), false);
      for (size_t k = 0; k < requests.size(); ++k) {
        if (event_of[k] == SIZE_MAX) continue;
        answers[source][k] = outcome.answers[event_of[k]];
        stuck[source][k] = outcome.stuck[event_of[k]];
      }
    }

    std::vector<std::vector<bool>> omit(resolved_[home].size());
    for (size_t j = 0; j < resolved_[home].size(); ++j) omit[j].assign(resolved_[home][j].log.size(), false);

    for (size_t k = 0; k < requests.size(); ++k) {
      const Request& request = requests[k];
      JobResult& result = resolved_[home][request.job];
      const MemberBag& bag = result.member_bags[request.bag];

      // every combination of the sources' possible answers
      std::vector<unsigned> sources;
      bool may_stall = false;
      for (unsigned source = 0; source < count; ++source) {
        if (!((request.mask >> source) & 1)) continue;
        sources.push_back(source);
        if (stuck[source][k]) may_stall = true;
      }
      std::vector<std::vector<std::pair<unsigned, Answer>>> choices{{}};
      for (unsigned source : sources) {
        std::vector<std::vector<std::pair<unsigned, Answer>>> grown;
        for (const auto& partial : choices) {
          for (const Answer& answer : answers[source][k]) {
            grown.push_back(partial);
            grown.back().push_back({source, answer});
          }
        }
        choices = std::move(grown);
        if (choices.size() > 64) {
          faults.push_back("more than 64 outcomes of one home bag");
          choices.resize(64);
        }
      }
      if (may_stall && stall_[home].first == SIZE_MAX) stall_[home] = {request.job, bag.vector};

      std::vector<ExpectedVector> outcomes;
      bool poisoned_here = false;
      for (const auto& choice : choices) {
        if (choice.size() != sources.size()) continue;
        bool poisoned = false;
        ExpectedVector vector = combine(home, request, choice, streams, poisoned);
        const bool known = std::any_of(outcomes.begin(), outcomes.end(), [&](const ExpectedVector& other) {
          return other.poison == vector.poison && other.cause == vector.cause && other.data == vector.data;
        });
        if (known) continue;
        if (outcomes.empty()) {
          poisoned_here = poisoned;
          for (const auto& [source, answer] : choice) {
            if (answer.fail) continue;
            const Item& item = streams[source][home][answer.item];
            if (!item.empty && !item.poison) {
              consumed_[{home, request.job, bag.vector}].push_back({source, item.job, item.bag});
            }
          }
        }
        outcomes.push_back(std::move(vector));
      }

      ExpectedVector& target = result.vectors[bag.vector];
      if (outcomes.empty()) {
        // every source may stall here: the vector keeps its pending mark
        omit[request.job][bag.log] = true;
        continue;
      }
      const bool pending = may_stall;
      target = outcomes.front();
      target.pending = pending;
      target.alternatives.assign(outcomes.begin() + 1, outcomes.end());
      if (outcomes.size() > 1 || pending) {
        omit[request.job][bag.log] = true;
        consumed_.erase({home, request.job, bag.vector});
        continue;
      }
      result.log[bag.log].cause = target.cause;
      if (!target.cause) omit[request.job][bag.log] = true;
      if (poisoned_here) ++result.stats.poisoned_bags;
    }

    for (size_t j = 0; j < resolved_[home].size(); ++j) {
      std::vector<LogEntry>& log = resolved_[home][j].log;
      std::vector<LogEntry> kept;
      for (size_t l = 0; l < log.size(); ++l) {
        if (!omit[j][l]) kept.push_back(log[l]);
      }
      log = std::move(kept);
    }

    // one failure per source and job
    for (unsigned source = 0; source < count; ++source) {
      if (source == home) continue;
      std::set<size_t> certain;
      for (size_t k = 0; k < requests.size(); ++k) {
        const auto& given = answers[source][k];
        uint32_t reasons = 0;
        bool all_new = !given.empty();
        for (const Answer& answer : given) {
          if (answer.fail && answer.reason) {
            reasons |= answer.reason;
          } else {
            all_new = false;
          }
        }
        if (!reasons) continue;
        const Request& request = requests[k];
        if (certain.count(request.job)) continue;
        if (all_new) certain.insert(request.job);
        const JobResult& result = resolved_[home][request.job];
        const MemberBag& bag = result.member_bags[request.bag];
        SourceFailure failure;
        failure.job = request.job;
        failure.tag = result.desc.tag;
        failure.seq = request.seq;
        failure.source = source;
        failure.sample = bag.sample;
        failure.position = bag.position;
        failure.table = bag.table;
        failure.reasons = reasons;
        failure.certain = all_new;
        failures_[home].push_back(failure);
      }
    }
  }
}

std::vector<ReducedRow> GroupModel::rows(unsigned instance, size_t job, size_t vector) const {
  std::vector<ReducedRow> rows;
  const JobResult& result = reduced_[instance][job];
  const auto bag = std::find_if(result.member_bags.begin(), result.member_bags.end(), [&](const MemberBag& member) {
    return member.home == instance && member.vector == vector;
  });
  const auto parts = consumed_.find({instance, job, vector});
  if (bag == result.member_bags.end() || parts == consumed_.end()) {
    if (bag != result.member_bags.end()) rows = bag->reduced;
    return rows;
  }
  rows = bag->reduced;
  for (const auto& [source, source_job, source_bag] : parts->second) {
    const auto& more = reduced_[source][source_job].member_bags[source_bag].reduced;
    rows.insert(rows.end(), more.begin(), more.end());
  }
  return rows;
}

}  // namespace msm
